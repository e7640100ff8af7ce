#!/usr/bin/env python3
"""Gather the synthesis and timing reports of every block into one summary.

Usage: synth_summary.py SYNTH_DIR REPORT_DIR BLOCK:INSTANCES:INNER...
INNER names the blocks and boxes that a block places (joined by +), whose
cells are counted apart. Every figure must be found, and every block must
meet setup at WC both by the timer and by gatesyn's estimate, or the script
fails. Hold at BC is only reported, because the clocks are ideal before layout.
"""

import re
import shutil
import sys
from pathlib import Path


class Missing(Exception):
    pass


class Violated(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def estimate(block_dir):
    """Cells, registers, area and estimated slack; the slack is None where no
    timed path has logic on it (a block of wiring and boxes)."""
    text = read(block_dir / "synth.log")
    match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"(?:the clock of \d+ ps is (met with|missed by) (\d+) ps"
                      r"|(no timed path has logic on it))", text)
    if not match:
        raise Missing(f"{block_dir}/synth.log has no FLOW-040 line")
    slack = None
    if match.group(5) is not None:
        slack = int(match.group(5))
        if match.group(4) == "missed by":
            slack = -slack
    return int(match.group(1)), int(match.group(2)), float(match.group(3)), slack


def inner_cells(block_dir, inner):
    """Count and area of the placed blocks and boxes in the cell report."""
    count, area = 0, 0.0
    for line in read(block_dir / "cells.rpt").splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] in inner:
            count += int(fields[0])
            area += float(fields[1])
    return count, area


def slacks(block_dir):
    found = {}
    for line in read(block_dir / "timing" / "slack.rpt").splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[2] == "none":
            raise Missing(f"{block_dir}/timing/slack.rpt: no timed path in '{line}'")
        found[fields[0]] = float(fields[2])
    if set(found) != {"max", "min"}:
        raise Missing(f"{block_dir}/timing/slack.rpt lacks a slack")
    return found["max"], found["min"]


def end_rows(path):
    """Endpoint rows (name, required, arrival, slack) of an end-format report."""
    rows = []
    for line in read(path).splitlines():
        match = re.match(r"(\S+) .*?(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)", line)
        if match:
            rows.append((match.group(1), float(match.group(2)), float(match.group(3)),
                         float(match.group(4))))
    return rows


def broadcast_lines(synth_dir):
    """The broadcast exception of every block that reports it."""
    lines = []
    for timing_dir in sorted(synth_dir.glob("*/timing")):
        report = timing_dir / "multicycle.rpt"
        if not report.is_file():
            continue
        block = timing_dir.parent.name
        text = read(report)
        counts = {}
        for key in ("region registers", "word copy registers", "start points", "end points"):
            match = re.search(rf"^{key}: (\d+)", text, re.M)
            if not match:
                raise Missing(f"{report} does not count its {key}")
            counts[key] = int(match.group(1))
        relaxed = end_rows(report)
        single = end_rows(timing_dir / "one_cycle_into_regions.rpt")
        if not relaxed or not single:
            raise Missing(f"{timing_dir}: a broadcast report holds no path")
        if len(relaxed) != counts["end points"]:
            raise Missing(f"{report}: {len(relaxed)} end point rows for {counts['end points']} end points")
        lines += [
            "",
            f"Broadcast exception of {block}: {counts['start points']} of its {counts['word copy registers']} "
            f"word copy registers start a relaxed path, and {len(relaxed)} of its "
            f"{counts['region registers']} region registers end one (both listed in multicycle.rpt), "
            f"the latest arriving at {max(row[2] for row in relaxed):.1f} ps "
            f"against {min(row[1] for row in relaxed):.1f} ps required. Paths from the slot advances "
            f"into the region state keep one cycle: {max(row[1] for row in single):.1f} ps required at most.",
        ]
    return lines


