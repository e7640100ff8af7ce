Verification
============

Every test runs under the main simulator in ``make test``, and most of them
also under Verilator in ``make test-verilator``, which gives line, branch and
cover-point coverage. The expected values come from a C reference model that
knows the specification but not the RTL, and a stream decoder of our own
reads back everything the lanes send. Formal proofs, planted bugs and
protocol models check what random simulation finds least easily.

Testbench
---------

The chip testbench (``dv/tb/tb_top.sv``) drives ``nd_top`` through models of
the command deserializer, the pixel front ends and the serializer, and reports
every symbol, discriminator change, lock change, taken lane frame and rise
and fall of ``inject_o`` (with its phase) to the reference model over DPI. A chip test is a scenario in
``dv/tests/cases/`` run at one of the sizes of ``dv/top/chip/`` (16 x 16,
32 x 32, 64 x 64, 384 x 16, 16 x 400 and the full 384 x 400). The stimulus
generator (``dv/tb/nd_stim.c``) draws hits, clusters and triggers from the
scenario's rates. Each test registers its seeds, arguments and time limit in
its ``test.mk``, and a run passes only when the simulator exits 0 and the
log holds ``TEST PASSED``.

The chip tests start the design from a random two-state value and let the
reset synchronizer fill with ones before reset is asserted with a real
falling edge, with assertions off until then. ``top_full_matrix`` starts from
X instead. The covergroups of ``dv/tb/tb_cover.sv`` hold the test plan's
crosses (lane count by output mode, window by latency at 16 and 1,000, table
occupancy against BCR and ECR, builder timeout against resync, every
prefix-table entry), sampled only after the first reset.

The floorplan pipelines are padded to their full-size depth, but a column
link's depth follows the column's distance from the middle of the periphery.
Every column of a matrix up to ten core columns wide has a one-hop link, so
the reduced chip tests run every link at its shortest. Deeper links run in the column test
(five hops), the matrix test (two to five), the matrix sums test and
``top_far_column_resync``, which runs all 50 core columns at 16 rows.

The front ends drive ``disc_i`` cycle by cycle. A hit without a phase rises
and falls at phase 0, as before the fine time existed, and costs one write of
the discriminator vector a crossing. A hit or pulse with a phase (``hit``,
``hit_box`` and ``hit_all`` take one, ``pulse`` gives a pulse of so many
cycles, and ``random_phase`` draws one for every random hit) is driven in its
own cycle and reported to the model with ``nd_model_disc_phase``. The
selection comes from bit 7 of the pixel bytes (``pixel_all``, ``pixel``, or
``fine_fraction`` at random), and ``fine_time``, ``cal_fine_phase`` and
``sweep_fine_time`` set the output mode and the injection phase.

The unit tests in ``dv/unit/`` each drive one block against a model of their
own. Among them, the core test piles pixel reads of one core up behind a held
output and releases it at each of 24 cycle offsets, so a read reaches the
readback store in the cycle it sends an earlier one. It also deselects the
only selected pixel of a core while its slot is held, which stops the core's
capture clock, and selects it again while a later hit holds that slot. The
``config`` test checks the register block against the register table,
``ram_models`` and ``ram_models_unknown`` test the RAM macro models with write
masks, separate clocks and (in four states only) unknown controls, and
``regmap`` compares the register header, the register package and the
specification's tables of registers, monitor counters, readback sources and
``nd_top`` ports. A table or row of the specification that is missing or
cannot be read fails it.
The ``cells`` test checks the reset release cells (the depth of a release
pipe and of the column release at 50 columns, a pipe that carries its
release, and an asynchronous reset of all of them), and the ``matrix_sums``
test times every crossing sum at the trigger unit's input against the
specification's 18 cycles. The chip tests check the release edge at the
lane valids.

The credit count of each column link (column credits, foot register, item
pipe, far buffer, owed credits and credit pipe) is checked in ``nd_top`` and
in the column and matrix tests through hierarchical names, so a block built on
its own does not check it. The chip assertion that every unit leaves reset in
one cycle reads one core reset per column, and each column asserts that its
groups and its foot leave reset together.

Reference model and decoder
---------------------------

The model (``dv/model/``) follows the chip crossing by crossing. Its core
(``nd_model.c``) decodes the command symbols and follows the registers, the
pixel configuration, the leading edges and the region slots. The decoder
(``nd_decoder.c``) descrambles each lane frame and turns the payloads into
streams, events and markers, and the scoreboard (``nd_scoreboard.c``)
compares every decoded item with the model's triggers, hits and registers.
After the high-occupancy chip tests every core's stored and lost counters are
read, and the model checks each core: hits offered equal stored plus lost, a
hit seen in an event is counted stored, and a hit missing from an event whose
window holds it is counted lost. The model and decoder have C tests of their own
(``model_reference`` and ``model_decoder``).

The scoreboard walks the triggers in table order against the decoded events and
markers. A marker must start at the L1ID of the first trigger not yet
accounted for, and its count must not run past the triggers that are left.
Behind a marker whose count is 65,535 the run may go on unmarked, so the
triggers up to the next item's own go into that marker's run, and so does the
rest of the run when no item follows. The model's own tests pin marker L1IDs
after an ECR behind an accepted event, with an ECR inside a run, for settling
and for a full table, for self triggers with an ECR in their arrival crossing
and in the crossings either side of it or at a lock regain, and for a run of
65,540 rejections.
The cover point ``rejection_after_ecr_c`` of ``nd_trigger_table`` marks a
rejection that joins a waiting event with an ECR between them.

Pixel configuration follows the specification's section "Pixel configuration
timing". A pixel write applies from the broadcast word two crossings after
its last symbol, or three when that word carries an injection, and a column
enable write from two crossings after its last symbol. After reset the pixels
first sample two crossings after the first strobe. ``top_pixel_mask_timing``
fires a pixel of a masked pair in every crossing around a mask write and
around the write that takes the mask off.

Where a quantity is not seen at the chip's ports, the model's check is loose:

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Check
     - Where it is loose
     - Why
   * - hits of a region that may have been full
     - an edge's hit is required where fewer than eight slots can be held in its crossing, and must be missing where eight surely are. In between it may be missing, and when it is there it must carry its ToT. Where an event holds fewer hits of a pixel than the pixel has edges in the window, the ToTs show which edges were kept if they differ. If they do not, the event still shows how many were kept. In runs with no column timeout or enable change, every other event that selects the same edges must then hold as many of their hits, and the core's lost counter must count the rest, for edges that are the only ones of their region in their crossing
     - a selected slot is held at least until the tag of its last trigger closes and is free once the event that carries its hits has left, and its readout in between is not seen
   * - core stored and lost counters
     - compared by value only where every slot outcome of the core is known and no leading edge is near the read, elsewhere as bounds
     - a slot that no trigger selects is never seen, so a full region is known only from the slot rule
   * - core dropped counters
     - 0 exactly where neither the core nor a core above it in its column missed an owed hit, elsewhere 0 to every possible miss of those cores
     - a record counts in the core that holds it, and one on the link or in the end-of-column buffer in ``HITS_DROPPED`` only, but where each record was at the resync is not seen
   * - ``HITS_DROPPED``
     - exact where every missed hit is surely stored and no timeout names its column, otherwise bounded, and before the last resync only bounded above
     - a dropped slot counts once however many tags of its run it still held, and in a column that timed out a missed hit may have been discarded late instead
   * - ``HITS_DROPPED`` plus ``LATE_DISCARDS``
     - bounded by the misses, exact with one tag a slot
     - as above
   * - ``COLUMN_RESYNCS``
     - compared only where every column timeout comes from a forced upset, or ``RESYNC_BOUND`` was 65535 before the first timeout
     - the owed time behind a timeout resync is not seen
   * - pixel and core counter reads of an enabled column
     - an unanswered read counts as dropped, but its count is required only once a later read of its core has come back, or from the crossing after which no resync can come
     - the time of a timeout resync is not seen, and which readbacks a resync reaches depends on the cycle
   * - unanswered matrix reads
     - taken as dropped in the core's readback store when four earlier reads of that core were answered after it
     - the store is not seen, and the delay to the ``READBACK_DROPPED`` count (16 cycles at most) is timed at the lanes by ``top_disabled_read_timing``
   * - unanswered register reads
     - taken as dropped only when a later register readback leaves ahead of it, so the scenarios end with answered reads
     - a read dropped after the last register readback leaves no trace at the ports
   * - ``READBACK_DROPPED``
     - checked only before the first monitor clear
     - the model does not place the clear against the counts within a crossing
   * - slots matched while their column is off
     - held until the enable of the column
     - whether the cores of a disabled column gather and send is not specified
   * - matrix read drops and crossing sums in the monitor counters
     - counted within margins of several crossings, except in the timing tests below
     - the 19-cycle figures are finer than the crossings the model counts in
   * - monitor counters 0, 8 and 9
     - not predicted, only held to a scenario's floor
     - the model does not follow the encoder's intake or the stalls cycle by cycle
   * - ``TMR_CORRECTIONS``
     - exact in register reads, one count per upset, but a read in the crossing of an upset is not predicted
     - the model counts in crossings
   * - acceptance against the trigger table
     - a rejection is accepted as plausible when settling may have been in progress, 32 entries may have been held, or the trigger that last took the tag it would get may not have closed. An acceptance is an error while settling surely goes on or while that trigger surely has not closed. A close is placed at ``t + W - 1 + D_DEC`` to within two crossings, and an apply at one crossing before the last close of a trigger accepted before the write at the earliest, and at two after that close or the last event at the latest
     - the table's entries and open tags are not seen, and a close and a register write are placed only to their crossing
   * - triggers behind a marker of count 65,535
     - taken as rejected up to the trigger of the next event, found by tag and L1ID, or of the next marker, found by its first L1ID, and to the end of the run when no item follows
     - the count saturates, and the rest of the run shows only in the L1ID of the next event
   * - trigger counters (received, accepted, both rejections, self triggers)
     - exact, except that a trigger or clear in the crossing a lane chose the monitor frame may count either way, a rejection that met both a held entry and settling may go to either counter, and a trigger cut off by a reset to any of the three
     - the testbench gives each take only its crossing, and the end of settling and the table's fill are known only to within a few crossings
   * - service frame positions
     - a lane that chooses a frame in the crossing of a ``SERVICE_RATIO`` write may load either value
     - the testbench gives each take only its crossing
   * - forwarding of an input's data payloads
     - either way for a payload received in the crossing of a lock change or the next, within a crossing of a ``MERGE_CONTROL`` write (at new-stream payloads), while the forward FIFO may hold 16 payloads, and from an ``OUTPUT_MODE`` write that changes ``source_field`` until a lane states the new layout. A payload that may have been in the FIFO when ``source_field`` turned off may be lost, and one received in the last 64 crossings of a run or reset period need not come out.
     - the testbench gives each input frame and each choice of a lane only its crossing, and the active ``source_field`` is seen only in the layout bits
   * - cut frames after a forwarded stream that ended at its end item
     - required only after a stop that the model is sure of (an error frame, a lock fall or a layout turned off, with ``source_field`` on throughout, or ``source_field`` turned off, which a lane shows by stating layout 0), and one that no stop owes is not reported
     - the decoder ignores a cut frame for a source with no open stream, and a stop near a lock change or a write is not seen to the cycle

