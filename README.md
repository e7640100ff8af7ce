# Naiad-ROC

Naiad-ROC is the digital logic of a 153,600-pixel hybrid pixel readout chip
(384 rows by 400 columns of 50 x 50 um pixels) for the innermost tracking
layer of a hadron collider. It stores hits in 2x2-pixel regions for up to
1,000 bunch crossings, selects the hits of every accepted trigger, reads them
out by tag through 50 core columns, merges, tree-encodes and packs them into
streams, and sends them on one to four scrambled 64b/66b lanes. Everything
runs on one 480 MHz clock, twelve cycles per bunch crossing, and targets
ASAP7.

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

## Release 1.0

Release 1.0 of the block holds the full-size RTL (`rtl/`, `nd_top` at 384 x
400 pixels with the floorplan pipelines of section "Floorplan"), the register
header `sw/include/nd_regs.h`, the specification and the design review in
`doc/`, the testbench with its C reference model and stream decoder, and the
lint, test, coverage, formal, mutation, protocol model, synthesis, layout,
equivalence and netlist flows of `make help`. Every feature of the
requirements runs in a chip test (Features, below). The `regmap` test checks
that the register header, the register package and the specification's
tables of registers, counters, readback sources and ports agree.

The release's measured results are gathered here. The target figures come
from the full matrix cut to 100 triggers and from a reduced stand-in, not from
the 1,000-trigger runs that the requirements name, and the coverage, formal
and netlist figures come from reduced matrices as the table says.

| Result | Requirement | Figure | Size | Measured by |
| --- | --- | --- | --- | --- |
| hits lost to region overflow | below 0.5 % over 1,000 triggers | 0.135 % and 0.138 % over 100 triggers (seeds 1 and 3); 0.130 to 0.150 % on the stand-in over 300 triggers | full matrix; stand-in 384 x 48 | `make target-run/tree_100_1`, `tree_100_3`, `proxy_1` to `proxy_3` |
| rejected triggers | none | none | same | same |
| events fully on the lanes within 10 us of their trigger | 99 % | 99th percentile 3.73 and 2.25 us; 4.20 to 5.55 us on the stand-in | same | same |
| tree maps against raw 16-bit maps | at most 65 % | 58.3 and 57.9 %; 58.2 to 58.6 % on the stand-in | same | same |
| synthesis at 480 MHz, setup at WC | no negative slack | every block met, chip +393.5 ps by the timer, estimate +1 ps (core) to +351 ps (column) | full size | `make synth` |
| layout at 480 MHz, WC and BC | routed, no DRC, no negative slack | core met (+102.0 ps setup WC, +5.2 ps hold BC, 0 DRC); periphery and 16 x 16 chip not routed (known issues) | core; full-width periphery; 16 x 16 chip | `make pnr/nd_core`, `make pnr/nd_periphery`, `make pnr/nd_top_16x16` |
| equivalence of netlists with their RTL | proved | every `make synth` block, the 16 x 16 chip netlist and the routed core | full-size blocks; 16 x 16 chip | `make equiv` |
| synthesized netlists from X | outputs known, scenarios pass | TMR 171 bits in three flops, 513 upsets outvoted, reset known, four chip scenarios | configuration block, periphery; 16 x 16 chip | `make netlist-test` |
| line and branch coverage | 90 % each | 99.7 % of lines and 99.7 % of branches, 54 of 55 cover points (`token_held_c` waived), 121 of 121 bins, 145 runs | units, 16 x 16, 32 x 32 and 16 x 400 chips | `make coverage` |
| formal proofs | bounded proofs state their depth | 12 of 12 proved, all unbounded | two regions, two columns, 32 tags | `make formal` |
| mutants | 30, at most two waived | 28 killed, m25 and m31 waived on equivalence proofs | unit and chip tests | `make mutants` |
| `make ci` on two cores | under 80 minutes | 69 minutes, 136 minutes of processor time (section "CI run time") | the tree before its last two fixes | `make ci` |

Release 1.0 carries these misses, each in the known issues with its reason:

- No requirement target has a run of 1,000 triggers on the full matrix. The
  best figures are the full-matrix runs cut to 100 triggers above.
- The periphery at its full width and the 16 x 16 chip were not routed in
  two attempts each. The periphery's best figure is -50.0 ns of setup slack
  at WC after its first repair, and the 16 x 16 chip's is -4.5 ps after
  global routing with 1,622 router DRC violations at the payload buffer's
  macros.

## Features

Every feature of the requirements runs in the chip tests named beside it
(`make test T=NAME`). These drive `nd_top` at reduced sizes through
front-end, deserializer and serializer models, and the C reference model and
stream decoder check every event, readback and monitor frame. Where a row
says that a part is not checked in a chip test, the test that does check it
is named.

| Feature | Chip tests |
| --- | --- |
| Leading edges, eight slots per 2x2 region with 10-bit stamps, ToT to 15, latency expiry, slot overflow | `top_single_hit`, `top_one_cluster`, `top_min_latency_last_slot`, `top_hit_over_latency`, `top_high_occupancy`, `top_full_height_counters` |
| Latency of 16 to 1,000 crossings, windows of 1 to 4, stamp wrap | `top_window_1` to `top_window_4`, `top_latency_16_window_2` to `top_latency_16_window_4`, `top_latency_1000_window_1`, `top_latency_1000_window_3`, `top_latency_1000_window_4`, `top_latency_1000_wrap`, `top_latency_limits` |
| Trigger symbols with 4-bit patterns and tags, extended tags | `top_trigger_patterns`, `top_window_1` to `top_window_4` |
| 32-entry trigger table, markers for rejection on a full table and while settling | `top_table_full`, `top_table_full_counters`, `top_latency_limits`, `top_mode_sweep` |
| BCID and L1ID per trigger, BCR and ECR under traffic, with 32 triggers held and with none | `top_counter_resets`, `top_counter_resets_full`, `top_table_full_resets`, `top_counter_resets_empty` |
| Symbols with a CRC-4 check field, error counts, lock loss, SYNC | `top_command_errors`, `top_lock_phase`, and SYNC in every symbol period without a command |
| Register write and read, chip ID and broadcast, unlisted addresses, readback queue overflow | `top_register_readback`, `top_readback_overflow` |
| Digital and analog injection, row and column masks with step, delays, a CAL replaced before it fires | `top_every_pixel_injected`, `top_analog_injection`, `top_calibration_commands` |
| Pixel trim, mask, injection and hit-OR enable written over the column buses, applied at their broadcast word or one later when that word carries an injection, `trim_o` | `top_pixel_config`, `top_pixel_mask_timing`, `top_pixel_write_injection`, `top_pixel_hitor` |
| Pixel and core counter reads through each core's readback store, in command order, dropped and counted when the store is full or a resync or disable drops them | `top_pixel_readback`, `top_matrix_read_order`, `top_matrix_read_same_core`, `top_readback_store_full`, `top_resync_readbacks` |
| Gather by tag, token-ordered column chains, a done marker for every tag, empty events | every chip test, `top_adjacent_cores`, `top_core_backlog`, `top_calibration_commands` (empty events) |
| Credited column links to the end-of-column buffers, floorplan pipelines padded to full-size depth | every chip test, `top_full_matrix`, `top_full_height`, `top_far_column_resync` |
| Event builder in column and row order, column timeout, late discards, column resync | `top_build_timeout`, `top_stuck_column`, `top_token_upset`, `top_timeout_during_resync`, `top_resync_full_table`, `top_far_column_resync` |
| Column enable and disable, with the resync and the dropped hits they cause | `top_column_toggle`, `top_column_disable`, `top_column_enable_timing`, `top_far_column_resync` |
| Per-core stored, lost and dropped counters, hits in equal to hits out plus counted losses | `top_hit_counters`, `top_high_occupancy`, `top_table_full_counters`, `top_full_height_counters`, and the resync tests |
| Tree maps under every prefix table, raw maps, ToT off, compressed addresses | `top_output_modes`, `top_raw_tot_off`, `top_tree_tot_off`, `top_mode_change` |
| Streams of 1 to 255 events that decode on their own, modes changed only between streams | `top_mode_change`, `top_mode_sweep`, `top_isolated_trigger` |
| 1, 2 or 4 scrambled lanes, idle frames, per-lane backpressure | `top_lanes_1`, `top_lanes_2`, `top_lanes_4`, `top_backpressure`, `top_random_mix` |
| Service frames at the set ratio, with register readback and monitor counters | every chip test (the model checks each frame's position on its lane), `top_service_ratio_changes`, `top_register_readback`, `top_command_errors` |
| Monitor counters 0 to 20 | `top_command_errors` and `top_lock_phase` (10 to 13), `top_self_trigger` and `top_pixel_hitor` (16), the resync tests (5 to 7 and 17 to 20), `top_column_disable` and `top_readback_store_full` (19), every chip test (1 to 4 and 15), `top_tmr_upset` (14). Counters 0, 8 and 9 are not predicted by the model and their values are not checked |
| Self triggers from the hit-OR | `top_self_trigger`, `top_pixel_hitor` |
| Triplicated global registers with voting and refresh | `top_tmr_upset`, the `config` unit test and `make netlist-test`. The chip test flips one copy of a register at a time under traffic, in eight of the fifteen registers and again later on another copy in five of them, and the model checks the events, readbacks and register reads and one `TMR_CORRECTIONS` count per upset. No upset falls in the cycle of a write to its register |
| Reset under traffic, with a symbol in the first cycle after it | `top_reset_traffic`, `top_reset_phase_0`, `top_reset_phase_24`, `top_full_height` |
| Occupancy from empty events to every pixel firing | `top_calibration_commands`, `top_every_pixel`, `top_every_pixel_injected`, `top_high_occupancy` |
| Full-size matrix | `top_full_matrix`, and the requirement targets in `make targets` |
| Payload buffer in sixteen 128 x 64 register file macros of the PDK behind `nd_ram_1r1w` (our own models in `rtl/macros/`) | every chip test, and the `ram_models` unit test |

The corner cases that the requirements name each have a test of their own.

| Corner case | Chip test |
| --- | --- |
| A trigger at minimum latency in the crossing that frees a region's last slot | `top_min_latency_last_slot` |
| Timestamp wrap at 1,000-crossing latency | `top_latency_1000_wrap` |
| A hit still over threshold when its latency expires | `top_hit_over_latency` |
| Counter resets with 32 triggers outstanding | `top_counter_resets_full`, `top_table_full_resets` |
| Every pixel injected, four-crossing windows, one lane | `top_every_pixel_injected` |

Verification beyond the unit tests:

- Resets are released at each of the 48 cycle offsets of a symbol period and
  lock is dropped at 13 offsets with traffic running, and probe hits check
  the crossing every trigger bit selects after each one (`top_reset_phase_0`,
  `top_reset_phase_24`, `top_lock_phase`).
- After the high-occupancy chip tests every core's stored and lost counters
  are read and checked per core: hits offered equal stored plus lost, a hit
  seen in an event is counted stored, and a hit missing from an event whose
  window holds it is counted lost.
- Random traffic on two full-height columns (384 x 16) with lane stalls, a
  reset under traffic, BCR, ECR and a latency change (`top_full_height`),
  and a random sweep of every output mode, events per stream, latency and
  window under traffic (`top_mode_sweep`).
- Column disable in mid-traffic, a column that starves the builder through
  timeouts, late discards and resyncs, a resync with a full table of
  closed tags, and a forced token loss in one core (`top_token_upset`),
  whose timeouts, resync and `HITS_LOST` reads the model predicts exactly.
- After each resync test (`top_token_upset`, `top_stuck_column`,
  `top_column_toggle`, `top_resync_full_table`, `top_timeout_during_resync`
  and `top_column_disable`) every core's stored, lost and dropped counters
  are read. The model counts, for every stored hit, the events it was owed
  and missed, and checks `HITS_DROPPED` in every monitor frame and read, the
  sum of `HITS_DROPPED` and `LATE_DISCARDS` once no further resync can
  come, and each core's dropped counter against the misses of the core and
  of the cores above it in its column. These tests fail when a counter is
  not seen after the last resync.
  `top_column_disable` also reads a pixel and core counters of cores in
  disabled columns, which must go unanswered and count `READBACK_DROPPED`.
  `top_resync_readbacks` reads cores of two columns while their chains are
  full behind held lanes and then disables and enables both, so every read
  must come back or be counted in `READBACK_DROPPED`.
- The edge core column of a 16 x 400 chip, five link stages from the middle
  of the periphery, times out on its tags under a zero build timeout and is
  disabled while their late records are on its link, then enabled again,
  and later events on the same pixels must be exact
  (`top_far_column_resync`). With a window of one crossing every stored
  hit is owed to one event at most, so `LATE_DISCARDS` plus `HITS_DROPPED`
  must equal the owed hits missing from their events.
- The `regmap` test compares the register header, the register package and
  the specification's tables of registers (address, reset value and
  fields), monitor counters, readback sources and `nd_top` ports. A table
  or row of the specification that is missing or cannot be read fails it.
