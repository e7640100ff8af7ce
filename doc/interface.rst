Naiad-ROC interface specification
=================================

Naiad-ROC stores the hits of a 384 x 400 pixel matrix for the trigger latency,
selects the hits of each accepted trigger, and sends them out as events on one
to four scrambled 64b/66b lanes, together with the data of up to three
neighbor chips that reach it on input lanes. This document fixes what is seen
at the ports of ``nd_top`` and in its registers, so that a reference model and
a testbench can be written from it alone. Names in ``code`` are port, register
or package names. The package ``nd_pkg`` holds every width given here.

Everything runs on one clock (``clk_i``, 480 MHz). A bunch crossing is 12
cycles and a command symbol period is four crossings (48 cycles).


Ports
-----

``nd_top`` has the parameters ``ROWS`` (default 384) and ``COLS`` (default
400). Both must be multiples of 8, with ``COLS/8`` at most 50 and ``ROWS/8``
at most 48. Pixel (row ``r``, column ``c``) has index ``p = r*COLS + c``.
Row 0 is the row nearest the top of the column, farthest from the periphery.

============== ===== ================ ==========================================
Port           Dir   Width            Meaning
============== ===== ================ ==========================================
clk_i          in    1                480 MHz clock
rst_ni         in    1                asynchronous reset, active low
chip_id_i      in    3                chip ID for register and calibration
                                      commands, static
cmd_symbol_i   in    16               command symbol
cmd_valid_i    in    1                symbol strobe, one cycle every 48 cycles
cmd_lock_i     in    1                deserializer lock, asynchronous
disc_i         in    ROWS*COLS        discriminator of pixel ``p`` at bit
                                      ``p``, sampled every cycle
trim_o         out   4*ROWS*COLS      trim of pixel ``p`` at bits ``4p+3:4p``
inject_o       out   ROWS*COLS        analog injection pulse of pixel ``p``
lane_frame_o   out   4 x 66           frame offered on each lane
lane_valid_o   out   4                a frame is offered on the lane
lane_ready_i   in    4                the serializer takes the frame
merge_frame_i  in    3 x 66           frame of each input lane, block-aligned
merge_valid_i  in    3                a frame is present on the input
merge_lock_i   in    3                deserializer lock of each input,
                                      asynchronous
============== ===== ================ ==========================================

Every input except ``rst_ni`` and ``cmd_lock_i`` is sampled on the rising
edge of ``clk_i``. ``cmd_lock_i`` passes through a two-flop synchronizer.
Outputs change only after a rising edge.

Crossings and symbols
~~~~~~~~~~~~~~~~~~~~~

The cycle in which ``cmd_valid_i`` is high is phase 0 of a crossing. The chip
aligns its 12-cycle phase counter to every strobe, so the strobe must come
every 48 cycles. Crossing ``n`` is the 12 cycles from one phase 0 to the next.
``disc_i`` may change in any cycle. Every pixel of the matrix takes its
crossing sample once per crossing, at the rising edge of ``clk_i`` that ends
phase 8 of crossing ``n``, so the level of crossing ``n`` is the value of
``disc_i`` in phase 8. This is the crossing edge of crossing ``n``, at which
the matrix also applies the broadcast word of that crossing. A front end that
sets the level of crossing ``n`` at phase 0 and holds it for 12 cycles gives
the same hits as one that changes only at phase 0. The cycles between two
crossing edges are used only by the fine time of arrival (see `Fine time of
arrival`_).

The matrix runs 15 cycles behind the trigger unit, because the crossing strobe
and the broadcast word reach every core through the same pipeline (see
`Floorplan links`_). Each word therefore leaves the trigger unit two crossings
before the crossing it serves. The first crossing sampled after reset is
crossing ``s+2``, where ``s`` is the crossing of the first symbol strobe.
Hits in crossings ``s`` and ``s+1`` are never stored. Crossing ``s+1`` is
sampled only as the state before ``s+2``, as in a disabled column, so a pixel
that is already high in ``s+1`` has no leading edge in ``s+2``. After lock is
regained, hits are defined from crossing ``s+1`` on, where ``s`` is the
crossing of the first strobe taken. Hits in crossings before these are not
defined.

The first strobe after a regain may come off the 12-cycle grid that the chip
kept through the drop, ``k`` cycles after a phase 0 of that grid (``k`` is 1
to 11). The chip takes this as a delay, so a strobe that comes one cycle
before a phase 0 has ``k`` = 11. Crossing ``s-1`` is then ``12 + k`` cycles
long and no crossing is added or skipped. The stamp
and BCID go on by one a crossing, the trigger bits of the strobe's symbol name
``s-4`` to ``s-1`` as usual, and nothing is counted beyond the ``LOCK_LOSS``
of the drop. Every crossing still gets exactly one crossing strobe, and the
strobes reach the cores at least 12 cycles apart, because each core's regions
take its copy of the word through a path of one crossing.

The crossing edge of ``s``, and for ``k`` of 4 or more that of ``s+1`` too,
come from strobes that left before the strobe of ``s`` arrived. They stay on
the old grid, ``k`` cycles before the end of phase 8 of their crossing. For
``k`` up to 8 that is still inside the crossing. For ``k`` of 9 to 11 it lies
in the crossing before, so crossing ``s`` is sampled at the level of ``s-1``,
crossing ``s+1`` at the level of ``s``, and the level of ``s+1`` is never
sampled. A pixel that is high in ``s+1`` alone then gives no hit, and one
that rises in ``s+1`` and stays high has its leading edge in ``s+2``, with a
ToT one crossing shorter. From ``s+2`` on every crossing is sampled on the new
grid.

A symbol whose strobe is at phase 0 of crossing ``s`` belongs to the symbol
period ``s`` to ``s+3``. Its trigger bits name the four crossings before it,
bit 3 naming ``s-4`` and bit 0 naming ``s-1``.

Lanes
~~~~~

A lane offers a frame whenever ``lane_valid_o`` is high. The frame is taken in
a cycle with both ``lane_valid_o`` and ``lane_ready_i`` high, and the next
frame is offered from the following cycle. The frame is held while it is not
taken. The choice of the next frame is made when a frame is taken (see
`Frames`_), so a payload that arrives after a pull waits for the next pull.
``lane_ready_i`` may be high in any pattern, including every cycle.

Input lanes
~~~~~~~~~~~

Input ``k`` (0 to 2) brings the frames of one lane of a neighbor chip,
deserialized and block-aligned, with the sync header in
``merge_frame_i[k][65:64]`` and the scrambled payload in bits 63:0. A frame is
taken in every cycle in which ``merge_valid_i[k]`` is high and cannot be held
back. Frames may come in any pattern, every cycle included. At the nominal
line rate one comes every 24.75 cycles. ``merge_lock_i[k]`` passes a two-flop
synchronizer like ``cmd_lock_i``, so a frame is received while locked when
``merge_lock_i[k]`` was high two cycles before it. The
synchronizer leaves reset unlocked, so no frame in the first two cycles after
reset is received while locked. A frame received while the input is not
locked is ignored. What the chip does with
the frames is given in `Merging neighbor chips`_. A chip that does not merge
has ``merge_valid_i`` and ``merge_lock_i`` tied low.

Reset
~~~~~

``rst_ni`` is the only reset of the chip's single clock domain. It clears all
state: trigger table, counters, queues, slots, pixel configuration (every
byte to 0, so no pixel is masked), registers (to the reset values in the
register map), scramblers and the phase alignment. The reset reaches every
unit asynchronously, but its release passes a synchronizer and then a
pipeline of 15 registers that has the same depth to every core and every
periphery unit, so the whole chip leaves reset on one edge. This internal
reset is released at the 17th rising edge of ``clk_i`` after ``rst_ni`` rises.
Until then ``lane_valid_o`` is low, ``inject_o`` is low, and ``cmd_valid_i``
is ignored. From the cycle after the release the chip takes every strobe, so
a symbol in the first cycle after reset is decoded. The first frame is offered
in that cycle too. After reset the stream number is 0, the L1ID is 0 and every
scrambler holds all ones. The stamp counter and BCID hold at 0 until the
first symbol strobe, and the crossing of that strobe has stamp 0 and BCID 0.
The lock synchronizer leaves reset in the locked state, so a lock that is low
when reset ends counts one ``LOCK_LOSS``.

The merging inputs ignore every frame until the internal release. Reset
empties their forward FIFOs, drops every owed cut frame, sets each input's
layout to off and disables every input, and their lock synchronizers leave
reset unlocked, so an input that is not connected counts no lock loss. In
the first two cycles after reset no input is locked yet, so a frame in the
first cycle after reset is ignored, and the first frame received after the
synchronized lock rises is not used either (`Receiving`_). Payloads lost from the forward FIFOs are not
counted, since the counters are cleared too. Every lane's first frame after
reset is an idle frame with layout bit 0, and a lane chooses only idle frames
for a while after it (`Frames after reset`_).


Command symbols
---------------

A symbol is 16 bits: a 3-bit code (bits 15:13), 9 data bits (12:4) and a
4-bit check field (3:0). The check field is the CRC of bits 15:4 with
polynomial x^4 + x + 1, initial value 0, bit 15 first (``nd_symbol_crc`` in
the package). A symbol with a bad check field is dropped.

===== ======== ================================================= ===========
Code  Name     Data bits 12:4                                    Symbols
===== ======== ================================================= ===========
0     DATA     continuation of a multi-symbol command            \-
1     TRIGGER  pattern[3:0] (12:9), tag[4:0] (8:4)               1
2     BCR      ignored                                           1
3     ECR      ignored                                           1
4     SYNC     ignored                                           1
5     WRITE    chip[2:0], broadcast, addr[6:2]                   3
6     READ     chip[2:0], broadcast, addr[6:2]                   2
7     CAL      chip[2:0], broadcast, digital, 0000               2
===== ======== ================================================= ===========

Multi-symbol commands continue with DATA symbols:

* WRITE: DATA ``{addr[1:0], wdata[15:9]}``, then DATA ``{wdata[8:0]}``.
* READ: DATA ``{addr[1:0], 0000000}``.
* CAL: DATA ``{delay[8:0]}``, the injection delay in crossings.

A register or calibration command is carried out when its last symbol arrives,
if ``chip`` equals ``chip_id_i`` or the broadcast bit is set. Otherwise it is
ignored without counting.

TRIGGER, BCR, ECR and SYNC may stand between the symbols of a multi-symbol
command and do not break it. Errors are dropped and counted as follows.

============================================== ============================
Case                                           Counter
============================================== ============================
bad check field                                ``BAD_CHECK``; a multi-symbol
                                               command in progress is also
                                               dropped and counts
                                               ``BROKEN_COMMAND``
DATA with no multi-symbol command in progress  ``UNEXPECTED_DATA``
WRITE, READ or CAL while another is in         ``BROKEN_COMMAND``, and the
progress                                       new command starts
lock lost (synchronized lock falls)            ``LOCK_LOSS``, and a command in
                                               progress counts
                                               ``BROKEN_COMMAND``
============================================== ============================

These counts are made 2 cycles after the strobe of the symbol with the
error, or for a lock loss 2 cycles after the synchronized lock falls.

While the synchronized lock is low no symbol is taken. The synchronizer
delays the lock by two cycles, so a symbol is taken when ``cmd_lock_i`` was
high at least three cycles before its strobe and stayed high. A pattern of 0000 is a
valid trigger symbol with no trigger in it.

BCR and ECR
~~~~~~~~~~~