In ``top_token_upset`` the model reads ``HITS_LOST`` exactly because it can
show that no region of the upset core filled. A timed-out tag's slots are
treated as held until a later event takes that column's done marker on time.
On some stimulus seeds a random hit fills a region, and the model then
refuses the read as unpredictable rather than mispredicting it, so the test
keeps the stimulus seed it was written on (``+stim_seed=928145094``). The
model takes an on-time done marker after a run of timeouts as proof that the
timed-out slots have left their cores. Whether a core whose token state was
cleared by a timeout resync can keep a slot matched for a tag it has passed
was not checked.

Chip scenarios
--------------

The feature table of the README names the chip tests of every feature. The
corner cases of the requirements each have a test of their own:

.. list-table::
   :header-rows: 1

   * - Corner case
     - Chip test
   * - A trigger at minimum latency in the crossing that frees a region's last slot
     - ``top_min_latency_last_slot``
   * - Timestamp wrap at 1,000-crossing latency
     - ``top_latency_1000_wrap``
   * - A hit still over threshold when its latency expires
     - ``top_hit_over_latency``
   * - Counter resets with 32 triggers outstanding
     - ``top_counter_resets_full``, ``top_table_full_resets``
   * - Every pixel injected, four-crossing windows, one lane
     - ``top_every_pixel_injected``

The fine time of arrival has tests of its own, each checked event by event by
the model, which follows every selected pixel cycle by cycle:

.. list-table::
   :header-rows: 1

   * - Case
     - Chip test
   * - A selected pixel rising in every window cycle 0 to 11, and digital injection at every fine phase 0 to 15
     - ``top_fine_window_cycles``, ``top_fine_injection_phases``, ``top_fine_every_pixel_injected``
   * - Pulses that rise and fall before the real rise, and a short pulse beside a real hit in one region
     - ``top_fine_short_pulses``
   * - Two to four selected pixels of one region at different cycles, selected beside unselected pixels
     - ``top_fine_region_pixels``
   * - W = 2 to 4 with hits in every crossing of the window and a pixel firing twice in it
     - ``top_fine_window_2``, ``top_fine_window_3``, ``top_fine_window_4``
   * - Resets at 16 offsets and lock regains with late strobes of 0 to 11 cycles, with selected probes
     - ``top_fine_reset_phase``, ``top_fine_lock_phase``
   * - ``fine_time`` switched under traffic in tree and raw mode, ToT on and off, on 1, 2 and 4 lanes
     - ``top_fine_mode_sweep``, ``top_fine_mode_change``
   * - ``fine_enable`` and mask written while a pixel is high or its slot is held, and resyncs with fine records on the link
     - ``top_fine_enable_writes``, ``top_fine_stuck_column``, ``top_fine_column_toggle``
   * - A pixel alone in its core with ``fine_enable``, written off while its slot waits and on again while it is high and a later slot is held, so the core's capture clock stops and starts again
     - ``top_fine_capture_restart``
   * - Random traffic on 64 x 64 with one pixel in 16 selected, and with every pixel selected at 2 GHz/cm2
     - ``top_fine_random_64_sparse``, ``top_fine_random_64_all``

The model's own C test ``model_fine`` works the rule through by hand (a rise
in every window cycle, rises and falls inside a window, late strobes of 2, 6
and 10 cycles, injection at every phase, the timing of a ``fine_enable``
write), and ``model_decoder`` decodes a hand-worked stream with the extended
header. After a reset every ``fine_enable`` is 0, so the probes that rise
across the first sampled crossings after a reset are unselected, and selected
probes follow once the bytes are written again.

Resets and lock
~~~~~~~~~~~~~~~

Resets are released at each of the 48 cycle offsets of a
symbol period and lock is dropped at 13 offsets with traffic running, and
probe hits check the crossing each trigger bit selects after each one
(``top_reset_phase_0``, ``top_reset_phase_24``, ``top_lock_phase``). The
strobe grid stays fixed, so a strobe falls in the first cycle after the
internal reset for one offset only. Lock changes one or two cycles before a
strobe are not driven, and no trigger names a crossing before the first strobe
after a reset. When a strobe returns one cycle early after a lock regain, the
trigger unit steps its stamp and BCID back by one, so for one cycle they are
one ahead. Nothing reads them in that cycle, which we checked by reading the
RTL, and no test looks at it.

Random traffic
~~~~~~~~~~~~~~

``top_full_height`` runs two full-height columns (384 x 16)
with lane stalls, a reset under traffic, BCR, ECR and a latency change, and
``top_mode_sweep`` sweeps every output mode, events per stream, latency and
window under traffic.

Resync
~~~~~~

``top_token_upset``, ``top_stuck_column``, ``top_column_toggle``,
``top_resync_full_table``, ``top_timeout_during_resync`` and
``top_column_disable`` drive column disables in mid-traffic, a column that
starves the builder through timeouts, late discards and resyncs, a resync with
a full table of closed tags, and a forced token loss in one core. After each,
every core's stored, lost and dropped counters are read. The model counts, for
every stored hit, the events it was owed and missed, and checks
``HITS_DROPPED`` in every monitor frame and read, the sum of ``HITS_DROPPED``
and ``LATE_DISCARDS`` once no further resync can come, and each core's dropped
counter against the misses of the core and the cores above it. The tests fail
when a counter is not seen after the last resync. ``top_column_disable`` also
reads cores in disabled columns, which must go unanswered and count
``READBACK_DROPPED``, and ``top_resync_readbacks`` reads cores of two columns
while their chains are full behind held lanes and then disables and enables
both, so every read must come back or be counted.
``top_all_columns_disabled`` sends triggers with every column disabled, so
each event is empty and is handed on before its tag closes. It then enables
the columns with ``BUILD_TIMEOUT`` at 100 and takes the same tags again with no
pixel firing, where no column-timeout token may come.
``top_columns_enabled_before_close`` sends one trigger between the DATA
symbols of the write that enables the columns again, so the resync of column
0 is applied before that trigger's tag closes, and then checks every hit of
random traffic in its events. ``top_columns_enabled_passed_slots`` does the
same after storing six hits just before the disable. Their stamps are decided
around the resync, so their slots are matched for tags before the restart
tag, and the model expects their hits in no later event and in
``HITS_DROPPED``.
``top_settle_columns_disabled`` writes ``TRIG_LATENCY`` with every column
disabled while an external trigger is open, so the latency is applied at that
trigger's close rather than when its event leaves, and sends a trigger in
every crossing around the end of the settling, before the columns are enabled
again for hits under the new latency. ``top_self_trigger_settle`` does the
same with self triggers at latency 300, which stay open about 300 crossings
after their events have left, and a ``TRIG_WINDOW`` write.
``top_self_trigger_open_tag`` makes 32 self triggers at latency 400, disables
every column so their events leave, enables the columns again and makes four
more, which find the table empty but the first trigger's tag still open and
must be rejected with a marker. In both self-trigger tests the rises come
from a pixel whose region is already full, so no stored hit waits for a tag
the builder passes. ``top_self_trigger_passed_slots`` lets the first eight
rises be stored, so their slots are decided after the enable and matched for
tags that the builder passed. The model expects none of those hits in a later
event and all eight in ``HITS_DROPPED``.
``top_self_trigger_resync_close`` disables and enables every column four
times while self triggers at latency 265 and window 4 are open. Each time,
the resync of a core column comes in the word that closes a passed tag and
decides a stamp with stored hits, for runs of one and two tags and with K at
0 and below 0. Those hits must be in no later event, also not in the events
of the triggers that take the same tags 32 triggers later.
``top_columns_enabled_at_close`` does the same with external triggers at
window 1. Each of twelve rounds takes one or two triggers with every column
disabled and enables the columns a few crossings later, at a different
offset, so that in five rounds the first resync's word closes the last
trigger's tag with K = 0 and decides its stored hits. The drop balance
checks ``HITS_DROPPED`` exactly. ``top_columns_enabled_open_tags`` takes two
to four triggers in one symbol at window 2, so the resync's word closes one
tag while a later one past the restart tag is still open (K = -1).
``top_columns_enabled_resync_wait`` enables a column of a 16 x 400 chip again
far behind the resyncs of other columns, so it waits over 100 crossings for
its own. The builder does not read it meanwhile, its cores stall on the full
link, and the closes go on. Only core column 49 is enabled at first, and its
hit-OR pixels make self triggers at latency 70 and window 4. Column 49 is
disabled, so the builder hands over the events of the open tags, and then
every column is enabled by four writes with ``COL_ENABLE_3`` second, which
leaves column 49 about 135 crossings behind. The hits it stored just before
the disable are decided in the wait, so its cores have records to fill the
link, and the open tags and the self triggers of column 0 close more than 32
tags before its resync. Each core then holds its count of closed tags not yet
gathered at 32 (``close_held_c``). In ``nd_core_ctrl``, ``close_held_only_in_resync_wait_a`` checks that a close is
held back only between a column's disable and the resync it gets once enabled
again, and ``outstanding_in_range_a`` that the count never passes 32. A slot
of such a column can still owe a tag that a new trigger has taken, which the
gather checker allows as long as the slot is never gathered for it.

A disabled column drops and counts its matched slots and core records at the
first crossing edge at which its cores see the disable, which comes no later
than the edge that applies the resync. A read in flight at a resync is
answered if its readback leaves the far buffer before the flush marker
arrives, and otherwise dropped and counted once, so no read is lost. The
column test checks the drops in the cores and the far buffer only in total.
The latency bounds of the specification's section "Matrix reads" are timed at
the lanes by the tests of the next section. The drop counts are checked by assertions and by the
``core``, ``column``, ``matrix_sums`` and chip tests, not by a proof.