- The register block has its own unit test (`config`) against the register
  table, and the RAM macro models are tested directly (`ram_models`), with
  write masks, separate read and write clocks and, in four states only,
  unknown controls (`ram_models_unknown`).
- The core unit test piles pixel reads of one core up behind a held output
  and releases it at each of 24 cycle offsets, so a read reaches the
  readback store in the cycle it sends an earlier one, and checks that each
  core answers in command order.
- The chip testbench's covergroups hold the test plan's crosses (lane count
  by output mode, window by latency at 16 and 1,000, table occupancy against
  BCR and ECR, builder timeout against resync, every prefix-table entry),
  sampled only after the first reset. Simulator runs print the bins hit.
- Formal proofs (`make formal`), all unbounded: slot ownership and per-tag
  gathering across the region buffers and the core's gather engine (once per
  tag, only its run's tags, none missed), event builder tag order, the exact
  column timeout and the end-of-event bound, the resync mark in owed cycles,
  and the FIFO, region buffer and trigger table with its occupancy count.
  `make formal-long` repeats the gather proof on two regions. The three main properties
  also run as bound checkers inside every core, the periphery and the event
  builder in the reduced-size chip tests (`dv/formal/bind/`).
- Hierarchical synthesis and timing of the full-size chip (`make synth`),
  layout of the core and of the full-width periphery through the OpenROAD
  flow (`make pnr`), netlist checks of the triplicated registers and of a
  16 x 16 chip netlist (`make netlist-test`), and equivalence of every
  synthesized block and routed netlist with its RTL (`make equiv`). None of
  these four runs in CI.

The specification is [doc/interface.rst](doc/interface.rst), and the review
of the plan is [doc/design_review.rst](doc/design_review.rst).

## Floorplan

The matrix is 20.0 mm wide (50 core columns of 400 um) and 19.2 mm tall (48
cores of 400 um). The periphery is a strip under it as wide as the chip, with
the trigger unit and the registers in the middle and the foot of each column
at its own position. No single-cycle path runs more than about 2 mm, that is
five columns along the periphery (`HopColumns`) or five cores up a column
(`HopCores`). Every link is padded to its full-size depth, so reduced matrices
keep the chip's timing.

| Link | Where the registers are | Depth |
| --- | --- | --- |
| crossing strobe, broadcast word, column enables | trigger unit, then `nd_floor_fanout` in `nd_periphery` (a chain to each side, a register at every column foot), then one hop per group of five cores in `nd_column` | 1 + 5 + 9, then the core's own copy |
| reset release | `nd_reset_sync`, then the same hops as the broadcast, and 14 local registers for the periphery units | 2 + 14 |
| crossing sums (stored, lost, dropped hits), dropped-read count, hit-OR | one stage per group of five cores in `nd_column` (padded to 10), then `nd_floor_sum` in `nd_periphery` | 1 + 10 + 6 |
| hits dropped by an end-of-column flush | the same `nd_floor_sum`, as a sum of its own | 6 |