The bunch counter (BCID, 12 bits) counts crossings. A BCR whose strobe is in
crossing ``s`` makes the BCID of crossing ``s`` zero, so crossing ``t >= s``
has BCID ``(t - s) mod 4096``. The event counter (L1ID, 8 bits) counts every
trigger, accepted or rejected, in crossing order. After an ECR the next
trigger gets L1ID 0. Both values are stored with a trigger when it is taken,
so a BCR or ECR never changes an event already triggered, whatever is still in
flight. Each trigger gets the BCID of the crossing it names. Crossings before
the first strobe after reset count back the same way, so a trigger in the
first symbol gets BCID 4092 to 4095. The 10-bit stamp counter that times the
stored hits is cleared only by ``rst_ni``.


Triggers and hit selection
--------------------------

A pixel has a leading edge in crossing ``k`` when its discriminator, as
sampled, ORed with digital injection and then masked, is high in ``k`` and
low in ``k-1``. A masked pixel gives no hit even when it is injected. Its
ToT is the number of consecutive crossings from ``k`` in which it is high,
counting the masked level, so a mask that applies while the pixel is high
ends its ToT. The ToT saturates at 15, so every hit has a ToT of 1 to 15.

The latency ``L`` (16 to 1,000) and window ``W`` (1 to 4) are set by
``TRIG_LATENCY`` and ``TRIG_WINDOW``. A latency outside that range is clamped
to it when applied. An accepted trigger for crossing ``t``
selects every stored hit whose leading edge is in crossings ``t-L-W+1`` to
``t-L``. A hit appears, with its address and ToT, in the event of every
accepted trigger that selects it, unless it was lost and counted, and in no
other event.

Each trigger bit of a symbol is one trigger. Triggers of one symbol are taken
in crossing order (bit 3 first). A trigger's extended tag is
``{tag[4:0], i[1:0]}`` where ``i`` is the bit position, so two triggers of one
symbol differ.

Decision and region slots
~~~~~~~~~~~~~~~~~~~~~~~~~

Each 2x2-pixel region has eight slots. All leading edges of one region in one
crossing share one slot. A leading edge that finds no free slot is lost, and
each of its pixels counts one lost hit. The slot of stamp ``k`` is decided in
crossing ``k + L + W - 1 + D_DEC``, where ``D_DEC = 7``. If no accepted trigger
selects it, it is free again in that same crossing and can take a leading edge
of that crossing. Otherwise it stays occupied until the core has read it out
for its last trigger. This gives the rule the reference model uses for loss:
with no trigger, a slot is occupied for ``L + W - 1 + D_DEC`` crossings after
its own crossing. With a trigger, it is occupied at least that long and then
until readout, which is not timed by this document.

A trigger's tag closes in crossing ``t + W - 1 + D_DEC`` after the decision
for its last stamp. Data for a tag starts to flow only after the close.

A selected slot is therefore held at least until the tag of its last trigger
closes, unless a resync or a column disable drops it first (see `Dropped
hits`_). The core has read it out by the time that trigger's event carries its
hits, but the readout in between is not timed. A leading edge that comes
while its region's eight slots may all still be held, because some of them
wait for this readout, may find a free slot or none. Either outcome is
allowed. The edge is counted in ``HITS_STORED`` or ``HITS_LOST`` and in its
core's counters accordingly, and its hit is in the events that select it only
when it was stored.

Trigger table and rejection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trigger table has 32 entries. An accepted trigger takes the next internal
tag (0 to 31, round robin) and holds its entry until its event has been handed
from the event builder to the encoder, or longer when a column timed out on it
(see `Column timeout and resync`_). A trigger is rejected when:

* the entry for the next tag is still held, or the last trigger that took
  that tag has not closed (table full, ``REJECTED_FULL``), or
* settling is in progress (``REJECTED_SETTLING``), or
* the trigger is external and self-trigger mode is on (counted in
  ``IGNORED_TRIGGERS`` only, no marker, no L1ID).

A trigger that meets a full table while settling is in progress counts
``REJECTED_SETTLING`` only.

A rejected trigger takes no tag, so the tags of accepted triggers stay
consecutive, and it still takes an L1ID. It leaves a marker in the output. A
marker gives the L1ID of the first of a run of consecutive rejected triggers
and their count. A run can be split over several adjacent markers, and the
markers between two events stand for the triggers that came between them.
For example, while the event with L1ID 1 still waits in the event builder,
an ECR comes and the next two triggers are rejected. They take L1IDs 0 and 1,
so the marker after the event gives L1ID 0 and count 2.

An ECR inside a run does not end it. The marker then counts the triggers
after the ECR too, and their L1IDs start again from 0, so the marker gives
L1ID 5 and count 2 for two rejected triggers with an ECR between them.

The count saturates at 65,535. The length of a longer run can still be taken,
modulo 256, from the L1ID of the event after the marker, because every
trigger takes an L1ID, but only for the part of the run after its last ECR.

Settling
~~~~~~~~

A write to ``TRIG_LATENCY`` or ``TRIG_WINDOW`` goes to a shadow register and
starts settling. From the write on, every trigger is rejected. When the
trigger table is empty and every accepted trigger has closed, the new latency
and window are applied, every slot not yet decided is freed (its hits are
neither read out nor counted lost), and the rejection goes on for 1,024 more
crossings. The second condition matters only when every column is disabled,
because an event is then handed to the encoder, and its entry released,
before its tag closes. Hits with leading edges after the apply are stored
and selected with the new values.

Self trigger
~~~~~~~~~~~~

With ``TRIG_CONTROL.self_trigger`` set, the chip makes its own triggers.
The global hit-OR of crossing ``h`` is the OR of the discriminators (after
digital injection and masking) of all pixels with ``hitor_enable`` set in
enabled columns. For each
crossing ``h`` in which it is high and was low in ``h-1``, a trigger is made
for crossing ``t = h + L + W - 1``, so its window is ``h`` to ``h+W-1``.
The hit-OR of crossing ``h`` reaches the trigger unit 18 cycles after the
crossing edge of ``h`` (phase 2 of crossing ``h+2``), and the trigger is in the
table by the end of phase 4 of crossing ``h+2``. Its decision is made for a
word that leaves the trigger unit in crossing ``h + L + W - 3 + D_DEC``, so
the minimum latency of 16 holds in this mode too. A self trigger's extended tag is
the low 7 bits of the number of self triggers made before it since reset (the
first is 0), and the event header's self-trigger flag is set. Its BCID is
that of crossing ``t`` as counted when the trigger is made.

A write of ``TRIG_CONTROL`` whose last symbol has its strobe in crossing ``s``
applies to rises of the hit-OR from crossing ``s-1`` on, and to the external
triggers of the symbols after it, which name crossings from ``s`` on. After
self-trigger mode is switched off, external triggers are still ignored in
symbols whose strobe comes two or more crossings before the close of the last
self trigger already made, and taken from later symbols
(`Ordering and collision rules`_), so triggers stay in crossing order.


Fine time of arrival
--------------------

A pixel with ``fine_enable`` set in its configuration byte is timed to one
clock cycle inside its crossing. Its hits carry a fine value, the cycle of the
crossing in which the pixel last went high before the crossing sample that saw
its leading edge. ``OUTPUT_MODE.fine_time`` puts the values into the data.
With no pixel selected and ``fine_time`` off, the chip's outputs are those of
a chip without the feature.

Window and value
~~~~~~~~~~~~~~~~

The fine window of crossing ``n`` is the cycles after the crossing edge of
``n-1`` up to and including the cycle that ends at the crossing edge of
``n``. Its cycles are numbered from 0, so in the normal 12-cycle window
cycle 0 is phase 9 of crossing ``n-1`` and cycle 11 is phase 8 of crossing
``n``. The pixel's level in a cycle is ``disc_i`` ORed with the digital
injection of that cycle, and it counts only while the pixel is not masked.

A hit with its leading edge in crossing ``n`` (low at the sample of ``n-1``,
high at the sample of ``n``) has as its fine value the number of the last
window cycle ``w`` in which the level is high and the level of the cycle
before is low (for ``w`` = 0, the cycle before is the one sampled at the edge
of ``n-1``). Since the level is low before the window and high at its end,
there is always such a cycle. A pulse that rose and fell between two samples
sets no value, so only the rise that the crossing sample saw is reported.

A hit has no fine value when its pixel does not have ``fine_enable`` in
crossing ``n``, or when the crossing edge of ``n-1`` was not exactly 12
cycles before that of ``n``. The configuration byte of crossing ``n`` is the
one that its leading edge follows (see `Pixel configuration timing`_), so a
write in the word of crossing ``x`` sets the selection of crossings from
``x+1`` on, for the whole window. Windows that are not 12 cycles long are
these:

* After reset the first crossing edge is that of crossing ``s+1`` (the state
  before ``s+2``), so the first window is that of ``s+2``, and it is 12
  cycles long. Every ``fine_enable`` is 0 after reset, so no hit of the first
  crossings is selected unless the byte is written first.
* After lock is regained with the first strobe ``k`` cycles off the old grid
  (``k`` of 1 to 11), the first crossing edge on the new grid comes ``12 + k``
  cycles after the one before. That is the edge of ``s+1`` for ``k`` up to 3
  and the edge of ``s+2`` for ``k`` of 4 to 11. The hits of that crossing carry
  no fine value. With ``k`` = 0 every window is 12 cycles long.

A fine value is a property of the hit, stored with it in its slot. Every
event that selects the hit carries the same value, and the value of a pixel
that fires in two crossings of one window belongs to each of its two hits.

Digital injection rises in window cycle ``fine_phase`` of crossing ``f``, so
an injected pixel with ``fine_enable`` and a quiet ``disc_i`` reports
``fine_phase`` exactly. A front end that sets a level at phase ``q`` of
crossing ``n`` and holds it rises in window cycle ``q + 3`` of ``n`` for
``q`` up to 8, and in window cycle ``q - 9`` of ``n + 1`` for ``q`` of 9 to
11.

Fine time data
~~~~~~~~~~~~~~

With ``fine_time`` on, every quarter-core record is followed, after its ToT
(or after its map with ToT off), by these fields:

=============================== ==== ==============================================
Field                           Bits Meaning
=============================== ==== ==============================================
crossing                        2    the record's crossing inside the window of
                                     the event's trigger, 0 for ``t-L-W+1`` up to
                                     ``W-1`` for ``t-L``
per hit pixel, in map order:
value follows                   1    1 if the hit has a fine value
value                           4    window cycle, 0 to 11, only when it follows
=============================== ==== ==============================================

The chip works the crossing out from stamps. Every record carries the two low
bits of the stamp of its hits' crossing, and every accepted trigger keeps the
two low bits of the stamp of ``t-L-W+1``, taken with the latency and window
that its decision uses. The crossing is the difference of the two, modulo 4.
Stamps wrap at 1,024, a multiple of 4, so the difference holds across the wrap.

Map order is the raw map's order (pixel (0,0) first, row by row). Every
record has one crossing, because with ``fine_time`` on the encoder starts a
new record when a region record's crossing differs (see `Event body`_).

For example, take the event of `Example`_ with ``fine_time`` on, W = 2 and a
second hit at row 5, column 11 (pixel (1, 3) of the same record) with ToT 2.
Both leading edges are in crossing ``t-L``, the second of the window. The
pixel at row 5, column 10 has ``fine_enable`` and last rose in window cycle 6
(phase 3 of that crossing), and the pixel at column 11 does not have it.

================================= ==============================================
Bits                              Meaning
================================= ==============================================
1                                 new-stream bit
0000                              stream number
11 0 0 000 1 1 00 1               stream header, lanes field 3, then lane code 0
                                  and fine_time
