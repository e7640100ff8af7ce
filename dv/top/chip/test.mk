# Chip-level tests: one scenario of dv/tests/cases each, run on tb_top
TOP_TEST_C = dv/tb/nd_stim.c dv/tb/tb_dpi.c dv/tb/tb_memory.c $(sort $(wildcard dv/model/*.c))

# $(call top_test,NAME,SIZE,SEEDS,TIMEOUT)
define top_test
TESTS += top_$(1)
top_$(1)_TOP := tb_top
top_$(1)_FILES := dv/top/chip/tb_$(2).f
top_$(1)_C = $$(TOP_TEST_C)
top_$(1)_SEEDS := $(3)
top_$(1)_ARGS := +scenario=dv/tests/cases/$(1).cfg
top_$(1)_TWOSTATE_DUT := nd_top
top_$(1)_TIMEOUT := $(4)
endef

$(eval $(call top_test,single_hit,16x16,1,300))
$(eval $(call top_test,one_cluster,16x16,1,300))
$(eval $(call top_test,adjacent_cores,32x32,1,300))
$(eval $(call top_test,window_1,16x16,1,300))
$(eval $(call top_test,window_2,16x16,1,300))
$(eval $(call top_test,window_3,16x16,1,300))
$(eval $(call top_test,window_4,16x16,1,300))
$(eval $(call top_test,trigger_patterns,16x16,1,300))
$(eval $(call top_test,isolated_trigger,16x16,1,300))
$(eval $(call top_test,min_latency_last_slot,16x16,1,300))
$(eval $(call top_test,latency_1000_wrap,16x16,1,300))
$(eval $(call top_test,hit_over_latency,16x16,1,300))
$(eval $(call top_test,counter_resets,32x32,1,300))
$(eval $(call top_test,counter_resets_full,32x32,1,300))
$(eval $(call top_test,table_full,32x32,1,300))
$(eval $(call top_test,build_timeout,32x32,1,300))
$(eval $(call top_test,every_pixel,16x16,1,300))
$(eval $(call top_test,every_pixel_injected,16x16,1,300))
$(eval $(call top_test,analog_injection,16x16,1,300))
$(eval $(call top_test,reset_traffic,16x16,1 2,300))
$(eval $(call top_test,backpressure,32x32,1 2,300))
$(eval $(call top_test,command_errors,16x16,1,300))
$(eval $(call top_test,lanes_1,32x32,1,300))
$(eval $(call top_test,lanes_2,32x32,1,300))
$(eval $(call top_test,lanes_4,32x32,1,300))
$(eval $(call top_test,raw_tot_off,32x32,1,300))
$(eval $(call top_test,tree_tot_off,32x32,1,300))
$(eval $(call top_test,mode_change,32x32,1,300))
$(eval $(call top_test,register_readback,16x16,1,300))
$(eval $(call top_test,readback_overflow,16x16,1,300))
$(eval $(call top_test,pixel_readback,32x32,1,300))
$(eval $(call top_test,pixel_config,32x32,1,300))
$(eval $(call top_test,pixel_mask_timing,16x16,1,300))
$(eval $(call top_test,pixel_hitor,16x16,1,300))
$(eval $(call top_test,column_toggle,32x32,1 2,300))
$(eval $(call top_test,stuck_column,32x32,1 2,300))
$(eval $(call top_test,resync_full_table,32x32,1,300))
$(eval $(call top_test,matrix_read_order,32x32,1 2,300))
$(eval $(call top_test,matrix_read_same_core,32x32,1,300))
$(eval $(call top_test,resync_readbacks,32x32,1,300))
$(eval $(call top_test,token_upset,32x32,1,300))
# The testbench draws the stimulus seed from the simulator's own random numbers,
# which move when a process is added to the testbench. The upset test's
# exact HITS_LOST reads hold only where no upset region can reach eight
# slots, so its stimulus seed stays the one it was written on.
top_token_upset_ARGS += +stim_seed=928145094
$(eval $(call top_test,hit_counters,64x64,1,300))
$(eval $(call top_test,self_trigger,16x16,1,300))
$(eval $(call top_test,random_mix,32x32,1 2 3 4 5 6 7 8,300))
$(eval $(call top_test,random_mix_64,64x64,1,400))
$(eval $(call top_test,latency_limits,16x16,1,300))
$(eval $(call top_test,latency_16_window_2,16x16,1,300))
$(eval $(call top_test,latency_16_window_3,16x16,1,300))
$(eval $(call top_test,latency_16_window_4,16x16,1,300))
$(eval $(call top_test,latency_1000_window_1,16x16,1,300))
$(eval $(call top_test,latency_1000_window_3,16x16,1,300))
$(eval $(call top_test,latency_1000_window_4,16x16,1,300))
$(eval $(call top_test,output_modes,16x16,1,600))
$(eval $(call top_test,column_disable,32x32,1,300))
# It runs in about 7 minutes alone, but it waits for the memory lock and runs
# beside the other CI jobs, so its limit is 3,600 s.
$(eval $(call top_test,full_matrix,384x400,1,3600))

# The full-size run starts from X: with a random two-state start its
# elaboration alone took over 600 s, so the reduced sizes carry that check.
top_full_matrix_TWOSTATE_DUT :=
# One compile worker and the memory lock, because with the default workers it
# was killed by the machine's memory at 8.2 GB beside the lint and coverage
# builds. Without workers it did not end within 30 minutes beside them.
top_full_matrix_BUILD_THREADS := 1
top_full_matrix_HEAVY := 1

# Resets and lock drops at cycle offsets of the symbol period, under traffic
$(eval $(call top_test,reset_phase_0,16x16,1,300))
$(eval $(call top_test,reset_phase_24,16x16,1,300))
$(eval $(call top_test,lock_phase,16x16,1 2,300))
$(eval $(call top_test,lock_late_strobe,16x16,1 2,300))

# Possibly lost hits against every core's counters
$(eval $(call top_test,high_occupancy,32x32,1 2,300))
$(eval $(call top_test,table_full_counters,32x32,1,300))

# Region overflow where an event cannot show which edges of a pixel were lost.
# On its own seed the event of the trigger at crossing 2072 holds one of the
# two edges of row 5, column 13, and the other found its region full.
$(eval $(call top_test,overflow_window_4,16x16,1,300))
top_overflow_window_4_ARGS += +stim_seed=1036388076

# Two full-height columns under random traffic, and with every core's counters
$(eval $(call top_test,full_height,384x16,1 2 3,600))
$(eval $(call top_test,full_height_counters,384x16,1,600))

# Output modes, events per stream, latency and window changed under traffic
$(eval $(call top_test,mode_sweep,32x32,1 2 3 4,300))

# Counter resets on a full table, builder timeouts beside pending resyncs, and
# a core that falls behind the closes
$(eval $(call top_test,core_backlog,16x16,1,300))
$(eval $(call top_test,table_full_resets,32x32,1,300))
$(eval $(call top_test,timeout_during_resync,32x32,1,300))

# BCR and ECR with the trigger table empty and partly held
$(eval $(call top_test,counter_resets_empty,16x16,1,300))

# A far core column resynced while its late records and credits are on its link
$(eval $(call top_test,far_column_resync,16x400,1,900))

# Pixel writes whose broadcast word carries an injection, and hits on both
# sides of a column enable write
$(eval $(call top_test,pixel_write_injection,16x16,1,300))
$(eval $(call top_test,column_enable_timing,16x16,1,300))
$(eval $(call top_test,calibration_commands,16x16,1,300))
$(eval $(call top_test,service_ratio_changes,16x16,1,300))
$(eval $(call top_test,readback_store_full,32x32,1,300))
$(eval $(call top_test,tmr_upset,16x16,1 2,300))

# Fine time of arrival: window cycles and injection phases, pulses between
# samples, several selected pixels of one region, windows of 2 to 4, resets
# and lock regains, fine_time under mode changes, selection and mask writes,
# resyncs, and random traffic with a sparse and a full selection
$(eval $(call top_test,fine_window_cycles,16x16,1,300))
$(eval $(call top_test,fine_injection_phases,16x16,1,300))
$(eval $(call top_test,fine_every_pixel_injected,16x16,1,300))
$(eval $(call top_test,fine_short_pulses,16x16,1,300))
$(eval $(call top_test,fine_region_pixels,16x16,1,300))
$(eval $(call top_test,fine_window_2,16x16,1 2,300))
$(eval $(call top_test,fine_window_3,16x16,1 2,300))
$(eval $(call top_test,fine_window_4,16x16,1 2,300))
$(eval $(call top_test,fine_reset_phase,16x16,1,300))
$(eval $(call top_test,fine_lock_phase,16x16,1 2,300))
$(eval $(call top_test,fine_mode_sweep,32x32,1 2 3 4,300))
$(eval $(call top_test,fine_mode_change,32x32,1,300))
$(eval $(call top_test,fine_enable_writes,16x16,1,300))
$(eval $(call top_test,fine_stuck_column,32x32,1,300))
$(eval $(call top_test,fine_column_toggle,32x32,1 2,300))
$(eval $(call top_test,fine_random_64_sparse,64x64,1,600))
$(eval $(call top_test,fine_random_64_all,64x64,1,900))
$(eval $(call top_test,long_run_memory,16x16,1,900))

# Self triggers at the smallest latency, and a latency below it clamped
$(eval $(call top_test,self_trigger_min_latency,16x16,1,300))

# HITS_STORED and READBACK_DROPPED in monitor frames timed to the cycle of
# their choice
$(eval $(call top_test,disabled_read_timing,16x16,1,300))
$(eval $(call top_test,sum_count_timing,16x16,1,300))

# Self triggers against ECR symbols in the crossings around their arrival
$(eval $(call top_test,self_trigger_ecr,16x16,1,300))

# READBACK_DROPPED of reads at a full store and of a column disable, timed on
# the lanes that run while lane 0 is held
$(eval $(call top_test,store_full_timing,16x16,1,300))

# Triggers with every column disabled, whose tags are taken again once the
# columns are enabled, and the columns enabled before such a trigger's tag
# closes, with and without hits stored for it before the disable
$(eval $(call top_test,all_columns_disabled,16x16,1,300))
$(eval $(call top_test,columns_enabled_before_close,16x16,1 2,300))
$(eval $(call top_test,columns_enabled_passed_slots,16x16,1,300))

# With every column disabled, latency and window writes applied only at the
# last close, self triggers rejected for the open tag of an earlier trigger,
# and slots decided for passed tags after the columns are enabled again
$(eval $(call top_test,settle_columns_disabled,16x16,1,300))
$(eval $(call top_test,self_trigger_open_tag,16x16,1,300))
$(eval $(call top_test,self_trigger_settle,16x16,1,300))
$(eval $(call top_test,self_trigger_passed_slots,16x16,1,300))

# Columns enabled again under self triggers, so that each core column's resync
# comes in the word that closes a passed tag and decides its last stamp
$(eval $(call top_test,self_trigger_resync_close,16x16,1 2,300))

# Pixel and core counter reads of addresses outside the matrix, at the
# smallest size and at the full width and height
$(eval $(call top_test,reads_outside_16x16,16x16,1,300))
$(eval $(call top_test,reads_outside_16x400,16x400,1,600))
$(eval $(call top_test,reads_outside_384x16,384x16,1,600))

# A fine_enable write that starts a core's capture clock again while a slot
# is held that was taken while the clock was stopped
$(eval $(call top_test,fine_capture_restart,16x16,1 2 3 4,300))

# Self-trigger mode switched off and on under hit-OR traffic, with external
# triggers on both sides of the last self trigger's close
$(eval $(call top_test,self_trigger_switch,16x16,1,300))

# BCR and ECR in the crossing in which a self trigger is made, also as the
# first symbol after lock regains of different cycle offsets
$(eval $(call top_test,self_trigger_resets,16x16,1,300))

# Analog injections due in the crossings around lock regains of different
# cycle offsets, with inject_o timed to the cycle
$(eval $(call top_test,injection_regain,16x16,1,300))

# Every column enabled again so that the word of the first resync closes the
# tag of a trigger taken while both were off and decides its stored hits,
# with the restart tag just past that tag, and past tags still open
$(eval $(call top_test,columns_enabled_at_close,16x16,1 2,300))
$(eval $(call top_test,columns_enabled_open_tags,16x16,1 2,300))

# ECRs between an accepted trigger whose event still waits in the builder and
# the first trigger rejected after it, by settling, by a table full behind held
# lanes and by a table full of self triggers, and ECRs inside runs of rejections
$(eval $(call top_test,ecr_settling_waiting,32x32,1,300))
$(eval $(call top_test,ecr_table_full_waiting,32x32,1,300))
$(eval $(call top_test,self_trigger_ecr_full,16x16,1,300))
$(eval $(call top_test,self_trigger_ecr_steady,16x16,1,300))

# Column 49 enabled again behind the resyncs of every lower column, with its
# link full of records and more than 32 tags closing while it waits
$(eval $(call top_test,columns_enabled_resync_wait,16x400,1,600))
