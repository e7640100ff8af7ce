#!/usr/bin/env python3
"""Write the chip scenario self_trigger_ecr_full.cfg."""

from itertools import cycle
from pathlib import Path

PIX_PAIR = 0x11
PIX_WRITE = 0x12
ALL_ROWS = 0x8000
HIT_OR = 0x40
PAIR = 5
TABLE = 32
SPACING = 3

# Hit-OR pixels of pair column 5, taken in turn so that consecutive rises
# fall in different regions
HIT_OR_PIXELS = [(2 * (index % 8) + (index // 8) % 2, 2 * PAIR + index // 16) for index in range(32)]

# First rise, rejected rises after the 32 accepted ones, ECR crossings and the
# comment above them. The last accepted trigger is made in X+95 and the first
# rejected one in X+98
ROUNDS = [
    (102, 35, [200, 236],
     "# ECR at the strobe of X+98, the crossing in which the first rejected\n"
     "# trigger is made, so it gets L1ID 0, and again in the crossing of the\n"
     "# thirteenth. X = 102"),
    (704, 34, [740, 800],
     "# ECR at X+96, between the last accepted and the first rejected trigger,\n"
     "# after one among the accepted ones. X = 704"),
    (1302, 34, [1408],
     "# ECR at X+106, after three rejected triggers, so the run starts at the\n"
     "# L1ID after the last accepted trigger. X = 1302"),
    (1901, 34, [1996, 2000],
     "# ECRs at X+95, the crossing in which the last accepted trigger is made,\n"
     "# and at X+99, after the first rejected one, which keeps L1ID 1. X = 1901"),
]

HEADER = """\
# Self triggers at latency 248 and window 2 that fill the trigger table, with
# ECRs around the first trigger that finds it full. The hit-OR is enabled on
# pixel pair column 5 of every row. Each round starts with an empty table and
# has rises every third crossing from X on. A rise in h makes its trigger in
# h+2 and closes its tag in h+257, so the first 32 rises are accepted and
# their events wait in the builder for about the latency, while the rises from
# X+96 on find the table full and are rejected. An ECR whose strobe comes in
# the crossing in which a self trigger is made applies to that trigger. The
# marker after the 32nd event must start at the L1ID of the first rejected
# trigger, counted from the last ECR before it
rows = 16
cols = 16
crossings = 2450
latency = 248
window = 2
self_trigger = 1
service_ratio = 4
counter_floor = 3 130"""

rises = cycle(HIT_OR_PIXELS)


def rise(crossing):
    row, column = next(rises)
    return f"hit = {crossing} {row} {column} 1"


lines = [
    "# Written by self_trigger_ecr_full.py, which is edited instead of this file",
    HEADER,
    "",
    "# Hit-OR on pair column 5 of every row",
    f"write = 0 {PIX_PAIR:#04x} {ALL_ROWS | PAIR:#06x}",
    f"write = 0 {PIX_WRITE:#04x} {HIT_OR << 8 | HIT_OR:#06x}",
]

for first, rejected, ecrs, text in ROUNDS:
    lines += ["", text]
    lines += [f"ecr = {crossing}" for crossing in ecrs]
    for index in range(TABLE + rejected):
        lines.append(rise(first + SPACING * index))

lines += ["", "read_counters = 2400"]
Path(__file__).resolve().with_suffix(".cfg").write_text("\n".join(lines) + "\n")
