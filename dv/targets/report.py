#!/usr/bin/env python3
"""Figures of the target runs against the requirements' targets.

Usage: report.py RESULTS_DIR RUN...

Reads each run's run.log, result and time.log as the runs left them. A run
that did not pass, a figure that is missing or cannot be read, or a missed
target makes the report exit 1.
"""

import os
import re
import sys

CROSSING_NS = 25.0
LOSS_TARGET_PCT = 0.5
LATENCY_TARGET_US = 10.0
TREE_TARGET_PCT = 65.0

# Monitor counters (the specification's monitor counter table)
HITS_OUT = 0
TRIGGERS_ACCEPTED = 2
REJECTED_FULL = 3
REJECTED_SETTLING = 4
HITS_LOST = 5
BUILDER_STALLS = 8
LANE_STALLS = 9
HITS_STORED = 18

PATTERNS = {
    "offered": r"^hits offered\s+(\d+)$",
    "model_stored": r"^hits stored\s+(\d+)$",
    "model_lost": r"^hits lost\s+(\d+) \(",
    "unknown": r"^hits never selected\s+(\d+) ",
    "events": r"^events\s+(\d+)$",
    "markers": r"^markers\s+(\d+) for (\d+) rejected triggers$",
    "timeouts": r"^column timeout tokens\s+(\d+)$",
    "tree": r"^tree map bits\s+(\d+) for (\d+) records, ([\d.]+) % of raw maps$",
    "address": r"^address bits a record\s+([\d.]+)$",
    "latency": r"^arrival to last frame\s+median (\d+), 99 % (\d+), max (\d+) crossings of (\d+) events$",
    "checks": r"^TEST PASSED \((\d+) checks\)$",
    "peak_table": r"^peak trigger table\s+(\d+) of 32 entries$",
    "peak_eoc": r"^peak EoC buffer\s+(\d+) entries$",
    "peak_queue": r"^peak core queue\s+(\d+) entries$",
    "peak_payload": r"^peak payload buffer\s+(\d+) of 1024 payloads$",
    "peak_payload_queue": r"^peak payload queue\s+(\d+) entries$",
    "crossings": r"^tb: \d+ cycles, (\d+) crossings,",
}

# Figures every run must give, and those of the runs with a chip counter read
COMMON = ["offered", "events", "markers", "checks", "peak_table", "peak_eoc", "peak_queue",
          "peak_payload", "peak_payload_queue", "crossings"]
TARGET_SCENARIOS = ("target_tree", "target_raw", "target_window_4", "target_line", "target_small",
                    "target_tree_proxy", "target_line_proxy", "target_raw_proxy")


class Missing(Exception):
    pass


def parse_run(directory):
    """Returns the figures of one run, or raises Missing."""
    log_path = os.path.join(directory, "run.log")
    result_path = os.path.join(directory, "result")
    time_path = os.path.join(directory, "time.log")
    for path in (log_path, result_path, time_path):
        if not os.path.exists(path):
            raise Missing(f"{path} is missing (run not run or cut off)")

    figures = {"result": open(result_path).read().strip()}
    counters = {}
    histogram = {}
    progress = []
    scenario = None
    with open(log_path, errors="replace") as log:
        for line in log:
            line = line.rstrip("\n")
            for name, pattern in PATTERNS.items():
                match = re.match(pattern, line)
                if match:
                    figures[name] = tuple(match.groups()) if len(match.groups()) > 1 else match.group(1)
            match = re.match(r"^counter (\d+)\s+read (\d+)$", line)
            if match:
                counters[int(match.group(1))] = int(match.group(2))
            match = re.match(r"^arrival latency\s+(\d+) us(\+?)\s+(\d+)$", line)
            if match:
                histogram[int(match.group(1))] = int(match.group(3))
            match = re.match(r"^progress: (\d+) crossings after ([\d.]+) s$", line)
            if match:
                # A run that starts over prints its progress from the start again
                if progress and int(match.group(1)) <= progress[-1][0]:
                    progress = []
                progress.append((int(match.group(1)), float(match.group(2))))
            match = re.match(r"^tb: \d+x\d+ pixels, scenario \S*/(\w+)\.cfg,", line)
            if match:
                scenario = match.group(1)

    with open(time_path) as times:
        text = times.read()
    match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not match:
        raise Missing(f"{time_path}: no maximum resident set size")
    figures["memory_gb"] = int(match.group(1)) / 1024.0 / 1024.0
    match = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    if not match:
        raise Missing(f"{time_path}: no elapsed time")
    seconds = 0.0
    for part in match.group(1).split(":"):
        seconds = 60.0 * seconds + float(part)
    figures["seconds"] = seconds

    figures["counters"] = counters
    figures["histogram"] = histogram
    figures["progress"] = progress
    figures["scenario"] = scenario
    return figures


