# Naiad-ROC

Naiad-ROC is the digital logic of a 153,600-pixel hybrid pixel readout chip
(384 rows by 400 columns of 50 x 50 um pixels) for the innermost tracking
layer of a hadron collider. It stores hits in 2x2-pixel regions for up to
1,000 bunch crossings, selects the hits of every accepted trigger, reads them
out by tag through 50 core columns, merges, tree-encodes and packs them into
streams, and sends them on one to four scrambled 64b/66b lanes. A primary
chip can also forward the streams of up to three neighbor chips, received on
three input lanes, beside its own. Everything runs on one 480 MHz clock,
twelve cycles per bunch crossing, and targets ASAP7.

```
  disc_i (per pixel)                        cmd_symbol_i, cmd_valid_i, cmd_lock_i
       |                                              |
  +----v-----------------------------+        +-------v--------+
  | matrix: 50 columns x 48 cores    |        | command decoder|
  |  core = 16 regions of 2x2 pixels |        +--+---------+---+
  |  region = 8 hit slots, ToT       |           |         |
  |  core queue, token chain stage   |<--------+-v-------+ |
  +----+-----------------------------+ bcast   | trigger | +-> registers (TMR)
       | column links (credited, pipelined)    | unit,   |     calibration
  +----v-----------+   +-----------+   +------+ 32-entry|     monitor
  | EoC buffers,   |-->| hit-map   |-->| table +--------+
  | event builder  |   | encoder   |   |
  | (per tag, col  |   +-----+-----+   |
  +----------------+         |         |
                       +-----v-----+   +------------------+   +-------------+
                       | stream    |-->| payload buffer   |-->| lane framer |--> 4 x 66-bit
                       | packer    |   | 1,024 x 64       |   | scramblers  |    frames
                       +-----------+   +------------------+   +-------------+
```

The specification is [doc/interface.rst](doc/interface.rst). The testbench,
reference model, proofs and coverage are described in
[doc/verification.rst](doc/verification.rst), the floorplan, synthesis and
layout in [doc/implementation.rst](doc/implementation.rst), and the review of
the architecture plan in [doc/design_review.rst](doc/design_review.rst). The
register header is `sw/include/nd_regs.h`.

## Features

Every feature runs in the chip tests beside it (`make test T=NAME`). These
drive `nd_top` at reduced sizes through front-end, deserializer and
serializer models, and the C reference model and stream decoder check every
event, readback and monitor frame.