1                                 event
0010011 00 000100100011 00000111  extended tag, flags, BCID, L1ID
011 000001                        column 1
0000001 0                         row 1, half 0
10 0 0 11                         root 10, top half 01, row 1 01, pair 11
0011 0010                         ToT 3 and 2
01                                crossing 1 of the window
1 0110                            pixel (1, 2), value 6
0                                 pixel (1, 3), no value
000                               end of event
00                                end of stream
================================= ==============================================

The first payload carries the first 59 bits of the stream and the second,
after its new-stream bit (0), the last 27. The two payloads are
``0x860CC982460EC102`` and ``0x4664D80000000000``.

The fields add 2 bits a record and 1 bit a hit, plus 4 bits for each hit with
a value. At the requirements' load (3 GHz/cm2, clusters of four, about 118
records and 288 hits an event at W = 1) an event grows by about 525 bits with
no pixel selected (lane load about 0.84 on four lanes at 1 MHz against 0.73),
by about 600 bits with one pixel in 16 selected, and by about 1,680 bits with
every pixel selected. With every pixel selected the lane load at 1 MHz on four
lanes reaches 1 at about 2.8 GHz/cm2, which is the highest hit rate four lanes
carry. The latency target's margin is kept up to about 2 GHz/cm2 (lane load
0.73), so a full selection is for lower rates. The requirement targets are
measured with ``fine_time`` off.


Calibration
-----------

A CAL command whose last symbol's strobe is in crossing ``e`` fires an
injection in crossing ``f = e + delay`` (a delay below 2 is taken as 2). A
later CAL command whose last symbol's strobe is in crossing ``f-2`` or earlier
replaces the injection, and one after that leaves it to fire. The injected
pixels are those with ``inject_enable`` set whose row ``r`` and column ``c``
satisfy ``row_mask[r mod 8]`` and ``col_mask[c mod 8]``, where the masks start
from ``INJECT_ROW_MASK`` and ``INJECT_COL_MASK``. With ``CAL_CONTROL.step``
set the row mask rotates left by one place after each injection. A write to
either mask register reloads it.

* Analog (digital bit 0): ``inject_o`` of the injected pixels is high from
  the crossing edge of ``f-1`` to that of ``f``, which is exactly 12 cycles,
  from phase 9 of crossing ``f-1`` to phase 8 of crossing ``f``, except
  around a lock regain (`Ordering and collision rules`_). Every other
  ``inject_o`` stays low. Each ``inject_o`` comes straight from a register,
  so it never glitches. The front end may answer with a hit. The cores take
  the pulse from the broadcast word of crossing ``f`` as it arrives, one
  crossing before they apply that word.
* Digital (digital bit 1): the discriminator of each injected pixel is forced
  high inside the chip for ``CAL_CONTROL.width`` crossings (0 is taken as 1)
  from ``f``, ORed with ``disc_i``. Cycle by cycle, the forced level rises in
  window cycle ``CAL_CONTROL.fine_phase`` of crossing ``f`` (12 to 15 are
  taken as 11) and falls after the crossing edge of ``f + width - 1``. The
  crossing samples see it high in crossings ``f`` to ``f + width - 1``
  whatever the phase, which matters only to pixels with ``fine_enable``.

Either kind is carried in the broadcast word of crossing ``f`` (see
`Pixel configuration timing`_), which leaves the trigger unit in crossing
``f-2``. ``CAL_CONTROL`` is read when the injection's word leaves.


Register map
------------

Registers are 16 bits. Global read-write registers are triplicated with a
voter, and the voted value is written back to all three copies every cycle. A
corrected disagreement counts ``TMR_CORRECTIONS``. A write in the same cycle as
a refresh wins. Unlisted addresses read as 0 and ignore writes. Write-only
registers read as 0. Reads return their value through the readback queue (see
`Service frames`_).

===== ================== ====== ========== ======================================
Addr  Name               Access Reset      Fields
===== ================== ====== ========== ======================================
0x00  CHIP_INFO          RO     0x0100 |   [15:8] revision, [2:0] ``chip_id_i``
                                chip
0x01  TRIG_LATENCY       RW     500        [9:0] latency L (16 to 1,000); write
                                           starts settling
0x02  TRIG_WINDOW        RW     0          [1:0] W-1; write starts settling
0x03  TRIG_CONTROL       RW     0          [0] self_trigger
0x04  OUTPUT_MODE        RW     0x0060     [0] raw_map, [1] tot_off,
                                           [4:2] prefix_table, [5] bcid_enable,
                                           [6] l1id_enable, [8:7] lanes
                                           (0: 1, 1: 2, 2: 4, 3 taken as 4),
                                           [9] fine_time, [10] source_field
0x05  STREAM_EVENTS      RW     16         [7:0] events per stream (0 taken as 1)
0x06  SERVICE_RATIO      RW     50         [7:0] N, every N-th frame of a lane is
                                           a service frame (0: none, 1 taken as 2)
0x07  BUILD_TIMEOUT      RW     4095       [15:0] starved cycles before a column
                                           timeout
0x08  RESYNC_BOUND       RW     1024       [15:0] units of 64 cycles a column may
                                           owe a done marker before a resync
                                           (65535: never)
0x09  COL_ENABLE_0       RW     0xFFFF     columns 15:0
0x0A  COL_ENABLE_1       RW     0xFFFF     columns 31:16
0x0B  COL_ENABLE_2       RW     0xFFFF     columns 47:32
0x0C  COL_ENABLE_3       RW     0x0003     [1:0] columns 49:48
0x0D  CAL_CONTROL        RW     0x0001     [3:0] digital width, [4] step,
                                           [8:5] fine_phase (0 to 11)
0x0E  INJECT_ROW_MASK    RW     0x00FF     [7:0]
0x0F  INJECT_COL_MASK    RW     0x00FF     [7:0]
0x10  PIX_ROW            RW     0          [8:0] pixel row
0x11  PIX_PAIR           RW     0          [7:0] pair column (pixels 2j, 2j+1),
                                           [15] all rows
0x12  PIX_WRITE          WO     \-         write D: pixel 2j gets D[7:0], pixel
                                           2j+1 gets D[15:8]
0x13  PIX_READ           WO     \-         write: read the addressed pair
0x14  CORE_SELECT        RW     0          [5:0] core column, [11:6] core row
0x15  CORE_READ          WO     \-         write D: read the selected core's
                                           counter, D[1:0] = 0 stored, 1 lost,
                                           2 dropped (3 is taken as 2)
0x16  MON_CONTROL        WO     \-         write with [0] set clears every
                                           monitor counter
0x17  STATUS             RO     \-         [5:0] table entries held, [6]
                                           settling, [7] aligned, [9:8] active
                                           lane code, [12:10] input lock,
                                           [15:13] forwarding
0x18  MERGE_CONTROL      RW     0          [0] input 0 enable, [2:1] input 0
                                           lane, [3] input 1 enable, [5:4]
                                           input 1 lane, [6] input 2 enable,
                                           [8:7] input 2 lane
0x19  DATA_PACE          RW     0          [3:0] pace P, one own data frame
                                           in P frames of a lane (0 and 1: off)
0x3E  MONITOR_32         RO     0          counter 32: low half at 0x3E, high
                                           half at 0x3F
0x40+ monitor counters   RO     0          32-bit counter k (0 to 31): low
                                           half at 0x40+2k, high half at
                                           0x41+2k
===== ================== ====== ========== ======================================

A read of a read-write register returns its fields as last written, before
any clamping, and 0 in the other bits.

Reading the low half of a monitor counter also copies its high half into a
holding register, and reading the high half returns that copy, so the two
reads form one value. A counter that counts in the same cycle as it is read
returns the value before the count. A clear in the same cycle as a count
wins. Monitor counters wrap.
Counter 32 would need addresses 0x80 and 0x81, beyond the 7-bit address of
a command, so its halves are at 0x3E and 0x3F.

``STATUS`` shows the chip's state in the cycle of the read. Bits [5:0] count
the trigger table entries held, and bit 6 is high while settling is in
progress. Bit 7 (aligned) rises at the first symbol strobe after reset, from
which the stamp counter and BCID run, and falls only at reset. Bits [9:8] hold
the lane code of the stream that the lane framer is sending (0: one lane, 1:
two, 2: four, never 3). The code is 0 after reset and changes when the framer
deals the first payload of a stream with a new lane count.
Bits [12:10] hold the synchronized lock of inputs 0 to 2. Bits [15:13] show
which inputs are forwarding, from the new-stream payload at which forwarding
starts until it stops (`Forwarding`_). ``MERGE_CONTROL`` and ``DATA_PACE``
are described in `Merging neighbor chips`_ and `Data pace`_.

The pixel configuration byte (``nd_pixel_config_t``) holds trim [3:0], mask
[4], inject_enable [5], hitor_enable [6] and fine_enable [7]. A masked pixel
gives no hits, no hit-OR and no fine value. Writes reach the matrix in
command order, at the crossing given in `Pixel configuration timing`_.

Pixel configuration timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

Pixel writes (``PIX_WRITE``) and matrix reads (``PIX_READ``, ``CORE_READ``)
travel to the cores as the operation of a broadcast word. Each crossing has
one word, and the word of crossing ``x`` is applied at the crossing edge of
``x``. Let crossing ``s`` hold the strobe of the last symbol of the WRITE. The
operation goes into the word of crossing ``s+2``, or into the word of crossing
``s+3`` when the word of ``s+2`` carries an injection (see `Calibration`_). An
operation is never delayed by a resync.

The regions take a written byte at the edge that applies its word, after
sampling with the old byte. So with the word of crossing ``x``, leading
edges of crossings up to ``x`` follow the old mask, trim, injection and hit-OR
enable, and those from crossing ``x+1`` on follow the new ones. For example,
a mask write whose last symbol has its strobe in crossing 100 goes into the
word of crossing 102. A hit with its leading edge in crossing 102 is stored,
and one in crossing 103 is not. If the word of crossing 102 carries an
injection, the write goes into the word of 103 and the hit of 103 is still
stored. An analog injection in crossing ``f`` reads ``inject_enable`` at the
edge of ``f-1``, so it follows a write in the word of ``x`` from ``f = x+2``
on. ``trim_o`` changes in the cycle after the edge of ``x``.

A write of ``COL_ENABLE_n`` takes effect in the matrix in the same way as a
word, without an operation. The enables are sampled in phase 5 of every
crossing and travel beside the word of two crossings later, so a write whose
last symbol has its strobe in crossing ``s`` applies from crossing ``s+2``.

Monitor counters
~~~~~~~~~~~~~~~~

===== ====================== ==================================================
k     Name                   Counts
===== ====================== ==================================================
0     HITS_OUT               pixel hits handed to the encoder
1     TRIGGERS_RECEIVED      triggers offered to the table
2     TRIGGERS_ACCEPTED      accepted triggers
3     REJECTED_FULL          triggers rejected with the table full
4     REJECTED_SETTLING      triggers rejected while settling
5     HITS_LOST              pixel hits lost to region overflow, all columns
6     COLUMN_TIMEOUTS        column timeouts
7     COLUMN_RESYNCS         column resyncs
8     BUILDER_STALLS         cycles the event builder was stalled from
                             downstream
9     LANE_STALLS            cycles the payload buffer was full
10    BAD_CHECK              symbols with a bad check field
11    BROKEN_COMMAND         dropped multi-symbol commands
12    UNEXPECTED_DATA        DATA symbols outside a command
13    LOCK_LOSS              falls of the synchronized lock
14    TMR_CORRECTIONS        corrected register disagreements
15    SELF_TRIGGERS          self triggers made
16    IGNORED_TRIGGERS       external triggers ignored in self-trigger mode
17    LATE_DISCARDS          pixel hits discarded after a column timeout or
                             resync
