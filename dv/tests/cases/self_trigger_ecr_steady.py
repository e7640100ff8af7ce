#!/usr/bin/env python3
"""Write the chip scenario self_trigger_ecr_steady.cfg."""

import random
from itertools import cycle
from pathlib import Path

PIX_PAIR = 0x11
PIX_WRITE = 0x12
ALL_ROWS = 0x8000
HIT_OR = 0x40
PAIR = 5
FIRST = 100
LAST = 1900

# Hit-OR pixels of pair column 5, taken in turn so that consecutive rises
# fall in different regions
HIT_OR_PIXELS = [(2 * (index % 8) + (index // 8) % 2, 2 * PAIR + index // 16) for index in range(32)]

HEADER = """\
# Self triggers at latency 248 and window 2 from hit-OR rises two to four
# crossings apart, so that more than 32 would be open at once and the
# trigger table stays full. Once the first tags close, an entry is freed
# whenever an event leaves, and the next rise is accepted while the rises
# after it are rejected until the next entry is freed, so accepted triggers
# and runs of rejections alternate while the accepted events wait for their
# tags to close. ECR symbols come alone or in pairs one symbol apart, at
# random strobes, and some of them fall between an accepted trigger and the
# run after it
rows = 16
cols = 16
crossings = 2250
latency = 248
window = 2
self_trigger = 1
service_ratio = 4
counter_floor = 3 300"""

generator = random.Random(2024)
rises = cycle(HIT_OR_PIXELS)

lines = [
    "# Written by self_trigger_ecr_steady.py, which is edited instead of this file",
    HEADER,
    "",
    "# Hit-OR on pair column 5 of every row",
    f"write = 0 {PIX_PAIR:#04x} {ALL_ROWS | PAIR:#06x}",
    f"write = 0 {PIX_WRITE:#04x} {HIT_OR << 8 | HIT_OR:#06x}",
    "",
    "# ECRs, on the symbol grid",
]

strobe = FIRST + 40
while strobe < LAST:
    lines.append(f"ecr = {strobe}")
    if generator.random() < 0.5:
        lines.append(f"ecr = {strobe + 4}")
    strobe += 4 * generator.randint(8, 20)

lines += ["", "# Rises"]
crossing = FIRST
while crossing < LAST:
    row, column = next(rises)
    lines.append(f"hit = {crossing} {row} {column} 1")
    crossing += generator.randint(2, 4)

lines += ["", "read_counters = 2200"]
Path(__file__).resolve().with_suffix(".cfg").write_text("\n".join(lines) + "\n")
