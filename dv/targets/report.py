#!/usr/bin/env python3
"""Figures of the target runs against the requirements' targets.

Usage: report.py RESULTS_DIR RUN...

Reads each run's run.log, result, time.log and simulator file as the runs left
them, prints the figures and writes them as Markdown tables to
RESULTS_DIR/report.md. A run that did not run or did not pass, a figure that
is missing or a line that cannot be read, or a missed target makes the report
exit 1.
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
COUNTERS = (HITS_LOST, HITS_STORED, TRIGGERS_ACCEPTED, REJECTED_FULL, REJECTED_SETTLING, HITS_OUT,
            BUILDER_STALLS, LANE_STALLS)

# Each figure is found by the start of its line, and the rest of that line
# must then match, so that a changed log line fails instead of going unread
FIGURES = {
    "run_seed": (r"tb: \d+x\d+ pixels,", r"tb: \d+x\d+ pixels, scenario (\S+), run seed (\d+)$"),
    "offered": (r"hits offered\s", r"hits offered\s+(\d+)$"),
    "model_stored": (r"hits stored\s", r"hits stored\s+(\d+)$"),
    "model_lost": (r"hits lost\s", r"hits lost\s+(\d+) \([\d.]+ %\)$"),
    "unknown": (r"hits never selected\s", r"hits never selected\s+(\d+) "),
    "events": (r"events\s", r"events\s+(\d+)$"),
    "markers": (r"markers\s", r"markers\s+(\d+) for (\d+) rejected triggers$"),
    "timeouts": (r"column timeout tokens\s", r"column timeout tokens\s+(\d+)$"),
    "tree": (r"tree map bits\s", r"tree map bits\s+(\d+) for (\d+) records, ([\d.]+) % of raw maps$"),
    "address": (r"address bits a record\s", r"address bits a record\s+([\d.]+)$"),
    "latency": (r"arrival to last frame\s",
                r"arrival to last frame\s+median (\d+), 99 % (\d+), max (\d+) crossings of (\d+) events$"),
    "checks": (r"TEST PASSED", r"TEST PASSED \((\d+) checks\)$"),
    "peak_table": (r"peak trigger table\s", r"peak trigger table\s+(\d+) of 32 entries$"),
    "peak_eoc": (r"peak EoC buffer\s", r"peak EoC buffer\s+(\d+) entries$"),
    "peak_queue": (r"peak core queue\s", r"peak core queue\s+(\d+) entries$"),
    "peak_payload": (r"peak payload buffer\s", r"peak payload buffer\s+(\d+) of 1024 payloads$"),
    "peak_payload_queue": (r"peak payload queue\s", r"peak payload queue\s+(\d+) entries$"),
    "crossings": (r"tb: \d+ cycles,", r"tb: \d+ cycles, (\d+) crossings,"),
}
COUNTER_LINE = (r"counter \d", r"counter (\d+)\s+read (\d+)$")
HISTOGRAM_LINE = (r"arrival latency\s", r"arrival latency\s+(\d+) us(\+?)\s+(\d+)$")
PROGRESS_LINE = (r"progress:", r"progress: (\d+) crossings after ([\d.]+) s(?:, [\d.]+ s of CPU)?(?:, resident [\d.-]+ MB, heap [\d.-]+ MB, model tables [\d.-]+ MB)?$")
PEAK_LINE = r"peak "
LANE_LINE = (r"tb: lane \d", r"tb: lane (\d) took (\d+) frames, (\d+) data$")

# Lane load: the data frames of an event against the data frames that the
# active lanes can take in one mean trigger spacing, at the scenario's pace
# and less the lanes' service frames
CYCLES_PER_US = 480.0
DEFAULT_SERVICE_RATIO = 50
DEFAULT_PACE = 24.75

# Figures every run gives, and those of the scenarios that read the chip's counters
COMMON = ["run_seed", "offered", "model_stored", "model_lost", "unknown", "events", "markers", "timeouts",
          "checks", "crossings", "peak_table", "peak_eoc", "peak_queue", "peak_payload",
          "peak_payload_queue"]
MEASURED = ["latency", "address"]

# Which scenario measures which target. The overflow target holds for every
# cluster shape at the target load, while the latency, rejection and tree map
# targets are taken with random clusters in the default tree-and-ToT mode,
# and the other runs give those figures beside them. The proxies and small
# copies measure no target, and neither do the full-size runs cut to 100
# triggers.
LOSS_TARGET = ("target_tree", "target_square", "target_line")
ALL_TARGETS = ("target_tree",)
PROXIES = ("target_tree_proxy", "target_square_proxy", "target_line_proxy", "target_raw_proxy",
           "target_tree_proxy_fine_sparse", "target_tree_proxy_fine_all")
SMALL = ("target_small", "target_square_small")
SHORT = ("target_tree_100",)
TARGET_SCENARIOS = (("target_tree", "target_square", "target_raw", "target_window_4", "target_line") + PROXIES
                    + SMALL + SHORT)

SIMULATORS = {"main": "main simulator", "verilator": "Verilator"}


class Missing(Exception):
    pass


def read_line(line, start, pattern, where):
    """Returns the match of a line that starts as a figure does, or None for
    another line. A figure line that does not match raises Missing."""
    if not re.match(start, line):
        return None
    match = re.match(pattern, line)
    if not match:
        raise Missing(f"{where}: unreadable line '{line}'")
    return match


def parse_scenario(path):
    settings = {}
    with open(path) as scenario:
        for line in scenario:
            line = line.split("#", 1)[0].strip()
            if "=" in line:
                key, value = (part.strip() for part in line.split("=", 1))
                settings[key] = value
    return settings


def parse_simulator(directory):
    """The simulator named by the run's simulator file, or by its command
    when an older run has no such file."""
    path = os.path.join(directory, "simulator")
    if os.path.exists(path):
        name = open(path).read().strip()
        if name not in SIMULATORS:
            raise Missing(f"{path}: unknown simulator '{name}'")
        return name
    path = os.path.join(directory, "command")
    if not os.path.exists(path):
        raise Missing(f"{directory}: neither a simulator nor a command file")
    words = open(path).read().split()
    return "verilator" if words and os.path.basename(words[0]) == "Vtb" else "main"


def parse_run(directory):
    """Returns the figures of one run, or raises Missing."""
    log_path = os.path.join(directory, "run.log")
    result_path = os.path.join(directory, "result")
    time_path = os.path.join(directory, "time.log")
    for path in (log_path, result_path, time_path):
        if not os.path.exists(path):
            raise Missing(f"{path} is missing (run cut off)")

    figures = {"result": open(result_path).read().strip(), "simulator": parse_simulator(directory)}
    # Runs made before the assertions file was written had them on
    assertions_path = os.path.join(directory, "assertions")
    figures["assertions"] = open(assertions_path).read().strip() if os.path.exists(assertions_path) else "on"
    if figures["assertions"] not in ("on", "off"):
        raise Missing(f"{assertions_path}: neither on nor off")
    # Runs made before the seed file was written give only their stimulus seed
    seed_path = os.path.join(directory, "seed")
    figures["seed"] = open(seed_path).read().strip() if os.path.exists(seed_path) else None
    counters = {}
    histogram = {}
    progress = []
    lanes = {}
    with open(log_path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            line = line.rstrip("\n")
            where = f"{log_path}:{number}"
            known = False
            for name, (start, pattern) in FIGURES.items():
                match = read_line(line, start, pattern, where)
                if match:
                    figures[name] = match.groups() if len(match.groups()) > 1 else match.group(1)
                    known = True
            if line.startswith(PEAK_LINE) and not known:
                raise Missing(f"{where}: unreadable line '{line}'")
            match = read_line(line, *COUNTER_LINE, where)
            if match:
                counters[int(match.group(1))] = int(match.group(2))
            match = read_line(line, *LANE_LINE, where)
            if match:
                lanes[int(match.group(1))] = int(match.group(3))
            match = read_line(line, *HISTOGRAM_LINE, where)
            if match:
                histogram[int(match.group(1))] = int(match.group(3))
            match = read_line(line, *PROGRESS_LINE, where)
            if match:
                # A run that starts over prints its progress from the start again
                if progress and int(match.group(1)) <= progress[-1][0]:
                    progress = []
                progress.append((int(match.group(1)), float(match.group(2))))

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

    # Simulation speed between the first and the last progress line, which
    # leaves out the build and the model's work after the last crossing
    if len(progress) < 2 or progress[-1][1] <= progress[0][1]:
        raise Missing(f"{log_path}: fewer than two progress lines, no simulation speed")
    (first_crossing, first_time), (last_crossing, last_time) = progress[0], progress[-1]
    figures["rate"] = (last_crossing - first_crossing) / (last_time - first_time)

    figures["counters"] = counters
    figures["histogram"] = histogram
    figures["data_frames"] = lanes
    return figures


def lane_load(figures, settings, run):
    """Mean lane load at the scenario's trigger rate, from the data frames taken."""
    if not figures["data_frames"]:
        raise Missing(f"{run}: no lane frame counts in its log")
    events = int(figures["events"])
    if events == 0:
        raise Missing(f"{run}: no events, no lane load")
    active = int(settings.get("lanes", "1"))
    pace = float(settings.get("pace", DEFAULT_PACE))
    ratio = int(settings.get("service_ratio", DEFAULT_SERVICE_RATIO))
    rate = float(settings.get("trigger_rate", "1"))
    data_share = 1.0 - (1.0 / ratio if ratio > 1 else 0.0)
    capacity = active * CYCLES_PER_US / pace * data_share / rate
    return sum(figures["data_frames"].values()) / events / capacity


