Implementation
==============

The chip is built for ASAP7 at 480 MHz (2,083 ps). Synthesis runs block by
block on the full-size chip, the core and the periphery are laid out through
the OpenROAD flow, and every synthesized block and routed netlist is proved
equivalent to its RTL. The tools are named, with their notes, in the
document "Tools" in ``tools/``.

Floorplan
---------

The matrix is 20.0 mm wide (50 core columns of 400 um) and 19.2 mm tall (48
cores of 400 um). The periphery is a strip under it as wide as the chip, with
the trigger unit and the registers in the middle and the foot of each column
at its own position. No single-cycle path runs more than about 2 mm, that is
five columns along the periphery (``HopColumns``) or five cores up a column
(``HopCores``). Every link but the column links is padded to its full-size
depth, so reduced matrices keep the chip's timing.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Link
     - Where the registers are
     - Depth
   * - crossing strobe, broadcast word, column enables
     - trigger unit, then ``nd_floor_fanout`` in ``nd_periphery`` (a chain to each side, a register at every column foot), then one hop per group of five cores in ``nd_column``
     - 1 + 5 + 9, then the core's own copy
   * - reset release
     - ``nd_reset_sync``, then the same hops as the broadcast, and 14 local registers for the periphery units
     - 2 + 14
   * - crossing sums (stored, lost, dropped hits), dropped-read count, hit-OR
     - one stage per group of five cores in ``nd_column`` (padded to 10), then ``nd_floor_sum`` in ``nd_periphery``
     - 1 + 10 + 6
   * - hits dropped by an end-of-column flush
     - the same ``nd_floor_sum``, as a sum of its own
     - 6
   * - column link items and credits
     - ``nd_column_link`` beside the event builder, one register per hop from the column foot
     - 1 to 5 hops each way, by the column's distance from the middle (not padded)

The core's word copy is the only start point of the twelve-cycle multicycle
into its region registers (``syn/constraints/nd_core.sdc``). The hop and pad
registers hold equal values in many places, so the constraints keep synthesis
from joining them. Padding every core group and column foot to full depth
costs about 54 word-wide registers per column (78 bits of word, strobe and
enable) and the periphery's foot pads, about 230,000 flops in the chip.
Padding only the strobe would save most of them, but the word would then no
longer travel with its strobe.

Synthesis
---------

``make synth`` synthesizes the core once, the column with the core as a
timing model, the matrix with the column as a box, the periphery whole, and
the top with the matrix as a box and the periphery as a timing model
(``syn/blocks.mk``). The timer takes each block's netlist with the blocks it
places as timing models, sets up at the slow corner (WC) and hold at the fast
corner (BC), and uses no wire parasitics, while synthesis's own estimate adds
wires by fan-out. The column's model is written with its cores left out, so
above the column the pixel ports are timed only by the core's and the
column's own budgets. The run below took 7 minutes 16 seconds on two jobs,
and no step passed 5.1 GB.

.. list-table::
   :header-rows: 1

   * - Block
     - Instances
     - Cells
     - Registers
     - Area (um2)
     - Setup WC, timer (ps)
     - Setup WC, estimate (ps)
     - Hold BC, timer (ps)
     - Synthesis CPU, memory
     - Timing wall, memory
     - Measured by
   * - core
     - 2,400
     - 39,672
     - 6,324
     - 5,433.0
     - +83.0
     - +1
     - -58.6
     - 23 s, 0.21 GB
     - 61 s, 0.51 GB
     - ``make synth``
   * - column, own logic
     - 50
     - 13,118
     - 5,030
     - 2,537.2
     - +439.1
     - +351
     - -57.6
     - 6 s, 0.24 GB
     - 2 s, 0.34 GB
     - ``make synth``
   * - matrix, own logic
     - 1
     - 2
     - 0
     - 0.1
     - +769.9
     - no logic on a timed path
     - -57.6
     - 65 s, 3.55 GB
     - 31 s, 3.44 GB
     - ``make synth``
   * - periphery
     - 1
     - 359,561
     - 91,898
     - 57,773.0
     - +133.8
     - +105
     - -58.6
     - 145 s, 0.98 GB
     - 173 s, 1.85 GB
     - ``make synth``
   * - top, own logic
     - 1
     - 8
     - 2
     - 1.1
     - +393.5
     - +100
     - -23.9
     - 105 s, 4.35 GB
     - 55 s, 4.90 GB
     - ``make synth``
   * - whole chip, assembled
     - 1
     - 96.2 M
     - 15.5 M
     - 13.22 mm2
     - +393.5
     -
     - -23.9
     -
     -
     - ``make synth``