18    HITS_STORED            pixel hits stored in region slots, all columns
19    READBACK_DROPPED       readback entries dropped with the readback queue
                             full, and matrix reads dropped with their core's
                             readback store full, their column disabled or
                             their readback dropped by a column resync
                             (`Matrix reads`_)
20    HITS_DROPPED           pixel hits dropped by a column resync, all columns
                             (`Dropped hits`_)
21    FORWARDED_0            payloads of input 0 forwarded onto a lane
22    FORWARDED_1            the same for input 1
23    FORWARDED_2            the same for input 2
24    FORWARD_DISCARDS_0     data payloads of input 0 received while locked
                             and enabled and not forwarded
25    FORWARD_DISCARDS_1     the same for input 1
26    FORWARD_DISCARDS_2     the same for input 2
27    INPUT_ERRORS_0         frames of input 0 received while locked with a
                             bad sync header or an unknown block type, not
                             counting the first frame after each rise of
                             the synchronized lock (`Receiving`_)
28    INPUT_ERRORS_1         the same for input 1
29    INPUT_ERRORS_2         the same for input 2
30    INPUT_LOCK_LOSS_0      falls of the synchronized lock of input 0
31    INPUT_LOCK_LOSS_1      the same for input 1
32    INPUT_LOCK_LOSS_2      the same for input 2
===== ====================== ==================================================

Per-core counters
~~~~~~~~~~~~~~~~~

Every core has three 16-bit wrapping counters, pixel hits stored, pixel hits
lost and pixel hits dropped, read through ``CORE_SELECT`` and ``CORE_READ``.
For every core the pixel leading edges seen equal hits stored plus hits lost.
Hits dropped counts the stored hits that a column resync took from the core
before they were read out (`Dropped hits`_). Cores of a disabled column take
no hits and count none.


Data format
-----------

Payloads
~~~~~~~~

The output is a sequence of 64-bit payloads. Bit 63 of a payload is the
new-stream bit. The other 63 bits carry the stream's bit string, first bit at
bit 62. A stream with lane count ``N`` (1, 2 or 4) fills a whole multiple of
``N`` payloads, and its payloads are dealt to lanes 0, 1, ..., N-1, 0, 1 and so
on, so every stream starts on lane 0. The first payload of a stream on each
lane has the new-stream bit set and starts with the 4-bit stream number, which
counts streams from 0 after reset and wraps. On lane 0 the stream header
follows. The stream's bit string runs through its payloads in dealing order.

With ``OUTPUT_MODE.source_field`` on, bits 62:61 of every data payload hold
its source, 0 for the chip's own data and ``k+1`` for a payload forwarded
from input ``k`` (`Merging neighbor chips`_). The stream then starts at bit
60, so a payload carries 61 of its bits.

Stream
~~~~~~

The stream header is 9 bits: lanes (2, the lane code of ``OUTPUT_MODE``, with
3 sent as 2 like the four lanes it stands for), raw_map, tot_off, prefix_table
(3), bcid_enable, l1id_enable. With ``fine_time`` off this is the whole
header. With ``fine_time`` on the lanes field holds 3, which marks an extended
header, and 3 bits follow the nine: the lane code (2, again with 3 sent as 2)
and fine_time (1, always 1 from this chip). A decoder that finds lanes = 3
reads the extension, so a stream with the fine time off is bit for bit the
same as before the fine time existed.

With ``source_field`` on the header always takes the extended form, whatever
``fine_time``, and the extension has a fourth bit, source_field (always 1).
The header alone cannot show whether that bit is there, so a decoder takes
it from the lane's layout (`Frames`_). With ``source_field`` off the header
is as above.

The header is followed by items, each starting with a prefix. The new-stream
bits, the sources and the stream numbers are not part of the stream's bit
string, so the first payload of a stream on a lane other than 0 gives 59 bits
to it and every other payload 63, or 57 and 61 with ``source_field`` on.
Items:

======= ================ ======================================================
Prefix  Item             Fields after the prefix
======= ================ ======================================================
1       event            header, then event body
01      rejection marker first L1ID (8), count (16)
00      end of stream    none; the rest of the stream's payloads is zero
======= ================ ======================================================

The event header is the extended tag (7), the flags (2: self trigger, then a
reserved 0), BCID (12) if bcid_enable and L1ID (8) if l1id_enable. A stream
holds at most ``STREAM_EVENTS`` events. It ends after that many, when the next
event was encoded with other output modes, or as soon as no event is waiting
and the payload buffer has run empty. Payloads already passed on to the lane
framer (2 in its input FIFO, 4 in each lane's FIFO and the frame that each
lane offers) do not count, so a stream can end while its last payloads wait
on held lanes. A stream may hold only markers.

Event body
~~~~~~~~~~

The body is a sequence of tokens, and a current column that starts before
column 0:

======= ========================================================================
Token   Meaning
======= ========================================================================
1       record in the current column, with a row code
010     next column (current + 1), then a record with an absolute row
011     column (6 bits), then a record with an absolute row
001     column timeout: column (6 bits) becomes current, and that column's
        remaining hits for this event are missing
000     end of event
======= ========================================================================

A record is one quarter-core (4x4 pixels) map. Its address is the core
column, the quarter-core row in the column (pixel row / 4, 7 bits) and the
half (0 for pixel columns 8c to 8c+3, 1 for 8c+4 to 8c+7). The row is given
absolute (7 bits) after a column token, and after a ``1`` token as a code
relative to the previous record: ``0`` same row, ``10`` next row, ``11`` then
7 bits absolute. The half bit follows the row. Then comes the map and the ToT.
With ``fine_time`` on, the fine fields of `Fine time data`_ follow the ToT (or
the map, with ToT off).

Records of one event come in column order, and within a column in row order
(a row may repeat). The encoder always uses the shortest token: ``010`` for
the next column and ``0`` or ``10`` where the row allows it. Records of one region for one event may be split over two
records with the same address when the same pixel fired twice inside the
window. With ``fine_time`` on, a region record whose crossing differs from
that of the quarter-core record being built also starts a new record with the
same address, so every record has one crossing. The order of hits inside an
event is free and a decoder must not rely on it beyond the address rules
above.

Maps
~~~~

Pixel (i, j) of a quarter-core is row i (0 at the top) and column j (0 at the
left). A raw map is 16 bits, pixel (0,0) first, row by row. A tree map codes
the occupancy of the 4x4 map as a binary tree: the map splits into halves
(rows 0-1, rows 2-3), each half into rows, each row into pairs (columns 0-1,
2-3) and each pair into pixels. For every occupied node, in depth-first
pre-order (node, then its first child's subtree, then its second's), its
child pattern is sent as one codeword. The pattern is ``10`` for first child
only, ``01`` for second child only and ``11`` for both. ``prefix_table``
assigns the three codewords:

============ ========= ========= =========
prefix_table ``0``     ``10``    ``11``
============ ========= ========= =========
0            01        10        11
1            01        11        10
2            10        01        11
3            10        11        01
4            11        01        10
5            11        10        01
6, 7         as 0
============ ========= ========= =========

With ToT on, the ToT of every hit pixel follows the map, 4 bits each, in the
raw map's pixel order.

Example
~~~~~~~

One event, one lane, tree maps with table 0, ToT on, BCID and L1ID on,
stream number 0. The trigger has tag 4 in bit position 3 (extended tag
0b0010011), BCID 0x123, L1ID 7, and selects one hit at row 5, column 10, ToT
3. The hit is in core column 1, quarter-core row 1, half 0, pixel (1, 2).

================================= ==============================================
Bits                              Meaning
================================= ==============================================
1                                 new-stream bit
0000                              stream number
00 0 0 000 1 1                    stream header
1                                 event
0010011 00 000100100011 00000111  extended tag, flags, BCID, L1ID
011 000001                        column 1
0000001 0                         row 1, half 0
10 0 0 10                         root 10, top half 01, row 1 01, pair 10
0011                              ToT 3
000                               end of event
00                                end of stream
================================= ==============================================

The two payloads are ``0x800E4C1230760814`` and ``0x2300000000000000``.

With ``fine_time`` on, the same event as stream 1 changes in three places.
The stream header becomes the extended one, ``11 0 0 000 1 1 00 1``. The
trigger's window starts at a crossing whose stamp ends in ``10``, and the hit
was in that crossing with fine value 5, so ``00 1 0101`` (crossing 0, value
follows, 5) comes after the ToT. The first payload now gives 47 bits to the
stream, and the two payloads are ``0x8E0CC982460EC102`` and
``0x4465400000000000``.

With ``source_field`` on and ``fine_time`` off, the same event as stream 2
has the header ``11 0 0 000 1 1 00 0 1`` and source 00 after each new-stream
bit. The first payload gives 44 bits to the stream, and the payloads are
``0x8583193048C1D820`` and ``0x0A23000000000000``. A primary that forwards
them from input 1 writes source 2 into both, so they leave its lane as
``0xC583193048C1D820`` and ``0x4A23000000000000``.


Frames
------

A frame is a 2-bit sync header (``lane_frame_o[l][65:64]``) and a 64-bit
scrambled payload (bits 63:0). Data frames have sync header ``01`` and carry
one stream payload. Control frames have ``10`` and a block type in payload
bits 63:56:

=========== ====== ===========================================================
Frame       Type   Payload bits 55:0
=========== ====== ===========================================================
idle        0x1E   [0] layout, the rest zero
readback    0x4B   [55:52] source, [51:32] address, [31:19] zero, [18] layout,
                   [17:16] origin, [15:0] data
monitor     0x2D   [55:51] counter index k[4:0], [50] k[5], [49:33] zero, [32]
                   layout, [31:0] value
cut         0x55   [1:0] source of the cut stream (1 to 3), the rest zero
=========== ====== ===========================================================

The layout bit is the chip's active ``source_field`` (`Source field`_), and it
tells a receiver how to read the lane's data payloads. The origin is 0 for the
chip's own readback entries and ``k+1`` for an entry from input ``k``. With
``source_field`` off and no input enabled, idle, readback and monitor frames
are bit for bit those of a chip without inputs, because bit 50 is 0 for
counters 0 to 31.

Each lane scrambles every payload, control frames too, with its own
self-synchronizing scrambler x^58 + x^39 + 1. Bit 0 of the payload is
scrambled first and bit 63 last: ``out = in ^ S[38] ^ S[57]``, then the
register shifts with ``out`` entering ``S[0]``. The state is all ones after
reset. The sync header is not scrambled.

When a frame is taken, the lane chooses the next one, the first of these
that it has:

#. a service frame, if one is due,
#. a cut frame owed on the lane (`Forwarding`_),
#. the head of the forward FIFO of an input forwarded on the lane, taking
   turns in input order when several inputs have one,
#. the head of the lane's own payload FIFO, if the data pace allows it,
#. an idle frame.

Forwarded payloads come before the chip's own because an input cannot be
held back, while the chip's own data waits in the payload buffer under the
trigger table's flow control. A forwarded payload is a data frame like any
other and goes through the lane's scrambler. Lanes not active in the current
lane count have no data of the chip's own, and they carry forwarded data
only when an input names them.

Data pace
~~~~~~~~~

``DATA_PACE`` holds P. With P of 2 or more, a lane sends a data frame of the
chip's own at most once in P frames, so after one it sends at least P-1
other frames (service, cut, forwarded or idle) before the next. Each lane counts
on its own from its last own data frame, and the count starts full after
reset, so the first own data frame is never held back. A new P applies to the
choices made from 8 cycles after the strobe of the write's last symbol. P of
0 or 1 turns pacing off. The pace is for secondaries that share a lane of the
primary (`Budget`_), so that their bursts wait in their own payload buffers,
where an overload ends as counted rejections rather than as cut streams.