def need(figures, names, run):
    for name in names:
        if name not in figures:
            raise Missing(f"{run}: no '{name}' figure in its log")


# A peak above the size of its store means the probe read something that is
# not an occupancy, such as a register's random value before reset
PEAK_LIMITS = {"peak_table": 32, "peak_payload": 1024}


def check_peaks(figures, run):
    for name, limit in PEAK_LIMITS.items():
        if int(figures[name]) > limit:
            raise Missing(f"{run}: {name} {figures[name]} is above its store's {limit} entries")


def us(crossings):
    return crossings * CROSSING_NS / 1000.0


def judge(run, figures, scenario, failures):
    """Returns the target rows of one run and adds its failed cross-checks."""
    counters = figures["counters"]
    lost = counters[HITS_LOST]
    stored = counters[HITS_STORED]
    offered = int(figures["offered"])
    model_lost = int(figures["model_lost"])
    unknown = int(figures["unknown"])
    markers, rejected = (int(value) for value in figures["markers"])
    chip_rejected = counters[REJECTED_FULL] + counters[REJECTED_SETTLING]

    # Chip counters against the model
    if lost + stored != offered:
        failures.append(f"{run}: chip counts {stored} stored + {lost} lost hits, the model {offered} leading edges")
    if not model_lost <= lost <= model_lost + unknown:
        failures.append(f"{run}: chip counts {lost} lost hits, the model {model_lost} to {model_lost + unknown}")
    if chip_rejected != rejected:
        failures.append(f"{run}: chip counts {chip_rejected} rejected triggers, the output marks {rejected}")
    if counters[TRIGGERS_ACCEPTED] != int(figures["events"]):
        failures.append(f"{run}: chip counts {counters[TRIGGERS_ACCEPTED]} accepted triggers, "
                        f"the output has {figures['events']} events")

    loss_pct = 100.0 * lost / (lost + stored) if lost + stored else 0.0
    p99_us = us(int(figures["latency"][1]))
    load = lane_load(figures, parse_scenario(figures["run_seed"][0]), run)
    checks = [("hits lost to region-buffer overflow", f"{loss_pct:.3f} %", f"below {LOSS_TARGET_PCT} %",
               loss_pct < LOSS_TARGET_PCT, scenario in LOSS_TARGET)]
    checks.append(("rejected triggers", str(chip_rejected), "none", chip_rejected == 0 and rejected == 0,
                   scenario in ALL_TARGETS))
    checks.append(("arrival to last data frame, 99 %", f"{p99_us:.2f} us", f"within {LATENCY_TARGET_US:g} us",
                   p99_us <= LATENCY_TARGET_US, scenario in ALL_TARGETS))
    checks.append(("lane load at the trigger rate", f"{load:.2f}", "information", True, False))
    if "tree" in figures:
        tree_pct = float(figures["tree"][2])
        checks.append(("tree map bits against raw", f"{tree_pct:.1f} %", f"at most {TREE_TARGET_PCT:g} %",
                       tree_pct <= TREE_TARGET_PCT, scenario in ALL_TARGETS))

    rows = []
    for name, value, target, met, measures in checks:
        if target == "information":
            outcome = "information"
        elif measures:
            outcome = "met" if met else "MISSED"
            if not met:
                failures.append(f"{run}: {name} {value}, target {target}")
        elif scenario in PROXIES:
            outcome = "stand-in, under" if met else "stand-in, over"
        elif scenario in SMALL:
            outcome = "reduced size, not a target"
        elif scenario in SHORT:
            outcome = "full size, 100 triggers, under" if met else "full size, 100 triggers, over"
        else:
            outcome = "reported beside the target"
        rows.append((name, value, target, outcome))
    return rows