| Feature | Chip tests |
| --- | --- |
| Leading edges, eight slots per 2x2 region with 10-bit stamps, ToT to 15, latency expiry, slot overflow | `top_single_hit`, `top_one_cluster`, `top_min_latency_last_slot`, `top_hit_over_latency`, `top_high_occupancy`, `top_overflow_window_4`, `top_full_height_counters` |
| Latency of 16 to 1,000 crossings, windows of 1 to 4, stamp wrap | `top_window_1` to `top_window_4`, `top_latency_16_window_2` to `top_latency_16_window_4`, `top_latency_1000_window_1`, `top_latency_1000_window_3`, `top_latency_1000_window_4`, `top_latency_1000_wrap`, `top_latency_limits` |
| Trigger symbols with 4-bit patterns and tags, extended tags | `top_trigger_patterns`, `top_window_1` to `top_window_4` |
| 32-entry trigger table, rejection markers on a full table and while settling | `top_table_full`, `top_table_full_counters`, `top_latency_limits`, `top_mode_sweep` |
| BCID and L1ID per trigger, BCR and ECR under traffic, with 32 triggers held and with none | `top_counter_resets`, `top_counter_resets_full`, `top_table_full_resets`, `top_counter_resets_empty` |
| Symbols with a CRC-4 check field, error counts, lock loss, SYNC | `top_command_errors`, `top_lock_phase`, and SYNC in every chip test |
| Register write and read, chip ID and broadcast, unlisted addresses, readback queue overflow | `top_register_readback`, `top_readback_overflow` |
| Digital and analog injection, row and column masks with step, delays, a CAL replaced before it fires | `top_every_pixel_injected`, `top_analog_injection`, `top_calibration_commands` |
| Pixel trim, mask, injection and hit-OR enable over the column buses, with their apply timing, `trim_o` | `top_pixel_config`, `top_pixel_mask_timing`, `top_pixel_write_injection`, `top_pixel_hitor` |
| Pixel and core counter reads in command order, dropped and counted when a store is full or a resync or disable drops them | `top_pixel_readback`, `top_matrix_read_order`, `top_matrix_read_same_core`, `top_readback_store_full`, `top_resync_readbacks`, `top_disabled_read_timing`, `top_store_full_timing` |
| Gather by tag, token-ordered column chains, a done marker for every tag, empty events | every chip test, `top_adjacent_cores`, `top_core_backlog`, `top_calibration_commands` |
| Credited column links, floorplan pipelines padded to full-size depth | every chip test, `top_full_matrix`, `top_full_height`, `top_far_column_resync` |
| Event builder in column and row order, column timeout, late discards, column resync | `top_build_timeout`, `top_stuck_column`, `top_token_upset`, `top_timeout_during_resync`, `top_resync_full_table`, `top_far_column_resync` |
| Column enable and disable, with their resync and dropped hits | `top_column_toggle`, `top_column_disable`, `top_column_enable_timing`, `top_far_column_resync` |
| Per-core stored, lost and dropped counters, hits in equal to hits out plus counted losses | `top_hit_counters`, `top_high_occupancy`, `top_table_full_counters`, `top_full_height_counters`, the resync tests |
| Tree maps under every prefix table, raw maps, ToT off, compressed addresses | `top_output_modes`, `top_raw_tot_off`, `top_tree_tot_off`, `top_mode_change` |
| Streams of 1 to 255 events that decode on their own, modes changed only between streams | `top_mode_change`, `top_mode_sweep`, `top_isolated_trigger` |
| 1, 2 or 4 scrambled lanes, idle frames, per-lane backpressure | `top_lanes_1`, `top_lanes_2`, `top_lanes_4`, `top_backpressure`, `top_random_mix` |
| Service frames at the set ratio, with register readback and monitor counters | every chip test, `top_service_ratio_changes`, `top_register_readback`, `top_command_errors` |
| Monitor counters 0 to 20 (0, 8 and 9 not predicted by the model) | `top_command_errors`, `top_lock_phase`, `top_self_trigger`, `top_pixel_hitor`, `top_sum_count_timing`, `top_column_disable`, `top_readback_store_full`, `top_tmr_upset`, the resync tests |
| Self triggers from the hit-OR | `top_self_trigger`, `top_pixel_hitor`, `top_self_trigger_min_latency`, `top_self_trigger_ecr` |
| Triplicated global registers with voting and refresh | `top_tmr_upset`, and the `config` unit test and `make netlist-test` |
| Reset under traffic, with a symbol in the first cycle after it | `top_reset_traffic`, `top_reset_phase_0`, `top_reset_phase_24`, `top_full_height` |
| Occupancy from empty events to every pixel firing | `top_calibration_commands`, `top_every_pixel`, `top_every_pixel_injected`, `top_high_occupancy` |
| Full-size matrix | `top_full_matrix`, and the target runs of `make targets` |
| Fine time of arrival: selected pixels (`fine_enable`) timed to the 480 MHz cycle of their last rise, the record's crossing in its window, the `fine_time` output mode with its extended stream header, and digital injection at a fine phase | `top_fine_window_cycles`, `top_fine_injection_phases`, `top_fine_every_pixel_injected`, `top_fine_short_pulses`, `top_fine_region_pixels`, `top_fine_window_2` to `top_fine_window_4`, `top_fine_reset_phase`, `top_fine_lock_phase`, `top_fine_mode_sweep`, `top_fine_mode_change`, `top_fine_enable_writes`, `top_fine_stuck_column`, `top_fine_column_toggle`, `top_fine_random_64_sparse`, `top_fine_random_64_all` |
| Merging up to three neighbor chips' streams: three input lanes with their own descramblers, forwarding of whole streams with a source field, cut frames, `MERGE_CONTROL` with lane moves, the data pace, layout bits in idle and service frames, forwarded readbacks with their origin, readback only on lanes that carry data, input counters 21 to 32 and `STATUS` bits | `module_each_input`, `module_four_lanes`, `module_four_lanes_latency_100`, `module_two_lanes`, `module_paced_one_lane`, `module_unpaced_one_lane`, `module_readback`, `module_lane_move`, `module_merge_off`, `module_secondary_reset`, `module_primary_reset`, `module_enable_midstream`, `module_mode_changes` (a primary and three secondaries, `dv/module/`), the `model_merge` C test, the `merge_rx` unit test and proof, and the one- and two-lane chip tests for the readback rule |
| Payload buffer in sixteen 128 x 64 register file macros behind `nd_ram_1r1w` (models in `rtl/macros/`) | every chip test, and the `ram_models` unit test |

## Measured results

Each figure names the matrix size it was measured on and the make target
that measured it. A figure is of the tree as it stands unless its row says
otherwise. The last change to the RTL, a register of 72 flops that makes the
monitor count the crossing sums in the cycle the specification gives, came
after most of the implementation runs, and rows that say "before the sum
count register" are of the RTL without it. The requirement targets call for 1,000 triggers on the full
matrix, and no such run has been made (known issues), so the target rows
give the full matrix cut to 100 triggers and a stand-in of 6 core columns
(384 x 48) with one lane paced to the chip's load per lane. These are
indications, not target results. The supporting figures are in
[doc/verification.rst](doc/verification.rst) and
[doc/implementation.rst](doc/implementation.rst).

