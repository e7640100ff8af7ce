#!/usr/bin/env python3
"""Prove a surviving mutant equivalent piece by piece.

Usage: dv/mutants/prove_pieces.py ID MUTATED_FILE WORK_DIR [PIECE...]
Reads dv/mutants/equivalence/ID.pieces and exits 0 only if every piece is
proved. Run it from the repository root.
"""

import os
import re
import shutil
import subprocess
import sys

ROOT = os.getcwd()
FILE_LISTS = ["rtl/pkg.f", "rtl/common.f", "rtl/matrix.f", "rtl/periphery.f"]
# Clock gate and RAM macros as black boxes, compared at their pins
CELL_PORTS = "syn/elab/asap7_cells.sv"
PROOF_DIR = "dv/mutants/equivalence"
PACKAGE = PROOF_DIR + "/{id}_proof_pkg.sv"
# Package of the view functions, set from the mutant id
VIEWS = ""


def fail(message):
    print(message)
    sys.exit(1)


# RTL files of the chip, in file list order
def rtl_files():
    files = []

    def read_list(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("//")[0].strip()
                if not line or line.startswith("+incdir+"):
                    continue
                if line.startswith("-f "):
                    read_list(line[3:].strip())
                elif line not in files:
                    files.append(line)

    for path in FILE_LISTS:
        read_list(path)
    return files + [CELL_PORTS]


def module_file(files, module):
    for path in files + [f"{PROOF_DIR}/{module}.sv"]:
        if os.path.basename(path) == module + ".sv" and os.path.exists(path):
            return path
    fail(f"no rtl file for {module}")


# The reader has no $onehot0, so both sides get the same plain expression
def plain_onehot(text):
    return re.sub(r"\$onehot0\(([A-Za-z_][A-Za-z0-9_]*)\)", r"((\1 & (\1 - 1'b1)) == '0)", text)


# Module text cut at the end of its port list and at endmodule
def split_module(text, module):
    start = re.search(rf"^module\s+{module}\b", text, re.M)
    if not start:
        fail(f"module {module} not found")
    ports_end = re.compile(r"^\s*\);\s*$", re.M).search(text, start.end())
    body_end = re.compile(r"^endmodule\b", re.M).search(text, ports_end.end())
    if not ports_end or not body_end:
        fail(f"cannot find the port list or the end of {module}")
    return (text[:start.start()], text[start.start():ports_end.end()],
            text[ports_end.end():body_end.start()], text[body_end.start():])


def rename_in_body(text, module, port, new_name, declaration):
    before, header, body, after = split_module(text, module)
    if not re.search(rf"\b{port}\b", header):
        fail(f"{module} has no port {port}")
    # Named connections of instances (.PORT) keep their port name
    body = re.sub(rf"(?<![.\w]){port}\b", new_name, body)
    return before + header + "\n" + declaration + body + after


# The body of the module sees FUNCTION(PORT) in place of the input PORT
def canonical_input(text, module, port, port_type, function):
    name = f"{port}_canonical"
    declaration = (f"  {port_type} {name};\n"
                   f"  assign {name} = {function}({port});\n")
    return rename_in_body(text, module, port, name, declaration)


# The output PORT shows FUNCTION of what the body drives
def observed_output(text, module, port, port_type, function):
    name = f"{port}_raw"
    declaration = (f"  {port_type} {name};\n"
                   f"  assign {port} = {function}({name});\n")
    return rename_in_body(text, module, port, name, declaration)


# Instances in the body see FUNCTION(SIGNAL) where they connect SIGNAL
def wrapped_connection(text, module, signal, function):
    before, header, body, after = split_module(text, module)
    body, count = re.subn(rf"(\.\w+\s*\()\s*{signal}\s*\)", rf"\1{function}({signal}))", body)
    if count == 0:
        fail(f"no instance of {module} connects {signal}")
    return before + header + body + after


# A black box for MODULE, behind a wrapper that applies FUNCTION to PORT.
# Without a port the wrapper only passes the parameters on, so that the black
# box gets the widths of each instance.
def shim(text, module, port=None, function=None):
    _, header, _, _ = split_module(text, module)
    parameters = re.findall(r"\bparameter\s+(?:\w+\s+)*?(\w+)\s*=", header)
    body_header = re.sub(rf"^module\s+{module}\b", f"module {module}_body", header)
    overrides = ""
    if parameters:
        overrides = " #(" + ", ".join(f".{name}({name})" for name in parameters) + ")"
    if port is None:
        return (f"(* blackbox *)\n{body_header}\nendmodule\n\n{header}\n"
                f"  {module}_body{overrides} u_body (.*);\nendmodule\n")

    # The view gets a name of its own, so that it is matched and compared
    # between the copies, and not only the black box pin it drives
    port_type = re.search(rf"input\s+(\w+)\s+{port}\b", header)
    if not port_type:
        fail(f"{module}: cannot find the type of {port}")
    return (f"(* blackbox *)\n{body_header}\nendmodule\n\n{header}\n"
            f"  {port_type.group(1)} {port}_view;\n"
            f"  assign {port}_view = {function}({port});\n\n"
            f"  {module}_body{overrides} u_body (\n"
            f"      .{port}({port}_view),\n"
            f"      .*\n"
            f"  );\nendmodule\n")


def parse_pieces(path):
    pieces = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            fields = {}
            for token in line.split():
                key, _, value = token.partition("=")
                if not value:
                    fail(f"{path}:{number}: {token} is not KEY=VALUE")
                fields[key] = value
            for key in ("piece", "top", "gate"):
                if key not in fields:
                    fail(f"{path}:{number}: no {key}")
            pieces.append(fields)
    return pieces


def write_side(work, side, piece, files, source_text):
    top = piece["top"]
    text = plain_onehot(source_text)
    if "observe" in piece:
        port, port_type, function = piece["observe"].split(":")
        text = observed_output(text, top, port, port_type, VIEWS + function)
    wraps = piece.get("wrap", "").split(",")
    if side == "gate":
        wraps += piece.get("gatewrap", "").split(",")
    for entry in wraps:
        if entry:
            signal, function = entry.split(":")
            text = wrapped_connection(text, top, signal, VIEWS + function)
    if side == "gate" and "input" in piece:
        port, port_type, function = piece["input"].split(":")
        text = canonical_input(text, top, port, port_type, VIEWS + function)
    top_path = os.path.join(work, f"{side}_{top}.sv")
    with open(top_path, "w") as handle:
        handle.write(text)

    replaced = {module_file(files, top)}
    shim_paths = []
    for entry in piece.get("shim", "").split(","):
        if not entry:
            continue
        module, port, function = entry.split(":")
        path = module_file(files, module)
        replaced.add(path)
        with open(path) as handle:
            shim_text = shim(plain_onehot(handle.read()), module, port, VIEWS + function)
        shim_path = os.path.join(work, f"{side}_{module}_shim.sv")
        with open(shim_path, "w") as handle:
            handle.write(shim_text)
        shim_paths.append(shim_path)

    # Plain black boxes, for submodules that never see the broadcast word
    for module in piece.get("blackbox", "").split(","):
        if not module:
            continue
        path = module_file(files, module)
        replaced.add(path)
        with open(path) as handle:
            box_text = shim(plain_onehot(handle.read()), module)
        box_path = os.path.join(work, f"{side}_{module}_box.sv")
        with open(box_path, "w") as handle:
            handle.write(box_text)
        shim_paths.append(box_path)

    sources = []
    for path in files:
        if path in replaced:
            continue
        copy = os.path.join(work, side, path)
        os.makedirs(os.path.dirname(copy), exist_ok=True)
        with open(path) as source, open(copy, "w") as handle:
            handle.write(plain_onehot(source.read()))
        sources.append(copy)
    return sources + [top_path] + shim_paths


def run_piece(proof_id, piece, files, mutated, work):
    top = piece["top"]
    gold_path = module_file(files, top)
    with open(gold_path) as handle:
        gold_text = handle.read()
    if piece["gate"] == "mutant":
        with open(mutated) as handle:
            gate_text = handle.read()
    elif piece["gate"] == "unchanged":
        gate_text = gold_text
    else:
        fail(f"piece {piece['piece']}: gate is mutant or unchanged")

    # A proof that needs no views of its own has no package
    package = os.path.join(ROOT, PACKAGE.format(id=proof_id))
    if not os.path.exists(package):
        package = ""
    if piece.get("method") == "equiv":
        return run_equiv(piece, files, package, gold_text, gate_text, work)
    lines = []
    for side, text in (("gold", gold_text), ("gate", gate_text)):
        sources = write_side(work, side, piece, files, text)
        lines += [f"[{side}]",
                  read_command(sources, package, top, piece.get("params", "")),
                  f"prep -top {top}",
                  "memory_map",
                  ""]
    # Nets inside the view functions are numbered a call each, so their names
    # do not pair up between the copies
    nomatch = ["root.*"] + [pattern for pattern in piece.get("nomatch", "").split(",") if pattern]
    if nomatch:
        lines.append(f"[match {top}]")
        lines += [f"gold-nomatch {pattern}" for pattern in nomatch]
        lines += [f"gate-nomatch {pattern}" for pattern in nomatch]
        lines.append("")
    # One partition for the whole module, which saves a solver run per net
    if piece.get("partition") == "one":
        lines += ["[collect *]", "group *", ""]
    elif "group" in piece:
        lines += ["[collect *]"] + [f"group {pattern}" for pattern in piece["group"].split(",")] + [""]
    # SAT with induction, or ABC PDR where an invariant over state that no
    # output shows is needed
    strategies = piece.get("strategy", "sat").split(",")
    for strategy in strategies:
        if strategy == "sat":
            lines += ["[strategy sat]", "use sat", f"depth {piece.get('depth', '5')}", ""]
        elif strategy == "pdr":
            lines += ["[strategy pdr]", "use sby", "engine abc pdr", ""]
        else:
            fail(f"piece {piece['piece']}: no strategy {strategy}")

    config = os.path.join(work, f"{piece['piece']}.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(lines))
    jobs = os.environ.get("PROOF_JOBS", "2")
    log = os.path.join(work, f"{piece['piece']}.log")
    with open(log, "w") as handle:
        result = subprocess.run(["eqy", "-f", "-j", jobs, f"{piece['piece']}.eqy"], cwd=work,
                                stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def read_command(sources, package, top, params=""):
    packages = [path for path in sources if "/rtl/pkg/" in path]
    others = [path for path in sources if path not in packages]
    overrides = "".join(f" -G {param}" for param in params.split(",") if param)
    if package:
        packages.append(package)
    return (f"read_slang -DSYNTHESIS -I {ROOT}/rtl/pkg {' '.join(packages)} "
            f"{' '.join(others)} --empty-blackboxes --unroll-limit 1000000{overrides} --top {top}")


# The same proof in one Yosys run with its equiv passes, for a piece without
# black boxes whose registers all match, where EQY would start a solver for
# every net
def run_equiv(piece, files, package, gold_text, gate_text, work):
    top = piece["top"]
    depth = piece.get("depth", "5")
    if "shim" in piece:
        fail(f"piece {piece['piece']}: black boxes need EQY, not the equiv method")
    nomatch = [pattern for pattern in piece.get("nomatch", "").split(",") if pattern]
    lines = []
    for side, text in (("gold", gold_text), ("gate", gate_text)):
        sources = write_side(work, side, piece, files, text)
        # equiv_make does not compare the pins of a black box, so none may be left
        lines += [read_command(sources, package, top, piece.get("params", "")),
                  f"prep -top {top}",
                  "memory_map",
                  "flatten",
                  "opt_clean",
                  "select -assert-none =A:blackbox"]
        # Unmatched nets get private names, which equiv_make leaves alone
        lines += [f"rename -hide w:{pattern}" for pattern in nomatch]
        lines += [f"rename {top} {side}", f"design -stash {side}"]
    lines += ["design -copy-from gold -as gold gold",
              "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv",
              "hierarchy -top equiv",
              "async2sync",
              f"equiv_simple -seq {depth}",
              f"equiv_induct -seq {depth}",
              "equiv_status -assert"]
    script = os.path.join(work, f"{piece['piece']}.ys")
    with open(script, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    log = os.path.join(work, f"{piece['piece']}.log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], cwd=work,
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def main():
    if len(sys.argv) < 4:
        fail("usage: prove_pieces.py ID MUTATED_FILE WORK_DIR [PIECE...]")
    global VIEWS
    proof_id, mutated, work = sys.argv[1], os.path.abspath(sys.argv[2]), os.path.abspath(sys.argv[3])
    VIEWS = f"{proof_id}_proof_pkg::"
    chosen = sys.argv[4:]
    if shutil.which("eqy") is None:
        fail(f"{proof_id}: eqy is not on PATH")
    pieces = parse_pieces(f"dv/mutants/equivalence/{proof_id}.pieces")
    if chosen:
        pieces = [piece for piece in pieces if piece["piece"] in chosen]
    if not pieces:
        fail(f"{proof_id}: no pieces to prove")

    files = rtl_files()
    failed = []
    for piece in pieces:
        piece_work = os.path.join(work, piece["piece"])
        shutil.rmtree(piece_work, ignore_errors=True)
        os.makedirs(piece_work)
        proved, log = run_piece(proof_id, piece, files, mutated, piece_work)
        print(f"{proof_id} {piece['piece']}: {'proved' if proved else 'NOT proved, see ' + log}")
        if not proved:
            failed.append(piece["piece"])
    if failed:
        fail(f"{proof_id}: no proof for {' '.join(failed)}")
    print(f"{proof_id}: proved equivalent, {len(pieces)} pieces")


if __name__ == "__main__":
    main()
