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
       | end-of-column buffers (credited)      | unit,   |     calibration
  +----v-----------+   +-----------+   +------+ 32-entry|     monitor
  | event builder  |-->| hit-map   |-->| table +--------+
  | (per tag, col  |   | encoder   |   |
  |  order, timeout|   +-----+-----+   |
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
  with a done marker for every tag, credited end-of-column buffers.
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
  full is dropped and counted in `READBACK_DROPPED`.
- Triplicated global registers with voting and refresh, per-core hit
  counters, 20 monitor counters.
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
  timeouts, late discards and resyncs, and a resync with a full table of
  closed tags. A forced token loss is tested too, but that test is known
  failing (below).
- Formal proofs (`make formal`), all unbounded: slot ownership and per-tag
  gathering across the region buffers and the core's gather engine (once per
  tag, only its run's tags, none missed), event builder tag order, the exact
  column timeout and the end-of-event bound, the resync mark in owed cycles,
  and the FIFO, region buffer and trigger table with its occupancy count.
  `make formal-long` repeats the gather proof on two regions. The three main properties
  also run as bound checkers inside every core, the periphery and the event
  builder in the reduced-size chip tests (`dv/formal/bind/`).
- Hierarchical synthesis and timing of the full-size chip (`make synth`),
  netlist checks of the triplicated registers and of a 16 x 16 chip netlist
  (`make netlist-test`), and equivalence of every synthesized block with its
  RTL (`make equiv`). None of these three runs in CI.

The specification is [doc/interface.rst](doc/interface.rst), and the review
of the plan is [doc/design_review.rst](doc/design_review.rst).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs lint, elaboration, the formal proofs, the mutation test and every
registered test. From a clean clone with an empty HOME, `.ci/run` took 20 minutes on an idle machine with eight cores: lint, elaboration, 9 formal tasks, the 30 mutants (29 killed or waived, one known survivor) and 134 simulator and C test runs, of which 132 passed and two are known failing. The individual targets:

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/` |
| `make elab` | synthesis elaboration of `nd_top` at full size with the chip rules: no latch but the clock gates, no loop, no undriven or multiply driven net |
| `make test` | unit tests, chip tests (`top_*`) and the model's C tests, under the main simulator |
| `make test-verilator` | the same simulator tests built with Verilator, one build per testbench and file list. Chip builds compile the core once, as a hierarchical block |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test. A run cut off at its wall-clock limit counts as a survivor |
| `make coverage` | the test-verilator runs, then line, branch, cover-point and covergroup coverage (outside CI, see known issues) |
| `make synth` | hierarchical synthesis of the full-size chip and timing of every block (outside CI) |
| `make netlist-test` | TMR flops and upsets in synthesized netlists, and chip scenarios on a 16 x 16 chip netlist (outside CI) |
| `make equiv` | equivalence of each synthesized block with its RTL (outside CI) |
| `make targets` | the requirement target runs on the full matrix, one at a time, then `make targets-report`, which fails on a missing or unreadable figure (outside CI, see known issues). `TARGET_SIM=verilator` runs them as a Verilator build with the core and column as hierarchical blocks |
| `make model` | the Murphi protocol models in `dv/protocol/` (outside CI) |

`make test T=NAME` runs one test, and `make test-list` lists them. The tools
behind each step, and their versions, are in [tools/README.rst](tools/README.rst).

The repository holds `rtl/` (packages, common cells, macro models, matrix,
periphery, top, with `.f` file lists named from the repository root), `dv/`
(testbenches, the C reference model and stream decoder, test cases, formal
harnesses, mutants, netlist tests, target runs and protocol models), `doc/`,
`syn/` (synthesis block list, constraints and elaboration cell declarations)
and `sw/include/nd_regs.h`, the register header.

## Measured results

The requirements' targets are measured on the full matrix over 1,000
triggers. Those runs have not been made yet (see known issues), so the target
figures below come from a stand-in of 6 of the 50 core columns (384 x 48
pixels) with one lane paced to the full chip's load per lane and 300
triggers. They are indications, not target results.

| Figure | Value | Measured by |
| --- | --- | --- |
| hits lost to region overflow, stand-in, 3 GHz/cm2, L = 500, seeds 1, 2, 3 | 0.130, 0.150, 0.139 % (target below 0.5 % on the full matrix) | `make target-run/proxy_1`, `proxy_2`, `proxy_3` |
| rejected triggers, same runs | none (target none) | same |
| trigger arrival to last data frame, 99th percentile, same runs | 4.42, 5.55, 4.20 us (target 10 us) | same |
| tree map bits against raw 16-bit maps, same runs | 58.6, 58.2, 58.2 % (target at most 65 %) | same |
| same with raw maps, seed 1 | 99th percentile 10.47 us, no rejection | `make target-run/raw_proxy_1` |
| tree against raw, vertical line clusters, seed 1 | 68.8 % | `make target-run/line_proxy_1` |
| peak occupancy, stand-in runs | trigger table 4 of 32, EoC buffer 21, core queue 9, payload buffer 92 of 1,024 | `make target-run/proxy_1` to `proxy_3` |
| full matrix, a hit over threshold at its latency's end, 47 events | passes, 22,627 checks, 44 minutes, 8.5 GB | `make target-run/hit_over_latency` |
| tree map bits against raw, random clusters, encoder alone | 56.9 to 58.1 % | `make test T=encoder_packer` |
| address bits per quarter-core record, random clusters | about 9.2 | `make test T=encoder_packer` |
| close of a tag to its done marker, empty 48-core column | 53 to 54 cycles (specified under 100) | `make test T=column` |
| event builder cycles per event, 250 region records | 244 to 261 of 480 available at 1 MHz | `make test T=event_builder` |
| hits lost, 384 x 16, 3 GHz/cm2, three seeds | none of about 24,000 | `make test T=top_full_height` |
| hits lost, 384 x 16, 6 GHz/cm2, L = 500, one seed | 3.1 % | `make test T=top_full_height_counters` |

Synthesis, before layout, at 2,083 ps, setup at the slow corner (WC) and
hold at the fast corner (BC). The core is synthesized once, the column once
with the core as a timing model, then the matrix, the periphery and the top.
Each block row is one instance, and the chip row sums every instance. The
timer uses no wire parasitics, while synthesis's own estimate adds wires by
fan-out.

| Block | Instances | Cells | Area (um2) | Setup WC, timer (ps) | Setup WC, synthesis estimate (ps) | Hold BC, timer (ps) | Measured by |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| core | 2,400 | 35,936 | 4,917 | +252.5 | +25 | -44.5 | `make synth` |
| column, own logic | 50 | 7,833 | 1,244 | +465.5 | +374 | -52.1 | `make synth` |
| matrix, own logic | 1 | 8,383 | 1,215 | +296.8 | -10 | -58.6 | `make synth` |
| periphery | 1 | 57,851 | 12,495 | +4.0 | -23 | -46.6 | `make synth` |
| whole chip, assembled | 1 | 86.7 M (14.5 M registers) | 11.88 mm2 | +294.1 | -556 (top level) | -20.8 | `make synth` |

The table is from the RTL before the core's readback store and the event
builder's timeout fixes. Rerun alone after them, the core block gave 37,603
cells, 5,098 um2, +392.2 ps by the timer and +8.1 ps by the estimate, and the
periphery (with the builder fixes, before the readback drop count) 59,681
cells, 12,766 um2, +12.9 ps and -16 ps. The matrix, the top and the chip row
were not rerun.

The twelve-cycle broadcast exception reaches all 4,720 region registers of
the core and nothing else, and the paths from the slot advances into the
region state keep one cycle. The core's two clock gates are enabled by the
crossing strobe and by the core's pending work and chain state.

| Figure | Value | Measured by |
| --- | --- | --- |
| triplicated registers in the configuration block and periphery netlists | 15 registers, 171 bits, three flops each | `make netlist-test` |
| single-flop upsets in the configuration block netlist | 513 of 513 outvoted, repaired at the next edge and counted | `make netlist-test` |
| 16 x 16 chip netlist | 199,993 cells (35,020 registers), outputs known in reset and after it, four chip scenarios pass, 233 s for the whole target | `make netlist-test` |
| equivalence of the `make synth` netlists with their RTL, block by block with the blocks below as boxes | core, column, matrix, periphery and top all equivalent, 4 to 68 s each | `make equiv` |
| equivalence of the whole 16 x 16 chip netlist | equivalent with the checker's control rule off, 205 s | `make equiv` |
| formal, 9 tasks on two jobs | about 3 minutes on a quiet machine | `make formal` |
| line and branch coverage under Verilator, chip tests at 16 x 16 and 32 x 32 with `cells` and `column` | 98.8 % and 97.9 % (target 90 %), partial run | `make coverage` |

## Known issues

Tests that fail on the design as it stands are named in
`dv/known_failing.mk`. They run in every `make test`, their failures are
reported on a line of their own, and they do not fail the run.

- The requirements' targets have not been measured on the full matrix yet.
  `make targets` holds the runs (three seeds in tree mode, window four, raw
  maps, line clusters and five full-size stress cases), but at full size the
  simulator took 9 to 15 GB and ran at about 1.2 crossings a second on a
  shared machine, against about 44,000 crossings a seed. The first tree run
  was stopped by the out-of-memory killer after 13 minutes. Of the full-size
  runs only `hit_over_latency` has passed. A faster build (Verilator with the
  column as a hierarchical block and several threads) has not been tried.
- The 384 x 48 stand-in runs 300 triggers on one lane, and its event headers
  weigh more than the full chip's, so its figures are indications only. No
  run uses square clusters.
- Timing is met by the timer at every block and on the assembled chip, but
  the timer has no wires. Synthesis's own estimate with wires misses at the
  matrix (-10 ps), the periphery (-23 ps, -16 ps after the builder fixes, the event builder's path from the
  end-of-column items to its output register, which crosses the chip twice in
  one cycle) and the top level (-556 ps, not traced to a path). Two rounds of
  RTL fixes were made. Hold is negative before layout in every block (ideal
  clocks, 50 ps uncertainty). The RAM macro has one corner's library, used
  for both corners, and the core's timing model drops the broadcast
  multicycle, so above the core the broadcast is timed as one cycle.
- Layout (`make pnr`) is not built, so no routed netlist, router DRC or
  post-layout timing exists.
- `top_token_upset` fails. The run of timed-out events after the forced token
  loss, the resync and both counters are right, but the scenario needs
  `HITS_LOST` read exactly, and the model cannot tell whether the upset
  core's held slots overflowed before the resync freed them. The upset hits
  one fixed core and its holding flag only.
- `make coverage` is not part of `make ci`. A partial run (chip tests at
  16 x 16 and 32 x 32 with `cells` and `column`) gave 98.8 % of lines and
  97.9 % of branches, but 8 of 36 cover points and 4 of 121 covergroup bins
  were never hit (among them BCR or ECR with 32 entries held, and a builder
  timeout while a resync is pending). On a loaded machine the 32 x 32 chip
  build took an hour and the 64 x 64 one did not finish in 50 minutes.
  `top_hit_counters`, `top_random_mix_64`, the formal testbenches and most
  unit tests have not run under Verilator since the builds were shared.
- m25 (a pixel read sent to all rows) is waived as equivalent, and m31 holds
  the other waiver. The m25 proof (`dv/mutants/equivalence/README.rst`, rerun
  by `make mutants`) runs its matrix piece at 8 x 16 pixels and its column
  piece at 12 cores, the connections between its nine pieces were read, not
  proved, and it leaves out the assertions. It adds about 12 minutes to
  `make mutants` on a loaded machine.
- The gather proofs leave out resync, column disable and clock gating, and
  the event builder proofs use two columns with resync off. Column disable
  cannot be added to the gather proof alone, because without the resync that
  follows an enable change a slot for a tag the core skipped stays matched.
  The resync being applied within three crossings is not proved.
- A pixel or core counter read of a core in a disabled column is neither
  answered nor counted.
- The model accepts an unanswered matrix read as dropped in its core's
  readback store when four earlier reads of that core were answered after
  it, because it cannot see the store. The delay from a core's crossing edge
  to the `READBACK_DROPPED` count (16 cycles at most) comes from the column
  and matrix unit tests, not from the chip.
- `top_full_matrix`, the one full-size chip test in `make test`, takes about
  seven minutes and up to 12.5 GB, and starts from unknown values (X) rather
  than a random state. Each 384 x 16 chip test takes one to five minutes.
- The model's checks are loose in these places: core counter readbacks are
  compared by value only where every slot outcome of the core is known and
  no leading edge is near the read, and elsewhere as bounds; `COLUMN_RESYNCS`
  reads are compared only where every column timeout comes from a forced
  upset; a pixel or core counter read of a column may go unanswered from the
  read to a possible resync of that column; `READBACK_DROPPED` is checked
  only before the first monitor clear; and a hit within two symbol periods
  after a write that masks its pixel is optional.
- The reset sweep keeps the strobe grid fixed, so a strobe falls in the
  first cycle after the internal reset only for one offset. Lock changes one
  or two cycles before a strobe are not driven, and no trigger names a
  crossing before the first strobe after a reset.
- Verilator cannot lint the full 384 x 400 matrix in 24 GiB, so it lints
  `nd_top` at 48 x 48 pixels and a full-height column. slang reads the full
  size. Elaboration's search for races at clocks and gates runs out of work
  above about 100 x 100 pixels, so it completes at 96 x 96 only.
- The 16 x 16 chip netlist is proved equal to its RTL only with the
  checker's control rule off, and `nd_ram_1rw`'s macro path, which no unit
  uses, assumes the macro keeps its read data through write and idle cycles.
- Rejection counts saturate at 65,535 per marker, and the stream packer
  stalls its input for a few cycles at every stream boundary.
- On a machine with two cores, `make ci` will take about four times as long
  as on eight.