| Result | Requirement | Figure | Size | Measured by |
| --- | --- | --- | --- | --- |
| hits lost to region overflow | below 0.5 % over 1,000 triggers | 0.135 % and 0.138 % over 100 triggers, not rerun on this tree | 384 x 400 | `make target-run/tree_100_1`, `make target-run/tree_100_3` |
| hits lost to region overflow, stand-in | below 0.5 % over 1,000 triggers | 0.141 % over 300 triggers on this tree (seed 1); 0.150 and 0.139 % for seeds 2 and 3, not rerun on this tree | 384 x 48 | `make target-run/proxy_1` to `proxy_3` |
| rejected triggers | none | none in any of the five runs above, not rerun on this tree | 384 x 400, 384 x 48 | same runs |
| trigger to last data frame, 99th percentile | 99 % within 10 us | 3.73 and 2.25 us, not rerun on this tree | 384 x 400 | `make target-run/tree_100_1`, `make target-run/tree_100_3` |
| trigger to last data frame, 99th percentile, stand-in | 99 % within 10 us | 7.78 us on this tree (seed 1); 5.55 and 4.20 us for seeds 2 and 3, not rerun on this tree | 384 x 48 | `make target-run/proxy_1` to `proxy_3` |
| tree map bits against raw 16-bit maps | at most 65 % | 58.3 and 57.9 %, not rerun on this tree | 384 x 400 | `make target-run/tree_100_1`, `make target-run/tree_100_3` |
| tree map bits against raw 16-bit maps, stand-in | at most 65 % | 58.3 % on this tree (seed 1); 58.2 and 58.2 % for seeds 2 and 3, not rerun on this tree | 384 x 48 | `make target-run/proxy_1` to `proxy_3` |
| synthesis, setup at WC | no negative slack at 480 MHz | every block met, chip +146.0 ps by the timer (a lane ready input into an input's forward buffer), estimate +34 ps (core) to +208 ps (column); assembled chip 130.5 M cells, 22.9 M registers, 17.80 mm2; on the RTL with the merging inputs and the reset release shifted as data, before the sum count register, and the periphery again on this tree (next rows) | 384 x 400 | `make synth` |
| column synthesis, setup at WC | no negative slack at 480 MHz | +281.1 ps by the timer, +208 ps by the estimate, both on a core's dropped-hit output into the group sum; 15,195 cells, 5,145 registers, 2,902.3 um2 of the column's own logic, on the same RTL | column, cores as models | `make synth` |
| matrix synthesis, setup at WC | no negative slack at 480 MHz | +776.4 ps by the timer, no logic on a timed path for the estimate; 2 cells, no register, 0.1 um2 of its own, on the same RTL | full matrix, columns as boxes | `make synth` |
| chip top synthesis, setup at WC | no negative slack at 480 MHz | +146.0 ps by the timer with the periphery and matrix netlists, +195 ps by the estimate; 8 cells, 2 registers, 1.1 um2 of its own, on the same RTL, before the sum count register | 384 x 400 | `make synth` |
| core synthesis with the fine time, setup at WC | no negative slack at 480 MHz | +195.6 ps by the timer, +33.7 ps by the synthesis estimate, with the dropped hits given as four partial counts; 53,806 cells, 9,376 registers, 7,323 um2 | core | `make build/synth/nd_core/timing.done` |
| periphery synthesis with the fine time, setup at WC | no negative slack at 480 MHz | +110.9 ps by the timer, +32.7 ps by the estimate (the event builder's tag into its skip counts); 548,008 cells, 83,725 um2, on this tree. Before the sum count register: +146.0 ps, +75.6 ps, 565,889 cells | full width | `make build/synth/nd_periphery/timing.done` |
| flops added by the fine time | information | 164 a region (128 values, 16 stamp bits, 20 in the capture), 3,052 a core, about 7.36 M in the chip (2,400 cores and 32,912 in the periphery), on the RTL before the reset release and sum tree changes | region, core, chip | `make build/synth/nd_core/timing.done`, `make build/synth/nd_periphery/timing.done` |
| fine time on, one pixel column in 16 selected, 3 GHz/cm2, 1 MHz | information | lane load 0.95, 99th percentile 10.55 us, no rejection, on the RTL before its last matrix changes | 384 x 48 stand-in, one lane | `make target-run/proxy_fine_sparse_1` |
| fine time on, every pixel selected, same load | information | lane load 1.14, 99th percentile 43.65 us, no rejection over 300 triggers, 0.261 % lost, peak memory 5.0 GB, assertions off | 384 x 48 stand-in, one lane | `make target-run/proxy_fine_all_1 TARGET_ASSERTIONS=off` |
| core layout | routed, no DRC, no negative slack at WC and BC | +138.2 ps setup at WC, +21.4 ps hold at BC, 0 DRC, with hold repaired to a margin of 50 ps | core | `make pnr/nd_core` |
| periphery layout | routed, no DRC, no negative slack at WC and BC | routed, 0 DRC, setup +51.5 ps at WC, hold -19.4 ps at BC and -14.4 ps at WC on two column link inputs (known issues), before the sum count register | 10 columns | `make pnr/nd_periphery_10` |
| floorplan hop, 2 mm, 131 bits | routed, no DRC, no negative slack at WC and BC | +607.5 ps on the 2 mm paths at WC, +13.1 ps hold at BC, 0 DRC, the same on this tree | 2,000 um die | `make pnr/nd_hop` |
| chip layout | routed, no DRC, no negative slack at WC and BC | +138.6 ps setup at WC, +1.0 ps hold at BC, 0 DRC, 0 of 473,961 nets unrouted, with hold repaired to a margin of 50 ps, on the RTL with the merging inputs and the reset release shifted as data, before the sum count register | 16 x 16, flat | `make pnr/nd_top_16x16` |
| chip layout, core as a block | routed, no DRC, no negative slack at WC and BC | setup -353.0 ps at WC on 148 core pin paths (known issues), hold +5.3 ps at BC, 0 DRC, 0 of 149,623 nets unrouted, supply check passed, on the RTL before the reset release was shifted as data | 16 x 16, four core blocks | `make pnr/nd_top_16x16_blocks` |
| equivalence of netlists with their RTL | proved | periphery proved on this tree (245 s, the control rule off); core, column, matrix and top, whose RTL the sum count register leaves alone, proved on the RTL with the merging inputs and the reset release shifted as data (34, 16, 49 and 36 s, the column with the control rule off), and the configuration block (4 s) | 384 x 400 blocks | `make equiv/nd_core`, `make equiv/nd_column`, `make equiv/nd_matrix`, `make equiv/nd_periphery`, `make equiv/nd_top`, `make equiv/nd_config` |
| equivalence of the whole chip netlist | proved | proved on this tree in 180 s of the checker (306 s with synthesis), with the control rule off and a 10 GB budget, of which the run before the sum count register used 6.1 GB; also proved unit by unit on this tree (core, column, matrix, periphery and chip top at their 16 x 16 parameters, each with the units below as boxes, in 29, 2, 0, 41 and 1 s of the checker, the column and periphery with the control rule off) | 16 x 16 | `make equiv/nd_top_16x16`, `make equiv/split_16x16` |
| equivalence of the routed netlists | proved | core on this tree (81 s); periphery before the sum count register (220 s, the control rule off); hop proved on the RTL with the fine time; the routed flat chip (its layout with hold repaired to 50 ps) before the sum count register, in 1,058 s at 6.4 GB of a 10 GB budget, with the stages of its netlist's synthesis as hints and the control rule off | core, hop, 10 columns, 16 x 16 | `make equiv/routed/nd_core`, `make equiv/routed/nd_periphery_10`, `make equiv/routed/nd_top_16x16`, `make equiv` |
| routed chip netlist from X | outputs known, one scenario passes | 1,315 checks over reset, `single_hit` passes (7,088 checks), on the RTL with the merging inputs and the reset release shifted as data, for the layouts with hold margins of 0 and 50 ps, before the sum count register | 16 x 16 | `make netlist-routed-reset`, `make netlist-routed-scenario` |
| synthesized netlists from X | outputs known, scenarios pass | 190 TMR bits in three flops each, 570 of 570 upsets outvoted, reset known, four chip scenarios pass, on the RTL with the merging inputs and the reset release shifted as data, before the sum count register | configuration block, periphery, 16 x 16 | `make netlist-test` |
| line and branch coverage | 90 % each | 99.7 % of lines, 99.5 % of branches, 93 of 94 cover points (`token_held_c` excluded), 158 of 158 bins, 194 runs, in the two-core CI run of this tree | units, 16 x 16, 32 x 32, 16 x 400 | `make coverage` |
| formal proofs | a bounded proof states its depth | 16 of 16 proved, all unbounded, in 189 s on one job in the two-core CI run of this tree | two regions, two columns, 32 tags, forward FIFO and readback queue of 16 | `make formal` |
| mutants | 30, at most two waived | 42 of 45 rows killed, m31 and m34 equivalent with their proofs passing, and m25, the only waiver, with its ten pieces proved, in the two-core CI run of this tree (1,002 s of processor time). Three of m25's pieces and m31's proof now run on the equivalence passes that its other pieces use, which cut m25's proof from 880 s to 484 s | unit and chip tests | `make mutants` |
| `make ci` on two cores | under 80 minutes | 83 minutes, 166 minutes of processor time, every stage passed, on this tree (missed, see known issues); 101 minutes and 200 minutes of processor time on the tree with the merging inputs before the cuts | every CI stage | `make ci` |
| `make ci` on eight cores, with the fine time | information | 36 minutes; lint 739 s, elab 377 s, formal 542 s, test 2,118 s (182 runs passed), coverage 2,086 s, mutants 311 s (two rows then failed to find their moved lines, fixed since) | every CI stage | `make ci` |
| `make ci` on eight cores, with the merging inputs | information | 66 minutes, with a 16 x 16 layout and other jobs beside it; lint 674 s, elab 254 s, formal 500 s, mutants 1,322 s, coverage 3,022 s, test 3,970 s (203 runs passed, `top_full_matrix` 3,032 s after the simulator restarted its build under the load). Coverage failed on `token_held_c`, which is excluded again since, and its report then passed on the same runs. The run was of the tree before the overflow test, the chip layout's hold margin and the exclusion | every CI stage | `make ci` |
| `make ci` in the CI of the previous landing | information | 44 minutes (2,656 s), every stage passing, on the tree before the cuts and the sum count register; the core count of the machine that ran it is not recorded, and no eight-core run of this tree was made, because this tree's machine had six cores | every CI stage | `.ci/run` |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make -j"$(nproc)" ci
```

It runs lint, elaboration, the formal proofs, the mutants, coverage and every
registered test side by side under one make, so give it `-j`. Each stage
logs to `build/ci/`, and once every stage has ended the logs are printed with
a table of each stage's wall and processor time, the test log last. A failed
check fails `make ci` without stopping the rest. `.ci/run` installs `make`
and `ccache` first.

`make ci` must pass within 80 minutes on two cores (`taskset -c 0,1 make -j2
ci` from a clean clone). To keep the build share down, the simulator tests
load their C sources from a library that is built once for each list of
sources, and they run the simulator with one compile worker
(`SIM_BUILD_THREADS`). The standalone C tests compile each source once. The
Verilator builds whose cores are alike (the chip builds, and the column,
matrix and matrix sums builds) take the core block's objects from the
compiler cache of the first of them, which they wait for. The full-height
column is linted without Verilator's data-flow optimizer, and the mutant
copies reuse the C libraries of `make test`. The simulator's compile cache is
not used, because it skips every design with DPI imports, and neither its
thread count nor its compile workers per test saved processor time when
measured. The last two-core run, `.ci/run` under `taskset -c 0,1` from a clean
clone of this tree with an empty home folder, took 83 minutes and 166 minutes
of processor time, with every stage passing. A proof of the 16 x 16 chip ran
on other cores beside it.

| Stage | Wall | Processor | Result |
| --- | ---: | ---: | --- |
| lint | 349 s | 346 s | clean |
| elab | 97 s | 91 s | clean |
| formal | 189 s | 152 s | 16 of 16 proved |
| test | 4,465 s | 4,267 s | 208 runs passed, 1 known failing, `top_full_matrix` passed in 621 s |
| mutants | 1,421 s | 1,002 s | 42 killed, m31 and m34 equivalent, m25 waived, its proof taking 484 s of processor time |
| coverage | 4,307 s | 4,097 s | 99.7 % of lines, 99.5 % of branches, 93 of 94 cover points (`token_held_c` excluded), 158 of 158 bins, 193 of 194 runs passed, 1 known failing |

The test stage runs the mutants, so its wall time includes theirs and its
processor time leaves theirs out.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang, waivers in `rtl/lint/`, and a check that `make format` would change no file |
| `make elab` | synthesis elaboration of `nd_top` with the chip rules (no latch but the clock gates, no loop, no undriven or multiply driven net) |
| `make test` | unit tests, chip tests (`top_*`) and the model's C tests; `make test T=NAME` runs one, `make test-list` lists them |
| `make test-verilator` | the same tests built with Verilator |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make mutants` | the 45 planted bugs of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy of the RTL |
| `make coverage` | the Verilator runs but the 64 x 64, 384 x 16 and full-size chip tests and `top_token_upset`, then the coverage report |
| `make synth` | hierarchical synthesis and timing of the full-size chip (outside CI) |
| `make pnr` | layout of the core, the periphery at 10 columns, the 2 mm floorplan hop and the 16 x 16 chip (outside CI) |
| `make netlist-test` | TMR checks and chip scenarios on synthesized netlists (outside CI) |
| `make equiv` | equivalence of each synthesized and routed netlist with its RTL (outside CI) |
| `make targets` | the requirement target runs on the full matrix, then `make targets-report` (outside CI) |
| `make model` | the protocol models of `dv/protocol/` (outside CI) |
| `make formal-long` | the gather proof on two regions (outside CI) |
| `make formal-runner-check` | a check that the formal runner fails an undecided or timed-out proof (outside CI) |
| `make speed-cores` | the simulator's time for 288 idle cores, part by part (outside CI) |

The tools behind each step, their versions and their notes are in
[tools/README.rst](tools/README.rst). The repository holds `rtl/` (packages,
common cells, macro models, matrix, periphery and top, with file lists named
from the repository root), `dv/` (testbenches, the C reference model and
decoder, test cases, formal harnesses, mutants, netlist tests, target runs and
protocol models), `doc/`, `syn/` (block list, constraints and layout
settings) and `sw/include/nd_regs.h`.

## Known issues

Tests that fail on the design as it stands are listed in
`dv/known_failing.mk`. They run in every `make test` and are reported apart
without failing it. The lists of known failing tests and formal tasks are
empty, and so is the list of surviving mutants.

### Missed targets

- No requirement target has a 1,000-trigger run on the full matrix, after two attempts. A seed is about 41,400 crossings, and the full-size speed probe (`make target-run/probe_1 TARGET_ASSERTIONS=off`) ran at about 3 crossings a second with the assertions off and 2.8 in the simulator's two-state mode, whose elaboration alone took 24 minutes, so a seed needs close to four hours of a machine with nothing large beside it. On this tree, with one compile worker, the probe peaked at 12.7 GB near crossing 700 and held 9.0 to 9.2 GB from crossing 1,500, and it was ended by the machine's memory at crossing 1,700 of 2,522 when a full-size chip test started beside it, so a seed needs about 13 GB and nothing large next to it. The best figures remain those of the 100-trigger full-size runs and the stand-in above. None of `tree_1` to `tree_3`, `tree_100_2`, `square_1`, `window_4`, `raw_1`, `line_1`, the every-pixel runs and `latency_1000_wrap` has completed at full size.
- The periphery layout at 10 columns (`make pnr/nd_periphery_10`, so `make pnr`) misses hold, though it routes with no DRC violation and meets setup (+51.5 ps at WC). Hold misses by 19.4 ps at BC and 14.4 ps at WC from the item inputs of two column links into their pipes' first stage. The hold repair stopped at its buffer limit after the clock tree and again after global routing, with 114,607 hold buffers in all, and left these paths at +13.7 ps, which the routed wires took below zero. Setup had missed by 395.1 ps on four reset release hops of 1.8 mm, whose clear nets the layout buffers with chains of small slew buffers, and the release now crosses those hops as data. A minimum delay on these inputs of the far side's clock-to-output delay (about 38 ps at BC) was not laid out.
- The chip layout with the core as a hard block (`make pnr/nd_top_16x16_blocks`) passes the supply check with a grid of its own and routes with no DRC violation, but misses setup at WC by 353.0 ps on 148 end points at the core pins (-18.7 ns in all), so `make pnr` lays out the 16 x 16 chip flat. The worst path runs from the pixel input `disc_i[204]` at the die edge through 20 buffers (560 ps) to `disc_i[36]` of the far core (column 1, core 1), whose model wants it 548 ps before the core's clock pin. The next runs from `dropped_o[14]` of column 0, core 0 through 21 buffers (840 ps) and 16 cells of adder into the column's group sum register `stage_hits_dropped_q[10]` (-222.7 ps). It was laid out once, on the RTL before the reset release was shifted as data.
- The periphery and 16 x 16 chip layouts (`make pnr/nd_periphery_10`, `make pnr/nd_top_16x16`), the proofs and tests of their routed netlists, the chip's `make synth` and `make netlist-test` were not run again after the sum count register was added, so they are of the RTL without it. The full-width periphery was synthesized, timed and proved again with it, and so was the 16 x 16 chip netlist (rows above).
- `make ci` took 83 minutes on two cores (`.ci/run` under `taskset -c 0,1` from a clean clone of this tree), over its limit of 80 minutes, although every stage passed. This was the second attempt: the first, before the cuts given under Building and testing, took 101 minutes. It spent 166 minutes of processor time, of which the test stage took 71, coverage 68 and the mutants 17. Wall time is about half the processor time on two slots, with no slot left idle, so a further 8 minutes of processor time must go. The largest single jobs are `top_full_matrix` (876 s), m25's proof (484 s) and the Verilator chip, module and core builds (160 to 275 s each). Repeats of one long chip run with one compile worker spread from 102 s to 253 s of processor time on a loaded machine, and side-by-side pairs with more workers did not save time.
- No layout of the full-width periphery is made; its long wires are covered by the 2 mm hop layout and the synthesis of the assembled chip.
- The full-matrix figures are of the RTL before the fine time of arrival and were not rerun.

### Waived and excluded checks

- Mutant m25 (a pixel read sent to all rows) survives its test and is waived on a ten-piece equivalence proof, whose matrix and column pieces run at reduced size without the assertions and whose connections between pieces were read, not proved. It is the only waiver.
- Mutants m31 (a line that drives only a cover point) and m34 (the fine phase clamp's `>` turned into `>=`, which gives 11 for a phase of 11 either way) survive and are recorded as equivalent, not waived, because `make mutants` reruns their complete proofs (`dv/mutants/equivalence/m31.pieces` and `m34.pieces`) whenever they survive.
- Cover point `token_held_c` is excluded from coverage on a reading of the core's cycle timing, which says that it cannot be hit, not on a proof. Its exclusion had been removed when the coverage runs hit it five times, but those hits came from Verilator runs of the column and matrix tests that started from a random state and failed before their reset reached the cores. With those runs passing, no coverage run hits it, so it is excluded again.
- `readback_follows_send_c` is hit only by the core unit test, and whether it can be reached from the chip's ports is not settled.
- `make coverage` leaves out the 64 x 64, 384 x 16 and full-size chip tests and `top_token_upset`, to keep CI short, and `make test-verilator`, which runs them, is not in CI.
- `ram_models_unknown` needs four-state values, so Verilator skips it, and the RAM models' lines for unknown controls are excluded from coverage.
- The width-0 branch of `nd_calibration` and the reset-frame function of `nd_framer_lane` are excluded from coverage, because the chip never reaches them at run time, and the `config` and `framer` tests check what they stand for.
- Verilator ignores the scope of `$assertoff`, so in its run of `top_token_upset` every chip assertion is off from the upset until the upset core's assertions are on again.
- The column, periphery and 16 x 16 chip netlists, and the column and periphery units of the 16 x 16 unit proofs, are proved equivalent only with the checker's control rule off, because the reset release flops have no partner in the reference, so glitches on those nets go unchecked.
- Elaboration's race search does not complete above about 48 x 48 pixels, so `make elab` completes every rule at 48 x 48 and reports the incomplete search at full size. It completed at 64 x 64 until every reset release register came to clear the next one, and at 64 x 64 it now runs out of work.
- Verilator cannot lint the full matrix in 24 GiB, so it lints `nd_top` at 48 x 48 pixels and a full-height column, and slang reads the full size. The full-height column is linted with Verilator's data-flow optimizer off (`-fno-dfg`), which takes about half the processor time and reports the same width, undriven and unused warnings on planted faults. The 48 x 48 chip keeps the optimizer, because without it Verilator reports the lane framer's rotation vector (`nd_lane_framer`) as UNOPTFLAT, a chain through one vector that elaboration's loop check passes.
- Monitor counters 0, 8 and 9 are not predicted by the model and only held to a floor, because the model does not follow the encoder's intake or stalls cycle by cycle.
- The model's checks are loose in the places listed in doc/verification.rst, each because the quantity is not seen at the chip's ports.

### Not proved or not tested

- The mutant draw takes lines from `rtl/common`, `rtl/matrix` and `rtl/periphery` only, so the merging inputs' changes in nd_periphery and nd_top have no mutant rows.
- The merging inputs are synthesized with the full-width periphery and laid out in the 10-column periphery and the 16 x 16 chip, but no layout holds the full-width periphery with its three receivers. The module tests run one seed each at 16 x 16 pixels, where a chip cannot reach the full chip's hit rate, so each chip's share of its lane is matched instead (latency 30, four-crossing windows, ToT up to 4).
- After a forwarded stream that ended at its end item, the model requires a cut frame only where it is sure that forwarding stopped before the input's next data payload (an error frame, a lock fall or a layout turned off), and it does not report a cut frame that no stop owes, because the decoder ignores a cut frame for a source with no open stream on the lane. A missing cut frame inside a stream and one that cuts a stream short are reported.
- The module tests' lane loads and latencies (`make test T=module_four_lanes` and the others) are information only: four chips on four lanes loaded the primary's lanes to 0.95 to 0.98 with 99th percentiles of 92 to 126 crossings on each chip's own lanes, and three secondaries paced at 4 on one lane loaded it to 0.82. A secondary's payloads reach the primary's lanes a further 100 to 160 cycles later at the 99th percentile when unloaded, and about 1,300 cycles when unpaced.
- The memory that long runs gained is the simulator's own compiled code. While a run goes on, the simulator compiles the design again in worker threads and keeps what they build, in steps of 50 to 500 MB whose timing differs from run to run of one seed. The model's tables and the C heap stayed under 35 MB, and the testbench holds no queue or map. The target runs now use one compile worker (`TARGET_BUILD_THREADS`), with which `make target-run/proxy_1` passed at 3.9 GB and `make target-run/proxy_fine_all_1` at 5.0 GB, where the stand-in had reached 7.4 GB. One worker still lets memory grow in steps over a run (2.3 to 3.3 GB in `proxy_1` between crossings 10,500 and 11,500), and `TARGET_BUILD_THREADS=0`, which compiles nothing while the run goes on, kept the 64 x 64 run of the same traffic at 0.6 GB against 2.1 GB, in 5.4 minutes against 3.7 (`make target-run/memory_64`, doc/verification.rst, "Memory of long runs").
- With every pixel selected and the fine time on, the stand-in's lane load is 1.14, so its events fall behind (99th percentile 43.65 us over 300 triggers). A full selection is for lower rates, as the specification's budget says.
- The idle-core cost of the third clock gate was not measured on a quiet machine (`make speed-cores` not rerun), and no full-size run has been made on the RTL with the fine time.
- The fine stand-in runs draw random rise phases, so some pixels of a cluster lead a crossing later than the rest, and their loss (0.284 %) is not comparable with the other stand-in runs.

- The gather proofs leave out resync, column disable and clock gating, and the event builder proofs have two columns with resync off, because column disable cannot be modelled without the resync that follows it.
- The readback queue proof takes the input served from the queue's own ready outputs, so the inputs' turns are not proved, only that one waiting input is served in a cycle with no own entry.
- The resync being applied within three crossings of its mark is not proved, and at `RESYNC_BOUND` 65535 (off) the mark is not proved at all.
- The drop counts are checked by assertions and simulation only, and where a dropped slot still owed records the unit tests know only bounds.
- The protocol models check order, room, credits and flush markers but no latency and no liveness, and neither carries readback items.
- The 16-cycle bound of a read of a disabled column is checked at the bound by `top_disabled_read_timing`. The full-store bound, and the disable and resync bounds merged into one, are checked by `top_store_full_timing` only at the spacing of the monitor frames (2 to 15 cycles). The edge that applies a resync is not seen at the ports, and the column test checks read drops only in total.
- The 16 x 16 unit netlists of `make equiv/split_16x16` are proved unit by unit, but the chip they form is not the one laid out or simulated, and that the unit proofs add up to the whole chip, with every power-up state free in each unit, rests on reading the proofs' boxes and parameters, not on a tool.
- The hit-OR's 18 cycles are timed to the cycle only by the `matrix_sums` unit test; at the ports `top_self_trigger_ecr` pins a self trigger to its crossing. No scenario has an injection due across a reset, so the testbench's check that `inject_o` stays low until the release has only seen it low.
- No chip test fires an injection in the word of a pixel write or puts a hit next to a column enable write.
- The reset sweep keeps the strobe grid fixed, lock changes one or two cycles before a strobe are not driven, and no trigger names a crossing before the first strobe after a reset.
- The one-cycle stamp and BCID step after an early strobe at lock regain was checked by reading the RTL, not by a test.
- Whether a core whose token state was cleared can keep a slot matched for a tag it has passed was not checked.
- `top_token_upset` keeps the stimulus seed it was written on (`+stim_seed=928145094`), because on some other seeds the model refuses a `HITS_LOST` read as unpredictable.
- The model reports a register read that meets a full readback queue after the last register readback as never answered, so the scenarios end with answered reads, and such a case could fail a test falsely.
- The link credit count is checked through hierarchical names, so a block built on its own does not check it.
- The reduced chip tests run every column link at one hop, and deeper links run only in the column, matrix and matrix sums tests and `top_far_column_resync`.
- The full-size target runs were checked by an earlier model, which split losses between predicted and unobservable differently, and were not rerun.
- The stand-in runs 300 triggers on one lane with heavier event headers than the chip, and a square-cluster `cluster_size` that is not a square number would draw the wrong hit rate.
- The Verilator target build is no faster than the main simulator at 384 x 48, has no full-size build and refuses the 64 x 64 list.
- The chip testbench draws its stimulus seed from the simulator's random numbers, so one seed runs different traffic in the two simulators.
- Verilator's line coverage counts unrolled combinational loops (126 lines) as hit in any run, and the block builds' wrapper edit depends on Verilator 5.052's text.
- `top_full_matrix` takes up to 14.3 GB and 7 to 15 minutes with the simulator's default compile workers, and it starts from X rather than a random state. It now runs with one worker and takes a lock that the full-design Verilator lints share, because beside them and the coverage builds it was killed by the machine's memory. In the two-core `make ci` it passed in 624 s with one worker, at about 12.2 GB when its memory was read during the run.
- The module tests run at latency 30, where few hits are lost to overflow, except `module_four_lanes_latency_100`, which runs the four-lane scenario at latency 100 and loses 7.5 to 8.0 % of each chip's hits to full regions (`make test T=module_four_lanes_latency_100`). The other module scenarios were not run at latency 100.

### Implementation

- Hold is negative in every block before layout (ideal clocks), the matrix is a box without a model in the top's synthesis, the column's timing model leaves out its cores, and the core's model leaves out the broadcast multicycle.
- At full width, the periphery's 2 mm link, tree and reset release stages are timed only by the 2 mm hop layout and by their placement on the hops, because no full-width periphery is laid out.
- At full width the synchronized reset clears registers up to 10 mm from the middle of the periphery, but the layout's reset step gives those clears two cycles, and at 10 columns the reset took 2.8 ns to reach the feet 1.8 mm out. A register h hops out takes a high input no earlier than h cycles after the reset rises, so a multicycle that grows with the hop would hold, but none is set and no full-width layout times it.
- Up a full-height column the first hop's release register is cleared by the column's reset 2 mm below it and takes a high input in the cycle that reset rises, so that clear net must be reached within one cycle, and no layout covers it.
- The RAM macro has one corner's library, used for both corners.
- Clock skew between blocks is not covered by any layout, because each block's port delays assume the far side has its own insertion delay.
- The layout power figure uses the flow's default switching activity.
- The periphery die has no fill cells, and no DRC or LVS but the router's has been run on any GDS.
- The routed netlists come from the netlists of `make synth`, which used the synthesis constraints, not the layout's.
- Padding every link to full-size depth costs about 230,000 flops in the chip.
- A rejection marker's count saturates at 65,535, so a receiver takes a longer run's length from the next event's L1ID, and the stream packer stalls for a few cycles at every stream boundary.
- A disabled column drops and counts its matched slots at the first crossing edge its cores see the disable, so `HITS_DROPPED` can count a disable a few crossings before its resync.
