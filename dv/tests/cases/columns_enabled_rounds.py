#!/usr/bin/env python3
"""Write the chip scenarios columns_enabled_at_close.cfg and columns_enabled_open_tags.cfg."""

from pathlib import Path

LATENCY = 40
FIRST_ROUND = 256
ROUND_LENGTH = 256
COL_ENABLE_0 = 0x09
BOTH_COLUMNS = 0x3
COLUMN_1 = 0x2

# Enable mask and trigger offsets from the enable write
AT_CLOSE_ROUNDS = [
    (BOTH_COLUMNS, [3]),
    (BOTH_COLUMNS, [4]),
    (BOTH_COLUMNS, [5]),
    (BOTH_COLUMNS, [6]),
    (BOTH_COLUMNS, [7]),
    (BOTH_COLUMNS, [6, 7]),
    (BOTH_COLUMNS, [4, 7]),
    (COLUMN_1, [4]),
    (COLUMN_1, [5]),
    (COLUMN_1, [6]),
    (COLUMN_1, [7]),
    (COLUMN_1, [6, 7]),
]
OPEN_TAGS_ROUNDS = [
    (BOTH_COLUMNS, [4, 5]),
    (BOTH_COLUMNS, [5, 6]),
    (BOTH_COLUMNS, [6, 7]),
    (BOTH_COLUMNS, [5, 7]),
    (BOTH_COLUMNS, [4, 5, 6, 7]),
    (BOTH_COLUMNS, [7]),
    (COLUMN_1, [5, 6]),
    (COLUMN_1, [6, 7]),
    (COLUMN_1, [4, 5, 6, 7]),
]

AT_CLOSE_TEXT = """\
# Every core column disabled, one or two external triggers taken while both
# are off, and the columns enabled again by a COL_ENABLE_0 write whose last
# DATA symbol comes after those triggers. Each round moves the triggers
# against the write. With the last trigger five crossings before the write's
# last strobe s, its tag closes in the word of s+2, which also applies the
# resync of the first column enabled, with the restart tag just past that
# tag (K = 0), and the same word decides the trigger's stamp. Both columns
# hold a stored hit in every crossing around each trigger, so the column's
# slot for that stamp is decided by the resync word. Its hits belong to an
# event that has already left, so they must be counted in HITS_DROPPED and
# never sent. Rounds 1 to 7 enable both columns at once, which resyncs column
# 0 at s+2 and column 1 at s+5. A trigger for s-2 would need the symbol of s,
# so rounds 8 to 12 enable column 1 alone first and column 0 24 crossings
# later. Rounds 5 to 7 reach the case in column 0 and rounds 11 and 12 in
# column 1, and the other rounds put the close just before the resync.
#
# 36 triggers follow every round, so each tag is taken again before the next
# disable, which would drop a slot that is still held. The window is one
# crossing, so every stored hit is owed to one event at most and the drops
# are balanced exactly against the hits missing from their events."""

OPEN_TAGS_TEXT = """\
# Every core column disabled, two to four external triggers taken in one
# symbol while both are off, and the columns enabled again by a COL_ENABLE_0
# write whose last DATA symbol comes after that symbol. The window is two
# crossings, so with triggers for s-6 and s-5, s being the write's last
# strobe, the first tag closes in the word of s+2, which applies the first
# column's resync, while the last is still open. The restart tag then lies
# past an open tag (K = -1), and the slot the word decides is selected by
# both triggers. Its hits belong to events that have already left, so they
# must be counted in HITS_DROPPED and never sent. Rounds 1 to 6 enable both
# columns at once and move the triggers against the write, rounds 7 to 9
# enable column 1 alone first and column 0 24 crossings later, so that
# column 1 is resynced at s+2 too. Rounds 3, 5, 8 and 9 reach that case,
# rounds 2 and 7 close the last tag in the resync's word (K = 0), and rounds
# 1, 4 and 6 close no tag in it. Both columns hold a stored hit in every
# crossing around the triggers.
#
# 36 triggers follow every round, so each tag is taken again before the next
# disable, which would drop a slot that is still held. The slot of the
# resync's word is owed to two events, so the drops are not balanced
# against the missing hits."""


def scenario(text, window, drop_balance, rounds):
    end = FIRST_ROUND + ROUND_LENGTH * len(rounds)
    lines = [
        "# Written by columns_enabled_rounds.py, which is edited instead of this file",
        text,
        "rows = 16",
        "cols = 16",
        f"crossings = {end + 100}",
        f"latency = {LATENCY}",
        f"window = {window}",
        "service_ratio = 4",
        "no_timeouts = 1",
        "exact_counters = 1",
    ]
    if drop_balance:
        lines.append("drop_balance = 1")
    lines.append("settled_drops = 1")

    # Background triggers
    lines += [
        "",
        "# Nine symbols of four triggers each, from 80 to 223 crossings after the",
        "# start of every round",
        "trigger_mode = pattern",
        "trigger_every = 4",
        f"trigger_start = {FIRST_ROUND - 32}",
        f"trigger_end = {FIRST_ROUND + ROUND_LENGTH * (len(rounds) - 1) + 224}",
    ]
    lines += ["trigger_pattern = 0"] * 7 + ["trigger_pattern = F"] * 9

    for number, (mask, offsets) in enumerate(rounds):
        start = FIRST_ROUND + ROUND_LENGTH * number
        enable = start + 24
        triggers = [enable + offset for offset in offsets]

        # Every round has a trigger in the write's first two symbols, which
        # moves its last symbol from enable + 8 to enable + 12.
        strobe = enable + 12

        # Round title
        crossings = str(triggers[-1])
        if len(triggers) > 1:
            crossings = ", ".join(str(x) for x in triggers[:-1]) + " and " + crossings
        title = f"# Round {number + 1}: {'triggers' if len(triggers) > 1 else 'trigger'} for {crossings}"
        if mask == BOTH_COLUMNS:
            title += f", both columns enabled with s = {strobe}"
        else:
            title += f", column 1 enabled with s = {strobe} and column 0 after it"
        lines += ["", title]

        # Stored hits around the last trigger
        for step in range(12):
            crossing = triggers[-1] - LATENCY - 8 + step
            row = 2 * (step % 8) + number % 2
            lines.append(f"hit_box = {crossing} {row} 0 1 16 {1 + step % 2}")

        # Disable, triggers, enable
        lines.append(f"write = {start} {COL_ENABLE_0:#04x} 0")
        lines += [f"trigger = {crossing}" for crossing in triggers]
        lines.append(f"write = {enable} {COL_ENABLE_0:#04x} {mask:#06x}")
        if mask != BOTH_COLUMNS:
            lines.append(f"write = {enable + 24} {COL_ENABLE_0:#04x} {BOTH_COLUMNS:#06x}")

    lines += ["", f"read_counters = {end + 40}", f"read_cores = {end + 120}"]
    return "\n".join(lines) + "\n"


folder = Path(__file__).resolve().parent
(folder / "columns_enabled_at_close.cfg").write_text(scenario(AT_CLOSE_TEXT, 1, True, AT_CLOSE_ROUNDS))
(folder / "columns_enabled_open_tags.cfg").write_text(scenario(OPEN_TAGS_TEXT, 2, False, OPEN_TAGS_ROUNDS))