The core's word copy is the only start point of the twelve-cycle multicycle
into its region registers (`syn/constraints/nd_core.sdc`). The hop and pad
registers hold equal values in many places, so the constraints keep synthesis
from joining them.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make -j"$(nproc)" ci
```

It runs lint, elaboration, the formal proofs, the mutation test, coverage
(the Verilator builds and runs of the tests, then the coverage report) and
every registered test side by side under one make, so give it `-j`. Each
stage writes its log to `build/ci/`. When every stage has ended, the logs are
printed in that order, then the twelve jobs that took the most processor
time, then a table of the stages with their wall and processor time, and the
test log last, so the test summary is the last line. A failed check fails
`make ci` without stopping the rest of its stage or the other stages.
`.ci/run` installs `make` and `ccache` before it starts.

Work that two stages would both do is done once:

- The mutants run in the test stage's make. A mutant's baseline is the run
  of its test in `make test` (the same testbench, build and seed on the
  unchanged RTL), so make runs it once for both and starts the mutant after
  it. A baseline fails, and with it every mutant of its test, when one of
  those runs failed or left no result. The mutants keep a log and status of
  their own, timed from the start of the first mutant, and their processor
  time is taken out of the test row.
- Every Verilator build compiles through `ccache`, with its cache in
  `build/verilator/ccache`, and the cells testbench is built first, so the
  Verilator runtime that every build links is compiled once a run. The cache
  starts empty with the build folder.

Each stage is a make of its own, which holds one job slot of `make ci` and
runs its first job on that slot. With fewer slots than stages, a running
stage therefore runs one job at a time. With `-j2` the test stage and lint
start first, elaboration and the formal proofs follow on lint's slot, and
coverage starts last, so that the two longest stages share both slots at
the end.

These checks are not part of `make ci`. Each has a target of its own:

| Target | Why it is outside CI |
| --- | --- |
| `make synth`, `make netlist-test`, `make equiv` | release checks on synthesized netlists, run before a release rather than at every landing |
| `make targets` | a 1,000-trigger seed on the full matrix takes hours of one CPU (see known issues) |
| `make model` | the protocol models are rerun when a protocol changes |
| `make formal-long` | the gather proof on two regions takes 352 s on one job, and `make formal` proves it on one region |
| `make test-verilator` | the Verilator runs of the 64 x 64, 384 x 16 and full-size chip tests and of `top_token_upset`, which `make coverage` leaves out. The chip tests' two block builds take about 300 s of processor time each, the full size does not fit in memory, and they hold no module that the 16 x 16 and 32 x 32 builds lack. `top_token_upset` needs a flat 32 x 32 build of its own (about 1,000 s of processor time), and its run hit no point that the other coverage runs miss. It still runs in `make test`. Every other run of `make test-verilator` is in `make coverage` |

The individual targets:

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/`, and a check that `make format` would change no SystemVerilog file under `rtl/` and `dv/` |
| `make elab` | synthesis elaboration of `nd_top` at full size with the chip rules: no latch but the clock gates, no loop, no undriven or multiply driven net |
| `make test` | unit tests, chip tests (`top_*`) and the model's C tests, under the main simulator |
| `make test-verilator` | the same simulator tests built with Verilator, one build per testbench and file list. Chip, column, matrix and matrix sums builds compile the core once, as a hierarchical block, and `top_token_upset` has a flat build of its own |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test, each mutant a make job of its own (give `-j`). The baselines are the runs of `make test` for the same tests, which `make mutants` runs first. A run cut off at its wall-clock limit counts as a survivor |
| `make coverage` | the test-verilator runs but the 64 x 64, 384 x 16 and full-size chip tests and `top_token_upset`, then line, branch, cover-point and covergroup coverage. It fails below 90 % of lines or branches, on a cover point or bin that no run hits and that is not excluded in `dv/coverage/exclusions.tsv`, on an excluded point that is hit, and on a failed run |
| `make synth` | hierarchical synthesis of the full-size chip and timing of every block (outside CI) |
| `make netlist-test` | TMR flops and upsets in synthesized netlists, and chip scenarios on a 16 x 16 chip netlist (outside CI) |
| `make pnr` | layout of the core and the periphery from their synthesized netlists, then the table of layout figures, which fails on a missing or unparsed figure and on negative slack, a router DRC violation or an unrouted net (outside CI). `make pnr/nd_top_16x16` lays out the 16 x 16 chip |
| `make equiv` | equivalence of each synthesized block and each routed netlist of `make pnr` with its RTL (outside CI) |
| `make targets` | the requirement target runs on the full matrix, one at a time, then `make targets-report`, which fails on a missing or unreadable figure (outside CI, see known issues). `TARGET_SIM=verilator` runs them as a Verilator build with the core and column as hierarchical blocks |
| `make model` | the Murphi protocol models in `dv/protocol/` (outside CI) |
| `make speed-cores` | the simulator's time for 288 idle cores, part by part, into `dv/targets/speed/cores.md` (outside CI) |

`make test T=NAME` runs one test, and `make test-list` lists them. The tools
behind each step, and their versions, are in [tools/README.rst](tools/README.rst).

The repository holds `rtl/` (packages, common cells, macro models, matrix,
periphery, top, with `.f` file lists named from the repository root), `dv/`
(testbenches, the C reference model and stream decoder, test cases, formal
harnesses, mutants, netlist tests, target runs and protocol models), `doc/`,
`syn/` (synthesis block list, constraints, elaboration cell declarations,
and the layout settings and constraints in `syn/layout/`)
and `sw/include/nd_regs.h`, the register header.

### CI run time

`make ci` must pass within 80 minutes on two cores, run as `.ci/run` runs it
from a clean clone with an empty HOME (`taskset -c 0,1 make -j2 ci`). On two
cores the wall time is at least half the processor time, so the work was cut
in processor time, aiming at about 100 minutes of it.

On eight cores with no other job on the machine, the tree of 2026-12-21 as it
landed took about 27 minutes and 150 minutes of processor time. Its stage
table gave lint 374 s (483 s of processor time), elaboration 152 s (105 s),
formal 240 s (175 s), mutants 295 s (758 s), coverage 1,170 s (4,304 s) and
test 1,285 s (3,145 s). Of the coverage stage, 3,329 s went into the 26
Verilator builds and 966 s into the 136 runs. The simulator's processor
time depends on the cores it is given: a stopped two-core run of the same
day, on a loaded machine, spent 2,132 s in the 144 simulator runs of the test
stage, against 3,138 s for the same runs on eight cores.

Two changes cut the coverage stage:

- `top_token_upset` is left out of the coverage runs. Its Verilator run needs
  a flat 32 x 32 chip build, because the testbench forces a register inside
  a core, and that build took 987 s of processor time in the eight-core run
  above. Over the 136 coverage runs of that run, the line, branch, cover
  point and bin counts that the coverage report judges were read per run,
  and its run hit none that another run missed. The test still runs in
  `make test`, and under Verilator in `make test-verilator`.
- Every Verilator build now compiles its slow-path C++ without
  optimization and the rest at `-O1` as before. That code only runs at
  start-up (constructors, initial values and the coverage tables). The
  16 x 400 chip build of `top_far_column_resync` went from 740 s to 397 s
  of processor time (the second on a loaded machine). Built without
  optimization throughout it took 218 s, but its run had not ended after
  7 minutes, against 60 s at `-O1`, so the fast path stays optimized.

The coverage stage of this tree, measured alone with
`taskset -c 2-7 make -j2 ci-stage/coverage` on 2026-12-21 while other jobs
kept a load average of about 30 on the machine's eight cores, gave:

| Part | This tree, loaded machine | Eight-core run above |
| --- | --- | --- |
| Verilator builds | 1,997 s (25 builds) | 3,329 s (26 builds) |
| 16 x 400 chip build | 291 s | 740 s |
| 32 x 32 flat build of `top_token_upset` | not built | 987 s |
| 16 x 16 and 32 x 32 chip builds | 195 and 123 s | 202 and 139 s |
| matrix and matrix sums builds | 164 and 149 s | 178 and 165 s |
| Verilator runs | 1,122 s (135 runs) | 966 s (136 runs) |
| whole stage | 3,128 s (3,665 s of wall time on two job slots) | 4,304 s (1,170 s of wall time) |

Every run passed, and the report passed with 99.7 % of lines, 99.6 % of
branches, 49 of 50 cover points (the one left is waived) and 121 of 121
bins, as in the run above. The load inflates processor time. Builds that
hold little start-up code took 10 to 70 % more than in the run above (column
214 s against 179 s, encoder and packer 149 s against 112 s), and so did the
longer runs (`core` seed 1 14.6 s against 11.2 s), so the savings are
larger than the table shows.

The other stages were not changed and were not measured again. Running
every simulation on one thread rather than the simulator's default saved no
processor time on two cores (`top_matrix_read_order`: 29.6 and 32.0 s by
default, 33.9 and 29.9 s on one thread), so it was left. The simulator also
compiles the C model at every run, about 2.6 s of processor time a chip run,
which a library built once would save.

On two cores, `.ci/run` on the tree of 2026-12-21 before its last fixes,
from a clean clone with an empty HOME (`taskset -c 0,1`, so `make -j2 ci`),
took 4,136 s (69 minutes) from its start to the stage table, with 136
minutes of processor time. Other jobs ran on the machine's other six cores,
and the run held the machine's lock for large jobs, so no other job of over
6 GB ran beside it. Its stages:

| Stage | Wall | Processor | Result |
| --- | ---: | ---: | --- |
| lint | 511 s | 453 s | clean |
| elab | 116 s | 107 s | clean |
| formal | 156 s | 156 s | 12 of 12 proved |
| test | 3,750 s | 3,178 s | 155 of 156 runs passed |
| mutants, in the test stage's make | 1,142 s | 1,244 s | 28 killed, m31 waived, m25 failed |
| coverage | 3,086 s | 3,052 s | passed, 145 of 145 runs |

The run failed in two places, both fixed afterwards without a change to the
work CI does. `top_token_upset` drew a new stimulus, because the testbench's
stimulus seed comes from the simulator's random numbers and a process had
been added to the testbench, and on it the model refused a `HITS_LOST` read
as unpredictable. The test now keeps its original stimulus seed (known
issues). The matrix piece of m25's proof did not build against the read-drop
count ports, whose wrapper now has their width. After the fix, the whole
proof of m25 passed on the final tree in 745 s. The
eight-core time of this tree was not measured. The eight-core figure above
is of the tree as it landed before this one.

## Measured results