def need(figures, names, run):
    for name in names:
        if name not in figures:
            raise Missing(f"{run}: no '{name}' figure in its log")


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    results = sys.argv[1]
    failures = []
    rows = []

    for run in sys.argv[2:]:
        directory = os.path.join(results, run)
        try:
            figures = parse_run(directory)
            if figures["result"] != "PASS":
                failures.append(f"{run}: run result '{figures['result']}'")
                print(f"{run}: {figures['result']}, figures not taken")
                continue
            need(figures, COMMON, run)
        except Missing as error:
            failures.append(str(error))
            print(f"{run}: {error}")
            continue

        markers, rejected = (int(value) for value in figures["markers"])
        rate = ""
        if len(figures["progress"]) >= 2:
            (first_crossing, first_time), (last_crossing, last_time) = figures["progress"][0], figures["progress"][-1]
            if last_time > first_time:
                rate = f", {(last_crossing - first_crossing) / (last_time - first_time):.1f} crossings/s"
        print(f"== {run} (scenario {figures['scenario']})")
        print(f"   passed with {figures['checks']} model checks, {figures['events']} events, "
              f"{markers} markers for {rejected} rejected triggers, {figures['crossings']} crossings")
        print(f"   run time {figures['seconds'] / 60.0:.1f} min, peak memory {figures['memory_gb']:.1f} GB{rate}")
        print(f"   peak occupancy: trigger table {figures['peak_table']} of 32, EoC buffer {figures['peak_eoc']}, "
              f"core queue {figures['peak_queue']}, payload buffer {figures['peak_payload']} of 1024 "
              f"(output queue {figures['peak_payload_queue']})")

        if figures["scenario"] not in TARGET_SCENARIOS:
            continue
        try:
            need(figures, ["model_lost", "unknown", "latency", "address"], run)
            counters = figures["counters"]
            for counter in (HITS_LOST, HITS_STORED, TRIGGERS_ACCEPTED, REJECTED_FULL, REJECTED_SETTLING,
                            HITS_OUT, BUILDER_STALLS, LANE_STALLS):
                if counter not in counters:
                    raise Missing(f"{run}: monitor counter {counter} was not read back")
        except Missing as error:
            failures.append(str(error))
            print(f"   {error}")
            continue

        offered = int(figures["offered"])
        model_lost = int(figures["model_lost"])
        unknown = int(figures["unknown"])
        lost = counters[HITS_LOST]
        stored = counters[HITS_STORED]
        loss_pct = 100.0 * lost / (lost + stored) if lost + stored else 0.0
        median, p99, worst, count = (int(value) for value in figures["latency"])
        p99_us = p99 * CROSSING_NS / 1000.0
        chip_rejected = counters[REJECTED_FULL] + counters[REJECTED_SETTLING]

        # Cross-checks of the chip's counters against the model
        if lost + stored != offered:
            failures.append(f"{run}: chip counts {stored} stored + {lost} lost hits, the model {offered} leading edges")
        if not model_lost <= lost <= model_lost + unknown:
            failures.append(f"{run}: chip counts {lost} lost hits, the model {model_lost} to {model_lost + unknown}")
        if chip_rejected != rejected:
            failures.append(f"{run}: chip counts {chip_rejected} rejected triggers, the output marks {rejected}")
        if counters[TRIGGERS_ACCEPTED] != int(figures["events"]):
            failures.append(f"{run}: chip counts {counters[TRIGGERS_ACCEPTED]} accepted triggers, "
                            f"the output has {figures['events']} events")

        print(f"   hits lost to overflow: {lost} of {lost + stored} ({loss_pct:.3f} %) by the chip's counters, "
              f"model {model_lost} (+{unknown} unobservable) of {offered}")
        print(f"   rejected triggers: {chip_rejected} by the chip's counters, {rejected} marked in the output")
        print(f"   arrival to last data frame: median {median * CROSSING_NS / 1000.0:.2f} us, "
              f"99 % {p99_us:.2f} us, max {worst * CROSSING_NS / 1000.0:.2f} us over {count} events")
        histogram = figures["histogram"]
        print("   latency histogram (us: events): " +
              ", ".join(f"{b}{'+' if b == 20 else ''}: {histogram[b]}" for b in sorted(histogram)))
        if "tree" in figures:
            print(f"   tree map bits: {figures['tree'][2]} % of raw maps ({figures['tree'][1]} records)")
        print(f"   address bits a record {figures['address']}, builder stalls {counters[BUILDER_STALLS]} cycles, "
              f"lane stalls {counters[LANE_STALLS]} cycles, hits out {counters[HITS_OUT]}")

        # Targets, measured in the default tree-and-ToT mode at window 1
        proxy = figures["scenario"] == "target_tree_proxy"
        if figures["scenario"] == "target_tree" or proxy:
            checks = [
                ("hits lost to region-buffer overflow", f"{loss_pct:.3f} %", f"below {LOSS_TARGET_PCT} %",
                 loss_pct < LOSS_TARGET_PCT),
                ("rejected triggers", str(chip_rejected), "none", chip_rejected == 0 and rejected == 0),
                ("arrival to last data frame, 99 %", f"{p99_us:.2f} us", f"within {LATENCY_TARGET_US} us",
                 p99_us <= LATENCY_TARGET_US),
            ]
            if "tree" not in figures:
                failures.append(f"{run}: no tree map figure")
            else:
                tree_pct = float(figures["tree"][2])
                checks.append(("tree map bits against raw", f"{tree_pct:.1f} %", f"at most {TREE_TARGET_PCT} %",
                               tree_pct <= TREE_TARGET_PCT))
            for name, value, target, met in checks:
                if proxy:
                    rows.append((run, name, value, target, "proxy, under" if met else "proxy, over"))
                    continue
                rows.append((run, name, value, target, "met" if met else "MISSED"))
                if not met:
                    failures.append(f"{run}: {name} {value}, target {target}")

    if rows:
        print()
        print(f"{'run':<12} {'figure':<38} {'value':>10}  {'target':<16} outcome")
        for run, name, value, target, outcome in rows:
            print(f"{run:<12} {name:<38} {value:>10}  {target:<16} {outcome}")
    print()
    if failures:
        for failure in failures:
            print(f"FAIL: {failure}")
        return 1
    if not any(outcome in ("met", "MISSED") for _, _, _, _, outcome in rows):
        print("targets: every run passed; none of them measures a target")
    else:
        print("targets: every run passed and every target was met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
