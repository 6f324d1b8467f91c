#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gate.py : line, branch and cover-property gates of make coverage
# ----------------------------------------------------------------------------

"""Check the merged coverage data of make coverage against its gates.

Line and branch figures are taken from the lcov file of the merged runs,
and cover properties from the coverage data of every run, where each cover
property of the RTL is one user point per instance. Every exclusion comes
from the exclusion file with its reason, and an exclusion that matches
nothing, or a cover excluded as unreachable that is hit, fails the gate.
"""

import argparse
import os
import re
import sys

COVER_CALL = re.compile(r"`HF_COVER\(\s*(\w+)\s*,")
MODULE_START = re.compile(r"^\s*module\s+(\w+)")
FUNCTION_START = r"\bfunction\b[^;(]*\b{}\s*\("


# ============================================================================
# Inputs
# ============================================================================

def read_exclusions(path):
    """Rows of kind, target and reason; a row without a reason is refused."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            if parts[0] not in ("function", "cover", "missed"):
                sys.exit(f"{path}:{number}: unknown exclusion kind {parts[0]}")
            rows.append({"kind": parts[0], "target": parts[1], "reason": parts[2],
                         "where": f"{path}:{number}", "used": False})
    return rows


def source_covers(root):
    """Every HF_COVER of the sources, as module.name to file and line."""
    covers = {}
    for folder, _, names in os.walk(root):
        for name in sorted(names):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            module = None
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    code = line.split("//", 1)[0]
                    start = MODULE_START.match(code)
                    if start:
                        module = start.group(1)
                    for call in COVER_CALL.finditer(code):
                        if module is not None:
                            covers[f"{module}.{call.group(1)}"] = (path, number)
    return covers


def data_covers(path, root, counts, places):
    """Add the hits of the user points of the sources, summed over instances."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition(" ")
            fields = dict(part.split("\x02", 1) for part in key[3:-1].split("\x01")
                          if "\x02" in part)
            if fields.get("t") != "user" or not fields.get("f", "").startswith(root):
                continue
            # A parameterized module carries a suffix after two underscores
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            name = f"{module}.{fields.get('o', '')}"
            counts[name] = counts.get(name, 0) + int(count)
            places.setdefault(name, set()).add((fields["f"], int(fields["l"])))


def function_lines(path, function):
    """Line numbers of one function of a source file, from header to end."""
    start = re.compile(FUNCTION_START.format(re.escape(function)))
    lines = set()
    inside = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if not inside and start.search(code):
                inside = True
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", code):
                    break
    return lines


# ============================================================================
# Gates
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True, help="lcov file of the merged runs")
    parser.add_argument("--data", required=True, nargs="+",
                        help="coverage data of every run, all of which must exist")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", default="rtl")
    parser.add_argument("--minimum", type=float, default=90.0)
    options = parser.parse_args()

    root = options.sources.rstrip("/") + "/"
    exclusions = read_exclusions(options.exclusions)
    declared = source_covers(options.sources)
    failed = [f"no coverage data: {path}" for path in options.data if not os.path.exists(path)]
    counts = {}
    places = {}
    for path in options.data:
        if os.path.exists(path):
            data_covers(path, root, counts, places)

    # Source lines left out of the line and branch figures
    skipped = {}
    for row in exclusions:
        if row["kind"] == "function":
            path, _, function = row["target"].partition(":")
            lines = function_lines(path, function) if os.path.exists(path) else set()
            if lines:
                skipped.setdefault(path, set()).update(lines)
                row["used"] = True
        elif row["kind"] == "cover" and (row["target"] in declared or row["target"] in places):
            for path, number in places.get(row["target"], {declared.get(row["target"])}):
                skipped.setdefault(path, set()).add(number)
            row["used"] = True

    # Line and branch figures
    lines = {}
    branches = {}
    path = None
    with open(options.info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                path = line[3:]
                if not path.startswith(root):
                    path = None
                continue
            if path is None:
                continue
            if line.startswith("DA:"):
                number, count = (int(value) for value in line[3:].split(",")[:2])
                if number not in skipped.get(path, ()):
                    lines.setdefault(path, []).append(count > 0)
            elif line.startswith("BRDA:"):
                fields = line[5:].split(",")
                if int(fields[0]) not in skipped.get(path, ()):
                    branches.setdefault(path, []).append(fields[3] not in ("-", "0"))

    def share(hits):
        return 100.0 * sum(hits) / len(hits) if hits else 100.0

    print(f"{'lines':>8}  {'branches':>16}  file")
    for name in sorted(set(lines) | set(branches)):
        line_hits = lines.get(name, [])
        branch_hits = branches.get(name, [])
        print(f"{share(line_hits):7.1f}%  {share(branch_hits):6.1f}% {sum(branch_hits):4d} of "
              f"{len(branch_hits):<4d} {name}")
    all_lines = [hit for hits in lines.values() for hit in hits]
    all_branches = [hit for hits in branches.values() for hit in hits]
    line_share = share(all_lines)
    branch_share = share(all_branches)
    print(f"lines {line_share:.1f}% ({sum(all_lines)} of {len(all_lines)}), "
          f"branches {branch_share:.1f}% ({sum(all_branches)} of {len(all_branches)})")
    if not all_lines or line_share < options.minimum or branch_share < options.minimum:
        failed.append(f"lines or branches below {options.minimum:g}%")

    # Cover properties. A known miss is a reachable point that no CI test hits
    # yet: it is printed with its reason and does not fail the gate, like a
    # known test failure, and a hit asks for it to be taken off the list.
    excluded = {row["target"]: row for row in exclusions if row["kind"] == "cover"}
    missed = {row["target"]: row for row in exclusions if row["kind"] == "missed"}
    for row in exclusions:
        if row["kind"] == "missed" and row["target"] in set(declared) | set(counts):
            row["used"] = True
    names = sorted(set(declared) | set(counts))
    hit = 0
    known = 0
    for name in names:
        if name in missed and counts.get(name, 0) == 0 and name in counts:
            print(f"cover property known missed: {name}: {missed[name]['reason']}")
            known += 1
        elif name in missed and counts.get(name, 0) > 0:
            print(f"cover property hit, take it off the known misses: {name}")
            hit += 1
        elif name in excluded:
            print(f"cover property excluded: {name}: {excluded[name]['reason']}")
            if counts.get(name, 0) > 0:
                failed.append(f"excluded cover property {name} is hit")
        elif name not in counts:
            failed.append(f"cover property {name} is in no coverage build")
        elif counts[name] == 0:
            failed.append(f"cover property never hit: {name}")
        else:
            hit += 1
    print(f"cover properties {len(names)}, hit {hit}, excluded "
          f"{sum(1 for name in names if name in excluded)}, known missed {known}")

    for row in exclusions:
        if not row["used"]:
            failed.append(f"{row['where']}: exclusion {row['target']} matches nothing")
    for reason in failed:
        print(reason)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