The requirements' targets are measured on the full matrix over 1,000
triggers. No such run has been made (see known issues): the main simulator
ran the full matrix at 2.5 to 2.7 crossings a second, and a 1,000-trigger
seed is about 41,400 crossings. The figures below come from the
full matrix with the target scenario cut to 100 triggers, and from a
stand-in of 6 of the 50 core columns (384 x 48 pixels) with one lane paced to
the full chip's load per lane and 300 triggers. They are indications, not
target results. The full-size runs were made on the RTL before the core's
readback store and the event builder's timeout fixes, which change no path
of event data.

| Figure | Value | Measured by |
| --- | --- | --- |
| full matrix, target scenario cut to 100 triggers, seed 1: hits lost to region overflow, chip counters | 0.135 % (1,678 of 1,244,603), model 1,657 plus 70 unobservable (target below 0.5 % over 1,000 triggers) | `make target-run/tree_100_1` |
| same run: rejected triggers | none (target none) | same |
| same run: trigger arrival to last data frame | median 1.25 us, 99th percentile 3.73 us over 100 events (target 10 us) | same |
| same run: tree map bits against raw 16-bit maps, address bits a record | 58.3 % (target at most 65 %), 9.01 | same |
| same run: peak occupancy | trigger table 4 of 32, EoC buffer 28, core queue 9, payload buffer 206 of 1,024 | same |
| same run: cost | 55 minutes, 3,062 s of CPU, 9.3 GB, 72,344 model checks, every event exact | same |
| full matrix, target scenario cut to 100 triggers, seed 3 | 0.138 % lost (1,937 of 1,400,464, model 1,918 plus 67 unobservable), no rejection, 99th percentile 2.25 us, tree 57.9 %, 8.94 address bits a record, peaks 3 / 23 / 9 / 101 (table, EoC, core queue, payload), 64 minutes, 12.8 GB, 74,952 model checks | `make target-run/tree_100_3` |
| hits lost to region overflow, stand-in, 3 GHz/cm2, L = 500, seeds 1, 2, 3 | 0.130, 0.150, 0.139 % | `make target-run/proxy_1`, `proxy_2`, `proxy_3` |
| rejected triggers, same runs | none | same |
| trigger arrival to last data frame, 99th percentile, same runs | 4.42, 5.55, 4.20 us | same |
| tree map bits against raw 16-bit maps, same runs | 58.6, 58.2, 58.2 % | same |
| same with raw maps, stand-in, seed 1 | 99th percentile 10.47 us, no rejection | `make target-run/raw_proxy_1` |
| tree against raw, vertical line clusters, stand-in, seed 1 | 68.8 % | `make target-run/line_proxy_1` |
| square 2 x 2 clusters, stand-in, seed 1 | 0.091 % lost (353 of 389,005), no rejection, 99th percentile 5.15 us, tree 57.1 % | `make target-run/square_proxy_1` |
| square clusters, 64 x 64, seed 1 | 0.102 % lost, tree 57.9 % | `make target-run/square_small` |
| peak occupancy, stand-in runs | trigger table 4 of 32, EoC buffer 21, core queue 9, payload buffer 92 of 1,024 | `make target-run/proxy_1` to `proxy_3` |
| stand-in seed 1 in Verilator, core and column as hierarchical blocks | 0.140 % lost and 58.1 % tree as in the main simulator, 99th percentile 5.83 us (5.55), 8.8 crossings/s (9.7), 94 MB (1.8 GB), build 481 s | `make target-run/proxy_1 TARGET_SIM=verilator` |
| full matrix, a hit over threshold at its latency's end, 47 events | passes, 22,627 checks, 44 minutes, 8.5 GB | `make target-run/hit_over_latency` |
| tree map bits against raw, random clusters, encoder alone | 56.9 to 58.1 % | `make test T=encoder_packer` |
| address bits per quarter-core record, random clusters | about 9.2 | `make test T=encoder_packer` |
| close of a tag to its done marker at the builder, empty 48-core column on a five-hop link | 58 to 59 cycles (specified under 100) | `make test T=column` |
| event builder cycles per event, 250 region records | 252 to 260 of 480 available at 1 MHz | `make test T=event_builder` |
| hits lost, 384 x 16, 3 GHz/cm2, three seeds | none of about 24,000 | `make test T=top_full_height` |
| hits lost, 384 x 16, 6 GHz/cm2, L = 500, one seed | 3.1 % | `make test T=top_full_height_counters` |

### Simulation speed of the full matrix

A full-size run is slow because of the matrix RTL, not the reference model,
the stimulus or the target probes. Sampled by perf, a 384 x 48 run spent 85
to 87 % of its time in the simulator's own code and 9 to 13 % in the code it
generates, and the C library with the model, stimulus and decoder took 0.01 %
of the samples or none. The 384 x 48 target scenario cut to 5 triggers, run
by hand, took 100 ms of processor time a crossing with the RTL's assertions
and 76 ms without them (one thread, crossings 1,000 to 3,000), and the 1,100 settling
crossings before the first hit cost about as much as crossings under
traffic. The occupancy probes wake only when their count changes, and the
testbench's work on the 153,600-bit injection vector took 13 us a cycle in a
bench of its own, so neither matters.

The cores cost the simulator the same whether they hold hits or not. The
bench `dv/targets/speed/tb_speed_cores.sv` clocks 288 idle cores (one
384 x 48 matrix) for 600 crossings, and `make speed-cores` times it with
parts switched off. The broadcast word is the largest part: its stamp changes
at every crossing and wakes whatever reads the word in every region and core,
although a region only needs it for a decision or an allocation. A region now
works out its eight slots in one block and a core decodes operations from a
copy of the operation alone (proved equivalent for the region, a renaming for
the core), which took the word's share from 76 to 58 us a core and crossing.
The two closed clock gates of a core still cost about 27 us a crossing, and
the assertions about a third of the total.

| Part of an idle core's cost, one thread | Before the change (us a crossing) | After (us a crossing) | Measured by |
| --- | ---: | ---: | --- |
| clock, strobe and word, assertions on | 125 | 218 | `make speed-cores` |
| same, assertions dropped | 84 | 90 | same |
| broadcast word alone | 76 | 58 | same |
| clock alone, gates closed | 29 | 26 | same |

Each figure is the least of three runs on a machine shared with about 30
other processes, where one run's time varied by up to 70 %, so only the
word's row is clearly apart (the first row after the change had no fast
run). The full files are `dv/targets/speed/cores_before.md` and
`cores.md`. On the chip, the 384 x 48 target scenario cut to 5 triggers
(4,123 crossings, run by hand with the target testbench list, not a make
target) ran on the RTL before and after the change side by side,
took 387 and 308 s of processor time (20 % less) and printed the same log
line for line, 4,243 model checks included. An earlier pair cut to 20
triggers took 345 and 348 s, so the gain lies between none and a fifth on
this machine. At about 100 us a core and crossing, the 2,400 cores alone take
a quarter of a second a crossing, so a 1,000-trigger seed needs about three
hours of one CPU even without the periphery, and the matrix change above
does not bring it near 90 minutes. Two other ways were tried. A Verilator
build with the core kept as one module that is not inlined passed 7.3 GB
within two minutes of verilating the 384 x 48 list, while the machine ran
out of memory, and was stopped. Dropping the RTL's assertions
(`TARGET_ASSERTIONS=off`) saves about a quarter, and the report marks such
runs. An earlier figure of 13 crossings a second for a full-size run at
latency 100 was not reproduced here, and the bench leaves no room for it on
one thread.

Synthesis, before layout, at 2,083 ps, setup at the slow corner (WC) and
hold at the fast corner (BC). The core is synthesized once, the column once
with the core as a timing model, the matrix with the column as a box, the
periphery whole, and the top with the matrix as a box and the periphery as a
timing model. The timer takes each block's netlist with the blocks it places
as timing models, the core in the column and the column in the matrix and
the chip. It uses no wire parasitics, while synthesis's own estimate adds
wires by fan-out. The column's model is written with its cores left out, so
above the column the pixel ports are timed only by the core's and the
column's own budgets (`syn/blocks.mk`).

The figures are of one `make -j2 synth` of the tree of 2026-12-21 with the
lock-regain time base and the counted read drops, from an empty build folder,
on six cores of a shared machine. It took 7 minutes 16 seconds, and no step
passed 5.1 GB. Every block meets 480 MHz by the timer and by the estimate,
the core by only 1 ps in the estimate.

| Block | Instances | Cells | Registers | Area (um2) | Setup WC, timer (ps) | Setup WC, synthesis estimate (ps) | Hold BC, timer (ps) | Synthesis CPU time, peak memory | Timing wall time, peak memory | Measured by |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| core | 2,400 | 39,672 | 6,324 | 5,433.0 | +83.0 | +1 | -58.6 | 23 s, 0.21 GB | 61 s, 0.51 GB | `make synth` |
| column, own logic | 50 | 13,118 | 5,030 | 2,537.2 | +439.1 | +351 | -57.6 | 6 s, 0.24 GB | 2 s, 0.34 GB | `make synth` |
| matrix, own logic | 1 | 2 | 0 | 0.1 | +769.9 | no logic on a timed path | -57.6 | 65 s, 3.55 GB | 31 s, 3.44 GB | `make synth` |
| periphery | 1 | 359,561 | 91,898 | 57,773.0 | +133.8 | +105 | -58.6 | 145 s, 0.98 GB | 173 s, 1.85 GB | `make synth` |
| top, own logic | 1 | 8 | 2 | 1.1 | +393.5 | +100 | -23.9 | 105 s, 4.35 GB | 55 s, 4.90 GB | `make synth` |
| whole chip, assembled | 1 | 96.2 M | 15.5 M | 13.22 mm2 | +393.5 | | -23.9 | | | `make synth` |

