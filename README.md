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

Each feature below runs in at least one passing test of `make test`.

- Region buffers with leading-edge detection, eight slots per 2x2 region, ToT
  counting to 15, masking, digital injection and overflow counting.
- Trigger latency of 16 to 1,000 crossings and windows of one to four
  crossings, a 32-entry trigger table with extended tags and BCID per trigger,
  rejection markers for a full table and for settling after a latency change.
- Core gather by tag with pending slot updates, token-ordered column chains
  with a done marker for every tag, credited end-of-column buffers.
- Event builder merging the columns per tag, with column timeouts, late
  discards and column resync.
- Tree-coded or raw 16-bit quarter-core maps, ToT on or off, run-time prefix
  table, compressed column and row addresses, modes sampled per event.
- Streams of 1 to 255 events, each decodable on its own, on 1, 2 or 4
  scrambled lanes with service frames (register readback and monitor
  counters) and idle frames, per-lane backpressure.
- Command symbols with a CRC-4 check field, register write and read with chip
  ID and broadcast, BCR and ECR under traffic, calibration injection with row
  and column masks, self-triggering on the hit-OR.
- Triplicated global registers with voting and refresh, per-core hit
  counters, 20 monitor counters.

The specification is [doc/interface.rst](doc/interface.rst), and the review
of the plan is [doc/design_review.rst](doc/design_review.rst).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs lint, elaboration, the formal proofs, the mutation test and every
registered test. On an idle machine with eight cores it took about 20 minutes
(89 simulator and C test runs passed, one known failing). The individual targets:

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint/` |
| `make elab` | synthesis elaboration of `nd_top` at full size with the chip rules: no latch but the clock gates, no loop, no undriven or multiply driven net |
| `make test` | unit tests, chip tests (`top_*`) and the model's C tests, under the main simulator |
| `make test-verilator` | the same simulator tests built with Verilator |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the mutation table `dv/mutants/mutants.tsv`, each fault applied to a copy of the RTL |
| `make model` | the Murphi protocol models in `dv/protocol/` (outside CI) |
| `make coverage` | line, branch and cover-point coverage under Verilator (outside CI, see known issues) |

`make test T=NAME` runs one test, and `make test-list` lists them. The tools
behind each step, and their versions, are in [tools/README.rst](tools/README.rst).

The repository holds `rtl/` (packages, common cells, matrix, periphery, top,
with `.f` file lists named from the repository root), `dv/` (testbenches, the
C reference model and stream decoder, test cases, formal harnesses, mutants
and protocol models), `doc/`, `syn/` (constraints and elaboration cell
declarations) and `sw/include/nd_regs.h`, the register header.

## Measured results

| Figure | Value | Measured by |
| --- | --- | --- |
| tree map bits against raw 16-bit maps, random clusters | 56.9 to 58.1 % (target at most 65 %) | `make test T=encoder_packer` |
| tree map bits against raw, column-long line clusters | 88 to 91 % | `make test T=encoder_packer` |
| address bits per quarter-core record, random clusters | about 9.2 | `make test T=encoder_packer` |
| close of a tag to its done marker, empty 48-core column | 53 to 54 cycles (specified under 100) | `make test T=column` |
| event builder cycles per event, 250 region records | 244 to 261 of 480 available at 1 MHz | `make test T=event_builder` |

These are unit-level figures. The requirements' targets on the full matrix
over 1,000 triggers are not measured yet (see below).

## Known issues

Tests that fail on the design as it stands are named in
`dv/known_failing.mk`. They run in every `make test`, their failures are
reported on a line of their own, and they do not fail the run.

- `top_readback_overflow` fails in the reference model, not in the chip. When
  two lanes choose a service frame close together, the chip pops the
  readback queue in the order the lanes chose their next frames, at the pull
  before, while the model expects the order in which the frames are taken.
- `top_full_matrix`, the one full-size (384 x 400) chip test, takes seven to
  nine minutes and 9 GB, far over the three minutes aimed at. It starts from
  unknown values (X) rather than a random state, because building the random
  start state of the full matrix did not finish in ten minutes.
- The requirements' targets (overflow loss under 0.5 %, no rejection and 99 %
  of events out within 10 us at 3 GHz/cm2 and 1 MHz, tree maps at most 65 % of
  raw on the full chip) have no measuring run yet: a full-matrix run of
  1,000 triggers would take hours at the speed of `top_full_matrix`. The tree
  ratio above comes from the encoder's own test.
- Line and branch coverage (90 % of the RTL) is not measured yet, and
  `make coverage` is not part of `make ci`. The target builds every
  simulator test with Verilator's coverage counters, but a full run did not
  finish: its builds took over 22 minutes on a loaded machine, and under
  Verilator the chip tests fail where the main simulator passes (from a
  random start they stop on an assertion of a core queue, `nd_fifo`
  `out_held_until_ready_a`). Verilator checks `disable iff` only at ticks of
  the assertion's own clock, so a check begun on a gated core clock at the
  first power-up edge can outlive the reset. The testbench's discriminator
  drive lost hits under Verilator too, which is fixed, but the chip tests
  have not been rerun under Verilator since. The unit tests run clean under
  Verilator.
- Resets and lock changes are driven at fixed phases of the symbol period
  only, so a reset released at every phase (the crossing alignment) is not
  yet tested. `trim_o` is not checked by any chip test.
- Verilator cannot lint the full 384 x 400 matrix in 24 GiB (it was killed),
  so it lints `nd_top` at 48 x 48 pixels and a full-height column. slang reads
  the full size.
- Elaboration at full size completes every rule but its search for races at
  clocks and gates, which runs out of work above about 100 x 100 pixels. That
  search completes on `nd_top` at 96 x 96, which `make elab` also runs.
- A column resync cannot tell "no tag from the restart tag has closed" from
  "all 32 have closed", because both look alike on the broadcast word. The
  core assumes the first, so a resync with a full table of closed tags would
  not replay them. No test covers it.
- No chip-level test disables a column in mid-traffic or forces the loss of a
  token. Both are covered at unit level only (`event_builder`, `column`).
- `inject_o` is decoded from the broadcast word without a register, so it may
  glitch when the word changes.
- A core holds one waiting readback. A second read of the same core that
  arrives while the first waits under long backpressure is dropped without
  being counted.
- Rejection counts saturate at 65,535 per marker.
- The stream packer stalls its input for a few cycles at every stream
  boundary.
- Two of the 30 mutants are not killed. m25 (a pixel read sent to all rows)
  survives `top_pixel_readback` and is likely equivalent, because a core
  ignores the all-rows bit of a read, but it has no proof. m17 (the stored and
  lost sums skip the last column of a group) runs `top_hit_counters` past its
  time limit, which is not a kill. Both are named in `dv/known_failing.mk`.
- Core counter readbacks are compared by address only, not by value.
- The event builder proofs are bounded (depths 14 and 20), and the trigger
  table's occupancy count is not proved.
- Synthesis, layout, timing and equivalence (`make synth`, `make pnr`) are
  not built yet, and no netlist test has run, so the triplicated registers'
  survival through synthesis is checked in RTL only.
- On a machine with two cores, `make ci` will take about four times as long
  as on eight.