Frames after reset
~~~~~~~~~~~~~~~~~~

A lane chooses only idle frames in the first 45 cycles after reset (cycles
0 to 44, cycle 0 being the first cycle after reset). The first frame offered
is idle, and so is every frame chosen at a take in those cycles, because no
data frame can exist yet. A data frame of the chip's own needs a stream
payload, which needs an event that has ended, and an event ends only after
the done markers of its tag, which the cores send after the tag closes. The
earliest trigger is bit 3 of a symbol whose strobe is in cycle 0, crossing
``s``. It names ``s-4``, and with W = 1 after reset its tag closes at the
crossing edge of ``s+3``, which ends cycle 44 (`Decision and region slots`_).
The stream number and headers ahead of the event's body (at most 47 bits)
do not fill a payload.
Whatever else could give a data frame sooner (a rejection marker, disabled
columns, a short ``BUILD_TIMEOUT``, a forwarded payload) needs a register
write or a full trigger table, and a write's last symbol is at the third
strobe, cycle 96, at the earliest. The first
service frame is frame 49, chosen in cycle 48 at the earliest.

The number of idle frames therefore depends on the pulls. A serializer that
pulls at the nominal line rate (takes 24 or 25 cycles apart) from reset on
takes frame 0 by cycle 24, so frames 0 and 1 are always idle, and frame 2 too
when frame 1 is taken by cycle 44. At least two idle frames is the bound a
receiver may rely on. A serializer that pulls every cycle gets 46. Note that
the trigger latency gives no longer bound, because the event of a trigger
that names a crossing before reset is empty but still leaves.

Service frames
~~~~~~~~~~~~~~

Each lane keeps its own ratio in use M and counts the position of every frame
it sends. The frame after a service frame has position 0, and so does the
frame after one sent while M is 0. Every other frame has the position of the
frame before it plus one. A frame is a service frame when M is not 0 and its
position is M-1, so with M = N every N-th frame is a service frame. After
reset M is 50 (the reset value of ``SERVICE_RATIO``), frame 0 has position 0,
and the first service frame is frame 49.

A lane loads M from ``SERVICE_RATIO`` in the cycle in which it chooses a
service frame, and in every cycle in which it chooses a frame while M is 0.
The new value counts from the next frame. A new ratio therefore takes effect
from each lane's next service frame, and from the lane's next frame if its
ratio was 0. A write reaches the lanes within 8 cycles of the strobe of its
last symbol, so a lane that chooses a service frame in those cycles may load
either value. For example, with M = 50 on lane 0 and a write of 10 while
lane 0 is at position 20, lane 0 still sends its service frame at position
49, and then one every 10 frames.

A service frame carries the oldest readback entry if one is queued and the
lane carries data, otherwise the next monitor counter in a rotation shared by
all lanes. A lane carries data when it is active in the current lane count or
named by an enabled input in the active ``MERGE_CONTROL``, so an answer never
leaves on a lane that may not be connected. This changes the one- and
two-lane modes of chips without inputs, where any lane took readback entries
and an answer could be lost, uncounted, on an unconnected lane. Monitor frames
still go on every lane. The readback queue holds 16 entries, the chip's own and
those of its inputs (`Readback through the primary`_). An entry that finds it
full is dropped and counts ``READBACK_DROPPED``. Every other entry leaves on
exactly one service frame. A register read takes its value and enters the
queue 2 cycles after the strobe of its last symbol, so a service frame chosen
from the next cycle on can carry it.

The rotation runs over counters 0 to 20 while no input is enabled in the
active ``MERGE_CONTROL``, and over 0 to 32 while any input is. Whether counter
21 or counter 0 follows counter 20 is decided when the rotation passes 20, and
counter 0 always follows counter 32. A chip that does not merge therefore
sends the same monitor frames as before the inputs existed.

============= ========================================= =========================
Source        Address                                   Data
============= ========================================= =========================
0 register    register address                          register value
1 pixel       ``{row[8:0], pair[7:0]}``                 pixel 2j+1 byte, pixel 2j
                                                        byte
2 stored      ``{core column[5:0], core row[5:0]}``     core counter
3 lost        ``{core column[5:0], core row[5:0]}``     core counter
4 dropped     ``{core column[5:0], core row[5:0]}``     core counter
============= ========================================= =========================

The content of a service frame is fixed when the lane chooses it, which is at
the take of the lane's frame before it, and a readback entry leaves the queue
at that moment. Readback entries therefore leave in the order in which the
lanes chose their service frames. When several lanes choose a service frame in
the same cycle, the lowest of them that carries data takes the readback entry
and the others send monitor counters in lane order. The serializers may pull the chosen frames in
another order, so readback frames can be seen out of queue order across
lanes. For example, with entries A and B queued, lane 2 chooses a service
frame in cycle 100 and gets A, and lane 0 chooses one in cycle 103 and gets B.
If lane 0's serializer pulls before lane 2's, B is seen first. A receiver that
needs the queue order sorts the readback frames by the take before each of
them on its own lane. On one lane, readback frames are always in queue order.

The monitor rotation follows the same order of choices, lowest lane first in
one cycle. Reset starts it again from counter 0, so the first monitor frame
chosen after reset carries counter 0, whichever lane chooses it. When
``rst_ni`` falls, the frame that each lane offers is dropped, together with the
monitor counter or readback entry chosen for it at the lane's last take. These
are not sent again, so up to one counter a lane can be missing from the
rotation before a reset. For example, lane 3 chooses counter 19, then lane 0
chooses counter 20 and lane 2 counter 0. If the reset comes while lane 0 still
offers its frame, the receiver sees counter 19 followed by counter 0, and the
first monitor frame after the reset carries counter 0 once more.

Matrix reads
~~~~~~~~~~~~

A pixel read (``PIX_READ``) or a core counter read (``CORE_READ``) is carried
out by the addressed core at the crossing edge that applies its broadcast
word. A core counter read leaves out the leading edges sampled at the crossing
edge that carries it out.
The core puts the answer into its own readback store, which sends its
entries in read order into the column chain whenever the core holds no token
and its chain stage has room. At the foot of the column the entry travels down
the column link with the column's records and done markers, is split off at
the column's end-of-column buffer beside the event builder, and is merged with
the entries of the other columns into the readback queue (`Floorplan links`_).
From there it leaves like any other readback entry. The reads of one core
share one chain and one link, so they are answered in command order.

A pixel or core counter read of a core in a disabled column is not sent to
the matrix. It is dropped when its command is carried out and counts
``READBACK_DROPPED`` once, within 16 cycles of the strobe of its last
symbol. The column enable in force for this is the register value at that
strobe, so a read in the same command period as an enable write follows the
write. A read addressed outside the matrix is not sent either, and it is
counted in ``READBACK_DROPPED`` like a read of a disabled column.

The store of every core holds 4 entries. A read that finds it full is dropped
at the core. It is never answered and counts ``READBACK_DROPPED`` once, within
19 cycles of its crossing edge, because the count travels with the crossing
sums. The store counts as full at that edge even if
its oldest entry leaves in the same cycle. The host therefore sees such a drop
as a missing readback and one more count. Each read is a three-symbol WRITE,
so the host can read one core at most once every 12 crossings, and at that
rate a read is dropped only after the oldest entry of the store has waited
about 48 crossings (576 cycles). This happens only while the column is held,
for example behind held lanes or a stalled event builder.

Because the reads of one core are answered in command order, the missing read
can be told from the readbacks of that core. For example, a core whose column
is held gets reads A to F of its stored counter 12 crossings apart. A to D
fill its store and E is dropped, which counts ``READBACK_DROPPED``. If the
column moves again before F arrives, F is stored, and A, B, C, D and F come
back in that order.

A column resync or disable drops the readbacks that the column still holds
(`Column timeout and resync`_). Each of them counts ``READBACK_DROPPED`` once,
so every pixel or core counter read ends either answered on a service frame or
counted once. The count comes where the readback was held:

======================================== =====================================
Readback held in                         Counted within
======================================== =====================================
a core's store or chain stage, resync    19 cycles of the crossing edge that
                                         applies the resync
a core's store or chain stage, disable   31 cycles of the first crossing edge
                                         at which the cores see the disable
the column's end-of-column buffer        H + 4 cycles of the crossing edge
                                         that applies the resync
======================================== =====================================

A readback that moves from one core to the next in the cycle of the flush is
counted by the lower core, and one that moves onto the link goes on to the
end-of-column buffer. For example, a host that reads cores 3 and 9 of column
20 while the column is held and then disables it gets no readback of either
read, and ``READBACK_DROPPED`` grows by two.

Lane count
~~~~~~~~~~

The lane count is an output mode. A stream with a new lane count is dealt only
after every payload of earlier streams has been taken by the serializers, and
it starts on lane 0. The lane count is 1 after reset.


Output modes
------------

``OUTPUT_MODE`` is sampled at the encoder input once per event, at the event
header, and the event carries the sampled modes with it. ``fine_time`` and
``source_field`` are output modes like the others. A stream holds only
events of one set of modes, so a stream header always describes its events.
``STREAM_EVENTS`` is sampled when a stream starts. A mode change therefore
never corrupts an event in flight.


Merging neighbor chips
----------------------

A chip can carry the data of up to three neighbor chips on its own lanes, so
that a module of four chips at a lower hit rate needs fewer links. The chip
that does so is the primary, and the chips it carries are its secondaries.
Each secondary sends on one lane into one input of the primary, and the
primary forwards the secondary's data payloads whole, writing only their
source into them. Nothing is decoded or repacked on the way. Every chip of
such a module runs with ``source_field`` on, and every secondary with one
lane. With ``MERGE_CONTROL`` and ``source_field`` at their reset values, a
chip sends what a chip without inputs sends, except that readback entries
leave only on lanes that carry data (`Service frames`_).

For example, in a module on one link, lane 0 of each secondary goes to an
input of the primary, ``MERGE_CONTROL`` enables the three inputs on lane 0,
and the secondaries run with ``DATA_PACE`` at 4. The receiver of the
primary's lane 0 sorts the data payloads by source and decodes each chip's
streams on its own.

Receiving
~~~~~~~~~

Each input has its own receiver. While the input is locked, the receiver
checks every frame's sync header and descrambles every payload, whether the
input is enabled or not, so the descrambler is in step when forwarding
starts. The descrambler is the inverse of the lane scrambler. It takes bit 0 first,
gives ``out = in ^ D[38] ^ D[57]`` and then shifts ``in`` into ``D[0]``, so
``D`` holds the last 58 scrambled bits received. The first frame received after reset and after each rise of the
synchronized lock only passes through the descrambler, which holds stale bits
until that frame has filled it. It is neither used nor counted. Every later
frame received while locked is handled as follows.

=============================== ===============================================
Frame                           Handling
=============================== ===============================================
sync header 00 or 11            counts ``INPUT_ERRORS_k``, dropped
control frame of another type   counts ``INPUT_ERRORS_k``, dropped
idle                            layout from bit 0, dropped
monitor                         layout from bit 32, dropped
readback                        layout from bit 18, queued with origin ``k+1``
                                while the input is enabled in the register
                                ``MERGE_CONTROL``, otherwise dropped
cut                             dropped
data                            forwarded or discarded (`Forwarding`_)
=============================== ===============================================

