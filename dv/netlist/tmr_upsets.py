#!/usr/bin/env python3
"""Write the upset tasks of the TMR netlist test for every flop of every register copy.

The flop names come from the synthesized netlist, so the include file is
written into the build folder at each run and never committed.
"""

import sys

from tmr_flops import COPY_PATH, FLOP, parse_netlist


def escape(name):
    return f"\\{name} " if any(not (ch.isalnum() or ch == "_") for ch in name) else name


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: tmr_upsets.py NETLIST TOP DUT_PATH OUT_SVH")
    netlist, top, dut, out = sys.argv[1:]
    modules = parse_netlist(netlist)
    if top not in modules:
        sys.exit(f"tmr upsets: {netlist} has no module {top}")

    flops = []
    for cell in modules[top]["cells"]:
        if not (COPY_PATH.match(cell["name"]) and cell["type"].startswith("nd_tmr_copy")):
            continue
        for flop in modules[cell["type"]]["cells"]:
            if not FLOP.match(flop["type"]):
                continue
            if "D" not in flop["pins"] or not ({"Q", "QN"} & set(flop["pins"])):
                sys.exit(f"tmr upsets: flop {flop['name']} of type {flop['type']} has no D and Q")
            path = f"{dut}.{escape(cell['name'])}.{escape(flop['name'])}"
            inverted = "QN" in flop["pins"]
            flops.append((path, inverted, f"{cell['name']}.{flop['name']}"))
    if not flops:
        sys.exit(f"tmr upsets: no flop in a register copy of {top}")

    lines = [
        "// Written by dv/netlist/tmr_upsets.py from the synthesized netlist",
        f"localparam int unsigned NumUpsetFlops = {len(flops)};",
        "",
        "function automatic string flop_name(input int unsigned index);",
        "  case (index)",
    ]
    lines += [f'    {index}: return "{name}";' for index, (_, _, name) in enumerate(flops)]
    lines += ['    default: return "";', "  endcase", "endfunction", ""]

    lines += ["function automatic logic flop_value(input int unsigned index);", "  case (index)"]
    for index, (path, inverted, _) in enumerate(flops):
        value = f"!{path}.QN" if inverted else f"{path}.Q"
        lines.append(f"    {index}: return {value};")
    lines += ["    default: return 1'bx;", "  endcase", "endfunction", ""]

    # The D pin is forced to the testbench's upset_value over one clock edge
    lines += ["task automatic force_flip(input int unsigned index);",
              "  case (index)"]
    for index, (path, _, _) in enumerate(flops):
        lines.append(f"    {index}: force {path}.D = upset_value;")
    lines += ["    default: ;", "  endcase", "endtask", ""]

    lines += ["task automatic release_flip(input int unsigned index);", "  case (index)"]
    for index, (path, _, _) in enumerate(flops):
        lines.append(f"    {index}: release {path}.D;")
    lines += ["    default: ;", "  endcase", "endtask", ""]

    with open(out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"tmr upsets: {len(flops)} flops in {out}")


if __name__ == "__main__":
    main()