def make_target(run, simulator, assertions="on"):
    options = (" TARGET_SIM=verilator" if simulator == "verilator" else "") + \
        (" TARGET_ASSERTIONS=off" if assertions == "off" else "")
    return f"`make target-run/{run}{options}`"


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    results = sys.argv[1]
    failures = []
    target_rows = []
    run_rows = []

    for run in sys.argv[2:]:
        directory = os.path.join(results, run)
        if not os.path.isdir(directory):
            failures.append(f"{run}: not run")
            print(f"{run}: not run")
            run_rows.append([run, "", "", "", "not run"] + [""] * 12)
            continue
        try:
            figures = parse_run(directory)
            simulator = figures["simulator"]
            if figures["result"] != "PASS":
                raise Missing(f"{run}: run result '{figures['result']}', figures not taken")
            need(figures, COMMON, run)
            check_peaks(figures, run)
            scenario_path, run_seed = figures["run_seed"]
            scenario = os.path.splitext(os.path.basename(scenario_path))[0]
            settings = parse_scenario(scenario_path)
            target_run = scenario in TARGET_SCENARIOS
            if target_run:
                need(figures, MEASURED, run)
                if settings.get("raw", "0") == "0":
                    need(figures, ["tree"], run)
                for counter in COUNTERS:
                    if counter not in figures["counters"]:
                        raise Missing(f"{run}: monitor counter {counter} was not read back")
                if not figures["histogram"]:
                    raise Missing(f"{run}: no latency histogram")
        except (Missing, OSError) as error:
            failures.append(str(error))
            print(f"{run}: {error}")
            run_rows.append([run, "", "", "", "failed, no figures"] + [""] * 12)
            continue

        seed = f"{figures['seed']} ({run_seed})" if figures["seed"] else f"({run_seed})"
        sim_name = SIMULATORS[simulator] + (", assertions off" if figures["assertions"] == "off" else "")
        markers, rejected = (int(value) for value in figures["markers"])
        print(f"== {run} (scenario {scenario}, {sim_name}, seed {seed})")
        print(f"   passed with {figures['checks']} model checks, {figures['events']} events, "
              f"{markers} markers for {rejected} rejected triggers, {figures['crossings']} crossings")
        print(f"   run time {figures['seconds'] / 60.0:.1f} min, peak memory {figures['memory_gb']:.1f} GB, "
              f"{figures['rate']:.1f} crossings/s")
        print(f"   peak occupancy: trigger table {figures['peak_table']} of 32, EoC buffer {figures['peak_eoc']}, "
              f"core queue {figures['peak_queue']}, payload buffer {figures['peak_payload']} of 1024 "
              f"(output queue {figures['peak_payload_queue']})")

        row = [run, scenario, seed, sim_name, "passed"]
        loss = model = chip_rejected = latency = tree = ""
        if target_run:
            counters = figures["counters"]
            lost = counters[HITS_LOST]
            stored = counters[HITS_STORED]
            loss_pct = 100.0 * lost / (lost + stored) if lost + stored else 0.0
            median, p99, worst, count = (int(value) for value in figures["latency"])
            chip_rejected = str(counters[REJECTED_FULL] + counters[REJECTED_SETTLING])
            loss = f"{loss_pct:.3f} % ({lost} of {lost + stored})"
            model = f"{figures['model_lost']} (+{figures['unknown']})"
            latency = f"{us(median):.2f} / {us(p99):.2f} / {us(worst):.2f}"
            tree = f"{float(figures['tree'][2]):.1f} %" if "tree" in figures else "raw maps"
            print(f"   hits lost to overflow: {loss} by the chip's counters, model {figures['model_lost']} "
                  f"(+{figures['unknown']} unobservable) of {figures['offered']}")
            print(f"   rejected triggers: {chip_rejected} by the chip's counters, {rejected} marked in the output")
            print(f"   arrival to last data frame: median {us(median):.2f} us, 99 % {us(p99):.2f} us, "
                  f"max {us(worst):.2f} us over {count} events")
            histogram = figures["histogram"]
            print("   latency histogram (us: events): " +
                  ", ".join(f"{b}{'+' if b == 20 else ''}: {histogram[b]}" for b in sorted(histogram)))
            if "tree" in figures:
                print(f"   tree map bits: {figures['tree'][2]} % of raw maps ({figures['tree'][1]} records)")
            print(f"   lane load {lane_load(figures, settings, run):.2f} "
                  f"({sum(figures['data_frames'].values())} data frames for {figures['events']} events)")
            print(f"   address bits a record {figures['address']}, builder stalls {counters[BUILDER_STALLS]} "
                  f"cycles, lane stalls {counters[LANE_STALLS]} cycles, hits out {counters[HITS_OUT]}")
            for name, value, target, outcome in judge(run, figures, scenario, failures):
                target_rows.append([run, name, value, target, outcome, seed, sim_name,
                                    make_target(run, simulator, figures["assertions"])])
        row += [loss, model, chip_rejected, latency, tree,
                f"{figures['peak_table']} / {figures['peak_eoc']} / {figures['peak_queue']} / "
                f"{figures['peak_payload']}",
                f"{figures['rate']:.2f}", f"{figures['seconds'] / 60.0:.1f}", f"{figures['memory_gb']:.1f}",
                figures["checks"], figures["events"], make_target(run, simulator, figures["assertions"])]
        run_rows.append(row)

    # Tables for the README
    lines = ["| Run | Figure | Value | Target | Outcome | Seed (stimulus) | Simulator | Measured by |",
             "| --- | --- | ---: | --- | --- | ---: | --- | --- |"]
    lines += ["| " + " | ".join(row) + " |" for row in target_rows]
    lines += ["",
              "| Run | Scenario | Seed (stimulus) | Simulator | Result | Hits lost, chip | Hits lost, model "
              "(+unobservable) | Rejected | Latency median / 99 % / max (us) | Tree against raw | "
              "Peak table / EoC / core queue / payload | Crossings/s | Wall (min) | Memory (GB) | "
              "Model checks | Events | Measured by |",
              "| --- | --- | ---: | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | "
              "---: | ---: | --- |"]
    lines += ["| " + " | ".join(str(cell) for cell in row) + " |" for row in run_rows]
    table = "\n".join(lines) + "\n"
    with open(os.path.join(results, "report.md"), "w") as out:
        out.write(table)
    print()
    print(table)

    if failures:
        for failure in failures:
            print(f"FAIL: {failure}")
        return 1
    if not any(row[4] in ("met", "MISSED") for row in target_rows):
        print("targets: every run passed; none of them measures a target")
    else:
        print("targets: every run passed and every target was met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
