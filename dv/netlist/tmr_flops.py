#!/usr/bin/env python3
"""Check that every triplicated register bit keeps three flops in a netlist."""

import json
import re
import subprocess
import sys
from collections import defaultdict

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)")
PASS_THROUGH = re.compile(r"^(INV|BUF|HB)")
COPY_PATH = re.compile(r"^(?P<reg>.+)\.gen_copy\[(?P<copy>\d+)\]\.u_copy$")
COPIES = 3
CELL_PORTS = "syn/elab/asap7_cells.sv"


def rtl_registers(top, params, file_lists):
    """Width of every copy's register, from an elaboration of the RTL by Yosys.

    The RTL is read as synthesis reads it, so the port declarations of the
    PDK cells that it instantiates (clock gates, RAM macros) are read too.
    """
    lists = " ".join(f"-f {name}" for name in file_lists)
    overrides = " ".join(f"-G {param}" for param in params)
    script = (f"read_slang {CELL_PORTS} {lists} {overrides} --top {top}; proc; flatten; "
              "write_json -")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        sys.exit(f"tmr flops: Yosys could not read {top}:\n{result.stderr}")
    design = json.loads(result.stdout[result.stdout.index("{"):])
    widths = {}
    for name, net in design["modules"][top]["netnames"].items():
        match = re.fullmatch(r"(.+\.gen_copy\[\d+\]\.u_copy)\.value_q", name)
        if match:
            widths[match.group(1)] = len(net["bits"])
    return widths


def parse_netlist(path):
    """Modules with their port widths and cell instances (type, name, pins)."""
    modules = {}
    module = None
    cell = None
    with open(path, encoding="utf-8") as netlist:
        for line in netlist:
            text = line.strip()
            if text.startswith("module "):
                name = text.split()[1].split("(")[0]
                module = {"ports": {}, "cells": [], "assigns": []}
                modules[name] = module
                continue
            if module is None:
                continue
            if text == "endmodule":
                module = None
                continue
            port = re.match(r"^(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);$", text)
            if port:
                width = abs(int(port.group(2)) - int(port.group(3))) + 1 if port.group(2) else 1
                module["ports"][port.group(4)] = (port.group(1), width)
                continue
            assign = re.match(r"^assign\s+(.+?)\s*=\s*(.+?);$", text)
            if assign:
                module["assigns"].append((assign.group(1), assign.group(2)))
                continue
            start = re.match(r"^(\S+)\s+(\\\S+|\S+)\s*\($", text)
            if start and start.group(1) not in ("input", "output", "wire"):
                cell = {"type": start.group(1), "name": start.group(2).lstrip("\\"), "pins": {}}
                module["cells"].append(cell)
                continue
            pin = re.match(r"^\.(\w+)\((.*)\),?$", text)
            if pin and cell is not None:
                cell["pins"][pin.group(1)] = pin.group(2).strip()
                continue
            if text == ");":
                cell = None
    return modules


def flops_behind_outputs(module):
    """For each bit of q_o, the flop that drives it through inverters and buffers."""
    drivers = {}
    for cell in module["cells"]:
        for pin, net in cell["pins"].items():
            if pin in ("Y", "Q", "QN"):
                drivers[net] = cell
    aliases = {left: right for left, right in module["assigns"]}
    width = module["ports"].get("q_o", ("output", 0))[1]
    result = []
    for index in range(width):
        net = f"q_o[{index}]"
        flop = None
        for _ in range(16):
            if net in aliases:
                net = aliases[net]
                continue
            cell = drivers.get(net)
            if cell is None:
                break
            if FLOP.match(cell["type"]):
                flop = cell["name"]
                break
            if PASS_THROUGH.match(cell["type"]) and "A" in cell["pins"]:
                net = cell["pins"]["A"]
                continue
            break
        result.append(flop)
    return result


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: tmr_flops.py NETLIST TOP [NAME=VALUE...] FILE_LIST...")
    netlist, top = sys.argv[1], sys.argv[2]
    params = [word for word in sys.argv[3:] if "=" in word]
    file_lists = [word for word in sys.argv[3:] if "=" not in word]

    # The RTL is flattened at the netlist's parameters, so a chip top must be
    # given its reduced size here; at full size the read does not fit in memory.
    expected = rtl_registers(top, params, file_lists)
    registers = sorted({COPY_PATH.match(path).group("reg") for path in expected})
    if not registers:
        sys.exit(f"tmr flops: the RTL of {top} holds no triplicated register")

    modules = parse_netlist(netlist)
    if top not in modules:
        sys.exit(f"tmr flops: {netlist} has no module {top}")

    found = defaultdict(dict)
    for cell in modules[top]["cells"]:
        match = COPY_PATH.match(cell["name"])
        if match and cell["type"].startswith("nd_tmr_copy"):
            found[match.group("reg")][int(match.group("copy"))] = cell["type"]

    failures = []
    total_bits = 0
    for register in registers:
        width = expected[f"{register}.gen_copy[0].u_copy"]
        total_bits += width
        flops_per_bit = [0] * width
        for copy in range(COPIES):
            module_name = found[register].get(copy)
            if module_name is None:
                failures.append(f"{register}: copy {copy} is missing")
                continue
            flops = flops_behind_outputs(modules[module_name])
            if len(flops) != width:
                failures.append(f"{register}: copy {copy} has {len(flops)} output bits, "
                                f"the RTL has {width}")
            named = [flop for flop in flops if flop is not None]
            if len(set(named)) != len(named):
                failures.append(f"{register}: copy {copy} shares one flop between bits")
            for index, flop in enumerate(flops[:width]):
                if flop is not None:
                    flops_per_bit[index] += 1
        for index, count in enumerate(flops_per_bit):
            if count < COPIES:
                failures.append(f"{register}[{index}]: {count} flops")
        print(f"{register:<20} {width:>3} bits  flops per bit "
              f"{min(flops_per_bit)} to {max(flops_per_bit)}")

    if failures:
        print("\n".join(failures))
        print(f"tmr flops {top}: FAILED, {len(failures)} findings")
        sys.exit(1)
    print(f"tmr flops {top}: {len(registers)} registers, {total_bits} bits, "
          f"every bit in {COPIES} flops")


if __name__ == "__main__":
    main()
