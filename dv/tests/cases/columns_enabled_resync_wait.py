#!/usr/bin/env python3
"""Write the chip scenario columns_enabled_resync_wait.cfg."""

import random
from pathlib import Path

COLUMNS = 50
ROWS = 16
LATENCY = 70
WINDOW = 4
DECIDE = LATENCY + WINDOW - 1 + 7
COL_ENABLE = [0x09, 0x0A, 0x0B, 0x0C]
PIX_PAIR = 0x11
PIX_WRITE = 0x12
ALL_ROWS = 0x8000
HIT_OR_HIGH = 0x4000
COUNTERS = {"HITS_LOST": 5, "COLUMN_TIMEOUTS": 6, "COLUMN_RESYNCS": 7,
            "LATE_DISCARDS": 17, "HITS_DROPPED": 20}

# Hit-OR pixels: the odd pixel of two pairs in core columns 0 and 49, written
# in every row but fired in the even rows only, so that each has a region of
# its own
HIT_OR_PAIRS = [0, 2, 197, 199]
EVEN_ROWS = range(0, ROWS, 2)
NEAR_PIXELS = [(row, column) for column in (1, 5) for row in EVEN_ROWS]
FAR_PIXELS = [(row, column) for column in (395, 399) for row in EVEN_ROWS]

# Pixel columns of the random hits in those two core columns, in regions
# without a hit-OR pixel
FREE_COLUMNS = {0: [2, 3, 6, 7], 49: [392, 393, 396, 397]}

# Commands go out back to back from WRITES on, 12 crossings a write
WRITES = 200
LAST_STROBE = 8
WRITE_SPACING = 12
SEQUENCE = [(3, 0x0000), (0, 0xFFFF), (3, 0x0003), (1, 0xFFFF), (2, 0xFFFF)]
DISABLE = WRITES + LAST_STROBE

FIRST_RISE = 100
# Boxes of column 49 in the regions without hit-OR pixels, upper and lower
# core in turn
FAR_BOXES = list(range(156, 206, 6))
TRAFFIC_END = 480
TOGGLE = 600
READS = 650
HITS_PER_CROSSING = 2
PIXEL_REST = 16

# Latest edge of each resync: one column every three crossings, lowest first,
# from four crossings after the first enable write, and a margin
RESYNC_FIRST = 4
RESYNC_STEP = 3
MARGIN = 6

HEADER = f"""\
# Written by columns_enabled_resync_wait.py, which is edited instead of this file
#
# Self triggers at latency {LATENCY} and window {WINDOW}. At first only core column 49 is
# enabled, and its hit-OR pixels rise every second crossing. Column 49 is
# disabled, so the builder hands the open tags' events over before they
# close, and then every column is enabled by four writes, COL_ENABLE_3 second.
# The resyncs are applied one column at a time, lowest first, so column 49
# waits about 135 crossings for its own. Meanwhile the builder does not read
# it, and the slots of nine hit boxes stored in it before the disable are
# decided and gathered, which fills its link. The tags handed over before the
# disable close in the wait, and so do those of the rises of column 0 from
# its enable on, so each core of column 49 sees more than 32 closes it cannot
# gather.
#
# The model takes a resync to come within 16 crossings of its write, plus
# three per column of that write, which does not hold here. A hit stored
# after an enable and decided before its column's resync would be dropped,
# and the model would expect it, so the hits of a column start only where
# their decision comes after the latest edge its resync can take. From there
# random hits run in every column, and the hit-OR pixels of column 49 take
# every second rise once they may. The boxes are in events that leave after
# the disable, so the model takes their hits as optional. It also takes drops as
# settled too early, so column 1 is disabled and enabled again after the
# last event, and HITS_DROPPED is compared exactly only after that.
rows = {ROWS}
cols = {COLUMNS * 8}
crossings = {TRAFFIC_END}
latency = {LATENCY}
window = {WINDOW}
self_trigger = 1
lanes = 4
service_ratio = 8
col_enable = {1 << 49:x}
no_timeouts = 1
exact_counters = 1"""