Timing at the ports
~~~~~~~~~~~~~~~~~~~

A lane fixes the content of a service frame at the take before it, so monitor
frames can time a count to the cycle. With ``monitor_timing`` set, the
testbench descrambles every taken frame and times each ``HITS_STORED`` or
``READBACK_DROPPED`` frame by that take. Lanes are pulled about every one to
one and a half cycles, with every second frame a service frame, and
``hold = X Y LANES`` holds only some lanes, so the others keep sending monitor
frames while a column is held.

.. list-table::
   :header-rows: 1

   * - Figure
     - Chip test
     - Checked
   * - ``HITS_STORED`` counts a crossing 19 cycles after its edge
     - ``top_sum_count_timing``
     - every frame, with frames chosen in the count cycle and the cycle after
   * - a read of a disabled column counts within 16 cycles of its strobe
     - ``top_disabled_read_timing``
     - at the bound; the count showed 4 cycles after the strobe
   * - a read outside the matrix counts within 16 cycles of its strobe, and is never answered
     - ``top_reads_outside_16x16``, ``top_reads_outside_16x400``, ``top_reads_outside_384x16``
     - at the bound, with core columns and rows, pixel rows and pairs just past the matrix and at their largest values, between reads of real cores
   * - reads at a full store within 19 cycles of their edge, and disable drops within the resync's bound
     - ``top_store_full_timing``
     - as bounds, to the spacing of the monitor frames (2 to 15 cycles)
   * - self triggers at latency 16, and 15 applied as 16
     - ``top_self_trigger_min_latency``
     - every event
   * - a self trigger is made in the second crossing after its hit
     - ``top_self_trigger_ecr``
     - to the crossing, against ECRs one crossing before, at and after
   * - a ``TRIG_CONTROL`` write applies to hit-OR rises from ``s-1`` on, and after a switch-off external triggers stay ignored up to ``t + W - 3 + D_DEC``
     - ``top_self_trigger_switch``
     - to the symbol, with the last ignored and the first taken symbol on both sides of the bound, under hit-OR traffic, switched off twice and on once
   * - a self trigger takes a BCR or ECR of its arrival crossing, except when its hit-OR comes in phase 0 or in the long crossing before
     - ``top_self_trigger_resets``
     - every BCID and L1ID, with the command in crossings ``h-3`` to ``h+4`` and as the first symbol after regains 1, 2, 3 and 6 cycles late
   * - ``inject_o`` lasts from the crossing edge of ``f-1`` to that of ``f``, 12 + ``k`` cycles at the first edge on the new grid
     - ``top_injection_regain``
     - every pulse to the cycle, with ``f`` from ``s-1`` to ``s+2`` after regains 2 to 11 cycles late
   * - strobes at the release edge refused, and in the next cycle taken
     - ``top_reset_phase_24``, offsets 31 and 32
     - exactly

The model clamps an applied latency to 16 to 1,000 and gives a self trigger
the values of the last write before it. It places a self trigger in the
crossing that holds the cycle 18 cycles after the crossing edge of its
hit-OR, on the edges of a late strobe's grid, and gives it the BCR and ECR
of every earlier strobe and of that crossing's own, unless the hit-OR came
in phase 0. Without a BCR since reset, a self trigger's BCID is still checked
only by an offset learned from the first event. After a switch-off it drops
the external triggers of symbols up to ``t + W - 3 + D_DEC`` of the last
self trigger made before the switch, and counts them in
``IGNORED_TRIGGERS``. It times every ``inject_o`` pulse that the testbench
reports with its phases, from the cycle after the edge of ``f-1`` to the
edge of ``f``. The store-full, disable and resync bounds are checked only at
the spacing of the monitor frames. No scenario has an injection due across a
reset, so the check that ``inject_o`` stays low until the release has only
seen it low.

Far links
~~~~~~~~~

In ``top_far_column_resync`` the edge core column of a 16 x 400
chip, five link stages from the middle of the periphery, times out under a
zero build timeout and is disabled while its late records are on its link,
then enabled again, and later events on the same pixels must be exact. With
a window of one crossing every stored hit is owed to one event at most, so
``LATE_DISCARDS`` plus ``HITS_DROPPED`` must equal the owed hits missing from
their events.

The event builder lets several columns wait for their flush markers at once,
though in the chip only one waits. The ``event_builder`` unit test holds the
markers until two, three or four columns wait, lets them in in ack order, in
reverse order or in one cycle, and checks that the builder neither pops nor
passes a waiting column.

With every column disabled, an event leaves before its tag closes. The
``trigger_unit`` unit test hands such events over and releases their entries
at once, then takes every tag again. It checks that a close marks only a held
entry, that a latency write is applied only after the last close, and that a
self trigger, open for about L crossings, is rejected as table full while the
last trigger of its tag is open. The ``event_builder`` unit test enables
column 0 again while the builder waits on column 1 for a tag that has not
closed, so the restart tag lies ahead of the closes. The ``core`` unit test
restarts a column at such a tag and checks that the closes before it gather
nothing. Its case "slots matched for passed tags" runs at latency 40 and
window 2, so slots stored before the disable are decided after the restart
and matched for tags before it. It checks that each core counts their hits
as dropped in the crossing after each close, that a slot also selected by
the restart tag still comes out for it, and that no record of those slots
appears when their tags are taken again. Seven more cases apply a resync in
the word that closes tag C and decides a waiting slot whose run starts at C,
with K = -2, -1, 0 (twice) and 3 (twice, after timeouts), runs of one to
three tags, and once with the column disabled over the resync's edge. They
check that no record for C ever comes out, that the later tags are gathered
or passed, and that each core's dropped count at that edge is exact.

A rejection that joins an event still waiting for the encoder goes into the
marker written after that event. An ECR can come between the event and the
rejection, so the marker cannot start at the event's L1ID plus one. The
``trigger_unit`` unit test sends ECRs between a full table's last event and
its rejections, between an event and the settling rejections after a
latency write, and in the cycle of a rejection, both the first one of an
entry and a later one. The decoder gives an ECR as a symbol of its own, and
a symbol's triggers are offered in the four cycles after it, so an ECR from
the decoder never meets an external trigger. The testbench therefore drives
the same-cycle ECR off the symbol grid. Its model gives a trigger its L1ID
when the table takes it, checks every entry's ``reject_l1id``, and checks
that the marker after each event starts at the first rejected trigger that
followed it. The ``event_builder`` unit test clears its table model's L1ID
counter at random and checks every header and marker against the triggers in
order.

Register upsets
~~~~~~~~~~~~~~~

``top_tmr_upset`` flips one copy of a register at a time
under traffic, in eight of the fifteen registers and again later on another
copy in five of them, and the model checks the events, readbacks, register
reads and one ``TMR_CORRECTIONS`` count per upset. No upset falls in the
cycle of a write to its register. ``make netlist-test`` checks the voting on
the synthesized netlists.

No chip test fires an injection in the word of a pixel write, or puts a hit
next to a column enable write.

Rejection markers
~~~~~~~~~~~~~~~~~

A marker must start at the L1ID of the first rejected trigger of its run,
which the scoreboard checks against the model's trigger. These tests put an
ECR between an accepted trigger whose event still waits in the builder and
the first rejection after it, so the marker after that event starts at the
count from the ECR. They also put an ECR inside a run of rejections, which
keeps the L1ID of its first trigger. The external tests hold the lanes until
bursts of raw maps fill the payload buffer, so the builder stalls, and the
self-trigger tests keep their events waiting for tags that close about 250
crossings after the trigger.

.. list-table::
   :header-rows: 1

   * - Case
     - Chip test
   * - An ECR and a ``TRIG_LATENCY`` write after an accepted trigger whose event waits, then triggers rejected by settling, with a second ECR inside the run, and again with the ECR after the first rejections
     - ``top_ecr_settling_waiting``
   * - Single triggers and ECRs in turn until the table is full behind the stalled builder, and a table filled without ECRs with one ECR inside the run
     - ``top_ecr_table_full_waiting``
   * - 32 self triggers at latency 248 and W = 2 that fill the table, with an ECR in the crossing in which the first rejected one is made, between the last accepted and the first rejected, after three rejected, and in the crossing of the last accepted
     - ``top_self_trigger_ecr_full``
   * - Hit-OR rises two to four crossings apart that keep the table full of self triggers, so accepted triggers and runs of rejections alternate, with single and paired ECRs at random strobes
     - ``top_self_trigger_ecr_steady``

Module testbench
----------------

The merging of neighbor chips' streams is tested on a module of four chips
(``dv/module/``): a primary and three secondaries, each an ``nd_top`` of
16 x 16 pixels with its own front end, stimulus, chip ID and model instance,
all on one command stream. Each secondary's lane 0 goes through a link model
to one input of the primary. The serializer pulls at line rate with jitter of
its own, a scenario can hold any set of the primary's lanes for a span of
crossings (``hold``), the deserializer delivers each frame after a delay of its own per
link, and the link can put in sync header errors, bad block types and lock
drops. The model instances predict every chip's events. The decoder sorts the
primary's lanes by source and checks each chip's events on its own, and each
forwarded stream must be a run of consecutive payloads of its input. Streams are
matched to their input in arrival order on each lane rather than by stream
number, because the 4-bit numbers wrap and a disabled input lets any number of
streams pass.

The model also follows each input's forwarding payload by payload, with the
rules of the specification's sections "Forwarding" and "Merge control": the
new-stream payload at which the active enable and lane are taken and
forwarding starts, and the frame, lock fall, layout or ``source_field`` change
or full FIFO that stops it. Each data payload is thus forwarded, discarded
with a ``FORWARD_DISCARDS`` count, or dropped without one, and a payload that
leaves when the rules drop it, or goes missing when they forward it, is an
error. Each forwarded stream must also leave on the lane that its new-stream
payload found in ``MERGE_CONTROL``, and a stream that ended at its end item
must be followed on that lane by a cut frame when the model is sure that
forwarding stopped before the input's next data payload. The model also times
each lane's choices against the rules of the specification's section "Frames".
A lane may choose an idle frame or a data frame of the chip's own only when no
payload of an input forwarded on it is at the head of its forward FIFO, which a
payload reaches once it has been sorted and every earlier payload of its input
has been chosen. Once a cut frame is owed, its lane may choose only service
frames and cut frames until it chooses that one. Both allow two crossings after
the arrival, choice or stop that sets the rule going, because the
specification does not time these steps to the cycle. A lane that is not
pulled thus keeps its cut frame owed, while the input's later payloads leave
on the lane it moved to. Where the rules leave a choice that the
model cannot settle (see the loose places above), the lanes show which way it
went, and the prediction goes on from there. For example, a secondary that
sends streams 1 to 9 while its input is disabled, between forwarded streams 0
and 10, must have those nine streams dropped with no count. The first input
frame after a lock loss is taken as unused even when the link delivered no frame
while the lock was low, as the link model does.