The timing of the core and the periphery includes writing their models at
both corners. The chip's row is the top's timing, which holds the top, the
matrix and the periphery as netlists and the columns as models. Its worst
setup paths run from the lane ready inputs into the lane framers. Hold is
repaired in layout.

The worst setup paths of the blocks by the timer:

| Block | Worst path |
| --- | --- |
| core | the crossing strobe input into the drop count (`drop_pending_q`) |
| column | a core's dropped-hit output into the column's group sum (`stage_hits_dropped_q`) |
| periphery | the dropped-hit sum inputs into the sum tree, with the 40 % port budget |
| top | the lane ready inputs into the lane framers |

The path reports of synthesis (`*_synth_paths.rpt`) begin with the same
paths. Which path sets the estimate's slack of each block was not traced on
this run.

The first run of this tree missed at the top level by 394 ps in the
estimate. The path ran from the reset synchronizer to the periphery's reset
input, which synthesis, seeing the periphery as a box without a model, took
for a reset net of unknown fan-out and loaded with about 3 pF. The
synthesized periphery buffers that input to 8 fF and drives only the
asynchronous clears of its release registers from it. The top now reads the
periphery's timing model in synthesis. The -556 ps of the earlier RTL was
the same path. The top step of `make synth`, run by hand on that RTL's
sources, missed by 556 ps from the synchronizer to the periphery's reset
input, whose net then also fed the matrix (3.3 pF).

The twelve-cycle broadcast exception starts only at the core's word-copy
registers, which load once per crossing, and ends only at its region
registers (`multicycle.rpt` of the core's timing lists both, with the start
of each end's latest path). Of the 79 copy registers (78 bits of the word
and the column enable), 69 start relaxed paths, and all 4,816 region
registers end one, the latest arriving at 1,163.5 ps. The other ten bits
(the inject width and the close fields) start none. The arriving word, the
slot advances and the pixel inputs reach the region state and the analog
pulse registers in one cycle, and the paths from the slot advances have at
most 2,020.1 ps required. The core's two clock gates are enabled by the
crossing strobe and by the core's pending work and chain state.

Layout (`make pnr`) takes the netlists of `make synth` through the OpenROAD
flow on ASAP7 at 2,083 ps. Timing is repaired at both corners after the
clock tree, and setup and hold are checked at WC and BC after routing, with
parasitics extracted from the routed wires. The figures below are of the
tree as it stands, with the column links and the pipelined broadcast, resets
and sums.

The core is laid out in a die of its own 400 um footprint. The column chain
enters at the top edge and leaves at the bottom, where the broadcast, enables,
sums, clock and reset also are, and the pixel ports are on the two sides.
The periphery is laid out at its full width of 50 columns in a die of
20,000 x 300 um, so the flow times its long wires. Its chip side (clock,
reset, chip ID, command and lanes) is on the bottom edge and its matrix side
on the top edge. Each column's slice of a per-column port lies within 100 um
of that column's foot at x = (c + 0.5) x 400 um, and the broadcast, readback
and sum ports lie in the 200 um gap at the middle of the edge.
`syn/layout/nd_periphery_pins.tcl` finds these groups from the port names: a
matrix port whose width is a multiple of the column count is split by
column, so the placement follows the ports when they change. The flow places
the 16 register file macros of the payload buffer, with 15 um kept free at
their sides, because each macro has its 200 pins on one edge. Before global
placement, `syn/layout/nd_periphery_stages.tcl` fixes the registers of the
column links, the fanout, enable and release pipes and the sum tree at their
hops along the die. A chain of registers between two far points has the same
wire length wherever its stages sit, so the placer left them in bunches
otherwise.