The layout of an input is off after reset and after each fall of its
synchronized lock, and an error frame leaves it as it is. A secondary's
monitor frames are not forwarded. The host reads a secondary's counters as
registers.

Forwarding
~~~~~~~~~~

An input forwards the data payloads of whole streams. It starts at a
new-stream payload that arrives while the input is enabled, its layout is on,
the chip's active ``source_field`` is on, the payload's source bits are 0 and
its forward FIFO has room. The input then forwards every data payload it
receives until forwarding stops, and forwarding resumes only at a later
new-stream payload that meets the same conditions. A forwarded payload gets
the source ``k+1`` in bits 62:61 and joins the input's forward FIFO of 16
payloads, from which the lane named for the input takes it (`Frames`_).

Forwarding stops, and the payload in hand is discarded, when the forward FIFO
is full or the payload's source bits are not 0. A frame that arrives in cycle
``t`` is sorted in cycle ``t+1``, and it finds the FIFO full when the FIFO
holds 16 payloads in that cycle, even if a lane chooses one in the same
cycle. A payload leaves the forward FIFO when a lane chooses it. A chip never
forwards a payload that was forwarded before, so primaries cannot be chained. Forwarding
also stops when a frame of the input counts ``INPUT_ERRORS_k``, when the
synchronized lock falls, when an idle or service frame sets the layout to off,
and when the chip's active ``source_field`` turns off. Payloads already in the
forward FIFO still leave, except on the last of these, which empties the FIFO.

When forwarding stops after the input has forwarded a payload of its current
stream, a cut frame naming source ``k+1`` is owed on that stream's lane. It
leaves after the last forwarded payload of the stream and before any later
payload of the input on that lane. A discarded new-stream payload owes no cut
frame, because the stream before it was forwarded whole. Note that the input
cannot tell whether the stream had already ended, so a cut frame can follow a
stream that is complete. A cut frame is sent only where one is owed.

``FORWARDED_k`` counts each payload of input ``k`` when a lane chooses it.
``FORWARD_DISCARDS_k`` counts each data payload that the input receives while
its active enable is set and does not put into its FIFO, and each payload that the FIFO
loses when ``source_field`` turns off, within 20 cycles. At any time, the data
payloads an input has received while enabled equal ``FORWARDED_k`` plus
``FORWARD_DISCARDS_k`` plus the payloads held in its FIFO.

Merge control
~~~~~~~~~~~~~

``MERGE_CONTROL`` gives each input an enable and an output lane (0 to 3). Any
lane may be named, also one that the chip's own lane count leaves without data,
and several inputs may share a lane. Each input keeps an active copy of its
enable and lane, which takes the register's value at the input's next
new-stream payload, whether that payload is then forwarded or not. A write
reaches the inputs within 8 cycles of the strobe of its last symbol.

An input that is enabled therefore starts at the beginning of a stream. An
input that is disabled lets its current stream finish and stops before its
next new-stream payload, which is dropped without a count. When an input moves
to another lane, the payloads still in its FIFO leave on the old lane first,
and the payload that applied the move waits until the old lane has chosen
them, so one source's payloads leave each lane in the order in which they
arrived. A cut frame owed on the old lane is still sent there.

Source field
~~~~~~~~~~~~

``OUTPUT_MODE.source_field`` is an output mode and is applied like the lane
count. The first stream encoded with a new value is dealt only after every
payload of earlier streams has been taken, and the chip's active
``source_field`` takes the new value when that stream's first payload is
dealt. While the chip holds no data of its own (no trigger table entry held,
nothing in the encoder, packer or payload buffer, and every own data frame
taken), a new value becomes active within 32 cycles of the strobe of the
write's last symbol, so a module can be set up before its first trigger.
After each change, every lane sends an idle frame in the new layout before its
first data frame in that layout. Every layout bit a lane sends is the active
value.

When the active value turns off, every input stops forwarding at once (see
above). Software therefore switches ``source_field`` on before it enables the
inputs and disables them before it switches it off.

Readback through the primary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host reads a secondary's registers through the shared command line with
the secondary's chip ID, and the answer comes back on the secondary's service
frames. An input that is enabled in the register ``MERGE_CONTROL`` puts every
readback frame it receives into the chip's readback queue, with its source,
address and data and with origin ``k+1``. The origin bits of the received frame
are ignored. Following the register rather than the active enable, a
secondary can be read before it has sent any data. Each input holds one
entry until the queue takes it, and a readback frame that arrives while the
input still holds an entry is dropped and counts ``READBACK_DROPPED``. A full
queue drops the entry and counts ``READBACK_DROPPED`` too. Entries of one
origin leave in the
order in which they were queued, and entries of different origins in any
order.

Decoding merged lanes
~~~~~~~~~~~~~~~~~~~~~

A receiver of the primary's lanes takes each lane's layout from the last idle
or service frame on it. It sorts the data payloads by source. From the
source-0 payloads alone, skipping the forwarded ones as it skips control
frames, it rebuilds the chip's own dealing order as without inputs. It follows
each forwarded source on each lane on its own, and closes a stream at its end
item or at a cut frame naming that source on that lane. A cut frame for a
source with no open stream on the lane is ignored. In a cut stream the events
that ended before the first missing payload are whole, and the rest of the
stream is lost. A change of a lane's layout closes every stream open on the
lane, as a cut frame would. Streams of one source that are open at once, such
as those on two lanes around a lane move, are put in order by their stream
numbers, so lanes with different delays to the receiver do not matter.
Otherwise a receiver keeps their arrival order on each lane, because stream
numbers wrap at 16 and any number of an input's streams can pass unforwarded
while it is disabled or discarding.

A secondary must run one lane, because each input has a source of its own
and the streams of a secondary dealt over several lanes could not be put
back together.

Reset of one chip
~~~~~~~~~~~~~~~~~

Each chip of a module has its own ``rst_ni``. A secondary that is reset alone
comes back with ``source_field`` off, and its first frames are idle frames
with layout 0 (`Frames after reset`_). The primary's input then stops
forwarding, with a cut frame if it was inside a stream, and discards the
secondary's data until the secondary is set up again. The secondary's
scrambler starts again from all ones while the primary's descrambler holds the
bits from before the reset, so bits 0 to 57 of the first frame after the
secondary's reset come out wrong when the lock was kept. Bits 63:58 are right
and that frame is idle, so it is either taken as an idle frame with a wrong
layout bit or counted once in ``INPUT_ERRORS_k``, and it can never pass as a
readback, monitor or cut frame. The next idle frame states the layout again
before any data.

A primary that is reset alone loses the payloads in its forward FIFOs and the
frames its lanes offer, sends no cut frame for the streams it was forwarding,
and comes back with every input disabled and ``source_field`` off. Its lanes
then state layout 0, so a receiver closes the streams open on them.

Budget
~~~~~~

A lane at 1.28 Gb/s takes a frame every 24.75 cycles, 19.39 M frames a second.
With service frames every M-th frame it carries at most (M-1)/M data frames,
and with ``source_field`` on a payload carries 61 stream bits, so at M = 50 a
lane carries 1.16 Gb/s of stream bits, 1,159 bits an event at 1 MHz. At the
requirements' load an event is about 3,500 bits, because at 1 MHz it loads
four lanes of 63-bit payloads (4.79 Gb/s) to 0.73 (`Fine time data`_). Of
that, 33 bits are the event's prefix, header (BCID and L1ID on) and end, and
the rest, about 1,150 bits per GHz/cm2, grows with the hit rate. A lightly
loaded chip ends a stream after nearly every event, so each of its events also
carries about 50 bits of stream number, header, end item and padding, which is
counted in full below although a busier chip shares it over several events.

Chips that share a lane must stay within its data share when they all burst
at once, which they do since they see the same triggers. A secondary that is
not paced sends data in up to (M-1)/M of its frames, so one alone on a lane
needs no pace, provided that the primary's ``SERVICE_RATIO`` is 0 or at least
the secondary's. When ``n`` secondaries share a lane, their pace must satisfy
n/P + 1/M <= 1 with the primary's M, which gives P = 3 for two and P = 4 for
three at M = 50. A secondary beside the primary's own data is paced at 2, so
that the primary keeps about half of the lane. The primary itself is never
paced, because its own data already yields to the forwarded payloads.

The usual module layouts at 1 MHz are these. The highest hit rate fills a
chip's share of its lane, and the rate with margin keeps the lane load at
0.73, as the latency target does for a chip alone.

==================== ================================ =========== ======= =======
Module               Lanes of the primary             Pace P      Highest With
                                                                  rate    margin
==================== ================================ =========== ======= =======
four chips, 4 lanes  own data on lane 0, input k on   off         0.93    0.66
                     lane k+1
four chips, 2 lanes  own data and input 0 on lane 0,  2 on input  0.27    0.18
                     inputs 1 and 2 on lane 1         0, 3 on
                                                      inputs 1
                                                      and 2
four chips, 1 lane   own data and every input on      4           0.18    0.11
                     lane 0
==================== ================================ =========== ======= =======

Rates are in GHz/cm2, and the pace is that of the secondary on each input.
On four lanes each chip has a lane of its own, 1,159 bits an event. On two
lanes the secondaries of lane 1 are held to one frame in three, 394 bits an
event, which bounds the module, while the primary and the secondary of lane 0
have about 570 and 590 bits. On one lane the four chips share 1,159 bits, 290
each, and a secondary's pace allows 296. The requirements' load of 3 GHz/cm2
needs four lanes for one chip alone, so merging is for layers at lower rates.
An input that is not paced, or paced too loosely, overflows its forward FIFO
when the secondaries burst together, and the streams are cut and the payloads
counted in ``FORWARD_DISCARDS_k``.
These figures are computed from the frame rates above and were not measured.

Column timeout and resync
-------------------------

The event builder takes events in trigger order and hands over an event's
header as soon as its trigger is accepted, before the tag closes. It reads
the columns of an event in order 0 to 49, skipping disabled columns. It waits for each column's
done marker for the tag.

While the column the builder has reached holds nothing, the builder counts
the cycles of that wait in which the tag has closed and the builder is not
stalled from downstream. The count starts at 0 in the cycle the builder
reaches the column, and that cycle is counted too. An item at the head of the
column ends the wait, and so does a mark for resync of the column, so a later
wait on it starts again at 0. In the first counted cycle after
``BUILD_TIMEOUT`` counted ones, the builder gives up on the column: it writes
a column-timeout token into the event at that point, counts
``COLUMN_TIMEOUTS`` and goes on with the next column. The token needs room in
the builder's output queue, which always has room after one counted cycle, so
only with ``BUILD_TIMEOUT`` at 0 can it come a counted cycle later.

A done marker that reaches the head of the column in the cycle its token
would be due is still taken on time. For example, with ``BUILD_TIMEOUT`` at
4095, column 11 counts 4095 cycles and its done marker arrives in the next
one. The builder passes column 11 in that cycle, and if column 12 is empty,
that cycle is the first counted one of column 12, whose token comes in its
4096th counted cycle.

After a token, the column's records for that tag that arrive later are
discarded and counted in ``LATE_DISCARDS``. The table entry of the tag is
held until the late done marker has been discarded.