Each module test reports the primary's lane loads and every chip's latency as
information. A 16 x 16 chip cannot reach the full chip's hit rate, so the
tests give each chip its share of a lane instead (latency 30, four-crossing
windows, ToT up to 4, triggers at 1 to 4 MHz). ``module_four_lanes_latency_100``
runs the four-lane scenario at latency 100, where 7.5 to 8.0 % of each chip's
hits find their region full (``make test T=module_four_lanes_latency_100``).
The C test ``model_merge``
checks the model's merging rules on hand-worked cases, each also with a
planted fault that must be reported, and the ``merge_rx`` unit test checks
one receiver against a reference of its own.

Coverage
--------

``make coverage`` runs the Verilator builds of every unit and formal
testbench and of the 16 x 16, 32 x 32 and 16 x 400 chip tests, then reports
line, branch, cover-point and covergroup coverage. It fails below 90 % of
lines or branches, on a cover point or bin that no run hits and that is not
excluded in ``dv/coverage/exclusions.tsv``, on an excluded point that is hit,
and on a failed run. The chip, column, matrix and matrix sums builds compile
the core once, as a hierarchical block.

It leaves out the 64 x 64, 384 x 16 and full-size chip tests and
``top_token_upset``, to keep CI short. The 64 x 64 and 384 x 16 tests pass in
``make test-verilator`` as block builds, but that target is not in CI, and
the full size does not fit in memory. ``top_token_upset`` needs a flat
32 x 32 build of its own, because the testbench forces a register inside a
core. Its run hit no point that another coverage run missed, which was
checked once by hand, so a later change could make it the only run to hit a
point without the report seeing it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - line and branch coverage, 145 runs
     - 99.7 % of lines, 99.7 % of branches (target 90 % each)
     - ``make coverage``
   * - cover points and bins
     - 54 of 55 cover points (``token_held_c`` excluded), 121 of 121 bins
     - ``make coverage``
   * - least-covered files, lines
     - ``nd_event_builder`` 98.3 %, ``nd_hitmap_encoder`` 98.9 %, ``nd_trigger_broadcast`` 99.1 %
     - ``make coverage``
   * - least-covered files, branches
     - ``nd_trigger_table`` 95.8 %, ``nd_trigger_broadcast`` 96.7 %, every other file 100 %
     - ``make coverage``

The exclusions, each with its reason in ``dv/coverage/exclusions.tsv``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Why
   * - ``token_held_c`` in ``nd_core_chain``
     - a core holds a token only after the end-of-tag entry before it has left its queue, so by the core's cycle timing the point cannot be hit. This is a reading, not a proof. Only runs that started from a random state and failed before their reset reached the cores have hit it
   * - unknown-control lines of the RAM models
     - Verilator is two-state, and ``ram_models_unknown`` checks them in the main simulator
   * - width-0 branch of ``nd_calibration``
     - the register block already takes a width of 0 as 1, which the ``config`` test checks
   * - reset-frame function of ``nd_framer_lane``
     - a constant function that only elaboration evaluates, and the framer test checks the first frame after every reset

``readback_follows_send_c`` of ``nd_core_chain`` is hit only by the core unit
test. A chip scenario with 127 queued reads of one core over three seeds did
not hit it, and whether it can be reached from the chip's ports is not
settled. BCR with the trigger table empty is hit only by
``top_counter_resets_empty``, and a resync applied while another column is
pending only by ``top_stuck_column`` seed 1.

Verilator's hierarchical blocks need two workarounds. The wrapper of a block
holds its coverage counters in a model that it deletes in a final block, so
the builds run a simulation loop of our own (``dv/tb/verilator_main.cpp``)
that writes the counters before the final blocks run. The wrapper also
evaluates a block once at time 0 on its own random clock and reset, so the
build edits it (``dv/mk/verilator_block_start.awk``) to evaluate a block
first at its first clocked update. That edit depends on the text of
Verilator 5.052's wrapper, a build whose wrapper differs fails, and the target
runs' Verilator build does not have it.

Verilator counts a line of a combinational block whose loop it unrolls only
in its evaluation at time 0 (126 lines, all of ``nd_framer_scrambler`` among
them), so these lines count as hit in any run, while their branches are
counted every cycle. Counts inside the core are up to 69 times lower with the
core as a block than flat, though the same points are hit. Verilator also
ignores the scope of ``$assertoff``, so in the Verilator run of
``top_token_upset`` every chip assertion is off from the upset until the
upset core's assertions are on again. The chip testbench draws its stimulus
seed from the simulator's own random numbers, so one seed runs different
traffic in the two simulators.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal/``, and every
property is unbounded. How to run them is described in the notes "Formal proofs"
in ``dv/formal/``.

.. list-table::
   :header-rows: 1
   :widths: 46 24 20 10

   * - Property
     - Harness
     - Engine
     - Result
   * - a leading edge takes only a free slot, at most one per crossing edge, only matched slots advance, and a gathered slot is matched
     - ``core_gather``, two regions
     - abc pdr
     - proved
   * - a slot is gathered at most once per tag, only for a tag of its run, and never missed at its tag's end
     - ``core_gather``, one region (two in ``make formal-long``)
     - smtbmc bitwuzla, k-induction
     - proved
   * - hand-overs leave in tag order, for held tags, each with its own records
     - ``event_builder``, 2 columns
     - smtbmc yices, k-induction
     - proved
   * - the marker after an event carries its entry's rejection count and ``reject_l1id``
     - ``event_builder``, 2 columns, free ``reject_l1id``
     - smtbmc yices, k-induction
     - proved
   * - a column's timeout item comes exactly after ``BUILD_TIMEOUT`` counted cycles (the first counted cycle with room after them), never earlier
     - ``event_builder``, any 16-bit ``BUILD_TIMEOUT``
     - smtbmc yices, k-induction
     - proved
   * - a closed tag's end item leaves within 2 x (``BUILD_TIMEOUT`` + 1) + 1 cycles when its columns stay empty
     - ``event_builder``, any 16-bit ``BUILD_TIMEOUT``
     - smtbmc yices, k-induction
     - proved
   * - a column is marked for resync only after more than ``RESYNC_BOUND`` x 64 owed cycles, and once it has owed (``RESYNC_BOUND`` + 1) x 64
     - ``builder_skip``, 2 columns, any ``RESYNC_BOUND`` but 65535
     - smtbmc yices, k-induction
     - proved
   * - the trigger table's occupancy count equals its valid entries
     - ``trigger_table``, 32 tags
     - smtbmc bitwuzla, k-induction
     - proved
   * - a tag shows closed exactly while its entry is held and its last trigger has closed, also when the close comes after the release, and a tag is taken again only after that close
     - ``trigger_table``, 32 tags
     - smtbmc bitwuzla, k-induction
     - proved
   * - an entry's ``reject_l1id`` is the L1ID of its first counted rejection, and the pending marker starts at the L1ID of the first trigger of its run, also with an ECR in the cycle of that trigger
     - ``trigger_table``, 32 tags
     - smtbmc bitwuzla, k-induction
     - proved
   * - the FIFO passes every item once and in order, and its flags match its count
     - ``fifo``, depth 2, 3 and 4
     - abc pdr
     - proved
   * - one input's forwarded payloads leave whole (payload, source and lane) in arrival order, each once or counted as discarded, and while the source field is on the head payload is offered unless a cut frame is offered on its own lane
     - ``merge_rx``, forward FIFO of 4, 8 and 16 payloads
     - smtbmc yices (4 and 8) and bitwuzla (16), k-induction
     - proved
   * - readback entries of one origin leave in queued order with their own data and origin, an entry is dropped only when the queue is full, and one waiting input is served in a cycle with no entry of the chip's own
     - ``readback_queue``, 16 entries
     - smtbmc bitwuzla, k-induction
     - proved
   * - a leading edge takes the lowest free slot, and slots move only from free to waiting, waiting to matched, and either to free
     - ``region_buffer``, 8 slots
     - abc pdr
     - proved
   * - a slot's fine values and stamp bits change only at its allocation, and a pixel without a leading edge, without ``fine_enable`` or after a short window gets no value
     - ``region_buffer``, 8 slots
     - abc pdr
     - proved

A harness instantiates the unit, drives its inputs from free variables
through small models of the neighbouring units, and states each property as
one clocked expression. Where a property is proved by induction, the harness
adds the invariants that make it inductive as further assertions, and every
one of them is proved too. Most harnesses also run in the simulator with
random stimulus (the ``formal_*`` tests), so every property and assumption is
checked as a concurrent assertion there as well.

Core gather
~~~~~~~~~~~

The harness puts live region buffers in the first one or two regions of a
core and leaves the other fourteen empty, so the gather engine, its pending
updates, the core queue and the chain stage are the real ones. Between
crossing edges, which a free input marks, the regions get a broadcast word
with no decision, close or flush. The trigger side is a model: tags are
accepted in order while fewer than 32 are held, close in order, a decision
names only accepted open tags, and a tag is held until the core writes its
end-of-tag entry. No pixel is selected, so the regions' fine inputs are tied
off and the records carry no value. One slot and one tag, picked by free
inputs, are watched. The harness marks the slot's occupant when a decision
gives it a run that holds the tag and when it is gathered for the tag.

