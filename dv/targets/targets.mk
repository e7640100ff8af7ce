# Requirement target runs on the full matrix, included by the top Makefile.
# They are not part of make test or make ci. A full-size run takes 9 to 15 GB.
# On a quiet machine the main simulator runs the full matrix at about 10
# crossings a second with one thread and slower with more, so a seed of
# target_tree (about 41,400 crossings) takes a little over an hour.
#
# Each run is one scenario of dv/tests/cases on one seed, checked event by
# event by the reference model, with the occupancy probes of dv/targets bound
# in. make targets runs them one after another and then the report, which
# fails on a run that did not pass, a figure it cannot read or a missed
# target. make target-run/NAME runs one. TARGET_LOCK names a lock file that
# every run waits for, so that large runs never overlap on a shared machine.
#
# TARGET_SIM=verilator runs the same testbench as a Verilator build with the
# core and the column as hierarchical blocks, into a results folder of its
# own, and the report names the simulator of every figure. It has been built
# and run at 384 x 48 only. At 384 x 400 its first pass, which still reads the
# whole matrix, passed 5 GB within a minute. The 64 x 64 list binds the formal
# properties, which name signals inside the core, and Verilator refuses those
# inside a hierarchical block.

TARGET_SIM ?= main
# TARGET_ASSERTIONS=off builds the main simulator's runs without the RTL's
# assertions and cover points, which took a quarter of its time at 384 x 48.
# The model still checks every event, and the report marks such runs.
TARGET_ASSERTIONS ?= on
# TARGET_TWO_STATE=on runs the chip (nd_top) in the main simulator's two-state
# mode from a random start state, which reset then clears. The testbench, the
# model and the decoder stay as they are.
TARGET_TWO_STATE ?= off
# Crossings between two progress lines
TARGET_PROGRESS ?= 500
TARGET_RESULTS := $(BUILD_DIR)/targets$(if $(filter verilator,$(TARGET_SIM)),-verilator)
# One thread is the fastest at full size (doc/verification.rst, "Simulation speed")
TARGET_THREADS ?= 1
# The main simulator compiles the design in worker threads while it runs, and
# each worker holds memory of its own while it works. With the default count
# a 384 x 48 run went from 1.6 to 4.8 GB and back in steps that differed from
# run to run, and one worker keeps the whole run near its start.
TARGET_BUILD_THREADS ?= 1
# Verilator's threads spin while they wait on each other, and on a loaded
# machine a four-thread build ran slower than one thread
TARGET_VERILATOR_THREADS ?= 1
TARGET_TIMEOUT ?= 14400
TARGET_LOCK ?=
TARGET_C = dv/tb/nd_stim.c dv/tb/tb_dpi.c dv/tb/tb_memory.c dv/targets/tb_wall.c dv/targets/tb_peak.c $(sort $(wildcard dv/model/*.c))

# $(call target_run,NAME,SCENARIO,SIZE,SEED)
TARGET_ALL :=
define target_run
TARGET_ALL += $(1)
target_$(1)_SCENARIO := $(2)
target_$(1)_SIZE := $(3)
target_$(1)_SEED := $(4)
endef

# Full size, in the order they are run
$(eval $(call target_run,tree_1,target_tree,384x400,1))
$(eval $(call target_run,every_pixel_injected,stress_every_pixel_injected,384x400,1))
$(eval $(call target_run,every_pixel_tree,stress_every_pixel_tree,384x400,1))
$(eval $(call target_run,every_pixel_raw,stress_every_pixel_raw,384x400,1))
$(eval $(call target_run,hit_over_latency,stress_hit_over_latency,384x400,1))
$(eval $(call target_run,latency_1000_wrap,stress_latency_1000_wrap,384x400,1))
$(eval $(call target_run,tree_2,target_tree,384x400,2))
$(eval $(call target_run,tree_3,target_tree,384x400,3))
$(eval $(call target_run,square_1,target_square,384x400,1))
$(eval $(call target_run,window_4,target_window_4,384x400,1))
$(eval $(call target_run,raw_1,target_raw,384x400,1))
$(eval $(call target_run,line_1,target_line,384x400,1))
TARGET_FULL := $(TARGET_ALL)

# The target scenario cut to 100 triggers, at full size. They measure no
# target, but give the full matrix's figures where a 1,000-trigger run does
# not fit.
$(eval $(call target_run,tree_100_1,target_tree_100,384x400,1))
$(eval $(call target_run,tree_100_2,target_tree_100,384x400,2))
$(eval $(call target_run,tree_100_3,target_tree_100,384x400,3))

# Proxy of the target scenario on 6 core columns and one lane, and a reduced
# copy to check the scenario and the report. Neither measures a target.
$(eval $(call target_run,proxy_1,target_tree_proxy,384x48,1))
$(eval $(call target_run,proxy_2,target_tree_proxy,384x48,2))
$(eval $(call target_run,proxy_3,target_tree_proxy,384x48,3))
$(eval $(call target_run,line_proxy_1,target_line_proxy,384x48,1))
$(eval $(call target_run,raw_proxy_1,target_raw_proxy,384x48,1))
$(eval $(call target_run,square_proxy_1,target_square_proxy,384x48,1))

# The stand-in with the fine time on, one pixel in 16 selected and every pixel
# selected. They give the lane load and latency of the fine fields as
# information; the requirement targets are measured with the fine time off.
$(eval $(call target_run,proxy_fine_sparse_1,target_tree_proxy_fine_sparse,384x48,1))
$(eval $(call target_run,proxy_fine_all_1,target_tree_proxy_fine_all,384x48,1))
$(eval $(call target_run,small,target_small,64x64,1))

# Speed probe of the target scenario at full size: 300 crossings of hit
# traffic after the settling time. It measures crossings a second and memory.
$(eval $(call target_run,probe_1,target_tree_probe,384x400,1))
$(eval $(call target_run,square_small,target_square_small,64x64,1))

# The stand-in's traffic on 64x64 pixels, which shows a long run's memory in a
# few minutes (TARGET_BUILD_THREADS above)
$(eval $(call target_run,memory_64,target_tree_proxy_64,64x64,1))

# Stimulus seed that the main simulator draws for run seed 1, at every size. A
# Verilator run of seed 1 is given the same, so that both see the same hits and
# triggers. The lanes' pull jitter still comes from each simulator's own
# generator, so latency figures differ a little between the two.
target_stim_seed_1 := 928145094

TR ?= $(TARGET_FULL)
TARGET_RUN_TARGETS := $(addprefix target-run/,$(TARGET_ALL))
.PHONY: targets targets-report $(TARGET_RUN_TARGETS)

targets:
	@for run in $(TR); do $(MAKE) --no-print-directory target-run/$$run; done
	@$(MAKE) --no-print-directory targets-report TR="$(TR)"

targets-report:
	@python3 dv/targets/report.py $(TARGET_RESULTS) $(TR)

ifeq ($(TARGET_SIM),verilator)
TARGET_VERILATOR_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh dv/tb/* dv/model/*.[ch] \
  dv/top/chip/*.f dv/targets/*.f dv/targets/*.sv dv/targets/*.c dv/targets/hier.vlt) dv/targets/verilator_build.sh
target_binary = $(TARGET_RESULTS)/build/$(1)/Vtb

$(TARGET_RESULTS)/build/%/Vtb: $(TARGET_VERILATOR_SOURCES)
	@if [ ! -f dv/targets/tb_$*.f ]; then echo "no target testbench list for size $*"; exit 1; fi
	@dv/targets/verilator_build.sh $(TARGET_RESULTS)/build/$* dv/targets/tb_$*.f $(TARGET_VERILATOR_THREADS) $(TARGET_C)

target_command = stdbuf -oL $(call target_binary,$(target_$(1)_SIZE)) +verilator+rand+reset+2 +verilator+seed+$(target_$(1)_SEED) \
  $(if $(target_stim_seed_$(target_$(1)_SEED)),+stim_seed=$(target_stim_seed_$(target_$(1)_SEED))) \
  +scenario=dv/tests/cases/$(target_$(1)_SCENARIO).cfg +run_dir=$(TARGET_RESULTS)/$(1) +progress_every=$(TARGET_PROGRESS)
target_needs = $(call target_binary,$(target_$(1)_SIZE))
else ifeq ($(TARGET_SIM),main)
target_command = $(call sim_command,tb_top,dv/targets/tb_$(target_$(1)_SIZE).f,$(TARGET_C),$(target_$(1)_SEED),$(if $(filter on,$(TARGET_TWO_STATE)),nd_top),\
  +scenario=dv/tests/cases/$(target_$(1)_SCENARIO).cfg +run_dir=$(TARGET_RESULTS)/$(1) \
  +progress_every=$(TARGET_PROGRESS) $(call sim_threads_option,$(TARGET_THREADS)) \
  $(call sim_build_threads_option,$(TARGET_BUILD_THREADS)) \
  $(if $(filter off,$(TARGET_ASSERTIONS)),$(sim_no_assert_option)))
target_needs =
else
$(error TARGET_SIM is main or verilator, not $(TARGET_SIM))
endif

$(foreach run,$(TARGET_ALL),$(eval target-run/$(run): $(call target_needs,$(run))))

$(TARGET_RUN_TARGETS): target-run/%:
	@mkdir -p $(TARGET_RESULTS)
	@dv/mk/run_one.sh $(TARGET_RESULTS)/$* $(TARGET_TIMEOUT) "target $* seed $(target_$*_SEED), $(TARGET_SIM) simulator" -- \
	  $(if $(TARGET_LOCK),flock $(TARGET_LOCK)) /usr/bin/time -v -o $(TARGET_RESULTS)/$*.time \
	  $(call target_command,$*)
	@mv $(TARGET_RESULTS)/$*.time $(TARGET_RESULTS)/$*/time.log 2> /dev/null || true
	@echo "$(TARGET_SIM)" > $(TARGET_RESULTS)/$*/simulator
	@echo "$(if $(filter main,$(TARGET_SIM)),$(TARGET_ASSERTIONS),on)" > $(TARGET_RESULTS)/$*/assertions
	@echo "$(target_$*_SEED)" > $(TARGET_RESULTS)/$*/seed
	@echo "$(if $(filter main,$(TARGET_SIM)),$(TARGET_TWO_STATE),off)" > $(TARGET_RESULTS)/$*/two_state

# Idle-core timing, written to dv/targets/speed/cores.md. It runs two
# simulations at a time.
.PHONY: speed-cores
speed-cores:
	@$(SPEED_CORES) $(BUILD_DIR)/speed
	@cp $(BUILD_DIR)/speed/cores.md dv/targets/speed/cores.md
