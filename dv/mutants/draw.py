#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# draw.py : draw mutant lines from the RTL units
# ----------------------------------------------------------------------------

"""Draw one-line RTL faults into mutants.tsv.

The first draw writes the table. Later draws only add rows (--add N) and
never draw a line that the table already holds. A later draw may keep to
some files and to the lines changed since a revision.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# ============================================================================
# Units
# ============================================================================

UNITS = {
    "axi_port": ["rtl/axi/*.sv", "rtl/common/hf_fifo.sv"],
    "bank_pipe": ["rtl/bank/*.sv"],
    "ecc": ["rtl/ecc/hf_ecc_enc.sv", "rtl/ecc/hf_ecc_syndrome.sv",
            "rtl/ecc/hf_ecc_correct.sv"],
    "regs": ["rtl/regs/*.sv"],
    "tmarch": ["rtl/tmarch/*.sv"],
    "sram_wrap": ["rtl/sram/*.sv"],
    "remap": ["rtl/remap/*.sv"],
    "diag": ["rtl/diag/*.sv"],
    "scrub": ["rtl/scrub/*.sv"],
}

# Units without a testbench of their own are caught at the top level.
BENCH_OF_UNIT = {
    "axi_port": "axi_port",
    "bank_pipe": "bank_pipe",
    "ecc": "ecc",
    "regs": "top",
    "tmarch": "top",
    "sram_wrap": "sram",
    "remap": "top",
    "diag": "top",
    "scrub": "scrub",
}

# Files whose unit bench does not hold them, caught at the top level
BENCH_OF_FILE = {
    "rtl/bank/hf_bank_events.sv": "top",
}

# The test aimed at a unit or file, where the bench's random test is not
TEST_OF_UNIT = {
    "regs": "registers:1",
    "tmarch": "reset_init:1",
    "remap": "repair_latency:1",
    "diag": "repair_latency:1",
}
TEST_OF_FILE = {
    "rtl/ecc/hf_ecc_enc.sv": "encode:1",
    "rtl/tmarch/hf_march_elem.sv": "march_transition_restore:1",
    "rtl/tmarch/hf_boot_march.sv": "boot_march_repair_order:1",
    "rtl/bank/hf_bank_events.sv": "events_three_rows:1",
    "rtl/scrub/hf_scrub_demand.sv": "uncorr:1",
}

COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new",
           "bench", "test", "status"]

HEADER = """\
# Deliberate test bugs. Each row plants one fault on one RTL line in a copy of
# the tree, and the named test must fail on it. Rows are drawn once and only
# added later; a row leaves the table only if it does not build or its line is
# gone. Status: pending (not yet run), killed, equivalent (proved equal by
# eqy, bench eqy), waived (see waivers.txt), or survived (the unit stays out
# of enabled.txt until a test kills it).
"""

# ============================================================================
# Candidate lines
# ============================================================================

SKIP_LINE = re.compile(
    r"^\s*(`|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"integer\b|genvar\b|localparam\b|parameter\b|typedef\b|import\b|"
    r"module\b|endmodule\b|function\b|endfunction\b|task\b|package\b|"
    r"for\b|\)|\.|//|/\*|\*)")
SKIP_WORDS = re.compile(r"assert|assume|cover|property|\$|HF_|rst_ni")
STATEMENT_START = re.compile(r"assert|assume|cover|property|HF_|typedef")
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\b|==|!=|&&|\|\||!|\?|\s<\s|\s>\s|valid|ready|"
    r"state|grant|lock|full|empty|busy|pending|done|last|first|hit|stall|"
    r"sel|enable")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def top_level_spans(text):
    """Indexes of text that lie outside square brackets."""
    depth = 0
    outside = []
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0:
            outside.append(index)
    return set(outside)


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def replace_at(text, match, new):
    return text[:match.start()] + new + text[match.end():]


# ============================================================================
# Operators
# ============================================================================

def simple(pattern, new, outside_only=True):
    regex = re.compile(pattern)

    def apply(text):
        outside = top_level_spans(text)
        for match in regex.finditer(text):
            if outside_only and match.start() not in outside:
                continue
            return replace_at(text, match, new)
        return None
    return apply


def negate_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(text, open_index)
    if close_index < 0:
        return None
    inner = text[open_index + 1:close_index]
    return text[:open_index + 1] + "!(" + inner + ")" + text[close_index:]


def constant_plus_one(text):
    outside = top_level_spans(text)
    for match in re.finditer(r"\b(\d+)'d(\d+)\b", text):
        width, value = int(match.group(1)), int(match.group(2))
        new_value = value + 1 if value + 1 < (1 << width) else value - 1
        return replace_at(text, match, f"{width}'d{new_value}")
    for match in re.finditer(r"(?<!['\w])(\d+)(?!['\w])", text):
        # A width in a cast only pads the value, so it is left alone.
        if match.start() not in outside or re.match(r"\s*\)\s*'", text[match.end():]):
            continue
        return replace_at(text, match, str(int(match.group(1)) + 1))
    return None


def shift_bit_index(text):
    match = re.search(r"\[(\d+)\]", text)
    if not match:
        return None
    value = int(match.group(1))
    new_value = value - 1 if value > 0 else value + 1
    return replace_at(text, match, f"[{new_value}]")


def flip_bit_constant(text):
    match = re.search(r"\b1'b([01])\b", text)
    if not match:
        return None
    return replace_at(text, match, "1'b" + ("0" if match.group(1) == "1" else "1"))


# Fixed list, in the order used to name operators in the table
OPERATORS = [
    ("eq_to_ne", simple(r"==", "!=")),
    ("ne_to_eq", simple(r"!=", "==")),
    ("land_to_lor", simple(r"&&", "||")),
    ("lor_to_land", simple(r"\|\|", "&&")),
    ("and_to_or", simple(r"(?<=\s)&(?=\s)", "|")),
    ("or_to_and", simple(r"(?<=\s)\|(?=\s)", "&")),
    ("xor_to_xnor", simple(r"(?<=\s)\^(?=\s)", "~^")),
    ("add_to_sub", simple(r"(?<=\s)\+(?=\s)", "-")),
    ("sub_to_add", simple(r"(?<=\s)-(?=\s)", "+")),
    ("lt_to_le", simple(r"(?<=\s)<(?=\s)", "<=")),
    ("gt_to_ge", simple(r"(?<=\s)>(?=\s)", ">=")),
    ("invert_removed", simple(r"~(?![\^&|])", "")),
    ("not_removed", simple(r"!(?!=)", "")),
    ("condition_negated", negate_condition),
    ("constant_off_by_one", constant_plus_one),
    ("bit_constant_flipped", flip_bit_constant),
    ("bit_index_shifted", shift_bit_index),
]


def candidates_of(path):
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    in_block_comment = False
    in_synthesis_off = 0
    open_brackets = 0
    for number, line in enumerate(lines, start=1):
        stripped = line.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_block_comment = True
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_synthesis_off += 1
            continue
        if in_synthesis_off and stripped.startswith("`endif"):
            in_synthesis_off -= 1
            continue
        if in_synthesis_off or not stripped:
            continue

        # Assertions and type declarations that run over several lines
        code = code_part(line)
        if open_brackets > 0 or STATEMENT_START.search(code):
            open_brackets += code.count("(") + code.count("{") - code.count(")") - code.count("}")
            open_brackets = max(open_brackets, 0)
            continue

        if SKIP_LINE.match(line) or SKIP_WORDS.search(line):
            continue
        operators = []
        for name, apply in OPERATORS:
            mutated = apply(code)
            if mutated is not None and mutated != code:
                operators.append((name, mutated))
        if operators:
            kind = "control" if CONTROL.search(code) else "data"
            yield number, line, code, kind, operators


# ============================================================================
# Table
# ============================================================================

def shuf(items, count):
    """Draw count items with shuf."""
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [item for item in result.stdout.split("\n") if item]


def changed_lines(path, revision):
    """Line numbers of path added or changed since revision."""
    output = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", output, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def tests_of_benches():
    output = subprocess.run(["make", "-s", "--no-print-directory", "list-tests"], cwd=ROOT,
                            capture_output=True, text=True, check=True).stdout
    tests = {}
    for line in output.split("\n"):
        words = line.split()
        if len(words) >= 2:
            tests[words[0]] = words[1:]
    return tests


def pick_test(bench, tests, unit, path):
    names = tests.get(bench, [])
    if not names:
        sys.exit(f"bench {bench} lists no tests")
    for aimed in (TEST_OF_FILE.get(path), TEST_OF_UNIT.get(unit)):
        if aimed in names:
            return aimed
    for name in names:
        if "random" in name:
            return name
    return names[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--preview", action="store_true", help="count candidate lines only")
    parser.add_argument("--units", help="draw only in these units (comma separated)")
    parser.add_argument("--files", help="draw only in these files (comma separated)")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines added or changed since a git revision")
    options = parser.parse_args()

    rows = read_table()
    if rows and not options.add:
        sys.exit("the table exists and is drawn once; use --add for more rows")

    taken = {(row["file"], row["line"]) for row in rows}
    pool = {}
    chosen_units = options.units.split(",") if options.units else list(UNITS)
    for unit, patterns in UNITS.items():
        if unit not in chosen_units:
            continue
        files = sorted({os.path.relpath(path, ROOT)
                        for pattern in patterns
                        for path in glob.glob(os.path.join(ROOT, pattern))
                        if not path.endswith("_pkg.sv")})
        if options.files:
            files = [path for path in files if path in options.files.split(",")]
        for path in files:
            changed = changed_lines(path, options.changed_since) if options.changed_since else None
            for number, line, code, kind, operators in candidates_of(path):
                if (path, str(number)) in taken or (changed is not None and number not in changed):
                    continue
                pool.setdefault(unit, {"control": [], "data": []})
                pool[unit][kind].append((path, number, line, code, operators))

    units = [unit for unit in UNITS if unit in pool]
    if options.preview:
        for unit in units:
            print(f"{unit:10} control {len(pool[unit]['control']):4}  data {len(pool[unit]['data']):4}")
    quota = {unit: options.count // len(units) for unit in units}
    for unit in units[:options.count % len(units)]:
        quota[unit] += 1

    # Half of the faults go on control lines, spread over the units.
    control_target = options.count // 2
    control = {unit: 0 for unit in units}
    while control_target > 0:
        progress = False
        for unit in units:
            if control_target == 0:
                break
            if control[unit] < min(quota[unit], len(pool[unit]["control"])):
                control[unit] += 1
                control_target -= 1
                progress = True
        if not progress:
            break

    # A unit short of data lines takes control lines instead, and another
    # unit gives up a control line for a data line to keep the halves.
    data = {}
    for unit in units:
        data[unit] = min(quota[unit] - control[unit], len(pool[unit]["data"]))
        shortage = quota[unit] - control[unit] - data[unit]
        extra = min(shortage, len(pool[unit]["control"]) - control[unit])
        control[unit] += extra
        for other in units:
            while (extra > 0 and other != unit and control[other] > 0
                   and data[other] < len(pool[other]["data"])):
                control[other] -= 1
                data[other] += 1
                extra -= 1

    if options.preview:
        for unit in units:
            print(f"{unit:10} draws control {control[unit]}  data {data[unit]}")
        return

    tests = tests_of_benches()
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for unit in units:
        data_count = data[unit]
        draws = []
        for kind, count in (("control", control[unit]), ("data", data_count)):
            keys = [f"{index}" for index in range(len(pool[unit][kind]))]
            for key in shuf(keys, count):
                draws.append((kind, pool[unit][kind][int(key)]))
        for kind, (path, number, line, code, operators) in draws:
            names = [name for name, _ in operators]
            chosen = shuf(names, 1)[0]
            mutated = dict(operators)[chosen]
            indent = line[:len(line) - len(line.lstrip())]
            bench = BENCH_OF_FILE.get(path, BENCH_OF_UNIT[unit])
            bench = bench if bench in tests else "top"
            new_rows.append({
                "id": f"m{next_id:02d}", "unit": unit, "class": kind, "file": path,
                "line": str(number), "operator": chosen, "old": code.strip(),
                "new": (indent + mutated).strip(), "bench": bench,
                "test": pick_test(bench, tests, unit, path), "status": "pending",
            })
            next_id += 1

    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows written to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
