#!/usr/bin/env python3
"""Write the chip scenario self_trigger_resync_close.cfg."""

from itertools import cycle
from pathlib import Path

COL_ENABLE_0 = 0x09
HIT_OR = 0x40
BURST = 32

# Hit-OR pixels, used in turn for the rises
HIT_OR_PIXELS = [(row, 3) for row in range(0, 16, 2)] + [(row, 12) for row in range(0, 16, 2)]

# Enable crossing X, rise offsets from X and the comment above them
REPEATS = [
    (300, [-274, -272, -270, -268, -265, -263, -261, -259],
     "# Rises two or three crossings apart, so each stamp decided at a resync is\n"
     "# in two windows, with several tags still to close (K negative). X = 300"),
    (900, [-284, -280, -276, -272, -268],
     "# Rises four crossings apart, the last one in X-268, so that column 0's\n"
     "# resync word decides a stamp of one tag only and closes the last tag before\n"
     "# R (K = 0). X = 900"),
    (1500, [-277, -273, -269, -265],
     "# The same for column 1, with the last rise in X-265. X = 1500"),
    (2100, [-280, -277, -274, -271, -268, -265, -262, -259],
     "# Rises every third crossing, which line up with both resyncs. X = 2100"),
]

HEADER = """\
# Self triggers at latency 265 and window 4, with every core column disabled
# while they are open and enabled again, so that a column's resync is applied
# in the word that closes a tag and decides the last stamp of its window. The
# enable's last symbol comes in crossing s = X+8, and here the resyncs of core
# columns 0 and 1 are applied at the edges of s+2 and s+5. A rise in crossing
# h closes its tag in h+278, which also decides stamp h+3, so the rises in
# X-268 and X-265 line up with the two resyncs. Their hits in X-265 and X-262
# (columns 7 and 8) are decided there for tags the builder has passed, and
# must be dropped and counted, and be in no later event. Each enable is
# followed by 32 rises, whose triggers take every tag again
rows = 16
cols = 16
crossings = 2850
latency = 265
window = 4
self_trigger = 1
service_ratio = 4
build_timeout = 100
no_timeouts = 1
exact_counters = 1
settled_drops = 1"""


def edge_column(index):
    return 0 if index % 4 == 0 else 15


rises = cycle(HIT_OR_PIXELS)


def rise(crossing):
    row, column = next(rises)
    return f"hit = {crossing} {row} {column} 1"


lines = [
    "# Written by self_trigger_resync_close.py, which is edited instead of this file",
    HEADER,
    "",
    "# Hit-OR pixels, each in its own region",
]
lines += [f"pixel = {row} {column} {HIT_OR:#04x}" for row, column in HIT_OR_PIXELS]

for number, (enable, offsets, text) in enumerate(REPEATS):

    # Rises while the columns are disabled
    lines += ["", text]
    for index, offset in enumerate(offsets):
        crossing = enable + offset
        lines.append(rise(crossing))
        lines.append(f"hit_box = {crossing + 3} {(2 * index + number) % 16} 7 1 2 1")
        if index % 2 == 0:
            lines.append(f"hit = {crossing + 1} {(3 * index + 2 * number + 1) % 16} {edge_column(index)} 2")
    lines.append(f"write = {enable - 48} {COL_ENABLE_0:#04x} 0")
    lines.append(f"write = {enable} {COL_ENABLE_0:#04x} 0x0003")

    # Rises that take every tag again
    lines.append("")
    if number == 0:
        lines += ["# 32 rises four crossings apart, whose triggers take every tag again",
                  "# with the columns enabled"]
    else:
        lines.append("# 32 rises whose triggers take every tag again")
    for index in range(BURST):
        crossing = enable + 24 + 4 * index
        lines.append(rise(crossing))
        if index % 2 == 0:
            lines.append(f"hit = {crossing + 1 + (index // 2) % 3} {(5 * index + number) % 16} {edge_column(index)} 2")

# Last rises
lines += ["", "# Eight more, once the first tags of the last 32 have closed"]
for index in range(8):
    crossing = REPEATS[-1][0] + 320 + 4 * index
    lines.append(rise(crossing))
    lines.append(f"hit = {crossing + 2} {2 * index + 1} 5 1")

lines += ["read_counters = 2800", "read_cores = 2820"]
Path(__file__).resolve().with_suffix(".cfg").write_text("\n".join(lines) + "\n")