def synth_cost(path):
    """CPU time (s) and peak memory (GB) that synthesis reports for itself."""
    text = read(path)
    cpu = re.search(r"^cpu ([\d.]+) s", text, re.M)
    peak = re.search(r"^peak memory (\d+) MB", text, re.M)
    if not cpu or not peak:
        raise Missing(f"{path} gives no CPU time or peak memory")
    return float(cpu.group(1)), int(peak.group(1)) / 1024


def run_time(path):
    fields = read(path).split()
    if len(fields) < 2:
        raise Missing(f"{path} holds no time")
    return float(fields[-2]), int(fields[-1]) / 1024 / 1024


def main():
    synth_dir = Path(sys.argv[1])
    report_dir = Path(sys.argv[2])
    report_dir.mkdir(parents=True, exist_ok=True)

    rows = []
    chip_cells, chip_registers, chip_area = 0, 0, 0.0
    for spec in sys.argv[3:]:
        name, instances, inner = spec.split(":")
        block_dir = synth_dir / name
        cells, registers, area, estimate_slack = estimate(block_dir)
        inner_count, inner_area = inner_cells(block_dir, set(filter(None, inner.split("+"))))
        own_cells, own_area = cells - inner_count, area - inner_area
        setup, hold = slacks(block_dir)
        synth_seconds, synth_gb = synth_cost(block_dir / "synth.rpt")
        timing_seconds, timing_gb = run_time(block_dir / "timing.time")
        rows.append((name, int(instances), own_cells, registers, own_area, estimate_slack, setup,
                     hold, synth_seconds, synth_gb, timing_seconds, timing_gb))
        chip_cells += int(instances) * own_cells
        chip_registers += int(instances) * registers
        chip_area += int(instances) * own_area

        for report, target in (("timing/setup_wc.rpt", "setup_wc"), ("timing/hold_bc.rpt", "hold_bc"),
                               ("paths.rpt", "synth_paths"), ("timing/clock_gates.rpt", "clock_gates"),
                               ("timing/multicycle.rpt", "multicycle"),
                               ("timing/multicycle_worst.rpt", "multicycle_worst"),
                               ("timing/broadcast_other.rpt", "broadcast_other"),
                               ("timing/one_cycle_into_regions.rpt", "one_cycle_into_regions")):
            source = block_dir / report
            if source.is_file():
                shutil.copyfile(source, report_dir / f"{name}_{target}.rpt")

    top = rows[-1]
    lines = [
        "Block | Instances | Cells | Registers | Area (um2) | Setup slack WC, synthesis estimate (ps)"
        " | Setup slack WC, timer (ps) | Hold slack BC, timer (ps) | Synthesis CPU (s), peak (GB)"
        " | Timing wall (s), peak (GB)",
        "--- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---:",
    ]
    for row in rows:
        estimate_text = "no logic on a timed path" if row[5] is None else f"{row[5]:+d}"
        lines.append(f"{row[0]} | {row[1]} | {row[2]:,} | {row[3]:,} | {row[4]:,.1f} | {estimate_text} | "
                     f"{row[6]:.1f} | {row[7]:.1f} | {row[8]:.0f}, {row[9]:.2f} | "
                     f"{row[10]:.0f}, {row[11]:.2f}")
    lines.append(f"whole chip | 1 | {chip_cells:,} | {chip_registers:,} | {chip_area:,.1f} | | "
                 f"{top[6]:.1f} | {top[7]:.1f} | |")
    lines += broadcast_lines(synth_dir)
    text = "\n".join(lines) + "\n"
    (report_dir / "summary.md").write_text(text)
    print(text, end="")

    # Negative setup slack at WC
    misses = []
    for row in rows:
        if row[6] < 0:
            misses.append(f"{row[0]} misses setup at WC by the timer: {row[6]:.1f} ps")
        if row[5] is not None and row[5] < 0:
            misses.append(f"{row[0]} misses setup at WC by the synthesis estimate: {row[5]:+d} ps")
    if misses:
        raise Violated("; ".join(misses))


if __name__ == "__main__":
    try:
        main()
    except (Missing, Violated, ValueError, IndexError) as error:
        print(f"synth summary: FAILED: {error}", file=sys.stderr)
        sys.exit(1)
