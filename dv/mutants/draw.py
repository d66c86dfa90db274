#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw one-line RTL mutants into the mutant table
# ============================================================================

import argparse
import csv
import glob
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
ROOT = DV.parent
TABLE = Path(__file__).resolve().parent / "table.csv"
COLUMNS = ["id", "file", "line", "operator", "old", "new", "test", "waiver"]
NOT_UNITS = {"aud_pkg.sv", "aud_top.sv", "aud_ram_sp.sv", "aud_ram_1r1w.sv", "aud_fifo.sv",
             "aud_rx_pkg.sv", "aud_rx_top.sv", "aud_rx_reo_pkg.sv", "aud_rx_out_pkg.sv"}

# Aoudad-RX units without a testbench of their own are run at the top level
RX_TOP_TEST = "rx_top_traffic"
SKIP_LINE = re.compile(r"^\s*(//|`|input\b|output\b|module\b|import\b|localparam\b|parameter\b|"
                       r"logic\b|typedef\b|function\b|endfunction|\)|\.\w+\s*\()")

# ============================================================================
# Operators
# ============================================================================


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def invert_condition(code, context):
    match = re.search(r"\bif\s*\(", code)
    end = match and closing_paren(code, match.end() - 1)
    if not end:
        return None
    return code[:match.end()] + "!(" + code[match.end():end] + ")" + code[end:]


def swap_equality(code, context):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swapped + code[match.end():]


def drop_term(code, context):
    match = re.search(r"\s*(&&|\|\|)\s*", code)
    if not match:
        return None
    rest = code[match.end():]
    if rest.startswith("("):
        end = closing_paren(rest, 0)
        length = end + 1 if end is not None else 0
    else:
        operand = re.match(r"!?~?[\w.$']+(\[[^\]]*\])*", rest)
        length = operand.end() if operand else 0
    if not length:
        return None
    return code[:match.start()] + rest[length:]


def stuck_reset(code, context):
    if not re.search(r"!\s*i_rst_n", context):
        return None
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", code)
    if not match:
        return None
    flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[match.group(1)]
    return code[:match.start(1)] + flipped + code[match.end(1):]


def swap_add_sub(code, context):
    match = re.search(r"(?<=\s)([+-])(?=\s)", code)
    if not match or "<=" not in code and "=" not in code:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return code[:match.start()] + swapped + code[match.end():]


def off_by_one(code, context):
    for match in re.finditer(r"(\d+)'d(\d+)|(?<![\w'\[:])(\d+)(?![\w'\]:])", code):
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            new = f"{width}'d{(value + 1) % (1 << width)}"
        else:
            new = str(int(match.group(3)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return None


CONTROL = {"invert_condition": invert_condition, "swap_equality": swap_equality,
           "drop_term": drop_term, "stuck_reset": stuck_reset}
DATA = {"swap_add_sub": swap_add_sub, "off_by_one": off_by_one}

# ============================================================================
# Draw
# ============================================================================


def unit_test(path):
    sys.path.insert(0, str(DV))
    from testlist import TESTS
    words = Path(path).stem.split("_")
    unit = "_".join(words[1:3]) if words[1] == "rx" else words[1]
    for test in TESTS:
        if f"rtl/aud_{unit}.f" in test.filelists or test.top == f"aud_{unit}":
            return test.name
    if unit.startswith("rx_"):
        return next((test.name for test in TESTS
                     if any(f"/unit/{unit}/" in filelist for filelist in test.filelists)),
                    RX_TOP_TEST)
    return ""


def candidates(files):
    """Every (file, line) on which some operator applies, with its options."""
    found = []
    for path in files:
        lines = Path(ROOT / path).read_text().splitlines()
        for index, line in enumerate(lines):
            if "`ifndef SYNTHESIS" in line:
                break
            code = line.split("//")[0].rstrip()
            if not code.strip() or SKIP_LINE.match(code):
                continue
            context = "\n".join(lines[max(0, index - 6):index])
            options = {name: op(code, context) for name, op in {**CONTROL, **DATA}.items()}
            options = {name: new for name, new in options.items() if new and new != code}
            if options:
                found.append((path, index + 1, line, options))
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Append newly drawn one-line mutants of the unit RTL to the mutant table.")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", default="rtl/aud_*.sv")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", type=Path, default=TABLE)
    args = parser.parse_args()
    table_path = args.table.resolve()

    rows = list(csv.DictReader(table_path.open())) if table_path.exists() else []
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(str(Path(path).relative_to(ROOT)) for path in glob.glob(str(ROOT / args.files))
                   if Path(path).name not in NOT_UNITS)
    pool = {f"{path}:{line}": (path, line, text, options)
            for path, line, text, options in candidates(files) if (path, str(line)) not in taken}
    if not pool:
        print("no lines to draw from", file=sys.stderr)
        return 1

    # Shuffle once with shuf, from a seeded byte stream so the draw repeats
    chooser = random.Random(args.seed)
    with tempfile.NamedTemporaryFile() as source:
        source.write(chooser.randbytes(1 << 16))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(pool),
                               text=True, capture_output=True, check=True).stdout.split()

    want_control = (args.count + 1) // 2
    want_data = args.count - want_control
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    added = []
    for key in order:
        path, line, text, options = pool[key]
        control = sorted(name for name in options if name in CONTROL)
        data = sorted(name for name in options if name in DATA)
        if control and want_control:
            operator = chooser.choice(control)
            want_control -= 1
        elif data and want_data:
            operator = chooser.choice(data)
            want_data -= 1
        else:
            continue
        added.append({"id": next_id, "file": path, "line": line, "operator": operator,
                      "old": text.strip(), "new": options[operator].strip(),
                      "test": unit_test(path), "waiver": ""})
        next_id += 1
        if not want_control and not want_data:
            break

    with table_path.open("a", newline="") as table:
        writer = csv.DictWriter(table, fieldnames=COLUMNS)
        if not rows:
            writer.writeheader()
        writer.writerows(added)
    print(f"{len(added)} mutants added to {table_path}")
    return 0 if added else 1


if __name__ == "__main__":
    sys.exit(main())