Every block meets 480 MHz by the timer and by the estimate, the core by only
1 ps in the estimate. The chip's row is the top's timing, which holds the
top, the matrix and the periphery as netlists and the columns as models.
Hold is negative everywhere before layout (ideal clocks, 50 ps uncertainty)
and is repaired in layout. The worst setup paths by the timer, which the
path reports of synthesis (``*_synth_paths.rpt``) also begin with:

=========  ===========================================================================
Block      Worst path
=========  ===========================================================================
core       the crossing strobe input into the drop count (``drop_pending_q``)
column     a core's dropped-hit output into the group sum (``stage_hits_dropped_q``)
periphery  the dropped-hit sum inputs into the sum tree, with the 40 % port budget
top        the lane ready inputs into the lane framers
=========  ===========================================================================

The drop counts cost the core about 5 % of its cells and 6 % of its area.
The top reads the periphery's timing model in synthesis, because as a box
without a model the periphery's reset input was taken for a reset net of
unknown fan-out and loaded with about 3 pF.

The twelve-cycle broadcast exception starts only at the core's word-copy
registers, which load once per crossing, and ends only at its region
registers (``multicycle.rpt`` of the core's timing lists both). Of the 79
copy registers (78 bits of the word and the column enable), 69 start relaxed
paths, and all 4,816 region registers end one, the latest arriving at
1,163.5 ps. The other ten bits (the inject width and the close fields) start
none. The arriving word, the slot advances and the pixel inputs reach the
region state and the analog pulse registers in one cycle, and the paths from
the slot advances have at most 2,020.1 ps required. The core's two clock
gates are enabled by the crossing strobe and by the core's pending work and
chain state.

What synthesis does not time:

- In the top's synthesis the matrix is a box without a model, whose port
  times the estimate guesses (outputs from 0.4 of the period, inputs due at
  0.6).
- The core's model drops the broadcast multicycle, so above the core the
  broadcast is timed as one cycle, which is pessimistic.
- The periphery's estimate places every port at the block's edge by fan-out,
  not at the column feet, so the 2 mm spacing of the link and tree stages is
  timed only by layout. Synthesis leaves to layout the buffers of two sum tree
  nets that drive 280 register inputs each.
- The RAM macro has one corner's library, used for both corners.
- The reset synchronizer's output and the release registers drive only
  asynchronous clears, and their paths are not timed before placement. The
  synchronizer's output reaches the release registers of all 50 column feet,
  which only a layout of the chip can time.

Layout
------

``make pnr`` takes the netlists of ``make synth`` through the OpenROAD flow on
ASAP7 at 2,083 ps. Timing is repaired at both corners after the clock tree,
and setup and hold are checked at WC and BC after routing, with parasitics
extracted from the routed wires. The settings are in ``syn/layout/``.

The core is laid out in a die of its own 400 um footprint. The column chain
enters at the top edge and leaves at the bottom, where the broadcast,
enables, sums, clock and reset also are, and the pixel ports are on the two
sides.

The periphery is laid out at its full width of 50 columns in a die of
20,000 x 300 um at a placement density of 0.5, so the flow times its long
wires. Its chip side (clock, reset, chip ID, command and lanes) is on the
bottom edge and its matrix side on the top edge. Each column's slice of a
per-column port lies within 100 um of that column's foot at
x = (c + 0.5) x 400 um, and the broadcast, readback and sum ports lie in the
200 um gap at the middle of the edge. ``syn/layout/nd_periphery_pins.tcl``
finds these groups from the port names (a matrix port whose width is a
multiple of the column count is split by column), so the placement follows
the ports when they change. The 16 register file macros of the payload
buffer are placed with 15 um kept free at their sides, because each macro has
its 200 pins on one edge. Before global placement
``syn/layout/nd_periphery_stages.tcl`` fixes the registers of the column
links, the fanout, enable and release pipes and the sum tree at their hops
along the die, because a chain of registers between two far points has the
same wire length wherever its stages sit and the placer otherwise bunches
them.

Every port has a maximum delay of 833 ps (40 % of the period) and a minimum
of 0 ps (the 16 x 16 chip's inputs 100 ps), and the core's position ports,
which are constants in the chip, have 0 ps. The delays count from the clock
at one of the block's own registers (``-reference_pin``), which stands for
the register on the far side of the port, so the clock tree's insertion
delay (about 400 ps in the core) is on both sides. Before placement the
clears of the registers are left out, because the reset nets still have their
full fan-out from synthesis. The layout's reset step
(``syn/layout/reset_timing.tcl``) removes that exception before the clock
tree, so recovery and removal are repaired and checked from there on. The
other exceptions are those of synthesis. After routing the layout's report
counts the ports that lack a delay (``check_setup``), and the table fails on
any, on a missing or unparsed figure, on negative slack, on a router DRC
violation and on an unrouted net.

In the table, cells and area leave out fill, decap and tap cells, and the
utilization is that area over the core area. The skew is the flow's
``report_clock_skew`` without the 50 ps uncertainty, between a register and
the enable check of a clock gate near the root of the tree. The worst hold
skew between two registers at BC was 24 ps. The power is the flow's estimate
with its default switching activity, which for 2,400 cores would give 13 W at
WC and says more about that activity than about the chip. The run time is
the sum of the flow's step times on two threads.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Clock skew WC / BC (ps)
     - Power WC / BC (mW)
     - Router DRC
     - Unrouted nets
     - Run time
     - Measured by
   * - ``nd_core``
     - 59,639
     - 6,627
     - 4.2 %
     - +102.0
     - +67.1
     - +651.0
     - +5.2
     - 262.3 / 131.5
     - 6.03 / 9.77
     - 0
     - 0 of 60,746
     - 4 min
     - ``make pnr/nd_core``

The core meets every target, and every port but the clock has its delay. It
has 19,967 cells more than after synthesis, mostly tie cells, hold buffers,
clock buffers and the buffers of timing repair.

The periphery (``make pnr/nd_periphery``) has not been routed. After its
placement and first repair its worst setup slack at WC was -50.0 ns, on the
unit reset output (``unit_rst_no``), which is driven straight from the reset
net of every periphery register, and -19.0 ns on the sum tree's chain. There
the chain stages sit 2 mm apart as planned, but each hop wire was left as one
segment with a single buffer at its driver, about 11 ns at WC. The repair
after the clock tree may mend such wires, and whether a 2 mm hop fits in one
cycle once routed is not known. Those later steps pass 6 GB and have not run.
Without the fixed stage registers the placer bunched them and one cycle of
the sum tree's chain ran about 10 mm.

The 16 x 16 chip (``make pnr/nd_top_16x16``, flat) has not been routed. The
router stops with DRC violations and unrouted nets at the 16 payload buffer
macros, most of them against the supply straps there. Each macro
(``fakeregfile_128x64``) has its 200 pins on one side edge, each 0.1 um from
its M4 blockage. With a 2 um halo 1,622 violations were left, and setup after
global routing missed by 4.5 ps at one macro pin. With 15 um beside each
macro 1,521 were left, and setup missed by 409 ps at the lane frame outputs.
Trials outside the settings, with the platform's supply strategy for macros
and the macros placed by hand on the M4 track grid, still left 1,412
violations, 1,021 of them between fixed shapes near the macros. A macro
whose pins the router can reach, or a placement of the macros that lets it,
is still to be found, and the periphery, which holds the same macros, can be
expected to meet the same problem.

What layout does not cover:

- Each block assumes that the far side of every port has its own clock
  insertion delay, so the skew between neighbouring cores, and between the
  periphery and the column bottoms, is not covered.
- The periphery die has no fill cells, so its GDS is not complete for a DRC
  of the wells.
- The router's DRC is the only layout check. Neither a DRC nor an LVS has
  been run on the GDS.
- The routed netlists come from the netlists of ``make synth``, which were
  synthesized with the synthesis constraints, not the layout's.

Equivalence
-----------

``make equiv`` proves each netlist of ``make synth`` equal to its RTL block by
block, with the blocks below as boxes, and each routed netlist of
``make pnr`` with the block as one piece. It depends on ``make pnr``, so it
runs any layout that is not built.

.. list-table::
   :header-rows: 1
   :widths: 45 40 15

   * - Proof
     - Result
     - Measured by
   * - ``make synth`` netlists of the core, column, matrix, periphery and top
     - all equivalent, 9 to 212 s each, the column and the periphery with the checker's control rule off
     - ``make equiv``
   * - whole 16 x 16 chip netlist
     - equivalent with the control rule off, 205 s, not rerun on this tree
     - ``make equiv``
   * - routed core netlist
     - equivalent, 37 s
     - ``make equiv``
   * - routed 16 x 16 chip netlist (``equiv/routed/nd_top_16x16``)
     - not run, as there is no routed netlist
     - ``make equiv``

The control rule is off where a flop that drives asynchronous clears (the
reset synchronizer's, or a stage of the reset release pipeline) has no
partner of its own in the reference, so glitches on those nets go unchecked.
``nd_ram_1rw``'s macro path, which no unit uses, assumes the macro keeps its
read data through write and idle cycles.
