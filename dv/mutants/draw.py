#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv.

Run from the repository root. Lines are read from the committed RTL (HEAD),
drawn with shuf from a random stream made from a fixed seed, and each drawn
line gets one fault from the operator list below. A first draw writes the
table; a later draw needs a new --draw number and only appends rows. With
--since REV a draw takes only the lines that changed after REV, so that a new
feature gets mutants of its own, and --test-map PREFIX=TEST sends the lines of
the files under PREFIX to another test than the table below names.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "ci", "survivor"]

# Unit test that exercises each RTL file, by file name prefix
TEST_OF_FILE = [
    ("rtl/common/nd_fifo.sv", "common"),
    ("rtl/common/nd_tmr_", "common"),
    ("rtl/common/", "cells"),
    ("rtl/matrix/nd_region_buffer.sv", "core"),
    ("rtl/matrix/nd_core", "core"),
    ("rtl/matrix/nd_column.sv", "column"),
    ("rtl/periphery/nd_eoc_buffer.sv", "column"),
    ("rtl/periphery/nd_column_link.sv", "column"),
    ("rtl/periphery/nd_readback_merge.sv", "top_matrix_read_order"),
    ("rtl/matrix/nd_matrix.sv", "top_every_pixel"),
    ("rtl/periphery/nd_readback_arbiter.sv", "top_register_readback"),
    ("rtl/periphery/nd_builder_", "event_builder"),
    ("rtl/periphery/nd_event_builder.sv", "event_builder"),
    ("rtl/periphery/nd_cmd_decoder.sv", "cmd_decoder"),
    ("rtl/periphery/nd_trigger_", "trigger_unit"),
    ("rtl/periphery/nd_calibration.sv", "top_analog_injection"),
    ("rtl/periphery/nd_encoder_tree.sv", "encoder_packer"),
    ("rtl/periphery/nd_encoder_fine.sv", "encoder_packer"),
    ("rtl/periphery/nd_encoder_output.sv", "encoder_packer"),
    ("rtl/periphery/nd_hitmap_encoder.sv", "encoder_packer"),
    ("rtl/periphery/nd_stream_packer.sv", "encoder_packer"),
    ("rtl/periphery/nd_payload_buffer.sv", "payload_buffer"),
    ("rtl/periphery/nd_framer_", "framer"),
    ("rtl/periphery/nd_lane_framer.sv", "framer"),
    ("rtl/periphery/nd_config.sv", "top_register_readback"),
    ("rtl/periphery/nd_monitor.sv", "top_register_readback"),
    ("rtl/top/", "top_single_hit"),
]
UNIT_FOLDERS = ["rtl/common", "rtl/matrix", "rtl/periphery"]

# Statement filters
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|localparam|parameter|typedef|genvar|input|output|inout|"
    r"import|function|endfunction|task|endtask|module|endmodule|struct|enum|union|"
    r"[A-Za-z_]\w*_[te])\b"
)
SKIPPED = re.compile(r"(rst_ni|\$error|\$fatal|\$display|\$info|\$warning|: gen_|\bassert\b|\bcover\b)")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|count|full|empty|stall|done|busy|flush|enable|push|pop|grant|request|"
    r"pointer|timeout|start|last|error|lock|release|select|chosen|hold|take|skip|accept)",
    re.IGNORECASE,
)
CONTROL_SYNTAX = re.compile(r"(\bif \(|\bcase \(|==|!=|&&|\|\||\?| < | > | >= |!(?!=))")


def depth_at(text, index):
    depth = 0
    for char in text[:index]:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


def replace_first(text, old, new, condition=None):
    start = 0
    while True:
        index = text.find(old, start)
        if index < 0:
            return None
        if condition is None or condition(text, index):
            return text[:index] + new + text[index + len(old):]
        start = index + 1


def is_nonblocking(text, index):
    return depth_at(text, index) == 0 and not text.startswith(("if ", "end else if "))


def negate_if(text):
    match = re.search(r"\bif \(", text)
    if not match:
        return None
    open_index = match.end() - 1
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                condition = text[open_index + 1:index]
                return text[:open_index + 1] + "!(" + condition + ")" + text[index:]
    return None


