#!/usr/bin/env python3
"""Merge the Verilator runs and judge line, branch, cover-point and covergroup coverage."""

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_ROOT = "rtl/"
EXCLUDED_ROOTS = ("rtl/pkg/",)
COVER_PATTERN = re.compile(r"`ND_COVER\(\s*(\w+)\s*,")
PROCEDURAL = re.compile(r"^\s*(always\w*|initial)\b", re.MULTILINE)


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, separator, value = item.partition("\x02")
        if not separator:
            raise ValueError(f"field without value: {item!r}")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def expand_lines(spans, first):
    lines = set()
    for span in filter(None, spans.split(",")):
        low, _, high = span.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def is_rtl(path):
    return path.startswith(RTL_ROOT) and not path.startswith(EXCLUDED_ROOTS)


def read_exclusions(path):
    rules = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        columns = text.split("\t")
        if len(columns) != 4 or not columns[3].strip():
            raise ValueError(f"{path}:{number}: want glob, type, regex and reason")
        rules.append(
            {
                "glob": columns[0],
                "type": columns[1],
                "regex": re.compile(columns[2]),
                "reason": columns[3],
                "matches": 0,
            }
        )
    return rules


def source_line(cache, path, line):
    if path not in cache:
        cache[path] = pathlib.Path(path).read_text().splitlines()
    lines = cache[path]
    return lines[line - 1] if 0 < line <= len(lines) else ""


def declared_covers():
    covers = {}
    for path in sorted(pathlib.Path(RTL_ROOT).rglob("*.sv")):
        name = str(path)
        if not is_rtl(name):
            continue
        for match in COVER_PATTERN.finditer(path.read_text()):
            covers[(name, match.group(1))] = 0
    return covers