def strobes():
    """Last strobe of the write that enables each core column."""
    strobe = {}
    for index, (register, _) in enumerate(SEQUENCE):
        if index == 0:
            continue
        for column in range(16 * register, min(16 * register + 16, COLUMNS)):
            strobe[column] = WRITES + LAST_STROBE + WRITE_SPACING * index
    return strobe


def column_windows():
    """Crossings in which each core column may take hits."""
    strobe = strobes()
    first = min(strobe.values())
    windows = {column: [] for column in range(COLUMNS)}
    for rank, column in enumerate(sorted(strobe)):
        resync = first + RESYNC_FIRST + RESYNC_STEP * rank + MARGIN
        start = max(strobe[column] + 4, resync - DECIDE + 8)
        windows[column].append((start, TRAFFIC_END))
    windows[49].insert(0, (0, DISABLE - 2))
    return windows


def open_at(windows, column, crossing):
    return any(start <= crossing < end for start, end in windows[column])


generator = random.Random(20250)
windows = column_windows()
lines = [HEADER, "", "# Hit-OR pixels, a pixel column at a time"]
for pair in HIT_OR_PAIRS:
    lines.append(f"write = 0 {PIX_PAIR:#04x} {ALL_ROWS | pair:#06x}")
    lines.append(f"write = 0 {PIX_WRITE:#04x} {HIT_OR_HIGH:#06x}")

lines += ["", "# Column 49 off, then every column on, COL_ENABLE_3 second"]
for register, value in SEQUENCE:
    lines.append(f"write = {WRITES} {COL_ENABLE[register]:#04x} {value:#06x}")

lines += ["", "# Boxes in column 49 before the disable"]
for index, crossing in enumerate(FAR_BOXES):
    for column in FREE_COLUMNS[49][::2]:
        lines.append(f"hit_box = {crossing} {8 * (index % 2)} {column} 8 2 1")

# Rises every second crossing, from column 49 alone before the disable and
# from columns 0 and 49 in turn once column 49 may take hits again
lines += ["", "# Rises and random hits"]
near = iter(NEAR_PIXELS * 100)
far = iter(FAR_PIXELS * 100)
busy = {}
use_far = False
for crossing in range(FIRST_RISE, TRAFFIC_END):
    if crossing % 2 == 0:
        if not open_at(windows, 0, crossing):
            use_far = open_at(windows, 49, crossing)
        else:
            use_far = not use_far and open_at(windows, 49, crossing)
        if use_far or open_at(windows, 0, crossing):
            row, column = next(far) if use_far else next(near)
            lines.append(f"hit = {crossing} {row} {column} 1")
    cores = [core for core in range(COLUMNS) if open_at(windows, core, crossing)
             and not (core == 49 and crossing < DISABLE)]
    for _ in range(HITS_PER_CROSSING if cores else 0):
        core = generator.choice(cores)
        row = generator.randrange(ROWS)
        if core in FREE_COLUMNS:
            column = generator.choice(FREE_COLUMNS[core])
        else:
            column = 8 * core + generator.randrange(8)
        if busy.get((row, column), -PIXEL_REST) > crossing - PIXEL_REST:
            continue
        tot = generator.randint(1, 3)
        busy[(row, column)] = crossing + tot
        lines.append(f"hit = {crossing} {row} {column} {tot}")

lines += [
    "",
    "# Column 1 off and on again once every event has left",
    f"write = {TOGGLE} {COL_ENABLE[0]:#04x} 0xfffd",
    f"write = {TOGGLE} {COL_ENABLE[0]:#04x} 0xffff",
    "",
    "# Counters",
]
for counter in COUNTERS.values():
    lines.append(f"read = {READS} {0x40 + 2 * counter:#04x}")
    lines.append(f"read = {READS} {0x41 + 2 * counter:#04x}")
Path(__file__).resolve().with_suffix(".cfg").write_text("\n".join(lines) + "\n")
