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

## Features

Each feature below runs in at least one passing test of `make test`, unless
its line names another target.

- Region buffers with leading-edge detection, eight slots per 2x2 region, ToT
  counting to 15, masking, digital injection and overflow counting.
- Trigger latency of 16 to 1,000 crossings and windows of one to four
  crossings, a 32-entry trigger table with extended tags and BCID per trigger,
  rejection markers for a full table and for settling after a latency change.
- Core gather by tag with pending slot updates, token-ordered column chains
  with a done marker for every tag.
- One pipelined, credited link per column from its foot to its end-of-column
  buffer beside the event builder, one register every 2 mm (1 to 5 hops, by
  the column's distance from the middle of the periphery), with credits
  back over as many registers. Readback items ride the same link and are
  merged over the columns beside the builder. A resync sends a flush marker
  down the link, the far buffer discards what is ahead of it and returns
  those credits one a cycle, and the builder applies the resync when the
  marker arrives.
- Event builder merging the columns per tag, with column timeouts, late
  discards and column resync. A column's timeout count starts in the cycle
  the builder reaches it, and the owed time behind a resync counts every
  cycle in which the column owes a late done marker. A resync replays every
  closed tag from its restart tag, a full table of 32 closed tags included.
- Tree-coded or raw 16-bit quarter-core maps, ToT on or off, run-time prefix
  table, compressed column and row addresses, modes sampled per event.
- Streams of 1 to 255 events, each decodable on its own, on 1, 2 or 4
  scrambled lanes with service frames (register readback and monitor
  counters) and idle frames, per-lane backpressure. A new service ratio takes
  effect from each lane's next service frame.
- Command symbols with a CRC-4 check field, register write and read with chip
  ID and broadcast, BCR and ECR under traffic, calibration injection with row
  and column masks, self-triggering on the hit-OR. Analog injection pulses
  come from per-pixel registers.
- Pixel configuration (trim, mask, injection enable and hit-OR enable)
  written to one pixel pair or to a pair in every row, read back through
  service frames, with trim on `trim_o`. Each core keeps up to four pixel or
  core counter readbacks waiting in read order, and a read that finds them
  full is dropped and counted in `READBACK_DROPPED`. A pixel or core counter
  read of a disabled column is not sent to the matrix and is counted there
  too.
- Triplicated global registers with voting and refresh, per-core stored,
  lost and dropped hit counters, 21 monitor counters.
- Hits dropped by a column resync or disable are counted: a matched slot
  once, and every record in a core queue, a chain stage, the column link or
  the end-of-column buffer. The cores' counts go into their dropped counters
  and down the crossing sums into `HITS_DROPPED`, and the end-of-column
  buffers beside the event builder add the records that a flush marker
  discards.
- Every control path that spans the chip is a register pipeline with hops of
  at most about 2 mm and the same depth to every core. The crossing strobe,
  broadcast word and column enables reach each core 15 cycles after the
  trigger unit, each core keeps its own copy of the word, loaded once per
  crossing, and the reset release reaches every core and periphery unit 14
  cycles after the synchronizer. The crossing sums, dropped-read flag and
  hit-OR come back through equal-depth trees (section "Floorplan").
- Each column's records, done markers and readback items travel to its
  end-of-column buffer beside the event builder over a pipelined, credited
  link of one to five 2 mm hops, and a resync sends a flush marker down the
  link in order (section "Floorplan links" of the specification).
- The payload buffer (1,024 x 67 bits) is built from sixteen 128 x 64
  register file macros of the PDK behind `nd_ram_1r1w`. Arrays over 4,096
  bits map to macros through the RAM wrappers, smaller ones stay in flops.
  Our own simulation models of the macros are in `rtl/macros/`.

Verification beyond the unit tests:

- The chip tests (`top_*`) drive `nd_top` through front-end, deserializer and
  serializer models, and the C reference model and stream decoder check
  every event, readback and monitor frame.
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
- The edge core column of a 16 x 400 chip, five link stages from the middle
  of the periphery, times out on its tags under a zero build timeout and is
  disabled while their late records are on its link, then enabled again,
  and later events on the same pixels must be exact
  (`top_far_column_resync`). With a window of one crossing every stored
  hit is owed to one event at most, so `LATE_DISCARDS` plus `HITS_DROPPED`
  must equal the owed hits missing from their events.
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
| crossing sums (stored, lost, dropped hits), dropped-read flag, hit-OR | one stage per group of five cores in `nd_column` (padded to 10), then `nd_floor_sum` in `nd_periphery` | 1 + 10 + 6 |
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
| `make test-verilator` | the Verilator runs of the 64 x 64, 384 x 16 and full-size chip tests, which `make coverage` leaves out. Their two block builds take about 300 s of processor time each, the full size does not fit in memory, and they hold no module that the 16 x 16 and 32 x 32 builds lack. Every other run of `make test-verilator` is in `make coverage` |

The individual targets:

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/`, and a check that `make format` would change no SystemVerilog file under `rtl/` and `dv/` |
| `make elab` | synthesis elaboration of `nd_top` at full size with the chip rules: no latch but the clock gates, no loop, no undriven or multiply driven net |
| `make test` | unit tests, chip tests (`top_*`) and the model's C tests, under the main simulator |
| `make test-verilator` | the same simulator tests built with Verilator, one build per testbench and file list. Chip, column, matrix and matrix sums builds compile the core once, as a hierarchical block, and `top_token_upset` has a flat build of its own |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test, each mutant a make job of its own (give `-j`). The baselines are the runs of `make test` for the same tests, which `make mutants` runs first. A run cut off at its wall-clock limit counts as a survivor |
| `make coverage` | the test-verilator runs but the 64 x 64, 384 x 16 and full-size chip tests, then line, branch, cover-point and covergroup coverage. It fails below 90 % of lines or branches, on a cover point or bin that no run hits and that is not excluded in `dv/coverage/exclusions.tsv`, on an excluded point that is hit, and on a failed run |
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

`make ci` was measured on two cores on the tree of 2026-12-21, from a clean
clone with an empty HOME (`taskset -c 0,1 make -j2 ci`). Other jobs shared
the machine throughout (simulations, lint, layout and equivalence runs, with
a load average of 30 to 50 on its eight cores), so they also ran on the two
cores, and the run got only about half of them. The run was stopped after 88
minutes with coverage unfinished, so it gives no total time. The stages
took:

| Stage | Wall | Processor | Result |
| --- | --- | --- | --- |
| lint | 1,075 s | 443 s | Verilator and slang clean. The format check failed, because 21 of the 100 files are not formatted yet |
| elab | 255 s | 124 s | clean |
| formal | 287 s | 176 s | 12 of 12 tasks proved |
| test, with the mutants in its make | 4,711 s | 3,161 s, of which 2,132 s in the 144 test runs | 143 of 144 runs passed. `top_full_matrix` was stopped by the out-of-memory killer after 466 s (226 s of processor time), while other jobs held most of the memory. Mutants: 28 killed, m25 and m31 waived with their proofs passing |
| coverage | unfinished | | builds that ended, in processor time: 32 x 32 flat for `top_token_upset` 1,185 s, core 272 s, 16 x 16 chip block 241 s, column block 196 s, matrix block 167 s, 32 x 32 chip block 142 s, matrix sums block 141 s, cells 40 s, seven other unit and formal builds 10 to 18 s each (15 of 25 builds). Two runs had ended, both passing |

On eight cores with no other job on the machine, `.ci/run` on the tree of
2026-12-21 as it landed, from a clean clone with an empty HOME, took about 27
minutes and 150 minutes of processor time. Its stage table gave lint 374 s
(483 s of processor time), elaboration 152 s (105 s), formal 240 s (175 s),
mutants 295 s (758 s), coverage 1,170 s (4,304 s) and test 1,285 s
(3,145 s). That run failed in two places, which were then settled (known
issues): the m25 waiver, whose proof no longer builds, and the cover point
`token_held_c`, whose exclusion had been taken out after a failing run had
hit it. The coverage report was rerun on the same runs with the exclusion
back, and it passed. The two-core time of this tree was not measured on a
free machine. Its processor time puts it at 75 minutes at the least.

The eight-core time was not measured on this tree. An earlier tree, before
the baselines were shared and the compiler cache was added, took 25 minutes
on eight cores and 109 minutes on two, with 165 and 164 minutes of processor
time. Its mutant baselines took about 20 minutes of processor time. In a
stopped eight-core run of that tree, the formal harness builds under
Verilator took 36 to 87 s of processor time each, and in the run above 10 to
17 s, with the compiler cache serving 125 of the 401 compiles of the builds
that ended. In the run above the mutants' own processor time
was not recorded (read in a pipeline, which has since been fixed), so the
test row includes it. The figures are those of the stage table and job
lines that `make ci` prints.

The largest single job left is the flat 32 x 32 Verilator build that
`top_token_upset` needs because it forces a register inside a core (1,185 s
of processor time in the run above, 1,097 s in the earlier eight-core run).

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
with the core as a timing model, then the matrix, the periphery and the top.
The timer uses no wire parasitics, while synthesis's own estimate adds wires
by fan-out.

The core and the periphery of the tree as it stands, with the pipelined
broadcast, reset release and sums, the column links and the dropped-hit
counts, were synthesized and timed alone (`make
build/synth/nd_core/timing.done build/synth/nd_periphery/timing.done`, then
`tools/synth_summary.py`). Both meet 480 MHz by the timer and by the
estimate.

| Block | Cells | Registers | Area (um2) | Setup WC, timer (ps) | Setup WC, synthesis estimate (ps) | Hold BC, timer (ps) | Measured by |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| core | 40,082 | 6,316 | 5,481 | +157.8 | +18 | -58.6 | `make synth` (core block) |
| periphery | 354,181 | 90,478 | 56,851 | +162.0 | +22 | -58.6 | `make synth` (periphery block) |

The periphery now holds the 50 end-of-column buffers with their link stages
and the equal-depth fanout and sum trees, so it has six times the cells it
had. Its estimate places every port at the block's edge by fan-out, not at
the column feet, so the 2 mm spacing of the link and tree stages is timed
only by the layout. The column, the matrix and the assembled chip were not
synthesized again on this tree, so the last figures for them, below, are of
the RTL before the floorplan pipelining, the column links and the dropped-hit
counts. There the top level missed by 556 ps in the estimate on a path that
was never traced, and the chip-spanning paths it may have held are now
pipelined, which no rerun has confirmed.

| Block | Instances | Cells | Area (um2) | Setup WC, timer (ps) | Setup WC, synthesis estimate (ps) | Hold BC, timer (ps) | Measured by |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| column, own logic | 50 | 7,833 | 1,244 | +465.5 | +374 | -52.1 | `make synth` |
| matrix, own logic | 1 | 8,383 | 1,215 | +296.8 | -10 | -58.6 | `make synth` |
| whole chip, assembled | 1 | 86.7 M (14.5 M registers) | 11.88 mm2 | +294.1 | -556 (top level) | -20.8 | `make synth` |

The twelve-cycle broadcast exception starts only at the core's 79 word-copy
registers (78 bits of the word and the column enable), which load once per
crossing, and reaches all of the core's region registers and nothing else
(`multicycle.rpt` of the core's timing; 4,816 region registers with the
dropped-hit counts, the latest relaxed path arriving at 1,286 ps). The arriving word, the slot
advances and the pixel inputs reach the region state and the analog pulse
registers in one cycle. The core's two clock gates are enabled by the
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

| Layout | Cells | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Clock skew WC / BC (ps) | Power WC / BC (mW) | Router DRC | Unrouted nets | Run time | Measured by |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| nd_core | 58,259 | 6,534 | 4.2 % | +107.1 | +72.4 | +662.1 | +7.9 | 246.7 / 123.3 | 5.94 / 9.64 | 0 | 0 of 59,416 | 16 min | `make pnr/nd_core` |

The core meets every target, and every port but the clock has its delay.
Its worst setup path at WC runs from the column chain's item input
(`in_item_i`) into the dropped-hit count of the queue, and its worst hold at
BC is a region register's count feeding itself. It has 18,177 cells more than
after synthesis: 3,584 tie cells, about 3,100 hold buffers, 969 clock
buffers and the buffers of timing repair. The periphery and the 16 x 16 chip
have no row, because neither has been routed (see known issues).

| Figure | Value | Measured by |
| --- | --- | --- |
| triplicated registers in the configuration block and periphery netlists | 15 registers, 171 bits, three flops each | `make netlist-test` |
| single-flop upsets in the configuration block netlist | 513 of 513 outvoted, repaired at the next edge and counted | `make netlist-test` |
| 16 x 16 chip netlist | 199,993 cells (35,020 registers), outputs known in reset and after it, four chip scenarios pass, 233 s for the whole target | `make netlist-test` |
| equivalence of the `make synth` netlists with their RTL, block by block with the blocks below as boxes | core, column, matrix, periphery and top all equivalent, 4 to 68 s each | `make equiv` |
| equivalence of the whole 16 x 16 chip netlist | equivalent with the checker's control rule off, 205 s | `make equiv` |
| equivalence of the routed core netlist with its RTL, the core as one block | equivalent, 66 s | `make equiv` |
| formal, 12 tasks on two jobs, every property unbounded (table below) | 12 proved, 136 s on a loaded machine | `make formal` |
| per-tag gather proof on two regions | proved, 352 s | `make formal-long` |
| mutants, 30 deliberate test bugs | 28 killed by a failing check that ends the run, m31 waived with its equivalence proof passing, m25 a known survivor whose proof must be rewritten for the pipelined broadcast (known issues) | `make mutants` |
| line and branch coverage under Verilator, every unit and formal testbench and the 16 x 16 and 32 x 32 chip tests, the core as a block (136 runs in `make ci`) | 99.7 % of lines (2,046 of 2,052), 99.6 % of branches (555 of 557, target 90 % each), in a run where five unit runs and a build still failed, since fixed (see below) | `make coverage` |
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
- Synthesis of this tree covers the core and the periphery only (Measured
  results), and both meet 480 MHz by the timer and the estimate. The column
  with its hop and pad registers and their constraints, the matrix and the
  assembled chip were not synthesized again, so the top level's -556 ps
  estimate of the earlier RTL was neither traced nor rerun, and it is not
  known whether the pipelining removed it. Hold is negative before layout in
  every block (ideal clocks, 50 ps uncertainty). The RAM macro has one
  corner's library, used for both corners, and the core's timing model drops
  the broadcast multicycle, so above the core the broadcast is timed as one
  cycle. The reset release registers drive only asynchronous resets, and
  their paths are not timed before placement, as the reset port's are not.
- Realignment after a lock regain can bring two crossing strobes to the
  cores fewer than 12 cycles apart. The regions then take the word copy
  that was loaded at the first of them before the twelve-cycle multicycle
  has passed. The specification leaves hits of those crossings undefined,
  but the slot state of that one edge is not protected either. This was so
  before the pipelining as well.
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
- The drop counts cost the core about 5 % of its cells and 6 % of its area.
  Synthesized alone, the core block now has 39,552 cells and 5,422 um2
  (37,603 and 5,098 before), +199.3 ps of setup slack by the timer and
  +20 ps by synthesis's estimate (+392.2 and +8.1 before). The timer's worst
  path runs from a record entering from the core above through the held-hit
  count, and the estimate's worst path ends at the core's dropped-hit sum,
  which is ten bits wide and feeds the column's group adder in the same
  cycle. The column, the matrix and the chip were not synthesized again.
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
  once, but in the chip a marker always arrives before the next resync is
  acknowledged, so only one waits. The builder's unit test delays markers by
  up to 60 cycles and drives some before their ack, but it has not yet had
  two columns waiting at once. The formal harnesses tie the marker input
  off, as they leave out resync.
- A readback item ahead of a flush marker is answered if it leaves the far
  buffer's head before the marker arrives, and discarded otherwise, so
  whether a read in flight at a resync is answered depends on the cycle.
- The protocol model of `make model` still has the end-of-column buffers at
  the column feet and flushes them with the resync. It does not model the
  link or the flush marker.
- The periphery layout (`make pnr/nd_periphery`) has not been routed on the
  tree with the column links, so it has no row in the layout table. Its first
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
- The 16 x 16 chip layout (`make pnr/nd_top_16x16`, flat, on two threads, 4.5
  GB at most) was not routed in two attempts, so it has no row in the layout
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
- A column resync drops the matched slots, queued records and end-of-column
  items of its column without counting the hits they hold (the resync itself
  is counted in `COLUMN_RESYNCS`), as the specification's section "Column
  timeout and resync" states. So after a resync a core's hits in no longer
  equal its hits out plus counted losses, which the requirements ask for.
  Counting them needs a per-region drop count summed into `HITS_LOST` or a
  counter of its own, which is not built.
- `top_token_upset` reads `HITS_LOST` exactly because the model proves that
  no region of the upset core can have filled. The resync is not visible at
  the ports, so the model treats each slot of a timed-out tag as held until
  a later event takes that column's done marker on time. With clusters 25
  crossings apart the upset regions reach seven such slots. On other
  stimulus seeds a random hit can make eight, and the model then refuses the
  read as unpredictable rather than mispredicting it (seeds 8 and 10 of
  seeds 2 to 11, run by hand; only seed 1 is in the test). The upset hits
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
- The chip model does not check the spacing of service frames after a
  `SERVICE_RATIO` write. The substitution of 1 by 2 is checked only by the
  `config` unit test, and the spacing only by the framer test.
- The full-size runs of the results table were checked by the model as it
  was before it took a hit as seen in an event only when the event holds a
  hit for each of its pixel's edges in the window. They were not rerun, and
  their split between predicted and unobservable losses may differ now.
- The chip testbench draws its stimulus seed from the simulator's own random
  numbers, so one seed runs different traffic in the two simulators.
- m25 (a pixel read sent to all rows) survives its test and is listed in
  `KNOWN_SURVIVORS`. Its waiver rested on an equivalence proof in nine
  pieces (`dv/mutants/equivalence/README.rst`), whose matrix and column
  pieces name the ports and registers of the broadcast before the
  floorplan pipelining (one word into `nd_matrix`, the column's group
  copies and its end-of-column buffer). With the per-column words, the hop
  registers and the periphery's fanout the proof no longer builds ("nd_matrix
  has no port bcast_i"), so the waiver does not hold until the pieces are
  rewritten for the new ports, with a piece for the fanout. m31 holds the
  other waiver, and its proof passes.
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
- `top_full_matrix`, the one full-size chip test in `make test`, takes about
  seven minutes alone and up to 15 beside the other CI jobs, and up to
  13.5 GB, and starts from unknown values (X) rather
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
  | pixel and core counter reads of an enabled column | may go unanswered from the read to a possible resync of that column | a resync drops the column's readback items uncounted, and the time of a timeout resync is not seen |
  | `READBACK_DROPPED` | checked only before the first monitor clear | the model does not place the clear against the counts within a crossing |
  | slots matched while their column is off | held until the enable of the column | whether the cores of a disabled column gather and send is not specified |
  | matrix read drops and crossing sums in the monitor counters | counted within margins of several crossings | the 18-cycle figures are finer than the crossings the model counts in |
  | monitor counters 0 to 4, 8, 9, 14 and 15 | not predicted, only held to a scenario's floor | the model does not follow the trigger table, stalls or voters cycle by cycle |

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
- `top_reset_phase_24` fails: the model finds a monitor frame of counter 0
  after one of counter 19 on lane 2 at crossing 12,629, one crossing after
  the reset of crossing 12,628, so the shared rotation over the 21 monitor
  counters looks as if counter 20 was skipped across that reset. The model's
  rule that the rotation starts again at a reset, and that a frame chosen at
  a lane's last take before it is never seen, is new, and whether the framer
  or that rule is at fault has not been traced. The same kind of skip was
  seen earlier in this tree's history on `top_backpressure` seed 2 and
  `top_full_height` seed 3, which pass on the integrated tree. No event data
  is involved.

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
- The 16 x 16 chip netlist is proved equal to its RTL only with the
  checker's control rule off, and `nd_ram_1rw`'s macro path, which no unit
  uses, assumes the macro keeps its read data through write and idle cycles.
- Rejection counts saturate at 65,535 per marker, and the stream packer
  stalls its input for a few cycles at every stream boundary.