def percent(covered, total):
    return 100.0 * covered / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--skipped", default="")
    parser.add_argument("--known-failing", default="")
    parser.add_argument("runs", nargs="+")
    options = parser.parse_args()
    results = pathlib.Path(options.results)
    output = results / "coverage"
    output.mkdir(parents=True, exist_ok=True)
    known = set(options.known_failing.split())

    # Runs
    failed_runs = []
    known_runs = []
    data_files = []
    for run in options.runs:
        run_dir = results / run
        result = run_dir / "result"
        verdict = result.read_text().strip() if result.exists() else "FAIL (never ran)"
        if verdict != "PASS":
            test = run.rsplit("/", 1)[0]
            (known_runs if test in known else failed_runs).append(f"{run}: {verdict}")
        data = run_dir / "coverage.dat"
        if data.exists() and data.stat().st_size:
            data_files.append(str(data))
    print(f"runs: {len(options.runs)}, with coverage data: {len(data_files)}")
    for name in options.skipped.split():
        print(f"skipped: {name}")
    for line in known_runs:
        print(f"known failing run: {line}")
    for line in failed_runs:
        print(f"failed run: {line}")
    if not data_files:
        print("no coverage data")
        print("0 passed, 1 failed")
        return 1

    # Merge
    merged = output / "merged.dat"
    subprocess.run(
        ["verilator_coverage", "--write", str(merged), *data_files],
        check=True,
        stdout=subprocess.DEVNULL,
    )
    subprocess.run(
        [
            "verilator_coverage",
            "--annotate",
            str(output / "annotated"),
            "--annotate-min",
            "1",
            str(merged),
        ],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # Instances and parameter sets of one module add up to one point
    counts = {}
    bins = {}
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        if fields.get("t") == "covergroup":
            name = fields.get("h", "")
            if not name:
                raise ValueError(f"covergroup bin without a name in {path}")
            bins[name] = bins.get(name, 0) + count
            continue
        if not is_rtl(path):
            continue
        kind = fields.get("t")
        if kind not in ("line", "branch", "user"):
            raise ValueError(f"unknown point type {kind!r} in {path}")
        line = int(fields["l"])
        key = (path, line, fields.get("n", ""), kind, fields.get("o", ""))
        entry = counts.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= expand_lines(fields.get("S", ""), line)

    # Exclusions
    rules = read_exclusions(options.exclusions)
    cache = {}
    excluded = []
    for key in list(counts):
        path, line, _, kind, side = key
        if kind == "user":
            continue
        # A branch rule also sees the side of the branch (cond_then, say)
        text = source_line(cache, path, line)
        if kind == "branch":
            text = f"{text}\t{side}"
        for rule in rules:
            if (
                rule["type"] == kind
                and fnmatch.fnmatch(path, rule["glob"])
                and rule["regex"].search(text)
            ):
                rule["matches"] += 1
                excluded.append((key, counts.pop(key)["count"], rule["reason"]))
                break

    # Lines and branches per file
    files = {}
    for path in sorted(pathlib.Path(RTL_ROOT).rglob("*.sv")):
        if is_rtl(str(path)):
            files[str(path)] = {"lines": {}, "branches": [0, 0]}
    uncovered = []
    for (path, line, column, kind, comment), entry in sorted(counts.items()):
        if kind == "user":
            continue
        record = files.setdefault(path, {"lines": {}, "branches": [0, 0]})
        hit = entry["count"] > 0
        for number in entry["lines"]:
            record["lines"][number] = record["lines"].get(number, False) or hit
        if kind == "branch":
            record["branches"][1] += 1
            record["branches"][0] += hit
        if not hit:
            uncovered.append(f"{path}:{line}: {kind} {comment}")

    print()
    print(f"{'file':48} {'lines':>15} {'branches':>15}")
    line_hit = line_total = branch_hit = branch_total = 0
    unmeasured = []
    rows = []
    branch_rows = []
    for path, record in files.items():
        lines = record["lines"]
        hit_lines = sum(lines.values())
        hit_branches, branches = record["branches"]
        line_hit += hit_lines
        line_total += len(lines)
        branch_hit += hit_branches
        branch_total += branches
        if not lines and not branches:
            # Verilator counts procedural code only, so a file of instances
            # and assignments has no points of its own
            if PROCEDURAL.search(pathlib.Path(path).read_text()):
                unmeasured.append(path)
            print(f"{path:48} {'no points':>15} {'no points':>15}")
            continue
        rows.append((percent(hit_lines, len(lines)), path))
        if branches:
            branch_rows.append((percent(hit_branches, branches), path))
        line_text = f"{hit_lines}/{len(lines)} {percent(hit_lines, len(lines)):5.1f}%"
        branch_text = (
            f"{hit_branches}/{branches} {percent(hit_branches, branches):5.1f}%"
            if branches
            else "-"
        )
        print(f"{path:48} {line_text:>15} {branch_text:>15}")
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(
        f"{'total':48} {f'{line_hit}/{line_total} {line_percent:5.1f}%':>15}"
        f" {f'{branch_hit}/{branch_total} {branch_percent:5.1f}%':>15}"
    )
    if unmeasured:
        print("files with procedural code but no coverage points: " + " ".join(unmeasured))
    least = ", ".join(f"{path} {value:.1f}%" for value, path in sorted(rows)[:5])
    print(f"least covered lines: {least}")
    least = ", ".join(f"{path} {value:.1f}%" for value, path in sorted(branch_rows)[:5])
    print(f"least covered branches: {least}")

    (output / "uncovered.txt").write_text("".join(f"{item}\n" for item in uncovered))
    print(f"uncovered points: {len(uncovered)}, listed in {output / 'uncovered.txt'}")
    print(f"annotated sources: {output / 'annotated'}")

    # Cover points and bins waived by name
    def waiver(kind, path, name):
        for rule in rules:
            if (
                rule["type"] == kind
                and fnmatch.fnmatch(path, rule["glob"])
                and rule["regex"].search(name)
            ):
                rule["matches"] += 1
                return rule["reason"]
        return None

    # Cover points, declared in the RTL and counted in the runs
    waived_hit = []
    covers = declared_covers()
    for (path, _, _, kind, name), entry in counts.items():
        if kind != "user":
            continue
        if (path, name) not in covers:
            print(f"cover point not declared with ND_COVER: {path} {name}")
        covers[(path, name)] = covers.get((path, name), 0) + entry["count"]
    print()
    print("cover points:")
    unhit = []
    waived = []
    for (path, name), count in sorted(covers.items()):
        reason = waiver("cover", path, name)
        print(f"  {count:10d}  {path} {name}" + (f"  (waived: {reason})" if reason else ""))
        if not count:
            (waived if reason else unhit).append(f"{path} {name}")
        elif reason:
            waived_hit.append(f"{path} {name} ({count})")

    # Covergroup bins of the chip testbench
    print()
    print("covergroup bins:")
    unhit_bins = []
    for name, count in sorted(bins.items()):
        reason = waiver("bin", "dv/tb/tb_cover.sv", name)
        print(f"  {count:10d}  {name}" + (f"  (waived: {reason})" if reason else ""))
        if not count:
            (waived if reason else unhit_bins).append(name)
        elif reason:
            waived_hit.append(f"{name} ({count})")
    stale = [rule for rule in rules if not rule["matches"]]

    # Exclusions used
    if rules:
        print()
        print("exclusions:")
        for rule in rules:
            print(f"  {rule['matches']:4d} {rule['type']:6} {rule['glob']}  {rule['reason']}")
    for (path, line, _, kind, _), count, _ in excluded:
        if count:
            waived_hit.append(f"{path}:{line} {kind} ({count})")

    # Verdict
    waived_covers = [item for item in waived if " " in item]
    waived_bins = [item for item in waived if " " not in item]
    checks = [
        (f"runs passed {len(options.runs) - len(failed_runs) - len(known_runs)}/{len(options.runs)}"
         f" ({len(known_runs)} known failing)", not failed_runs),
        (f"line coverage {line_percent:.1f}% (target {LINE_TARGET:.0f}%)", line_percent >= LINE_TARGET),
        (
            f"branch coverage {branch_percent:.1f}% (target {BRANCH_TARGET:.0f}%)",
            branch_percent >= BRANCH_TARGET,
        ),
        (
            f"cover points hit {len(covers) - len(unhit) - len(waived_covers)}/{len(covers)}"
            f" ({len(waived_covers)} unhit and waived)",
            bool(covers) and not unhit,
        ),
        (
            f"covergroup bins hit {len(bins) - len(unhit_bins) - len(waived_bins)}/{len(bins)}"
            f" ({len(waived_bins)} unhit and waived)",
            bool(bins) and not unhit_bins,
        ),
        (f"RTL files with procedural code but no points {len(unmeasured)}", not unmeasured),
        (f"exclusions matching nothing {len(stale)}", not stale),
        (f"excluded or waived points that were hit {len(waived_hit)}", not waived_hit),
    ]
    print()
    for label, passed in checks:
        print(f"{'PASS' if passed else 'FAIL':6} {label}")
    if unhit:
        print("unhit cover points: " + ", ".join(unhit))
    if unhit_bins:
        print("unhit covergroup bins: " + ", ".join(unhit_bins))
    if waived:
        print("unhit but waived in the exclusions: " + ", ".join(waived))
    if waived_hit:
        print("hit although excluded or waived: " + ", ".join(waived_hit))
    passed = sum(1 for _, ok in checks if ok)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