A column that owes late done markers for longer than ``RESYNC_BOUND`` x 64
cycles is resynchronized, and so is a column that is disabled or enabled. The
owed time of a column runs in every cycle in which it owes a late done marker.
A late done marker does not restart it, because a column whose token was lost
can deliver every marker late without owing any single one for long. Only a
done marker of that column taken on time, or a resync, clears it. The
column's queued data, token state and matched slots are dropped, and the
hits they hold are counted (`Dropped hits`_). The column restarts at the next tag
the builder expects from it. That tag is taken when the resync is applied,
not when it is requested. Every core of the column then gathers from exactly
that tag on. Every earlier tag has either closed, and its slots were dropped,
or was passed by the builder while the column was disabled. A slot stored
before the disable can still be decided after the enable and matched for such
a tag. The core then drops it at the tag's close instead of gathering it,
counts its pixel hits once for each such tag in ``HITS_DROPPED`` and in its
own dropped counter, and keeps it only for the tags of its run from R on.
Table entries held for it are released when the builder applies the resync
(`Resync word`_). A resync counts ``COLUMN_RESYNCS``. A disabled column takes
no hits. The items dropped include readback items of pixel and core counter
reads of that column that are still in a core's readback store or its chain
at the crossing edge that applies the resync, or still in the column's
end-of-column buffer when the flush marker reaches it. Those reads are not
answered, and each counts ``READBACK_DROPPED`` once (`Matrix reads`_). A
readback that has already moved from the head of the buffer into its readback
register before the marker arrives is kept and answered.

The builder sees a column only through the column's end-of-column buffer
beside it. The wait above counts the cycles in which that buffer is empty,
and a done marker is on time when it reaches the head of the buffer. Every
item reaches that head H + 1 cycles after it enters the column's foot
register, where H is the column's hop count (`Floorplan links`_), so
``BUILD_TIMEOUT`` covers the link's latency as well as the column's own
delay. For example, the done marker of column 0 (H = 5) is taken on time
only if it is in the column's foot register at least 6 cycles before the cycle
its token would be due.

Dropped hits
~~~~~~~~~~~~

Every hit that a resync drops is counted once where it was held, in the same
unit as a pixel hit stored:

* A matched slot counts its pixel hits once, whatever the number of tags
  left in its run. A slot that is still waiting for its decision is not
  matched, and a resync does not drop it.
* A slot that the resync's own word decides counts its pixel hits once when
  it gives up the tag that word closes (`Resync word`_).
* A region record in the core's queue or its chain stage counts its pixel
  hits (its non-zero ToT values).
* A region record on the column's link or in its end-of-column buffer counts
  its pixel hits.

Note that one hit can be counted more than once. A slot gathered for tag
``G`` and still matched for ``G+1`` is held both as a record and as a slot,
and both are counted. The count is therefore at most the number of times a
stored hit misses an event it was owed, and equals it when no dropped slot had
more than one tag left.

A slot whose last tag the core has already gathered is no longer matched, so
only its record counts. A record that moves from one core to the next, or from
the bottom core onto the link, in the cycle of the resync counts where it was
going.

The hits of the first two kinds go into the dropped counter of their core, at
the crossing edge that applies the resync, and into ``HITS_DROPPED`` through
the crossing sums, with the same delay as ``HITS_STORED``. The hits of the
third kind belong to no single core, so they go into ``HITS_DROPPED`` only,
when the flush marker reaches the end-of-column buffer and it discards them.
Done markers count nothing, and readback items count in
``READBACK_DROPPED`` instead (`Matrix reads`_).

A column disable is followed by a resync, and its hits are counted the same
way, except that the cores drop and count their slots and records at the
first crossing edge at which they see the disable. That edge is no later than
the one that applies the resync. A slot that is still waiting at that edge is
decided as usual, and if it is matched it is dropped and counted at the next
crossing edge, because a disabled column gathers nothing.

Resync timing
~~~~~~~~~~~~~

Let crossing ``s`` hold the strobe of the last symbol of a write to
``COL_ENABLE_n``. Hits of crossings up to ``s+1`` follow the old enables, and
hits of crossings from ``s+2`` on follow the new ones. The resync of a column
whose enable changed is applied at a crossing edge no later than crossing
``s+4``. Enable changes of one column that come before its resync is sent
share that resync, which counts ``COLUMN_RESYNCS`` once.

A column that owes late done markers is marked for resync once its owed time
passes ``RESYNC_BOUND`` x 64 cycles. The owed time is kept in steps of 64
owed cycles, so the mark comes at most 64 owed cycles after that point. While
the column owes without a break this is at most 64 cycles of wall time, and
when it owes only now and then the mark comes correspondingly later. The
resync is then applied within four crossings. A ``RESYNC_BOUND`` of 65535
turns the bound off, because the owed count saturates just below it, so such
a column is never marked.

Resyncs are applied one column at a time, lowest column first, and each one
takes three crossings at the columns, with the builder's part following each
after the column's link latency, so the k-th of several columns marked
together is applied up to 3(k-1) crossings later than the figures above.
Every crossing whose broadcast word carries an injection or a pixel
configuration operation delays the next resync by one more crossing.

Resync word
~~~~~~~~~~~

The resync reaches the cores as an operation of the broadcast word, which the
trigger unit sends down every column once per crossing. Besides the column,
the operation carries the restart tag R and a closed count K:

