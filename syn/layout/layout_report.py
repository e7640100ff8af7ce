#!/usr/bin/env python3
"""Table of the layout figures for the README, from the flow's reports."""

import json
import re
import sys
from pathlib import Path


class Unparsed(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Unparsed(f"missing {path}")
    return path.read_text()


def find(pattern, text, source, count=1):
    found = re.findall(pattern, text, re.MULTILINE)
    if len(found) != count:
        raise Unparsed(f"{source}: {len(found)} matches of {pattern!r}, wanted {count}")
    return found


def layout_figures(pnr_dir, layout):
    work = pnr_dir / layout
    reports = work / "reports" / "asap7" / layout / "base"
    corners_path = reports / "6_corners.rpt"
    corners_text = read(corners_path)
    figures = {}

    for name in ("cells", "macros", "signal nets", "unrouted nets",
                 "input ports without delay", "output ports without delay"):
        figures[name] = int(find(rf"^{name} (\d+)$", corners_text, corners_path)[0])
    for name in ("cell area", "core area"):
        figures[name] = float(find(rf"^{name} ([\d.]+)$", corners_text, corners_path)[0])

    # One block a corner: slacks, the two skews and the power table
    blocks = re.split(r"^corner (\w+)$", corners_text.split("\ncells ")[0], flags=re.MULTILINE)[1:]
    if [blocks[index] for index in range(0, len(blocks), 2)] != ["WC", "BC"]:
        raise Unparsed(f"{corners_path}: corners are not WC and BC")
    for corner, text in zip(blocks[0::2], blocks[1::2]):
        for check in ("setup", "hold"):
            slack, endpoint = find(rf"^{check} slack (-?[\d.]+) at (\S+)$", text, corners_path)[0]
            figures[f"{check} {corner}"] = float(slack)
            figures[f"{check} {corner} endpoint"] = endpoint
        skews = find(r"^\s*(-?[\d.]+) (setup|hold) skew$", text, corners_path, count=2)
        margins = find(r"^\s*(-?[\d.]+) clock uncertainty$", text, corners_path, count=2)
        # The skew is given without the clock uncertainty that the report adds
        figures[f"skew {corner}"] = max(
            abs(float(skew) - float(margin)) for (skew, _), margin in zip(skews, margins))
        total = find(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)\s+100\.0%$", text, corners_path)[0]
        figures[f"power {corner}"] = float(total) * 1e3

    route_path = work / "logs" / "asap7" / layout / "base" / "5_2_route.json"
    route = json.loads(read(route_path))
    if not isinstance(route.get("detailedroute__route__drc_errors"), int):
        raise Unparsed(f"{route_path}: no count of router DRC violations")
    figures["drc"] = route["detailedroute__route__drc_errors"]

    # Run time is the sum of the steps' own times, so that a wait for a lock
    # before the flow is not counted
    logs = work / "logs" / "asap7" / layout / "base"
    steps = sorted(logs.glob("[1-6]_*.log"))
    if not steps:
        raise Unparsed(f"{logs}: no step logs")
    figures["seconds"] = 0.0
    for step in steps:
        elapsed = find(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.", read(step), step)[0]
        hours, minutes, seconds = (float(part or 0) for part in elapsed)
        figures["seconds"] += 3600 * hours + 60 * minutes + seconds
    return figures


def misses(figures):
    found = []
    for key in ("setup WC", "hold WC", "setup BC", "hold BC"):
        if figures[key] < 0:
            found.append(f"{key} {figures[key]:+.1f} ps at {figures[key + ' endpoint']}")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    if figures["unrouted nets"]:
        found.append(f"{figures['unrouted nets']} unrouted nets")
    for direction in ("input", "output"):
        if figures[f"{direction} ports without delay"]:
            found.append(f"{figures[direction + ' ports without delay']} {direction} ports without delay")
    return found


def row(layout, figures):
    utilization = 100 * figures["cell area"] / figures["core area"]
    cells = f"{figures['cells']:,}"
    if figures["macros"]:
        cells += f" ({figures['macros']} macros)"
    cells_and_slacks = [
        layout, cells, f"{figures['cell area']:,.0f}", f"{utilization:.1f} %",
        f"{figures['setup WC']:+.1f}", f"{figures['hold WC']:+.1f}",
        f"{figures['setup BC']:+.1f}", f"{figures['hold BC']:+.1f}",
        f"{figures['skew WC']:.1f} / {figures['skew BC']:.1f}",
        f"{figures['power WC']:.2f} / {figures['power BC']:.2f}",
        f"{figures['drc']}", f"{figures['unrouted nets']} of {figures['signal nets']:,}",
        f"{figures['seconds'] / 60:.0f} min", f"`make pnr/{layout}`",
    ]
    return "| " + " | ".join(cells_and_slacks) + " |"


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: layout_report.py PNR_DIR LAYOUT...")
    pnr_dir = Path(sys.argv[1])
    lines = [
        "| Layout | Cells | Area (um2) | Utilization | Setup WC (ps) | Hold WC (ps) "
        "| Setup BC (ps) | Hold BC (ps) | Clock skew WC / BC (ps) | Power WC / BC (mW) "
        "| Router DRC | Unrouted nets | Run time | Measured by |",
        "| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |",
    ]
    failures = []
    for layout in sys.argv[2:]:
        try:
            figures = layout_figures(pnr_dir, layout)
        except (Unparsed, ValueError, json.JSONDecodeError) as error:
            failures.append(f"{layout}: unparsed, {error}")
            continue
        lines.append(row(layout, figures))
        failures.extend(f"{layout}: {miss}" for miss in misses(figures))
    table = "\n".join(lines)
    (pnr_dir / "summary.md").write_text(table + "\n")
    print(table)
    for failure in failures:
        print(f"pnr report: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