Every port has a maximum and a minimum delay. Inputs and outputs keep
833 ps (40 % of the period) as their maximum and 0 ps as their minimum (the
16 x 16 chip's inputs 100 ps), and the core's position ports, which are
constants in the chip, have 0 ps. The
delays count from the clock at one of the block's own registers
(`-reference_pin`), which stands for the register on the far side of the
port, so the clock tree's insertion delay (about 400 ps in the core) is on
both sides. Before placement the clears of the registers are left out,
because the reset nets still have their full fan-out from synthesis. The
layout's reset step (`syn/layout/reset_timing.tcl`) removes that exception
before the clock tree, so recovery and removal are repaired and checked from
there on. The other exceptions are those of synthesis: the broadcast
multicycle into the regions and the deserializer lock. After routing, the
layout's report counts the ports that lack an input or output delay (the
flow's `check_setup`), and the table fails on any.

In the table, cells and area leave out fill, decap and tap cells, and the
utilization is that area over the core area. The skew is the flow's
`report_clock_skew` without the 50 ps uncertainty. The power is the flow's
estimate with its default switching activity, not a simulated one. The run
time is the sum of the flow's step times on two threads of a shared machine.

| Layout | Size | Cells | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Clock skew WC / BC (ps) | Power WC / BC (mW) | Router DRC | Unrouted nets | Run time | Measured by |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| nd_core | one core, whole, 400 x 400 um | 44,267 | 5,771 | 3.7 % | +145.4 | +66.0 | +662.8 | +4.7 | 224.7 / 120.4 | 5.48 / 8.88 | 0 | 0 of 45,430 | 3 min | `make pnr/nd_core` |
| nd_periphery_10 | periphery at 10 columns, every unit and the 16 payload buffer macros, 4,000 x 200 um | 173,742 (16 macros) | 26,518 | 3.4 % | -880.6 | -24.3 | +46.0 | -32.3 | 91.1 / 64.1 | 85.90 / 112.00 | 0 | 0 of 176,814 | 17 min | `make pnr/nd_periphery_10` |
| nd_hop | one hop of 2 mm, 113 bits, 2,000 x 40 um | 5,132 | 550 | 0.8 % | +490.4 | +104.0 | +782.9 | +9.6 | 43.6 / 30.4 | 0.62 / 0.98 | 0 | 0 of 5,247 | 2 min | `make pnr/nd_hop` |
| nd_top_16x16 | chip at 16 x 16 pixels (2 x 2 cores), flat, 800 x 900 um | 253,381 (16 macros) | 37,768 | 5.3 % | +281.9 | +36.8 | +759.0 | +1.3 | 241.1 / 136.7 | 79.40 / 102.00 | 0 | 0 of 258,347 | 18 min | `make pnr/nd_top_16x16` |

The core's row is of the tree with the lock-regain time base and the counted
read drops, laid out on the quiet cores of the machine while CI ran on two
others. The core meets every target, and every port but the clock has its
delay. It has 19,967 cells more than after synthesis, mostly tie cells, hold
buffers, clock buffers and the buffers of timing repair. An earlier layout
of the tree before those two changes (58,259 cells) also met, with +107.1 ps
of setup slack at WC and +7.9 ps of hold slack at BC in 16 minutes on a
loaded machine. The periphery and the 16 x 16 chip
have no row, because neither has been routed (see known issues).

| Figure | Value | Measured by |
| --- | --- | --- |
| triplicated registers in the configuration block and periphery netlists | 15 registers, 171 bits, three flops each | `make netlist-test` |
| single-flop upsets in the configuration block netlist | 513 of 513 outvoted, repaired at the next edge and counted | `make netlist-test` |
| 16 x 16 chip netlist | 221,559 cells (39,589 registers), outputs known in reset and after it, four chip scenarios pass; the checks of a routed 16 x 16 netlist did not run, as there is none | `make netlist-test` |
| equivalence of the `make synth` netlists with their RTL, block by block with the blocks below as boxes | core, column, matrix, periphery and top all equivalent, 9 to 212 s each, the column and the periphery with the checker's control rule off (known issues) | `make equiv` |
| equivalence of the whole 16 x 16 chip netlist | equivalent with the checker's control rule off, 205 s, on the tree before the lock-regain and read-drop changes (not rerun) | `make equiv` |
| equivalence of the routed core netlist with its RTL, the core as one block | equivalent, 37 s | `make equiv` |
| formal, 12 tasks on two jobs, every property unbounded (table below) | 12 proved, 136 s on a loaded machine | `make formal` |
| per-tag gather proof on two regions | proved, 352 s | `make formal-long` |
| mutants, 30 deliberate test bugs | 28 killed by a failing check that ends the run, m31 waived with its equivalence proof passing, m25 waived on its ten-piece proof (all ten pieces proved on the final tree by `make mutants MUTANT_IDS=m25`, 745 s, after the matrix wrapper had failed to build in the two-core CI run) | `make mutants` |
| line and branch coverage under Verilator, every unit and formal testbench and the 16 x 16, 32 x 32 and 16 x 400 chip tests but `top_token_upset`, the core as a block (145 runs in the two-core CI run of 2026-12-21) | 99.7 % of lines and 99.7 % of branches (target 90 % each), 54 of 55 cover points with `token_held_c` waived, 121 of 121 bins | `make coverage` |
| least-covered files under Verilator, same runs | lines: `nd_event_builder` 98.3 %, `nd_hitmap_encoder` 98.9 %, `nd_trigger_broadcast` 99.1 %; branches: `nd_trigger_table` 95.8 %, `nd_trigger_broadcast` 96.7 %, every other file 100 % | `make coverage` |
| Verilator builds in `make ci` beside the other stages | 16 x 16 and 32 x 32 chip blocks 321 and 333 s (247 and 246 s of processor time), 32 x 32 flat for `top_token_upset` 661 s (1,097 s), core 293 s, column block 279 s (a flat build took 46 minutes), matrix block 228 s, matrix sums block 211 s | `make coverage` |
| Verilator chip builds with the core as a block, 64 x 64 and 384 x 16, loaded machine | 297 and 298 s of CPU, peak 316 to 402 MB | `make test-verilator` |

The formal proofs of `make formal`, each also run as concurrent assertions
in the simulator tests (`dv/formal/bind/` in the reduced-size chip tests, and
the unit assertions):

| Property | Harness | Engine | Depth | Result |
| --- | --- | --- | --- | --- |
| a leading edge takes only a free slot, at most one per crossing edge; only matched slots advance; a gathered slot is matched | `core_gather`, two regions with the core's gather engine | abc pdr | unbounded | proved |
| a slot is gathered at most once per tag, only for a tag of its run, and never missed at its tag's end | `core_gather`, one region (two in `make formal-long`) | smtbmc bitwuzla, k-induction | unbounded | proved |
| hand-overs leave in tag order, for held tags, each with its own records | `event_builder`, 2 columns | smtbmc yices, k-induction | unbounded | proved |
| a column's timeout item comes exactly after `BUILD_TIMEOUT` counted cycles (first counted cycle with room after them), never earlier | `event_builder`, any 16-bit `BUILD_TIMEOUT` | smtbmc yices, k-induction | unbounded | proved |
| a closed tag's end item leaves within 2 x (`BUILD_TIMEOUT` + 1) + 1 cycles when its columns stay empty | `event_builder`, any 16-bit `BUILD_TIMEOUT` | smtbmc yices, k-induction | unbounded | proved |
| a column is marked for resync only after more than `RESYNC_BOUND` x 64 owed cycles, and once it has owed (`RESYNC_BOUND` + 1) x 64 | `builder_skip`, 2 columns, any `RESYNC_BOUND` but 65535 (off) | smtbmc yices, k-induction | unbounded | proved |
| the trigger table's occupancy count equals its valid entries | `trigger_table`, 32 tags | smtbmc bitwuzla, k-induction | unbounded | proved |

The FIFO and region buffer tasks and the run times are in
[dv/formal/README.rst](dv/formal/README.rst).

## Known issues

Tests that fail on the design as it stands are named in
`dv/known_failing.mk`. They run in every `make test`, their failures are
reported on a line of their own, and they do not fail the run.

- Missed after two attempts: no requirement target has a measuring run of
  1,000 triggers on the full matrix. The main simulator ran the full matrix
  at 2.5 to 2.7 crossings a second, and four threads did not speed it up
  (`tree_100_1` used 95 % of one CPU, 3,062 s for 7,851 crossings), and a
  1,000-trigger seed is about 41,400 crossings, so each seed needs hours of
  one CPU, more than a working session. The idle cores alone cost the
  simulator about 100 us each a crossing (Simulation speed, above), so on
  one thread a seed stays near three hours however the testbench is changed.
  A third attempt, `tree_100_2` with `TARGET_ASSERTIONS=off` on the RTL with
  the broadcast change, waited an hour for the shared machine's lock for
  large runs without starting and was withdrawn, so no full-size run has
  been made with that change. The first attempt was stopped by the
  out-of-memory killer; the second made 2,000 crossings of `tree_1` in 18
  minutes on a loaded machine and was stopped. The best figures are the
  full-size runs cut to 100 triggers (`tree_100_1` and `tree_100_3`, Measured
  results), all under their targets. Not run at full size: `tree_1` to
  `tree_3`, `square_1`, `window_4`, `raw_1`, `line_1`, the every-pixel stress
  runs and `latency_1000_wrap`; a second 100-trigger seed, `tree_100_2`, was
  stopped by the out-of-memory killer when run beside another.
- The simulation speed figures were taken on a machine shared with about 30
  other processes, where the same run's processor time varied by up to
  70 %, so only differences of a fifth or more can be trusted. The
  processor time on the progress lines counts every thread of the
  simulator, and with one simulation thread it still ran ahead of the wall
  clock (308 s in 224 s on `small`), so it is not a pure count of
  simulation work. The idle-core bench leaves out hits, the column and the
  periphery.
- The Verilator target build (`TARGET_SIM=verilator`) is no faster than the
  main simulator at 384 x 48, and with several threads it ran slower, because
  its threads wait on each other. At full size its first pass went past
  5 GB within a minute and was stopped, so it has no full-size build. Its
  64 x 64 list is refused, because the formal binds name signals inside the
  core. Its one run gave occupancy peaks taken from the random state before
  reset; the probes now count only after a reset, but that run was not
  repeated.
- The 384 x 48 stand-in runs 300 triggers on one lane, and its event headers
  weigh more than the full chip's, so its figures are indications only. The
  square-cluster scenario uses 2 x 2 squares, clipped at the matrix edge
  (mean 3.95 pixels), and a `cluster_size` that is not a square number
  would draw the wrong hit rate.
- Every block and the assembled chip were synthesized and timed on this
  tree (Measured results), and all meet 480 MHz by the timer and the
  estimate, the core by only 1 ps in the estimate. Hold is negative before layout in every block (ideal clocks,
  50 ps uncertainty). In the top's synthesis the matrix is a box without a
  model, whose port times the estimate guesses (outputs from 0.4 of the
  period, inputs due at 0.6). The column's timing model leaves its cores
  out, so above the column the pixel ports are timed only by the core's and
  the column's budgets, and the core's model drops the broadcast multicycle,
  so above the core the broadcast is timed as one cycle. The periphery's
  estimate places every port at the block's edge by fan-out, not at the
  column feet, so the 2 mm spacing of the link and tree stages is timed only
  by layout, and synthesis leaves to layout the buffers of two sum tree nets
  that drive 280 register inputs each. The RAM macro has one corner's
  library, used for both corners. The reset synchronizer's output and the
  reset release registers drive only asynchronous clears, and their paths
  are not timed before placement, as the reset port's are not. The
  synchronizer's output reaches the release registers of all 50 column feet
  along the periphery, which only the chip's layout can time.
- Padding every core group and column foot to the full depth costs about
  54 word-wide registers per column (78 bits of word, strobe and enable) and
  the periphery's foot pads, about 230,000 flops in the chip. Padding only
  the strobe and letting the word wait in the hop registers would save most
  of them, but the word would then no longer travel with its strobe.
- The chip assertion that every unit leaves reset in one cycle reads one
  core reset per column through a hierarchical reference, and each column
  asserts that its groups and its foot leave reset together.
- A disabled column drops its matched slots and core records, and counts
  them, at the first crossing edge at which its cores see the disable. That
  edge comes no later than the one that applies the resync, so
  `HITS_DROPPED` can count a disable a few crossings before its resync. A
  slot decided while its column is disabled is matched and then dropped and
  counted at the next edge.
- The drop counts are checked by assertions and by the `core`, `column`,
  `matrix_sums` and chip tests, not by a formal proof. Where a dropped slot
  still owed records of closed tags, the unit tests know only bounds on the
  count, because how far the core had gathered is not seen from outside.
- The drop counts cost the core about 5 % of its cells and 6 % of its area,
  measured when they were added (37,603 to 39,552 cells, 5,098 to
  5,422 um2). On this tree, with the counted read drops, the core has
  39,672 cells and 5,433 um2, with +83.0 ps of setup slack by the timer and
  +1 ps by synthesis's estimate (Measured results). The worst path runs from
  the crossing strobe input into the drop count.
- Every column of a matrix up to ten core columns wide has a one-hop link,
  so the reduced chip tests (16 x 16 to 64 x 64, and 384 x 16) run every
  link at its shortest. Deeper links run in the column test (five hops),
  the matrix test (two to five), the matrix sums test and
  `top_far_column_resync`, which runs all 50 core columns at 16 rows with
  links of one to five hops and resyncs an edge column while its late
  records are on its link.
- The credit count of each link (column credits, foot register, item pipe,
  far buffer, owed credits and credit pipe) is checked in `nd_top` and in
  the column and matrix tests through hierarchical names, so a block built
  on its own (synthesis, a Verilator block) does not check it.
- The event builder lets several columns wait for their flush markers at
  once, though in the chip a marker always arrives before the next resync is
  acknowledged, so only one waits. The builder's unit test (`event_builder`)
  holds the markers until two, three or four columns wait, lets them in in
  ack order, in reverse order or in one cycle, and checks that the builder
  neither pops nor passes a waiting column. The link model of `make model`
  does the same for two columns. The formal harnesses tie the marker input
  off, as they leave out resync.
- A read in flight at a resync is answered if its readback leaves the far
  buffer's head before the flush marker arrives, and otherwise dropped and
  counted once in `READBACK_DROPPED`, so which of the two happens depends on
  the cycle, but no read is lost. The column test checks the count of the
  drops in the cores and the far buffer only in total, at the end of the
  run, and the latency bounds of the specification's section "Matrix reads"
  are not measured by any test.
- The protocol models of `make model` treat each column link as an in-order
  queue with free delays, so they check order, room, credits and the flush
  marker on the link, but no latency. The readout model times out and
  resyncs only its last column, makes at most two records a run, and gives
  only that column a link, of one register, whose credits come back at once.
  The link model resyncs both columns but has one core a column and no
  chain, column enables or rejections. Neither carries readback items, and
  neither checks liveness with the checker's own check, which did not
  finish in time. They rely on every run being finite instead
  (specification, "Protocol models").
- Missed after two attempts: the periphery layout (`make pnr/nd_periphery`)
  has not been routed on the tree with the column links, so it has no row in the layout table. Its first
  attempt, with the settings of the older RTL on four threads, was stopped in
  the repair after the clock tree, which had reached 11.9 GB within minutes,
  as on the older RTL. After detailed placement its worst setup slack at WC
  was -23.6 ns, with -32.8 us in all (placement parasitics, ideal clock). The
  placer had bunched the registers of the links, pipes and sum tree, so one
  cycle of the sum tree's chain ran about 10 mm. Its global placement took
  27 minutes and 6.6 GB.
- The second attempt fixes those registers at their hops before global
  placement (`syn/layout/nd_periphery_stages.tcl`) and places the rest without
  timing weights. It ran through placement and its first repair only (the flow
  with the layout's settings, up to the resized placement, on two threads and
  with the macros' older 2 um halo), whose steps took 8 minutes and 4.4 GB at
  most. The steps after it can pass 6 GB (detailed placement alone took 5.5 GB
  on four threads), and the shared machine had no room for such a run in time.
  After that repair its worst setup slack at WC was -50.0 ns, on the unit
  reset output (`unit_rst_no`), which is driven straight from the reset net of
  every periphery register, and -19.0 ns on the sum tree's chain. There the
  chain stages sit 2 mm apart as planned, but each hop wire was left as one
  segment with a single buffer at its driver, about 11 ns at WC. The repair
  after the clock tree may mend such wires, and no run has shown whether a 2
  mm hop fits in one cycle once routed.
- The periphery's first die, 100 um high, failed global routing on the older
  RTL with 1,635 tracks short along the top edge beside the middle ports, so
  the die is 300 um high at a placement density of 0.5.
- Missed after two attempts: the 16 x 16 chip layout (`make
  pnr/nd_top_16x16`, flat, on two threads, 4.5 GB at most) was not routed, so it has no row in the layout
  table. In both, the router stopped with DRC violations and unrouted nets at
  the 16 macros of the payload buffer, nearly all in the area of the macros
  and most of them against the supply straps there. Each macro
  (`fakeregfile_128x64`) has its 200 pins on one side edge, each 0.1 um from
  its M4 blockage. The first attempt, with a 2 um halo around each macro, left
  1,622 violations. After global routing and its repair it met hold and missed
  setup at WC by 4.5 ps at one macro pin (global-route parasitics). The second
  attempt kept 15 um beside each macro and left 1,521 violations, and after
  its repair setup missed by 409 ps at the lane frame outputs
  (`lane_frame_o`). A third try, outside the settings, took the platform's
  supply strategy for macros, which keeps the straps off a halo around them,
  and placed the macros by hand in two rows with 20 um beside each pin edge.
  Its macro places were off the M4 track grid, so the router found no way into
  2,154 of the macros' pins and stopped in its global routing step. With the
  macros moved onto the tracks, a fourth try reached detailed routing, which
  still had 1,412 violations after five iterations when it was stopped, 1,021
  of them between fixed shapes near the macros, and after global routing and
  its repair setup at WC missed by 486 ps in the lane framer (`u_lane_framer`,
  lane state). The macro placer had also left some macros 0.3 um apart in the
  second attempt, whatever the halo. The routed netlist checks of `make
  netlist-test` (`netlist-routed-reset`, `netlist-routed-scenario`) and the
  proof of `make equiv` (`equiv/routed/nd_top_16x16`) have not run, because
  there is no routed netlist. A macro whose pins the router can reach, or the
  macros' own placement, is still to be found, and the periphery, which holds
  the same macros, can be expected to meet the same problem.
- Port delays count from the clock at one of the block's own registers, so
  each block assumes that the far side of every port has the same clock
  insertion delay as itself. The skew between neighbouring cores, and
  between the periphery, whose tree spanned 20 mm with an insertion delay of
  about 2.0 ns on the older RTL, and the column bottoms is not covered by any
  layout.
- The core's clock skew in the table is that of the flow's report, between a
  register and the enable check of a clock gate near the root of the tree.
  The worst hold skew between two registers, at BC, was 24 ps (two region
  registers, latencies of 241.6 and 265.6 ps).
- The power figures use the flow's default switching activity. For 2,400
  cores the core's figure would give 13 W at WC, which says more about that
  activity than about the chip.
- The periphery die has no fill cells (see its settings), so its GDS is not
  complete for a DRC of the wells.
- The router's DRC is the only layout check. Neither KLayout's DRC nor LVS
  has been run on the GDS.
- The routed netlists come from the flat netlists of `make synth`, which were
  synthesized with the synthesis constraints, not the layout's.
- `make equiv` now depends on `make pnr`, so it runs any layout that is not
  built.
- `top_token_upset` reads `HITS_LOST` exactly because the model proves that
  no region of the upset core can have filled. The resync is not visible at
  the ports, so the model treats each slot of a timed-out tag as held until
  a later event takes that column's done marker on time. With clusters 25
  crossings apart the upset regions reach seven such slots. On other
  stimulus seeds a random hit can make eight, and the model then refuses the
  read as unpredictable rather than mispredicting it (seeds 8 and 10 of
  seeds 2 to 11, run by hand; only seed 1 is in the test). The testbench
  draws its stimulus seed from the simulator's random numbers, which moved
  when the register-upset process was added, and the new stimulus of seed 1
  was such a case, so the test now keeps the stimulus seed it was written on
  (`+stim_seed=928145094`). The upset hits
  one fixed core and its holding flag only.
- The model takes an on-time done marker after a run of column timeouts as
  proof that the slots of the timed-out tags have left their cores, because
  a column passes its tags in order and a resync drops what is left.
  Whether a core whose token state was cleared can keep a slot matched for
  a tag it has already passed was not checked.
- Under Verilator, `top_token_upset` has a flat 32 x 32 build of its own
  (about 15 minutes of build on a loaded machine), because the testbench
  cannot reach into a core built as a block. Verilator ignores the scope of
  `$assertoff`, so in that run every chip assertion is off from the upset
  until the upset core's assertions are on again.
- `make coverage` (and so `make ci`) leaves out the 64 x 64, 384 x 16 and
  full-size chip tests, to keep CI short. The 64 x 64 and 384 x 16 ones
  (`top_hit_counters`, `top_random_mix_64`, `top_full_height` and
  `top_full_height_counters`) pass under Verilator as block builds, but
  `make test-verilator` as a whole, which runs them, is not part of CI.
  It also leaves out `top_token_upset`, whose Verilator run needs a flat
  32 x 32 build of its own (about 1,000 s of processor time). Over the 136
  coverage runs of the tree of 2026-12-21 it hit no point that another run
  missed, and it still runs in `make test` and `make test-verilator`. That
  was checked once, by hand, so a later change could make it the only run
  to hit a point without the coverage report seeing it.
- `readback_follows_send_c` of `nd_core_chain` is hit only by the core unit
  test, where the testbench times the output release to the cycle. A chip
  scenario with 127 queued reads of one core over three seeds did not hit
  it, and whether it can be reached from the chip's ports is not settled.
  `token_held_c` is excluded by a reading of the core's cycle timing, not by
  a proof. Runs of the column and matrix unit tests that started from a
  random state and failed in their first cycle once hit it, before their
  reset reached the cores, and no run that starts from reset has. BCR with the trigger table empty is hit only by
  `top_counter_resets_empty`, and a resync applied while another column is
  pending only by `top_stuck_column` seed 1.
- Verilator's wrapper of a hierarchical block creates the block's model in
  an initial block and deletes it in a final block, and that model holds the
  block's coverage counters. The Verilator builds therefore run a simulation
  loop of our own (`dv/tb/verilator_main.cpp`), which writes the counters
  before the final blocks run. The loop of `--main` wrote them afterwards and
  read freed memory, which gave billions of hits inside the core.
- The same wrapper evaluates a block once at time 0 on its own random clock
  and reset ports, before the parent has passed any value in, so a core's
  assertions fired on its random start state. The build edits the generated
  wrapper (`dv/mk/verilator_block_start.awk`) so that a block is first
  evaluated at its first clocked update. The edit depends on the text of
  Verilator 5.052's wrapper, and a build whose wrapper differs fails. The
  target runs' Verilator build (`dv/targets/`) does not have this edit.
- Verilator counts the line of a combinational block whose loop it unrolls
  and splits only in its settle evaluation at time 0 (126 lines, all of
  `nd_framer_scrambler` among them), so these lines count as hit in any run,
  while their branches are counted every cycle. Line and branch counts of
  combinational code inside the core are up to 69 times lower with the core
  as a block than flat, because the block is evaluated less often, though
  the same points are hit and cover-point counts are equal. The report has
  no upper bound on a count.
- `ram_models_unknown` needs four-state values, so Verilator skips it, and
  the RAM models' lines for unknown controls are excluded from coverage.
- The full-size runs of the results table were checked by the model as it
  was before it took a hit as seen in an event only when the event holds a
  hit for each of its pixel's edges in the window. They were not rerun, and
  their split between predicted and unobservable losses may differ now.
- The chip testbench draws its stimulus seed from the simulator's own random
  numbers, so one seed runs different traffic in the two simulators.
- m25 (a pixel read sent to all rows) survives its test and is waived on
  an equivalence proof in ten pieces (`dv/mutants/equivalence/README.rst`),
  which follows the word through the trigger unit, the periphery's fanout,
  the matrix, the column's hop registers and pads and the core's word copy.
  The proof leaves out the assertions, and the connections between the
  pieces were read, not proved. The matrix piece runs at 8 x 16 pixels and
  the column piece at 6 cores (two groups of cores, one hop register),
  because larger runs held too much memory in the solver, so the chip's 50
  columns and 48 cores a column are not proved themselves.
- The gather proofs leave out resync, column disable and clock gating, and
  the event builder proofs use two columns with resync off. Column disable
  cannot be added to the gather proof alone, because without the resync that
  follows an enable change a slot for a tag the core skipped stays matched.
  The resync being applied within three crossings is not proved.
- The model accepts an unanswered matrix read as dropped in its core's
  readback store when four earlier reads of that core were answered after
  it, because it cannot see the store. The delay from a core's crossing edge
  to the `READBACK_DROPPED` count (16 cycles at most) comes from the column
  and matrix unit tests, not from the chip.
- The model takes an unanswered register read as dropped only when a later
  register readback leaves ahead of it. A register read that meets a full
  readback queue after the last register readback of a run is therefore
  reported as never answered, although the chip drops and counts it as the
  specification says, so the scenarios end with reads that are answered.
  This can fail a test falsely, but it cannot pass a lost read.
- When a strobe returns one cycle early after a lock regain (phase 0 of
  the kept grid), the trigger unit steps its stamp and BCID back by one, so
  for one cycle they are one ahead. Nothing reads them in that cycle (the
  trigger capture comes a cycle later), which was checked by reading the
  RTL, and no test looks at that cycle.
- `top_full_matrix`, the one full-size chip test in `make test`, takes about
  seven minutes alone and 13 to 15 beside the other CI jobs, and up to
  14.3 GB, so a machine with 24 GB has room for little else while it runs
  (a first two-core CI run beside a layout lost it to the out-of-memory
  killer). It starts from unknown values (X) rather
  than a random state. Each 384 x 16 chip test takes one to five minutes.
- The model's checks are loose in the places below, each for the reason
  given.

  | Check | Where it is loose | Why |
  | --- | --- | --- |
  | core stored and lost counters | compared by value only where every slot outcome of the core is known and no leading edge is near the read, elsewhere as bounds | a slot that no trigger selects is never seen, so a full region is known only from the slot rule |
  | core dropped counters | 0 exactly where neither the core nor a core above it in its column missed an owed hit, elsewhere 0 to every possible miss of those cores | a record counts in the core that holds it, and one on the column's link or in its end-of-column buffer in `HITS_DROPPED` only, but where each record was when the resync was applied is not seen at the ports |
  | `HITS_DROPPED` | exact where every missed hit is surely stored and no timeout token names its column, otherwise bounded, and before the last resync only bounded above | a dropped slot counts once however many tags of its run it still held, and in a column that timed out a missed hit may have been discarded late instead |
  | `HITS_DROPPED` plus `LATE_DISCARDS` | bounded by the misses, exact with one tag a slot | same as above |
  | `COLUMN_RESYNCS` | compared only where every column timeout comes from a forced upset, or `RESYNC_BOUND` was 65535 before the first timeout | the owed time behind a timeout resync is not seen at the ports |
  | pixel and core counter reads of an enabled column | an unanswered read counts as dropped, but its count is required only once a later read of its core has come back, or else from the crossing after which no resync can come | the time of a timeout resync is not seen, and which of a column's readbacks a resync reaches depends on the cycle |
  | `READBACK_DROPPED` | checked only before the first monitor clear | the model does not place the clear against the counts within a crossing |
  | slots matched while their column is off | held until the enable of the column | whether the cores of a disabled column gather and send is not specified |
  | matrix read drops and crossing sums in the monitor counters | counted within margins of several crossings | the 18-cycle figures are finer than the crossings the model counts in |
  | monitor counters 0, 8 and 9 | not predicted, only held to a scenario's floor | the model does not follow the encoder's intake or the stalls cycle by cycle |
  | `TMR_CORRECTIONS` | exact in register reads, one count for each upset the testbench makes, but a read in the crossing of an upset is not predicted, so `top_tmr_upset` keeps its reads clear of its upsets | the model counts in crossings |
  | `TRIGGERS_RECEIVED`, `TRIGGERS_ACCEPTED`, `REJECTED_FULL`, `REJECTED_SETTLING` and `SELF_TRIGGERS` in reads and monitor frames | exact, except that a trigger or clear in the crossing in which a lane chose the monitor frame may count either way, and so may a self trigger in the crossing of a read. A rejection that may have met both a held entry and settling may go to either rejection counter, and a trigger cut off by a reset to any of the three | the testbench gives each take only its crossing, the model knows the end of settling and the fill of the table only to within a few crossings, and the fate of a trigger cut off by a reset is not seen |
  | service frame positions | a lane that chooses a frame in the crossing of a `SERVICE_RATIO` write may load either value, where the specification allows this only for 8 cycles after the strobe | the testbench gives each take only its crossing |

  A pixel write now applies exactly from the broadcast word two crossings
  after its last symbol, or three when that word carries an injection, and a
  column enable write from two crossings after its last symbol, as the
  specification's section "Pixel configuration timing" gives them. `trim_o`
  follows from the end of the word's crossing, and an injection follows the
  new `inject_enable` from two crossings after the word. After reset the
  pixels first sample two crossings after the first strobe, and a pixel
  already high in the crossing before gives no edge. The model test checks
  the mask, enable and reset rules, and `top_pixel_mask_timing` fires a
  pixel of a masked pair in every crossing around a mask write and around
  the write that takes the mask off. No chip test fires an injection in the
  word of a pixel write, or puts a hit next to a column enable write.

- The reset sweep keeps the strobe grid fixed, so a strobe falls in the
  first cycle after the internal reset only for one offset. Lock changes one
  or two cycles before a strobe are not driven, and no trigger names a
  crossing before the first strobe after a reset.
- Verilator cannot lint the full 384 x 400 matrix in 24 GiB, so it lints
  `nd_top` at 48 x 48 pixels and a full-height column. slang reads the full
  size. Elaboration's search for races at clocks and gates runs out of work
  above about 64 x 64 pixels since the hop and pad registers of the
  floorplan links were added (it completed at 96 x 96 before), so it
  completes at 64 x 64 only. The full-size reading was not run after the
  pipelining, because the machine's lock for large jobs was held.
- The 16 x 16 chip netlist, the column and the periphery are proved equal
  to their RTL only with the checker's control rule off, because a flop that
  drives asynchronous clears (the reset synchronizer's, or a stage of the
  reset release pipeline) has no partner of its own in the reference, so
  glitches on those nets go unchecked, and `nd_ram_1rw`'s macro path, which no unit
  uses, assumes the macro keeps its read data through write and idle cycles.
- The count of a rejection marker saturates at 65,535, as the
  specification states, so a receiver must take the length of a longer run
  of rejected triggers from the L1ID of the next event. The stream packer
  stalls its input for a few cycles at every stream boundary.