=========== ============== ====================================================
Field       Data bits      Meaning
=========== ============== ====================================================
restart_tag 4:0            R, the next tag the builder expects from the column
closed      11:5           K (-32 to 32, two's complement), the number of
                           tags from R on, in tag order, whose triggers have
                           closed, counting the close sent in the same word,
                           or minus the number before R still to close
=========== ============== ====================================================

K is 0 when R is the next tag to close. K = 32 means that the table holds 32
closed triggers starting with R. Then, as when K is 0, R is also the next tag
to close, so only K tells the two cases apart. The trigger unit counts closes
and the builder counts finished events, each as a tag with two lap bits above
it, and K is the count of closes minus R. The two counts never differ by more
than 32 either way.

K is negative when R lies ahead of the closes. This happens when a disabled
column is enabled while the builder is past it on a tag that has not closed,
because the builder passes a disabled column without waiting for the close.
With every column disabled, the builder can be as many tags ahead as there
are open triggers, up to 32, because a self trigger stays open for about L
crossings.

At the crossing edge that applies the word, every core of the column drops its
queue, its token state and its matched slots, and takes R as the next tag to
gather and to pass down the chain. It then treats R, R+1, ..., R+K-1 as
closed and not yet gathered, and handles them in order as it would after a
normal close. Their slots were dropped, so each comes out as an empty done
marker. Closes in later words are handled as usual, except that with K
negative, the first -K closes gather nothing, because they are those of the
tags before R. For example, with tag 9 the last one closed and R = 12, K is
-2, the closes of tags 10 and 11 are passed over, and the close of tag 12
starts the first gather. The column holds no hits for tags 10 and 11, because
it was disabled in the crossings of their windows.

A slot still waiting at the edge that applies the word is decided by that word.
When the word also carries a close, the closed tag is the first of the decided
run, and the core never gathers it. In an enabled column the slot therefore
keeps only the later tags of the run, and frees if there are none, and its
pixel hits are counted once, as a dropped slot's are. A disabled column drops
the whole run at the next edge instead (`Dropped hits`_). For example, with
R = 19 and K = -19 the word closes tag 31 and decides a stamp for tags 31 and 0.
The slot keeps tag 0, which the core passes at its close, so its hits are
counted twice in all, once for each event they miss.

At the same edge the foot of the column sends a flush marker down the column
link in place of an item, after every item that left the column before the
edge. The marker takes no credit. It reaches the column's end-of-column
buffer H + 1 cycles after the edge, and the buffer then discards every entry
it holds, which is everything that was ahead of the marker. The buffer hands
back one credit for each discarded entry through the credit pipe, one a
cycle, and the column never refills its credits at once. The builder
applies the resync in the cycle after the marker arrives, H + 2 cycles after
the edge. Until then the column stays blocked, so the builder neither passes
it nor pops it, and the table entries held for it are released from that
cycle on. Items the column sends after the edge arrive after the marker and
are kept.

For example, tags 7 to 31 and 0 to 6 are all held and closed, the builder
waits for tag 7 from column 12, and column 12 is resynced. The word carries
R = 7 and K = 32, and column 12 sends 32 empty done markers for tags 7 to 31
and 0 to 6, in that order. The builder then takes them, and the held entries
are released. With K = 0 the column would send nothing and wait for a close
of tag 7 that cannot come while the table is full.


Ordering and collision rules
----------------------------

=================================================== ===========================
Case                                                Outcome
=================================================== ===========================
A slot is freed and a leading edge arrives in the   The edge may take that
same crossing                                       slot.
A trigger at minimum latency selects a hit that     The hit is stored and read
took the region's last slot in the crossing it was  out.
freed
The core reads a slot out while a decision for the  Never meet: a slot is
same slot is made                                   decided once, before any
                                                    readout of its tags.
Two slots of one region hold the same tag           Both are read out, in a
                                                    free order, possibly as two
                                                    records with one address.
BCR or ECR and a trigger in adjacent symbols        Triggers named in symbols
                                                    before the BCR or ECR keep
                                                    the old count, later ones
                                                    get the new.
A BCR or ECR whose strobe is in crossing ``h+2``,   The self trigger gets the
in which the self trigger of a hit-OR rise in ``h`` new BCID or L1ID. After a
is made                                             lock regain with ``k`` = 2
                                                    the hit-OR of crossing
                                                    ``s-2`` reaches the trigger
                                                    unit in phase 0 of ``s``,
                                                    ahead of the command, and a
                                                    self trigger made from it
                                                    gets the old one.
An external trigger near the close of the last      Triggers of a symbol whose
accepted self trigger (for crossing ``t``) after    strobe is in crossing
self-trigger mode is switched off                   ``t + W - 3 + D_DEC`` or
                                                    earlier are ignored, and
                                                    those of later symbols are
                                                    taken.
A rejection and the hand-over of the last accepted  The hand-over wins, the
event in one cycle                                  rejection goes to the next
                                                    marker.
A column disable meets a resync of that column      The column stays disabled.
                                                    It is resynced again when
                                                    enabled.
A timeout meets a resync of the same column         The resync restarts the
                                                    column at the tag the
                                                    builder expects next, so
                                                    none is skipped twice.
A core gathers a slot in the cycle that ends at a   The region applies only the
crossing edge                                       updates made before the
                                                    edge, and the core holds the
                                                    new one for the next edge.
A slot is gathered for two tags between two         Both updates are held in the
crossing edges                                      core and applied together.
A resync with all 32 tags closed and held           The word carries K = 32,
                                                    and the column sends a done
                                                    marker for every tag from
                                                    R on.
A resync, a close and a decision of stored hits in  In an enabled column the
one word                                            decided slots keep only the
                                                    tags after the close, and
                                                    their hits are counted once
                                                    for the closed tag.
All 32 tags are closed and none is gathered yet     The core counts closes up to
                                                    32 and keeps its clock
                                                    running while any closed tag
                                                    waits, so it never sleeps
                                                    on work.
A ``fine_enable`` or mask write while the pixel is  The new byte applies from
high, or while a slot of its region is held         the crossing after the
                                                    word's edge. Values already
                                                    in slots are kept and leave
                                                    with their slots.
A pixel rises, falls and rises again in one window  The last rise before the
                                                    sample sets the value.
Two pixels of one region rise in different cycles   Each keeps its own value in
of one window                                       the shared slot.
A register write and a refresh in one cycle         The write wins.
A counter count and its clear in one cycle          The clear wins.
A read of a monitor counter's high half with no     It returns the holding
read of its low half                                register, which the last
                                                    low-half read of any
                                                    counter loaded. One holding
                                                    register serves every
                                                    counter and is 0 after
                                                    reset.
``PIX_READ`` with ``PIX_PAIR``'s all-rows bit set   ``PIX_READ`` ignores the
                                                    all-rows bit.
A CAL command whose last strobe is in crossing      The new one replaces it.
``f-2`` or earlier, with an injection pending for   One in ``f-1`` leaves it to
``f``                                               fire.
An analog injection around a lock regain, first     ``inject_o`` is high from
strobe ``k`` cycles late in crossing ``s``          the crossing edge of
                                                    ``f-1`` to that of ``f``.
                                                    That is 12 + ``k`` cycles
                                                    when the edge of ``f`` is
                                                    the first on the new grid
                                                    (``f`` = ``s+1`` for ``k``
                                                    up to 3, ``s+2`` for ``k``
                                                    of 4 to 11), and 12 cycles
                                                    for every other ``f``, the
                                                    long crossing ``s-1``
                                                    included.
Two readback entries in one cycle                   Register reads go first.
Two lanes choose service frames close together      Entries go in the order of
                                                    the choices (the take
                                                    before each service frame
                                                    on its lane), lowest lane
                                                    that carries data first in
                                                    one cycle. The frames may
                                                    be taken in the other
                                                    order.
Reads in flight together                            Register reads enter the
                                                    readback queue in command
                                                    order. A pixel or core
                                                    counter read enters when
                                                    its item leaves the column,
                                                    so it may come after later
                                                    register reads, and reads
                                                    of different cores come in
                                                    any order. Reads of one
                                                    core keep command order.
                                                    A read that finds its
                                                    core's readback store full
                                                    is dropped and counted
                                                    (`Matrix reads`_).
Payloads of one source on one lane                  They leave in the order in
                                                    which the input received
                                                    them.
Payloads of different sources on one lane           Any interleaving. A
                                                    receiver follows each
                                                    source on its own.
Streams of one source on two lanes after a lane     Each lane keeps the
move                                                source's order. Across
                                                    lanes the receiver orders
                                                    the streams by stream
                                                    number.
A forwarded payload and the chip's own payload at   The forwarded payload goes
one choice                                          first.
Forward FIFO heads of two inputs on one lane        The inputs take turns in
                                                    input order.
A cut frame owed and a later payload of the same    The cut frame goes first.
input on that lane
A new-stream payload that finds the forward FIFO    It is discarded and
full                                                counted, and no cut frame
                                                    is owed.
A ``MERGE_CONTROL`` write and a new-stream payload  The payload applies either
of the input within 8 cycles of the write's last    the old or the new value.
strobe
A readback of an input and one of the chip's own in Free order across origins.
one cycle                                           Within one origin the queue
                                                    order is kept.
The lock of an input falls while it forwards        Payloads in its FIFO still
                                                    leave, and then the cut
                                                    frame.
The synchronized lock of an input falls in the      The frame is handled as
cycle in which a frame of that input is sorted      received while locked, and
                                                    then the fall stops
                                                    forwarding.
``source_field`` turns off while inputs forward     The FIFOs are emptied and
                                                    counted, and a cut frame is
                                                    owed for each forwarding
                                                    input, but an input whose
                                                    current stream had no
                                                    payload chosen by a lane
                                                    yet may owe none.
=================================================== ===========================


Floorplan links
---------------

The matrix is 20.0 mm wide and a core column is 400 um wide. The periphery is
a strip under the matrix as wide as the chip, and the foot of column ``c`` is
placed at 400c + 200 um from its left edge. The event builder, the trigger
unit and the registers sit at the middle of the periphery, 10.0 mm from
either edge. No single-cycle path may run more than about 2 mm, so every link
that crosses the floorplan is registered at least every 2 mm.

The strobe and broadcast word, the column enables and resync, the reset
release and the crossing sums with the hit-OR each reach every core and every
column through one pipeline. Shorter paths in it are padded, so that every
core and every column sees the same depth and its figures hold at every
matrix size. A column's own link, below, is not padded and has H stages. Along
the periphery a hop covers five columns, and up a column it covers five cores.

The reset release takes the hops of the broadcast out to every column foot
and up every column. Its last register is one of each core's own and one of
each periphery unit's own, so no release register reaches further than one
hop. The crossing sums are registered at every column foot. From there the
columns of each half of the periphery are added in pairs, the farthest first,
in five stages of one add each, and a last stage adds the two halves. For
example, the sums of columns 0 and 1 are added in the first stage, those of
columns 0 to 3 in the second, and the root adds columns 0 to 24 to columns 25
to 49.

The hop count H of a column is its foot's distance from the middle divided by
2 mm and rounded up (``nd_column_hops``). It is 5 for columns 0 to 4 and 45 to
49, and 1 for columns 20 to 29. A reduced matrix counts hops from its own
middle, so every column of a matrix up to ten core columns wide has H = 1.

Each column has its own link to the middle. Its foot register, in the column,
takes items from the bottom core against credits, and its H register stages
carry them to the column's end-of-column buffer beside the event builder,
which holds 32 items. The buffer returns one credit for every entry that
leaves, through H register stages back to the foot. The column starts with 32
credits. A credit is away for 2H + 4 cycles, at most 14, so one column can
still deliver one item a cycle. The builder scans and pops only these
buffers, so columns that are empty for the tag still pass as a group in one
cycle. Readback items ride the same link, leave the buffer's head through its
readback register, and are merged over the columns by two round-robin
stages of eight columns and of the groups, each with a two-entry queue.

The latencies below are in cycles, with nothing waiting.

=================== ================ ==================== ==========================
Link                Span             Register depth       Latency
=================== ================ ==================== ==========================
column data         0.2 to 9.8 mm    foot register, H     H + 1, foot register to
                                                          the buffer's head
column credits      0.2 to 9.8 mm    credit register, H   H + 2, pop to the
                                                          column's credit count
column readback     0.2 to 9.8 mm    the data link's      H + 4, foot register to
                                                          the readback merge output
strobe and word     trigger unit to  15: 1 at the trigger 15, to each core's copy of
                    every core, up   unit, 5 along the    the word, which is applied
                    to 10 mm along   periphery, 9 up the  at the next crossing edge
                    the periphery    column
                    and 19.2 mm up a
                    column
column enable,      as above         as above             enables sampled in phase 5
resync                                                    apply two crossings later
reset release       synchronizer to  2, 5 along the       17 edges after ``rst_ni``
                    every core and   periphery, 9 up the  rises
                    every periphery  column and 1 for
                    unit             each core, or 14 and
                                     1 for each
                                     periphery unit
sums and hit-OR     every core to    1 + 10 up the        18 from the crossing edge
                    the trigger unit column, 7 along the  to the trigger unit, 19 to
                    and the monitor  periphery            the counters
                    counters
=================== ================ ==================== ==========================

Timing figures
--------------

=============================================================== ===============
Quantity                                                        Value
=============================================================== ===============
``D_DEC``, crossings from the last window crossing to decision  7
sampling edge of ``disc_i`` for crossing ``n``                  end of phase 8
                                                                of ``n``
first crossing sampled after reset, first strobe in ``s``       ``s+2``
first crossing defined after lock regain, first strobe in ``s`` ``s+1``
internal reset release, rising edges after ``rst_ni`` rises     17
close of a tag to its done marker at the builder, empty column  under 100
                                                                cycles, column
                                                                link included
column link, foot register to the buffer's head, cycles         H + 1
resync edge to the builder's apply, cycles                      H + 2
hit-OR of crossing ``h`` at the trigger unit                    18 cycles after
                                                                the edge of
                                                                ``h``
crossing sums counted in the monitor counters                   19 cycles after
                                                                the edge
payload buffer                                                  1,024 x 64
readback queue                                                  16 entries
forward FIFO of each input                                      16 payloads
input lock synchronizer, cycles                                 2
cycles after reset in which a lane chooses only idle frames     45
idle frames after reset at the nominal pull, at least           2
=============================================================== ===============

``D_DEC`` covers the broadcast pipeline. The word of crossing ``c`` leaves the
trigger unit in phase 5 of crossing ``c-2`` and decides the triggers for
crossings up to ``c - D_DEC``. The last of them, ``c-7``, is named at the
latest by bit 3 of the symbol of crossing ``c-3``, which is in the table by
phase 4 of that crossing, a crossing ahead of the word. The stamp wrap still
holds, since 1,000 + 4 - 1 + 7 = 1,010 is below 1,024.


Protocol models
---------------

Three Murphi models (``make model``) check the ordering rules above before
and beside the RTL. They run outside CI, each within five minutes.

The readout model has two columns of two cores, three triggers over a table of
two tags (so a tag is reused while older data may be in flight), two-entry
core queues, and buffers of two entries beside the builder that the columns
fill against two credits. It covers gathering, done tokens in the chain, the
builder's column order, timeouts with skip counts and held entries, a column
resync with its flush marker and rejection markers. It checks that no record
reaches the wrong event, that none is lost or duplicated, that every trigger
is accounted for by an event or a marker, and that the run never stops short.
To stay within five minutes, it allows at most two timeouts, one resync and
two records a run, the faults all on the last column. Only that column has a
link, of one register, and its credits come back as soon as an entry leaves
the buffer. The other column's buffer sits at its foot. It found that a resync
must restart the cores' gathering at exactly the restart tag (see `Column
timeout and resync`_), and it fails when the restart tag is taken at the
request instead of at the apply. Its cores count triggers by their true index,
so a restarted core always knows how many triggers from the restart have
closed, which is what the closed count of the resync word gives the RTL. The
model does not encode tags with lap bits, so the all-closed case of a full
table is left to the column unit test.

The link model has two columns of one core each, with links of one and two
hops, far buffers of two entries, two credits a column, and three triggers
over two tags. Both columns can time out and be resynced, so both can wait for
their flush markers at once, and the markers can come in in either order. The
chip never has two columns waiting, but the builder allows it. The model
leaves out the chain, the column enables and the rejection markers, and a
trigger waits for a free table entry instead of being rejected. Neither model
carries readback items on the links.

The link model treats the foot register and the stages of a link as one
in-order queue of their size, and the credit pipe as a count of credits on
their way back. The stages never stall, and with every step free to interleave they
only add delay, so the models check order, room and credits on the links but
not their latency. A resync at the columns is one step in the models. The
restart tag is taken, the cores restart, and the marker enters the foot
register behind every item already on the link, so that step waits until the
link has room for it. Every item on the link or in the far buffer at that step
is marked stale. The builder holds the column from that step until it applies
the resync after the marker has arrived, and it may still time the column out
or discard its late items between the request and that step. An item that
reaches the far buffer after the marker and before the apply is kept, and it
is read after the apply. The models check that:

* the far buffer never overflows, and the marker discards only stale items,
* the builder pops no stale item, and no item reaches the wrong event,
* the credits at the foot and on their way back, the items on the link and
  the buffer entries always add up to the buffer depth,
* every record is read, discarded late or dropped by a resync exactly once.

Every run offers a fixed number of triggers and the fault budgets are finite,
so no step can repeat forever, and only the last step of a finished run starts
over. Every run therefore either finishes or stops in a state with no step
left, which the checker reports as a deadlock. Rumur's own liveness check did
not finish within the limit on these models. On copies changed by hand, the
link model fails when a resync empties the far buffer and refills every credit
at once, when the far buffer keeps what is ahead of the marker, when the
builder reads a column that waits for its marker, and when the marker
overtakes items on the link. It found no fault in the rules above.

The slot model has one region of two slots, tags modulo four, windows of one
and two crossings and three core cycles per crossing. It checks that no slot
is allocated while in use, that each slot is gathered exactly once for every
tag of its run and never for another, that no tag is gathered before it
closes, that decisions select the right triggers, and that the core can
always drain. It found the three core rules in the table above. It leaves
out the scan order across regions, pixels and ToT, the column chain, resync
and the clock gating.