def swap_ternary(text):
    question = text.find(" ? ")
    if question < 0 or text.count("?") != 1:
        return None
    level = depth_at(text, question)
    depth = level
    colon = None
    end = None
    for index in range(question + 3, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < level:
                end = index
                break
        elif char == ":" and depth == level and colon is None:
            colon = index
        elif char in ";," and depth == level:
            end = index
            break
    if colon is None or end is None:
        return None
    first = text[question + 3:colon].strip()
    second = text[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return text[:question + 3] + second + " : " + first + text[end:]


def flip_constant(text):
    match = re.search(r"1'b[01]", text)
    if not match:
        return None
    flipped = "1'b1" if match.group(0) == "1'b0" else "1'b0"
    return text[:match.start()] + flipped + text[match.end():]


def drop_logical_not(text):
    match = re.search(r"!(?!=)", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def drop_bitwise_not(text):
    match = re.search(r"~(?![\^&|])", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def less_equal_to_less(text):
    def comparison(line, index):
        return not is_nonblocking(line, index)

    return replace_first(text, " <= ", " < ", comparison)


# Fixed operator list, in order: name, function of the statement text
OPERATORS = [
    ("eq_to_ne", lambda text: replace_first(text, " == ", " != ")),
    ("ne_to_eq", lambda text: replace_first(text, " != ", " == ")),
    ("lt_to_le", lambda text: replace_first(text, " < ", " <= ")),
    ("le_to_lt", less_equal_to_less),
    ("gt_to_ge", lambda text: replace_first(text, " > ", " >= ")),
    ("ge_to_gt", lambda text: replace_first(text, " >= ", " > ")),
    ("and_to_or", lambda text: replace_first(text, " && ", " || ")),
    ("or_to_and", lambda text: replace_first(text, " || ", " && ")),
    ("negate_if", negate_if),
    ("drop_not", drop_logical_not),
    ("swap_ternary", swap_ternary),
    ("plus_to_minus", lambda text: replace_first(text, " + ", " - ")),
    ("minus_to_plus", lambda text: replace_first(text, " - ", " + ")),
    ("bit_flip", flip_constant),
    ("drop_invert", drop_bitwise_not),
    ("bitand_to_or", lambda text: replace_first(text, " & ", " | ")),
    ("bitor_to_and", lambda text: replace_first(text, " | ", " & ")),
    ("xor_to_or", lambda text: replace_first(text, " ^ ", " | ")),
    ("shl_to_shr", lambda text: replace_first(text, " << ", " >> ")),
    ("shr_to_shl", lambda text: replace_first(text, " >> ", " << ")),
]


def test_of(path):
    for prefix, test in TEST_OF_FILE:
        if path.startswith(prefix):
            return test
    return None


def git(*arguments):
    return subprocess.run(["git", *arguments], check=True, capture_output=True, text=True).stdout


def changed_lines(since, commit, path):
    """Line numbers of path at commit that were added or changed after since."""
    numbers = set()
    for line in git("diff", "-U0", since, commit, "--", path).splitlines():
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match:
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(start, start + count))
    return numbers


def candidates(path, text):
    """Statement lines of one file with the operators that apply to each."""
    result = []
    in_header = False
    in_body = False
    macro_depth = 0
    in_verification = False
    reset_depth = 0
    lines = text.splitlines()
    for number, raw in enumerate(lines, start=1):
        line = raw.strip()
        if reset_depth > 0:
            reset_depth += len(re.findall(r"\bbegin\b", line)) - len(re.findall(r"\bend\b", line))
            continue
        if re.match(r"^if \(!rst_ni\)", line):
            # A flipped reset value is mostly overwritten in the first cycle
            reset_depth = len(re.findall(r"\bbegin\b", line))
            continue
        if macro_depth > 0:
            macro_depth += line.count("(") - line.count(")")
            continue
        if line.startswith("`ifndef SYNTHESIS") or line.startswith("`ifdef SYNTHESIS"):
            in_verification = True
            continue
        if in_verification:
            if line.startswith("`endif"):
                in_verification = False
            continue
        if line.startswith("`"):
            macro_depth = max(0, line.count("(") - line.count(")"))
            continue
        if re.match(r"^module\b", line):
            in_header = True
            continue
        if in_header:
            if line.startswith(");"):
                in_header = False
                in_body = True
            continue
        if not in_body or not line or line.startswith("//") or "//" in line:
            continue
        if DECLARATION.match(line) or SKIPPED.search(line):
            continue
        # Elaboration checks of parameters
        following = " ".join(lines[number:number + 2])
        if line.startswith("if (") and SKIPPED.search(following):
            continue
        if line.startswith(("for (", ".", "always", "begin", "end ", "end;", "else begin")):
            continue
        operators = []
        for name, function in OPERATORS:
            mutated = function(line)
            if mutated is not None and mutated != line:
                operators.append((name, mutated))
        if not operators:
            continue
        left = line.split("=")[0] if "=" in line else line
        control = bool(CONTROL_SYNTAX.search(line) or CONTROL_NAME.search(left))
        result.append((number, line, "control" if control else "data", operators))
    return result


def stream_file(seed, folder):
    """A reproducible random stream for shuf, SHA-256 in counter mode."""
    path = os.path.join(folder, hashlib.sha256(seed.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        for counter in range(32768):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuffle(items, seed, folder):
    if not items:
        return []
    output = subprocess.run(
        ["shuf", f"--random-source={stream_file(seed, folder)}"],
        input="".join(f"{item}\n" for item in items),
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    return output.splitlines()


def read_table():
    rows = []
    comments = []
    if not os.path.exists(TABLE):
        return comments, rows
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                comments.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return comments, rows


HEADER = [
    "# Mutants: deliberate one-line faults for the mutation test. The runner applies",
    "# each to a copy of the RTL only and runs the named test, which must fail.",
    "# Rows leave only when they do not build or their line is gone. A later draw",
    "# only adds rows. ci is yes once the test passes on the unchanged design, and",
    '# survivor says why a survivor is accepted: "equivalent: REASON" where its',
    '# proof passes, or "waived: REASON" for one whose proof is incomplete (two',
    "# at most). The proof is ID.sv, ID.eqy or ID.pieces in dv/mutants/equivalence.",
    "# Written by dv/mutants/draw.py and run by make mutants (dv/mutants/run.sh).",
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", type=int, default=1, help="draw number, also the seed")
    parser.add_argument("--control", type=int, default=15, help="lines of control logic")
    parser.add_argument("--data", type=int, default=15, help="lines of datapath")
    parser.add_argument("--ci", default="", help="tests that pass today, space separated")
    parser.add_argument("--since", default="", help="draw only from lines changed after this revision")
    parser.add_argument("--test-map", action="append", default=[], metavar="PREFIX=TEST",
                        help="test for the files under PREFIX, ahead of the built-in map")
    arguments = parser.parse_args()
    test_map = [tuple(item.split("=", 1)) for item in arguments.test_map]
    if any(len(item) != 2 for item in test_map):
        sys.exit("--test-map takes PREFIX=TEST")

    comments, rows = read_table()
    seed = f"naiad-mutants-draw-{arguments.draw}"
    if any(f"draw {arguments.draw}:" in comment for comment in comments):
        sys.exit(f"draw {arguments.draw} is already in {TABLE}; give a new --draw")
    if rows and arguments.draw == 1:
        sys.exit(f"{TABLE} exists; a later draw needs --draw 2 or more")

    commit = git("rev-parse", "HEAD").strip()
    files = [path for path in git("ls-files", *UNIT_FOLDERS).split() if path.endswith(".sv")]
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {"control": {}, "data": {}}
    for path in files:
        test = next((unit for prefix, unit in test_map if path.startswith(prefix)), None) or test_of(path)
        if test is None:
            sys.exit(f"no test is mapped for {path}")
        changed = changed_lines(arguments.since, commit, path) if arguments.since else None
        for number, line, kind, operators in candidates(path, git("show", f"{commit}:{path}")):
            if (path, line) in taken or (changed is not None and number not in changed):
                continue
            pool[kind].setdefault(test, []).append((path, number, line, operators))

    ci_tests = set(arguments.ci.split())
    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        for kind, count in (("control", arguments.control), ("data", arguments.data)):
            units = shuffle(sorted(pool[kind]), f"{seed}:{kind}:units", folder)
            remaining = {unit: list(pool[kind][unit]) for unit in units}
            pick = 0
            while pick < count and any(remaining.values()):
                for unit in units:
                    if pick >= count:
                        break
                    if not remaining[unit]:
                        continue
                    keys = [f"{path}:{number}" for path, number, _, _ in remaining[unit]]
                    chosen = shuffle(keys, f"{seed}:{kind}:{pick}:line", folder)[0]
                    entry = next(item for item in remaining[unit] if f"{item[0]}:{item[1]}" == chosen)
                    remaining[unit].remove(entry)
                    path, number, line, operators = entry
                    names = [name for name, _ in operators]
                    operator = shuffle(names, f"{seed}:{kind}:{pick}:operator", folder)[0]
                    mutated = dict(operators)[operator]
                    drawn.append((path, number, line, mutated, operator, kind, unit))
                    pick += 1

    first_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for offset, (path, number, line, mutated, operator, kind, unit) in enumerate(drawn):
        new_rows.append({
            "id": f"m{first_id + offset:02d}",
            "file": path,
            "line": str(number),
            "old": line,
            "new": mutated,
            "operator": operator,
            "class": kind,
            "test": unit,
            "ci": "yes" if unit in ci_tests else "no",
            "survivor": "",
        })

    if not comments:
        comments = list(HEADER)
    since = f", lines changed since {git('rev-parse', arguments.since).strip()[:12]}" if arguments.since else ""
    comments.append(f"# draw {arguments.draw}: seed {seed}, RTL at {commit[:12]}{since}, {len(new_rows)} row{'' if len(new_rows) == 1 else 's'}")
    with open(TABLE, "w", encoding="utf-8") as handle:
        for comment in comments:
            handle.write(comment + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows drawn into {TABLE}")


if __name__ == "__main__":
    main()