The region buffer's harness checks the fine values on their own. Its fine
capture clock is the harness clock, and the cycle's forcing, the window cycle
and its valid flag are free inputs, so every cycle is both a crossing edge and
a one-cycle window. It proves that a slot's fine values and stamp bits change
only at its allocation, that an allocated slot holds the low stamp bits of its
edge, and that a pixel without a leading edge, without ``fine_enable`` or with
no valid window gets ``FineNone``. The values themselves (the window cycle of
each pixel's last rise) are checked in simulation by the core test, whose
model follows every pixel cycle by cycle. Fine values and stamp bits have no
reset, like the ToT values, so the first property holds from a slot's first
allocation on.

====================  =============================================================
Property              Meaning
====================  =============================================================
allocate_only_free_a  a leading edge takes only a slot free after this edge
one_allocation_a      at most one slot is allocated per crossing edge
advance_legal_a       the core advances only matched slots, never past their run
gather_matched_a      a slot is gathered only while it is matched
queue_room_a          nothing is pushed into a full core queue
gather_once_a         the watched slot is gathered for the watched tag at most once
                      per occupant
gather_decided_a      it is gathered for the tag only if its decision named the tag
gather_none_missed_a  when the tag's end-of-tag entry is written, an occupant
                      decided with it has been gathered for it
====================  =============================================================

The last three hold across the reuse of a tag 32 tags later, which no bounded
run of useful depth reaches, so the tags task proves them by induction at
k = 2. Its invariants say, among others, that a matched slot holds a run of
1 to 4 tags, that pending updates sit only on matched slots, that every live
run lies between the gather tag and the next tag to be accepted, that the
core's close and gather tags agree with the trigger model, and that the
watched slot owes the watched tag exactly while the tag is in its live run
(we call the live run what is left of a slot's run once its pending updates
are taken off). With resync tied off, two more say that the core never has a
tag to pass before a restart and that the count of tags it owes stays between
0 and 32 (``no_passed_tags_a``, ``outstanding_range_a``). Two faults planted
in copies of ``nd_core_ctrl``, a match that ignores the pending updates and a
scan that never sees slot 0, fail the invariants at steps 9 and 6.

The region buffer harness computes the leading edges, frees and decisions of
every slot itself and assumes only the core's rule that matched slots advance
by at most their count, which ``advance_legal_a`` proves against the real
core.

Event builder and skip unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event builder harness models the end-of-column buffers and the trigger
table. Each column presents the items of its tags in order, and every record
carries its own tag in ``core_row``, so the output can be checked against the
event it lands in. Column enables stay set and the resync bound is at its
maximum, so resync is outside these proofs (``no_resync_a`` checks that none
is requested). The order task proves at k = 2 that headers, end items,
markers, records and timeout items leave in event and column order, that no
record is lost or duplicated, and that only held tags are released. Its
invariants read the builder's two-entry output queue item by item. Copies of
the builder that put the wrong entry into a header, step the tag by two or
pop a record into a full queue fail the induction.

Every entry takes a free ``reject_l1id`` when it is accepted, and
``reject_marker_a`` checks that the item after an end item whose entry
counted a rejection is the marker with that entry's count and
``reject_l1id``. The invariants follow the owed marker through the output
queue and into the builder's own marker register. A copy of the builder that
writes the event's L1ID plus one into the marker fails the induction, and a
bounded run of that copy without the invariants fails ``reject_marker_a`` at
step 7.

The timeout and wait tasks count, per column, the cycles in which the builder
waits on it with nothing for it, the tag has closed and the output is not
stalled. ``timeout_not_early_a`` and ``timeout_on_time_a`` pin the timeout
item to the first counted cycle with room after ``BUILD_TIMEOUT`` counted
ones, and ``end_within_bound_a`` bounds the end item. A harness with the
bound one cycle lower fails at step 8, so the bound is reached.

The skip unit harness drives ``nd_builder_skip`` alone with free timeouts,
late items, resyncs and a fixed free ``RESYNC_BOUND``, and counts owed cycles
in a counter two bits wider than the unit's. The unit marks in the first cycle
after (``RESYNC_BOUND`` + 1) x 64 owed cycles, with no cycle to spare. At
``RESYNC_BOUND`` 65535 its count saturates one cycle short of the mark, so
that value, which the specification names as off, is left out.

Trigger table
~~~~~~~~~~~~~

The occupancy count is proved with a tree of counters, because compared
directly with a population count of 32 bits it was undecided by PDR after
600 seconds. The harness keeps a counter for every node of a binary tree over
the tags, each counting accepts and releases of its own tags. Every node is
proved equal to the sum of its two children and the root to the table's
count. For example, node 3 of the second level counts tags 12 to 15 and must
equal nodes 6 and 7 of the first level. A copy of the table that drops a
release in the cycle of an accept fails both root properties.

The harness also counts L1IDs on its own. An ECR clears its counter, also for
a trigger in the same cycle, and it records the L1ID of the first rejection
counted in each entry and of the first trigger of each run of the pending
marker. ``reject_l1id_a`` compares every entry's ``reject_l1id`` with the
first, and ``marker_first_l1id_a`` the pending marker with the second. Copies
of the table that store the event's L1ID plus one, or that miss an ECR in the
cycle of the first rejection or of the first trigger of a run, fail the
induction, and bounded runs of them fail at step 4.

Checks bound into the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three main properties also run inside the real design, in every
``make test``, with one more checker that has no proof of its own. It ties
the matrix's stamps to the trigger table's, which the data shows only with
``fine_time`` on. ``dv/formal/bind/`` binds checkers with their own counters into
every ``nd_core``, into ``nd_periphery`` and into ``nd_event_builder`` of the
16 x 16, 32 x 32 and 64 x 64 chip tests and the core and event builder tests.
The full-size chip test does not include them.

======================  ======================  =========================================================================
Checker                 Bound into              Assertions
======================  ======================  =========================================================================
``nd_gather_check``     ``nd_core``             every record comes from a matched slot for the next tag of its run, at
                                                an end-of-tag entry no slot whose run holds the tag is left, and no
                                                slot is gathered or passed for a tag that a new trigger took while
                                                the slot still owed it
``nd_order_check``      ``nd_periphery``        each hand-over is for the oldest accepted trigger not yet handed over,
                                                and headers carry the external tag and L1ID in accept order
``nd_timeout_check``    ``nd_event_builder``    the column timeout bound, and the resync mark between
                                                ``RESYNC_BOUND`` x 64 and (``RESYNC_BOUND`` + 1) x 64 owed cycles
``nd_crossing_check``   ``nd_periphery``        every record's two stamp bits, taken from its trigger's window start, give
                                                a crossing below ``W``, whatever the output mode
======================  ======================  =========================================================================

Planted faults in copies of the RTL were caught by these checkers in
simulation: a gather of a used-up run, a gather that skips the last
quarter-core, a header with the wrong entry, and a timeout and a resync
request that come late.

Limits
~~~~~~

The gather proofs leave out resync, column disable and clock gating, and their
trigger side releases a tag earlier than the chip does. The slots that a core
passes for tags before a resync's restart tag are therefore checked only in
simulation. Column disable cannot be added alone: induction found a slot
decided while disabled, for a tag the core then skipped, that was still
matched after the enable. In the chip the resync that follows every enable
change drops that slot, so the two must be modelled together, with a trigger
model that produces the resync word's restart tag and closed count. The event
builder proofs use two columns with resync off, so resync, enable changes and
the reject counts of entries are not proved, and neither is the application of
a resync within three crossings of its mark.

Mutants
-------

``make mutants`` applies each of the 45 rows of ``dv/mutants/mutants.tsv`` to
a copy of the RTL and runs the test that row names, which must fail. A
mutant's baseline is the run of the same test, seed and build in
``make test``, and a baseline that failed fails its mutants. A run cut off at
its time limit counts as a survivor. A survivor is accepted only on an
equivalence proof that ``make mutants`` reruns each time. With a complete
proof it is recorded as equivalent, and with a proof that leaves a part
unproved it is waived, which the requirements allow for two at most (notes
"Equivalence proofs of surviving mutants" in ``dv/mutants/equivalence/``).

======  ========================================  ==========================================================
Mutant  Change                                    Result
======  ========================================  ==========================================================
others  one-line faults in control and data       killed by a failing check that ends the run
m31     ``in_use`` of a region inverted           equivalent, since ``in_use`` drives only a cover point
m34     ``>`` turned into ``>=`` in the fine      equivalent, since the clamp gives 11 for a phase of 11
        phase clamp of nd_config                  either way
m25     a pixel read sent to all rows             waived on a proof in ten pieces
======  ========================================  ==========================================================

The clamp that takes a fine phase of 12 to 15 as 11 is held once, in the
configuration, where software's value enters. The calibration unit and the
cores held copies that could never act, and their mutants, m35 and m38, left
the table with their lines.

m43 sets ``first`` on the second field of a record's fine fields, so the
packer counts one event more for such a record and closes the stream before
``STREAM_EVENTS``. The encoder test catches it in a phase of full quarter-cores
with the fine time on, one set of modes and the output held, in which every
stream that closes while the buffer holds payloads must have reached its event
limit.

Draw 6 took m44 to m53 from the lines that changed with the merging inputs
and the periphery's reset release and sum tree. It sent the receiver's files
to the ``merge_rx`` test, nd_config and the readback queue to ``config``, the
sum tree to ``matrix_sums``, and the floor fanout, which no unit test then
instantiated, to ``module_each_input``. The draw takes lines from
``rtl/common``, ``rtl/matrix`` and ``rtl/periphery`` only, so the merging
changes in nd_periphery and nd_top have no rows. Eight rows were killed at
once, and two survived their first test.

- m49 turns the sum tree's OR of the column flags into an AND. No pixel of
  the matrix sums test had hit-OR enabled, so the test expected the hit-OR
  low throughout. It now enables hit-OR in three columns, at least one on
  each side of the tree, and checks every crossing's hit-OR against the
  levels it drove in those columns.
- m48 keeps the fanout's release chain high, so a reset no longer clears the
  chain or its feet. In the chip the columns stay in reset until the chain
  has been flushed with the launch strobe's and the word's reset value, so
  ``module_each_input`` passed. The cell test now checks that every foot of
  a 50-column fanout gives the input five cycles later and is cleared at
  once by a reset, and the row names that test.

When the reset release came to be shifted as data between registers that the
synchronized reset clears, the lines of m46 (a column hop's release), m47 (the
sum tree root's release) and m48 went, so these three rows left the table,
and no row took their place. The fanout check of the cell test stays. m45 and
m50 moved with the rework and still name their statements, and the seven
remaining rows of draw 6 are killed on that tree.

The proof of m25 follows the broadcast word through the trigger unit, the
periphery's fanout, the matrix, the column's hop registers and pads and the
core's word copy. It leaves out the assertions, and the connections between
its pieces were read, not proved. The matrix piece runs at 8 x 16 pixels and
the column piece at 6 cores (two groups, one hop register), because larger
runs held too much memory in the solver, so the chip's 50 columns and 48 cores
a column are not proved themselves. All ten pieces passed on an earlier
tree (``make mutants MUTANT_IDS=m25``, 1,025 s with its test on a loaded
machine) and in the last two-core CI run. The proofs of m31 and m34 passed
as well (``make mutants MUTANT_IDS="m31 m34"``).

Protocol models
---------------

``make model`` runs the Murphi models of ``dv/protocol/`` with Rumur, outside
CI. The specification's section "Protocol models" describes what each covers.
They treat each column link as an in-order queue with free delays, so they
check order, room, credits and the flush marker, but no latency. The readout
model times out and resyncs only its last column, makes at most two records a
run, and gives only that column a link of one register. The link model
resyncs both columns but has one core a column and no chain, enables or
rejections. Neither carries readback items, and neither checks liveness with
the checker's own check, which did not finish in time, so both rely on every
run being finite.

Netlist tests
-------------

``make netlist-test`` simulates synthesized netlists from X. It finds the
three flops of every triplicated register in the configuration block and the
periphery, flips each of them in the configuration block and checks the vote,
repair and count, and runs four chip scenarios on a 16 x 16 chip netlist.

==============================================================  ================================================  ========================
Figure                                                          Value                                             Measured by
==============================================================  ================================================  ========================
triplicated registers, configuration block and periphery        17 registers, 190 bits, three flops each          ``make netlist-test``
single-flop upsets, configuration block                         570 of 570 outvoted, repaired at the next edge    ``make netlist-test``
                                                                and counted
16 x 16 chip netlist                                            314,380 cells (58,706 registers), outputs known   ``make netlist-test``
                                                                in and after reset, four chip scenarios pass
routed 16 x 16 chip netlist                                     outputs known in and after reset (1,315 checks),  ``make netlist-test``
                                                                ``single_hit`` passes
==============================================================  ================================================  ========================

The figures are of the tree as it stands. The routed netlist is that of
``make pnr/nd_top_16x16``.

Requirement target runs
-----------------------

``make targets`` runs the requirement scenarios on the full matrix, one at a
time, and ``make targets-report`` gathers their figures and fails on a
missing or unreadable one. ``make target-run/NAME`` runs one, and
``TARGET_SIM=verilator`` builds them with Verilator with the core and column
as hierarchical blocks. The chip counters give the losses, the model checks
every event, and probes bound into the design record peak occupancy.

No 1,000-trigger seed has completed on the full matrix. Two runs of seed 1
stopped making progress in the simulator (known issues, "Missed targets"). The figures below come from the target scenario cut to 100
triggers on the full matrix and from a stand-in of 6 of the 50 core columns
(384 x 48) with one lane paced to the chip's load per lane and 300 triggers.
They are indications, not target results, and they were not rerun on this
tree. The full-size runs were also checked by an earlier model, which took a
hit as seen in an event on looser terms, so their split between predicted and
unobservable losses may differ now.

.. list-table::
   :header-rows: 1
   :widths: 40 44 16

   * - Figure
     - Value
     - Measured by
   * - 384 x 400, 100 triggers, seed 1: hits lost to region overflow
     - 0.135 % (1,678 of 1,244,603), model 1,657 plus 70 unobservable
     - ``make target-run/tree_100_1``
   * - same run: trigger to last data frame
     - median 1.25 us, 99th percentile 3.73 us over 100 events, no rejection
     - same
   * - same run: tree map bits against raw 16-bit maps, address bits a record
     - 58.3 %, 9.01
     - same
   * - same run: peak occupancy
     - trigger table 4 of 32, EoC buffer 28, core queue 9, payload buffer 206 of 1,024
     - same
   * - same run: cost
     - 3,062 s of CPU, 9.3 GB, 72,344 model checks, every event exact
     - same
   * - 384 x 400, 100 triggers, seed 3
     - 0.138 % lost (1,937 of 1,400,464, model 1,918 plus 67 unobservable), no rejection, 99th percentile 2.25 us, tree 57.9 %, 8.94 address bits a record, peaks 3 / 23 / 9 / 101 (table, EoC, core queue, payload), 12.8 GB, 74,952 model checks
     - ``make target-run/tree_100_3``
   * - 384 x 400, a hit over threshold at its latency's end, 47 events
     - passes, 22,627 checks, 8.5 GB
     - ``make target-run/hit_over_latency``
   * - 384 x 48, 3 GHz/cm2, L = 500, seeds 1, 2, 3: hits lost
     - 0.130, 0.150, 0.139 %, no rejection
     - ``make target-run/proxy_1`` to ``proxy_3``
   * - same runs: 99th percentile, tree against raw
     - 4.42, 5.55, 4.20 us; 58.6, 58.2, 58.2 %
     - same
   * - same runs: peak occupancy
     - trigger table 4 of 32, EoC buffer 21, core queue 9, payload buffer 92 of 1,024
     - same
   * - 384 x 48, raw maps, seed 1
     - 99th percentile 10.47 us, no rejection
     - ``make target-run/raw_proxy_1``
   * - 384 x 48, vertical line clusters, seed 1
     - tree 68.8 % of raw
     - ``make target-run/line_proxy_1``
   * - 384 x 48, square 2 x 2 clusters, seed 1
     - 0.091 % lost (353 of 389,005), no rejection, 99th percentile 5.15 us, tree 57.1 %
     - ``make target-run/square_proxy_1``
   * - 64 x 64, square clusters, seed 1
     - 0.102 % lost, tree 57.9 %
     - ``make target-run/square_small``
   * - 384 x 48 in Verilator, seed 1
     - 0.140 % lost and 58.1 % tree, 99th percentile 5.83 us, 8.8 crossings/s, 94 MB, build 481 s
     - ``make target-run/proxy_1 TARGET_SIM=verilator``
   * - encoder alone, random clusters: tree against raw, address bits a record
     - 56.9 to 58.1 %, about 9.2
     - ``make test T=encoder_packer``
   * - empty 48-core column on a five-hop link: close of a tag to its done marker
     - 58 to 59 cycles (specified under 100)
     - ``make test T=column``
   * - event builder, 250 region records: cycles per event
     - 252 to 260 of 480 available at 1 MHz
     - ``make test T=event_builder``
   * - 384 x 16, 3 GHz/cm2, three seeds: hits lost
     - none of about 24,000
     - ``make test T=top_full_height``
   * - 384 x 16, 6 GHz/cm2, L = 500: hits lost
     - 3.1 %
     - ``make test T=top_full_height_counters``

The stand-in's event headers weigh more than the full chip's, so its figures
are indications only. The square-cluster scenario uses 2 x 2 squares clipped
at the matrix edge (mean 3.95 pixels), and a ``cluster_size`` that is not a
square number would draw the wrong hit rate. The Verilator target build is no
faster than the main simulator at 384 x 48, and slower on several threads
because its threads wait on each other. It has no full-size build (its first
pass went past 5 GB within a minute), its 64 x 64 list is refused because the
formal binds name signals inside the core, and its occupancy peaks were taken
from the random state before reset (the probes now count only after a reset,
but that run was not repeated).

Simulation speed
~~~~~~~~~~~~~~~~

A full-size run is slow because of the matrix RTL, not the model, the
stimulus or the probes. Sampled by perf, a 384 x 48 run spent 85 to 87 % of
its time in the simulator's own code and 9 to 13 % in the code it generates,
and the C library took 0.01 % of the samples or none. The cores cost the
simulator the same whether they hold hits or not. ``make speed-cores`` clocks
288 idle cores (``dv/targets/speed/tb_speed_cores.sv``) for 600 crossings with
parts switched off, into ``dv/targets/speed/cores.md``.

=========================================  ====================  ===================
Part of an idle core's cost, one thread    Before (us/crossing)  After (us/crossing)
=========================================  ====================  ===================
clock, strobe and word, assertions on      125                   218
same, assertions dropped                   84                    90
broadcast word alone                       76                    58
clock alone, gates closed                  29                    26
=========================================  ====================  ===================

"After" is the RTL in which a region works out its eight slots in one block
and a core decodes operations from a copy of the operation alone. Each figure
is the least of three runs, and one run's time varied by up to 70 %, so only
the word's row is clearly apart. At about 100 us a core and crossing the
2,400 cores alone take a quarter of a second a crossing, so a 1,000-trigger
seed needs about three hours of one CPU. Dropping the RTL's assertions
(``TARGET_ASSERTIONS=off``) saves about a quarter, and the report marks such
runs.

The speed probe ``probe_1`` runs the target scenario for 300 crossings of hit
traffic at full size (``dv/tests/cases/target_tree_probe.cfg``), with the
same settling time, triggers and drain as a seed, 2,522 crossings in all. It
was run with the RTL's assertions off, once in the simulator's two-state
mode from a random start state and once in four states from X, on an
eight-core machine that was running other simulations, synthesis and
layouts at the same time (load average 15 to 30), so the rates are lower
bounds and the two runs are compared only roughly. Both passed with the same
14,336 model checks.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Probe, assertions off
     - Elaboration
     - Crossings a second, wall clock (settling / traffic / drain)
     - Peak memory, whole run
   * - two states, random start (``make target-run/probe_1 TARGET_TWO_STATE=on TARGET_ASSERTIONS=off``)
     - 24 minutes
     - 1.6 / 2.8 / 2.8
     - 10.5 GB
   * - four states (``make target-run/probe_1 TARGET_ASSERTIONS=off``)
     - under 2 minutes
     - 2.9 / 2.8 / 3.6
     - 9.2 GB

The two-state mode does not make the matrix faster, and its elaboration
costs 24 minutes, so the target seeds are run in four states with the
assertions off. The simulator used about 1.7 CPUs during the four-state run
although it was given one thread.

On an eight-core machine with no other simulation or build running, the
probe runs more than three times as fast, and more simulation threads slow
it down. Each row below is ``make target-run/probe_1 TARGET_ASSERTIONS=off
TARGET_THREADS=N TARGET_PROGRESS=50`` with one compile worker, ended after
crossing 1,500, and the rate is taken from the progress lines over the hit
traffic (crossings 1,150 to 1,450). The memory is the largest resident size
that the progress lines gave up to crossing 1,500.

=======  ========================  ==================  ===================
Threads  Crossings a second        CPUs in use         Resident, largest
=======  ========================  ==================  ===================
1        10.6                      2.0                 12.9 GB
2        7.7                       2.0                 12.8 GB
4        7.7                       2.0                 11.1 GB
8        5.0                       2.9                 11.9 GB
=======  ========================  ==================  ===================

The target seeds therefore run with one thread, so a seed of 41,400
crossings takes a little over an hour on a quiet machine. The second CPU in
use is the compile worker.

Memory of long runs
~~~~~~~~~~~~~~~~~~~

A long run's memory is mostly the simulator's own. Besides the threads that
simulate, the simulator compiles the design again in worker threads while the
run goes on and keeps what they build, so its resident memory rises in steps
of 50 to 500 MB at moments that differ from one run of a seed to the next.
Traced with strace on the 64 x 64 run below with one worker, the compile worker mapped 4.07 GB and gave
back 1.80 GB, while the thread that simulates mapped almost all of its memory
during elaboration. The model's tables and the C heap stayed under 35 MB in
every run, and the testbench holds no queue or map. The progress lines of a
target run give the resident memory, the C heap and the model's tables.

``TARGET_BUILD_THREADS`` sets the number of compile workers of a target run,
and it is 1 by default. The runs below use the stand-in's traffic, all with
the RTL's assertions off but ``proxy_1``.

.. list-table::
   :header-rows: 1
   :widths: 40 14 16 30

   * - Run
     - Workers
     - Peak memory
     - Measured by
   * - 64 x 64, 300 triggers, 5.4 minutes
     - 0
     - 0.6 GB
     - ``make target-run/memory_64 TARGET_ASSERTIONS=off TARGET_BUILD_THREADS=0``
   * - same, 3.7 minutes
     - 1
     - 2.1 GB
     - ``make target-run/memory_64 TARGET_ASSERTIONS=off``
   * - same, 3.3 minutes
     - 8
     - 2.9 GB
     - ``make target-run/memory_64 TARGET_ASSERTIONS=off TARGET_BUILD_THREADS=8``
   * - 384 x 48, 300 triggers, assertions on, 38.8 minutes
     - 1
     - 3.9 GB
     - ``make target-run/proxy_1``
   * - 384 x 48, every pixel with the fine time, 30.4 minutes
     - 1
     - 5.0 GB
     - ``make target-run/proxy_fine_all_1 TARGET_ASSERTIONS=off``

The same ``proxy_1`` reached 7.4 GB before with the default workers, and one
worker still let it grow from 2.3 to 3.3 GB between crossings 10,500 and
11,500. With no worker the memory stays flat, but the run is slower, so a
run that is short of memory rather than time takes ``TARGET_BUILD_THREADS=0``.
The machine was loaded by other jobs during every run, so the times compare
only roughly.

The chip test ``top_long_run_memory`` runs 650 triggers on 16 x 16 pixels
with the fine time on and checks the model's tables every 1,000 crossings.
Every table entry stands for one item that the testbench handed to the model,
so the tables must stay within the bytes of the records that those symbols,
discriminator changes and frames can make, twice over for the tables' growth.
The bound is loose (about 22 MB against 0.8 MB held at the end of the run), so
it catches a table that grows with time rather than with items, not a small
excess.


Continuous integration
----------------------

``make ci`` must pass within 80 minutes on two cores (`taskset -c 0,1 make -j2
ci` from a clean clone). To keep the build share down, the simulator tests
load their C sources from a library that is built once for each list of
sources, and they run the simulator with one compile worker
(``SIM_BUILD_THREADS``). The standalone C tests compile each source once. The
Verilator builds whose cores are alike (the chip builds, and the column,
matrix and matrix sums builds) take the core block's objects from the
compiler cache of the first of them, which they wait for. The full-height
column is linted without Verilator's data-flow optimizer, and the mutant
copies reuse the C libraries of ``make test``. The simulator's compile cache is
not used, because it skips every design with DPI imports, and neither its
thread count nor its compile workers per test saved processor time when
measured. A two-core run of the tree as it stands had not finished after
111 minutes (lint, elab and formal had passed, 237 test runs and 202
coverage runs had passed with none failed, and the mutant rows were still
running). The last complete two-core run, ``.ci/run`` under
``taskset -c 0,1`` from a clean clone of the tree before the last three mends
with an empty home folder, took 92 minutes and 181
minutes of processor time. Every stage passed but the mutants, where m33 had
lost its line to the core's last change (the same text stands three times in
the file, so the runner could not tell which was meant). Its row now names the
moved line, and ``make mutant-run/m33`` kills it.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 66

   * - Stage
     - Wall
     - Processor
     - Result
   * - lint
     - 264 s
     - 257 s
     - clean
   * - elab
     - 82 s
     - 69 s
     - clean
   * - formal
     - 122 s
     - 106 s
     - 16 of 16 proved
   * - test
     - 4,992 s
     - 4,906 s
     - 229 runs passed, none known failing, ``top_full_matrix`` 897 s of processor time
   * - mutants
     - 1,414 s
     - 942 s
     - 41 killed, m31 and m34 equivalent, m25 waived with its proof passing, m33 failed as gone (above)
   * - coverage
     - 4,982 s
     - 4,596 s
     - 99.7 % of lines, 99.5 % of branches, 101 of 102 cover points (``token_held_c`` excluded), 158 of 158 bins, 213 of 213 runs passed

The test stage runs the mutants, so its wall time includes theirs and its
processor time leaves theirs out.


Known issues
------------

Tests that fail on the design as it stands are listed in
``dv/known_failing.mk``. They run in every ``make test`` and are reported apart
without failing it. The lists of known failing tests and formal tasks are
empty, and so is the list of surviving mutants. The misses of synthesis and layout are listed in
the implementation document's known issues.

Missed targets
~~~~~~~~~~~~~~

- No requirement target has a 1,000-trigger run on the full matrix. On a quiet machine the simulator runs the full matrix at about 10 crossings a second ("Simulation speed"), so a seed of about 44,200 crossings should take a little over an hour, but both runs of seed 1 stopped making progress in the simulator. The first (``make target-run/tree_1 TARGET_ASSERTIONS=off``, with other simulations beside it at 5 to 7 crossings a second) gave its last progress line at crossing 12,500 after 2,078 s and then none for 12 minutes. The second (the same with ``TARGET_PROGRESS=100`` on a nearly idle machine, 8 to 10 crossings a second) gave its last line at crossing 27,700 after 5,172 s and then none for 42 minutes. In both the simulating thread kept one CPU busy inside the simulator's own code, with no time in the code it generates and no growth of memory (13.8 and 10.4 GB resident), and both were ended by hand, so neither gave a figure. The stall came at a different crossing of the same traffic, and in the first run the compile worker had paused the run for about 200 s once before (crossings 1,600 to 1,700 of the second run), so the stalls are taken to be the simulator's, not the design's, but this was not shown. Runs of about 12,000 crossings (four segments of 300 triggers on four seeds, 50 of them not counted) stay below both stall points and are the next step. The best figures remain those of the 100-trigger full-size runs and the stand-in. None of ``tree_1`` to ``tree_3``, ``tree_100_2``, ``square_1``, ``window_4``, ``raw_1``, ``line_1``, the every-pixel runs and ``latency_1000_wrap`` has completed at full size.
- ``make ci`` took 92 minutes on two cores (``.ci/run`` under ``taskset -c 0,1`` from a clean clone of this tree), over its limit of 80 minutes. It took 83 minutes before the last mends, and 101 minutes before the cuts given under Building and testing. It spent 181 minutes of processor time, of which the test stage took 82, coverage 77 and the mutants 16. Wall time is about half the processor time on two slots, with no slot left idle, so about 22 minutes of processor time must go. The largest single jobs are ``top_full_matrix`` (897 s), m25's proof (460 s) and the Verilator module, chip and core builds (135 to 293 s each).
- The full-matrix figures are of the RTL before the fine time of arrival and were not rerun.

Waived and excluded checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

- Mutant m25 (a pixel read sent to all rows) survives its test and is waived on a ten-piece equivalence proof, whose matrix and column pieces run at reduced size without the assertions and whose connections between pieces were read, not proved. It is the only waiver.
- Mutants m31 (a line that drives only a cover point) and m34 (the fine phase clamp's ``>`` turned into ``>=``, which gives 11 for a phase of 11 either way) survive and are recorded as equivalent, not waived, because ``make mutants`` reruns their complete proofs (``dv/mutants/equivalence/m31.pieces`` and ``m34.pieces``) whenever they survive.
- Cover point ``token_held_c`` is excluded from coverage on a reading of the core's cycle timing, which says that it cannot be hit, not on a proof. Its exclusion had been removed when the coverage runs hit it five times, but those hits came from Verilator runs of the column and matrix tests that started from a random state and failed before their reset reached the cores. With those runs passing, no coverage run hits it, so it is excluded again.
- ``readback_follows_send_c`` is hit only by the core unit test, and whether it can be reached from the chip's ports is not settled.
- ``make coverage`` leaves out the 64 x 64, 384 x 16 and full-size chip tests and ``top_token_upset``, to keep CI short, and ``make test-verilator``, which runs them, is not in CI.
- ``ram_models_unknown`` needs four-state values, so Verilator skips it, and the RAM models' lines for unknown controls are excluded from coverage.
- The width-0 branch of ``nd_calibration`` and the reset-frame function of ``nd_framer_lane`` are excluded from coverage, because the chip never reaches them at run time, and the ``config`` and ``framer`` tests check what they stand for.
- Verilator ignores the scope of ``$assertoff``, so in its run of ``top_token_upset`` every chip assertion is off from the upset until the upset core's assertions are on again.
- The column, periphery and 16 x 16 chip netlists, and the column and periphery units of the 16 x 16 unit proofs, are proved equivalent only with the checker's control rule off, because the reset release flops have no partner in the reference, so glitches on those nets go unchecked.
- Elaboration's race search does not complete above about 48 x 48 pixels, so ``make elab`` completes every rule at 48 x 48 and reports the incomplete search at full size. It completed at 64 x 64 until every reset release register came to clear the next one, and at 64 x 64 it now runs out of work.
- Verilator cannot lint the full matrix in 24 GiB, so it lints ``nd_top`` at 48 x 48 pixels and a full-height column, and slang reads the full size. The full-height column is linted with Verilator's data-flow optimizer off (``-fno-dfg``), which takes about half the processor time and reports the same width, undriven and unused warnings on planted faults. The 48 x 48 chip keeps the optimizer, because without it Verilator reports the lane framer's rotation vector (``nd_lane_framer``) as UNOPTFLAT, a chain through one vector that elaboration's loop check passes.
- Monitor counters 0, 8 and 9 are not predicted by the model and only held to a floor, because the model does not follow the encoder's intake or stalls cycle by cycle.
- The model's checks are loose in the places listed in doc/verification.rst, each because the quantity is not seen at the chip's ports.

Not proved or not tested
~~~~~~~~~~~~~~~~~~~~~~~~

- The mutant draw takes lines from ``rtl/common``, ``rtl/matrix`` and ``rtl/periphery`` only, so the merging inputs' changes in nd_periphery and nd_top have no mutant rows.
- The merging inputs are synthesized with the full-width periphery and laid out in the 10-column periphery and the 16 x 16 chip, but no layout holds the full-width periphery with its three receivers. The module tests run one seed each at 16 x 16 pixels, where a chip cannot reach the full chip's hit rate, so each chip's share of its lane is matched instead (latency 30, four-crossing windows, ToT up to 4).
- After a forwarded stream that ended at its end item, the model requires a cut frame only where it is sure that forwarding stopped before the input's next data payload (an error frame, a lock fall, a layout turned off or ``source_field`` turned off), and it does not report a cut frame that no stop owes, because the decoder ignores a cut frame for a source with no open stream on the lane. A missing cut frame inside a stream and one that cuts a stream short are reported. The choices of a lane are timed against forward FIFO heads and owed cut frames only with a margin of two crossings, so a lane that passes over a payload or a cut frame for less than that is not reported.
- The module tests' lane loads and latencies (``make test T=module_four_lanes`` and the others) are information only: four chips on four lanes loaded the primary's lanes to 0.95 to 0.98 with 99th percentiles of 92 to 126 crossings on each chip's own lanes, and three secondaries paced at 4 on one lane loaded it to 0.82. A secondary's payloads reach the primary's lanes a further 100 to 160 cycles later at the 99th percentile when unloaded, and about 1,300 cycles when unpaced.
- The memory that long runs gained is the simulator's own compiled code. While a run goes on, the simulator compiles the design again in worker threads and keeps what they build, in steps of 50 to 500 MB whose timing differs from run to run of one seed. The model's tables and the C heap stayed under 35 MB, and the testbench holds no queue or map. The target runs now use one compile worker (``TARGET_BUILD_THREADS``), with which ``make target-run/proxy_1`` passed at 3.9 GB and ``make target-run/proxy_fine_all_1`` at 5.0 GB, where the stand-in had reached 7.4 GB. One worker still lets memory grow in steps over a run (2.3 to 3.3 GB in ``proxy_1`` between crossings 10,500 and 11,500), and ``TARGET_BUILD_THREADS=0``, which compiles nothing while the run goes on, kept the 64 x 64 run of the same traffic at 0.6 GB against 2.1 GB, in 5.4 minutes against 3.7 (``make target-run/memory_64``, doc/verification.rst, "Memory of long runs").
- With every pixel selected and the fine time on, the stand-in's lane load is 1.14, so its events fall behind (99th percentile 43.65 us over 300 triggers). A full selection is for lower rates, as the specification's budget says.
- The idle-core cost of the third clock gate was not measured on a quiet machine (``make speed-cores`` not rerun), and no full-size run has been made on the RTL with the fine time.
- The fine stand-in runs draw random rise phases, so some pixels of a cluster lead a crossing later than the rest, and their loss (0.284 %) is not comparable with the other stand-in runs.

- The gather proofs leave out resync, column disable and clock gating, so the slots passed for tags before a restart are checked only in simulation, and the event builder proofs have two columns with resync off, because column disable cannot be modelled without the resync that follows it.
- The readback queue proof takes the input served from the queue's own ready outputs, so the inputs' turns are not proved, only that one waiting input is served in a cycle with no own entry.
- The resync being applied within three crossings of its mark is not proved, and at ``RESYNC_BOUND`` 65535 (off) the mark is not proved at all.
- The drop counts are checked by assertions and simulation only, and where a dropped slot still owed records the unit tests know only bounds.
- The protocol models check order, room, credits and flush markers but no latency and no liveness, and neither carries readback items.
- The 16-cycle bound of a read of a disabled column is checked at the bound by ``top_disabled_read_timing``. The full-store bound, and the disable and resync bounds merged into one, are checked by ``top_store_full_timing`` only at the spacing of the monitor frames (2 to 15 cycles). The edge that applies a resync is not seen at the ports, and the column test checks read drops only in total.
- The 16 x 16 unit netlists of ``make equiv/split_16x16`` are proved unit by unit, but the chip they form is not the one laid out or simulated, and that the unit proofs add up to the whole chip, with every power-up state free in each unit, rests on reading the proofs' boxes and parameters, not on a tool.
- The hit-OR's 18 cycles are timed to the cycle only by the ``matrix_sums`` unit test. At the ports ``top_self_trigger_ecr`` pins a self trigger to its crossing, and ``top_self_trigger_resets`` to phase 0 or the long crossing around a late strobe, but only for the hit-OR of ``s-2``, because a BCR or ECR can stand only on the symbol grid.
- Behind a saturated marker the next marker is placed by its first L1ID alone, so when 256 or more triggers of the run go unmarked that L1ID is not checked. With ``l1id_enable`` off the next event is placed by its tag alone, or for a self trigger by its flag, and only its BCID and self-trigger tag then show a wrong place. No chip test runs long enough for 65,535 rejections, so the saturated count is tested only in ``model_reference``.
- The drain after a switch-off of self-trigger mode is predicted from the last self trigger made before the switch. When that trigger was rejected, the model reports the case as unpredicted instead of checking it, and no test rejects one there. No scenario has an injection due across a reset, so the testbench's check that ``inject_o`` stays low until the release has only seen it low.
- Most of the chip tests of every column disabled, self triggers across a disable, reads outside the matrix, the capture clock restart and the injection across a regain script their hits, triggers and commands, so another seed changes only the lanes' pull jitter. Seeds 2 to 6 of each passed when tried once (``make test T=NAME NAME_SEEDS="2 3 4 5 6"``), but most of them are registered with one seed. ``top_reads_outside_16x400`` and ``top_reads_outside_384x16`` pull their lanes alike, so they take their monitor frames at the same cycles and give no second sample of the 16-cycle bound.
- No chip test fires an injection in the word of a pixel write or puts a hit next to a column enable write.
- The reset sweep keeps the strobe grid fixed, lock changes one or two cycles before a strobe are not driven, and no trigger names a crossing before the first strobe after a reset.
- The one-cycle stamp and BCID step after an early strobe at lock regain was checked by reading the RTL, not by a test.
- Whether a core whose token state was cleared by a timeout resync can keep a slot matched for a tag it has passed was not checked by a chip test. The ``core`` unit test does check a timeout resync (K = 3) whose word closes a tag and decides a slot for it. A chip scenario with a trigger and a stored hit in every crossing, ``BUILD_TIMEOUT`` at 2 and ``RESYNC_BOUND`` at 1 reached that case in each of its ten resyncs, but it passed on the RTL before the mend too, because the model takes the hits of a timed-out column as optional and the drop balance held, so it was not registered.
- The model takes a column's resync to come within 16 crossings of its enable write, plus three per column of the same write, and does not count resyncs still queued from earlier writes. A probe that enabled every column of the 16 x 400 chip by four writes close together had hits stored after a late column was enabled and decided before its resync, which drops them as the specification allows, and the model reported 42 of them missing. ``top_columns_enabled_resync_wait`` writes the enables that way, so it starts the hits of each column only where their decision comes after the latest edge its resync can take. The model also takes the drops of that test as settled before the flush of column 49, so the test disables and enables column 1 once every event has left, and ``HITS_DROPPED`` is compared exactly only after that.
- The chip tests of a resync in the word of a close (``top_self_trigger_resync_close``, ``top_columns_enabled_at_close``, ``top_columns_enabled_open_tags``) line their crossings up with resyncs applied at ``s+2`` for the first column and ``s+5`` for the second, which this design does and the specification bounds only from above. If that timing moved, they would pass without reaching the case. A slot matched for a tag before the restart tag is dropped at that tag's close, which ``top_self_trigger_passed_slots``, ``top_columns_enabled_passed_slots`` and the ``core`` unit test drive after a column disable.
- ``top_self_trigger_ecr_steady`` reaches a rejection after an ECR behind a waiting event only where its scripted ECRs happen to fall (two of its 26 markers). The other three marker tests reach it by construction.
- The core's gather proof reads the RTL with ``SYNTHESIS`` defined, so the core's own assertions, ``close_held_only_in_resync_wait_a`` among them, are not in it, and its column is never disabled or resynced, so the held close count is checked only in simulation (the ``core`` unit test and ``top_columns_enabled_resync_wait``).
- The checker state behind ``close_held_only_in_resync_wait_a`` clears only at a resync that finds the column enabled. A resync applied before the enable reached the cores would leave it set, and the check would then allow a held close in that column until its next resync. No test was seen to do this.
- ``top_columns_enabled_resync_wait`` runs one enable round on one seed.
- ``top_token_upset`` keeps the stimulus seed it was written on (``+stim_seed=928145094``), because on some other seeds the model refuses a ``HITS_LOST`` read as unpredictable.
- The model reports a register read that meets a full readback queue after the last register readback as never answered, so the scenarios end with answered reads, and such a case could fail a test falsely.
- The link credit count is checked through hierarchical names, so a block built on its own does not check it.
- The reduced chip tests run every column link at one hop, and deeper links run only in the column, matrix and matrix sums tests and ``top_far_column_resync``.
- The full-size target runs were checked by an earlier model, which split losses between predicted and unobservable differently, and were not rerun.
- The stand-in runs 300 triggers on one lane with heavier event headers than the chip, and a square-cluster ``cluster_size`` that is not a square number would draw the wrong hit rate.
- The Verilator target build is no faster than the main simulator at 384 x 48, has no full-size build and refuses the 64 x 64 list.
- The chip testbench draws its stimulus seed from the simulator's random numbers, so one seed runs different traffic in the two simulators.
- Verilator's line coverage counts unrolled combinational loops (126 lines) as hit in any run, and the block builds' wrapper edit depends on Verilator 5.052's text.
- ``top_full_matrix`` takes up to 14.3 GB and 7 to 15 minutes with the simulator's default compile workers, and it starts from X rather than a random state. It now runs with one worker and takes a lock that the full-design Verilator lints share, because beside them and the coverage builds it was killed by the machine's memory. In the first two-core ``make ci`` (101 minutes) it passed in 624 s with one worker, at about 12.2 GB when its memory was read during the run.
- The module tests run at latency 30, where few hits are lost to overflow, except ``module_four_lanes_latency_100``, which runs the four-lane scenario at latency 100 and loses 7.5 to 8.0 % of each chip's hits to full regions (``make test T=module_four_lanes_latency_100``). The other module scenarios were not run at latency 100.
