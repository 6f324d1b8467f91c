#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run.py : run the enabled mutants against their tests
# ----------------------------------------------------------------------------

"""Apply each enabled mutant to a copy of the tree and run its test.

A mutant is killed when its test fails through a check or the cycle
watchdog. A row whose line is gone or that does not build is dropped, and
a wall-clock time-out counts as a survivor. A dropped row, a survivor
without a waiver, and, with --whole-table, a row of a unit that is not
enabled fail the run. A row whose bench is eqy names an equivalence setup in
dv/mutants/equiv instead of a test, and it is equivalent only when the
proof of the unmutated tree against the mutant passes. The design itself
holds no switch for any of this.

Under make, the unmutated runs are the results of make test. Mutant builds
share one compiler cache, where ccache is installed, so that a mutant
compiles its design again but not the unchanged testbench C++.
"""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(HERE, "mutants.tsv")
ENABLED = os.path.join(HERE, "enabled.txt")
WAIVERS = os.path.join(HERE, "waivers.txt")
MAX_WAIVERS = 2
TIME_OUTS = ("wall-clock time-out", "processor time-out")
# Partitions that one equivalence proof runs at once
EQY_JOBS = max(1, (os.cpu_count() or 2) // 2)

# Folders of the tree that a test build reads
COPIED = ["Makefile", "rtl", "dv", "tools", "lint", "syn", "sw"]


def read_list(path):
    entries = []
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


def read_table(path):
    rows = []
    columns = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if columns is None:
                columns = fields
                continue
            rows.append(dict(zip(columns, fields)))
    return rows


def read_waivers():
    waivers = {}
    for entry in read_list(WAIVERS):
        parts = entry.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"waiver without a reason: {entry}")
        waivers[parts[0]] = parts[1]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def code_part(text):
    return text.split("//", 1)[0].rstrip()


# ============================================================================
# One mutant
# ============================================================================

def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(target, name),
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(source):
            shutil.copy2(source, target)


def locate(lines, row):
    """Line index of the row's old text: at its number, else where it moved to."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and code_part(lines[number]).strip() == row["old"]:
        return number
    matches = [index for index, line in enumerate(lines)
               if code_part(line).strip() == row["old"]]
    if not matches:
        return None
    # Text that stands in more than one place is taken at the place nearest
    # its number, and left unplaced when two are equally near.
    distance = sorted(abs(index - number) for index in matches)
    if len(distance) > 1 and distance[0] == distance[1]:
        return None
    return min(matches, key=lambda index: abs(index - number))


def result_path(tree, build, bench, test):
    name, _, seed = test.partition(":")
    return os.path.join(tree, build, "test", bench, f"{name}-{seed or '1'}.result")


def read_result(path):
    """Status, reason and seconds of one result line of make test."""
    if not os.path.exists(path):
        return "FAIL", "no result", 0
    with open(path) as handle:
        fields = handle.read().rstrip("\n").split("\t")
    reason = fields[4] if len(fields) > 4 else ""
    seconds = int(fields[5]) if len(fields) > 5 and fields[5].isdigit() else 0
    return fields[0], reason, seconds


def make_environment(build):
    """Environment of the test builds in the copies.

    The copies run their own make, so the job server of a calling make is
    taken out. The compiler cache is keyed on paths relative to the tree,
    which are the same in every copy."""
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    if "OBJCACHE" not in environment and shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    environment.setdefault("CCACHE_DIR", os.path.join(ROOT, build, "ccache"))
    environment.setdefault("CCACHE_BASEDIR", ROOT)
    return environment


ENVIRONMENT = os.environ


def run_test(tree, bench, test, timeout, build):
    subprocess.run(["make", "-C", tree, "--no-print-directory", "-s", "test-one",
                    f"BENCH={bench}", f"TEST={test}", f"BUILD={build}",
                    f"TEST_TIMEOUT={timeout}"],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=ENVIRONMENT)
    status, reason, _ = read_result(result_path(tree, build, bench, test))
    return status, reason


def bench_tests(tree, bench):
    output = subprocess.run(["make", "-C", tree, "-s", "--no-print-directory", "list-tests"],
                            capture_output=True, text=True, env=ENVIRONMENT).stdout
    for line in output.split("\n"):
        words = line.split()
        if words and words[0] == bench:
            return words[1:]
    return []


def run_mutant(row, work, timeout, find_test=False):
    tree = os.path.join(work, row["id"])
    copy_tree(tree)
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return row, "dropped", "file is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return row, "dropped", "line is gone"
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line[len(code_part(line)):]
    lines[index] = indent + row["new"] + comment
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    if row["bench"] == "eqy":
        outcome, reason = run_equiv(tree, work, row["test"], timeout)
        return row, outcome, reason

    status, reason = run_test(tree, row["bench"], row["test"], timeout, "build")
    if status == "PASS" and find_test:
        for test in bench_tests(tree, row["bench"]):
            if test == row["test"]:
                continue
            other, other_reason = run_test(tree, row["bench"], test, timeout, "build")
            if other != "PASS" and not other_reason.startswith(("testbench did not build",)
                                                               + TIME_OUTS):
                return row, "survived", f"test passed, {test} kills it: {other_reason}"
    if status == "PASS":
        return row, "survived", "test passed"
    if reason.startswith("testbench did not build"):
        return row, "dropped", "does not build"
    if reason.startswith(TIME_OUTS):
        return row, "survived", reason
    shutil.rmtree(tree, ignore_errors=True)
    return row, "killed", reason


def run_equiv(tree, work, setup, timeout):
    """Prove the mutated tree equal to the baseline with an eqy setup."""
    with open(os.path.join(HERE, "equiv", setup)) as handle:
        text = handle.read()
    text = text.replace("{gold}", os.path.join(work, "baseline")).replace("{gate}", tree)
    config = os.path.join(tree, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write(text)
    try:
        result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(tree, "equiv"),
                                 "-j", str(EQY_JOBS)],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "survived", "equivalence proof timed out"
    except FileNotFoundError:
        return "survived", "eqy not found"
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "equivalent", f"proved equal by eqy ({setup})"
    return "survived", "equivalence not proved"


def run_baseline(bench, test, work, timeout, build, shared):
    """The test on the unmutated tree: the result of make test where shared."""
    if shared:
        status, reason, _ = read_result(result_path(ROOT, build, bench, test))
        if status in ("PASS", "FIXED"):
            return "PASS", reason
        if reason != "no result":
            return status, reason
    tree = os.path.join(work, "baseline")
    return run_test(tree, bench, test, timeout, f"build-{bench}")


def test_pairs(rows):
    return sorted({(row["bench"], row["test"]) for row in rows if row["bench"] != "eqy"})


# Top-level mutants rebuild the largest testbench, so they start first, and
# within each group the longest test of the last make test goes first.
def schedule(rows, build):
    def cost(row):
        if row["bench"] == "eqy":
            return (1, 0)
        _, _, seconds = read_result(result_path(ROOT, build, row["bench"], row["test"]))
        return (0 if row["bench"] == "top" else 1, -seconds)
    return sorted(rows, key=cost)


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int,
                        default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int,
                        default=int(os.environ.get("MUTANT_TIMEOUT", "600")))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--units", help="units to run, in place of enabled.txt")
    parser.add_argument("--find-test", action="store_true",
                        help="try the other tests of the bench on a survivor")
    parser.add_argument("--shared-baseline", action="store_true",
                        help="take the unmutated runs from the results of make test")
    parser.add_argument("--print-baseline", action="store_true",
                        help="print the make test results that the enabled rows need")
    parser.add_argument("--whole-table", action="store_true",
                        help="fail unless every row of the table is run")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    options = parser.parse_args()

    enabled = set(options.units.split(",") if options.units else read_list(ENABLED))
    waivers = read_waivers()
    if not os.path.exists(options.table):
        print("mutants: no table drawn yet")
        return 1 if enabled else 0
    table = read_table(options.table)
    rows = [row for row in table
            if row["unit"] in enabled and (not options.ids or row["id"] in options.ids)]
    left_out = sorted(row["id"] for row in table if row["unit"] not in enabled)
    if options.print_baseline:
        for bench, test in test_pairs(rows):
            name, _, seed = test.partition(":")
            print(f"{options.build}/test/{bench}/{name}-{seed or '1'}.result")
        return 0
    print(f"mutants: units enabled: {' '.join(sorted(enabled)) or 'none'}")
    if options.whole_table and left_out:
        print(f"mutants: rows of units not enabled: {' '.join(left_out)}")
        return 1
    if not rows:
        print("mutants: no enabled rows")
        return 0

    work = os.path.join(ROOT, options.build, "mutants")
    os.makedirs(work, exist_ok=True)
    global ENVIRONMENT
    ENVIRONMENT = make_environment(options.build)

    # Unmutated tests first, so that a kill means the fault was seen.
    copy_tree(os.path.join(work, "baseline"))
    for bench, test in test_pairs(rows):
        status, reason = run_baseline(bench, test, work, options.timeout, options.build,
                                      options.shared_baseline)
        if status != "PASS":
            print(f"mutants: {bench} {test} fails without a mutant: {reason}")
            return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_mutant, row, work, options.timeout, options.find_test)
                   for row in schedule(rows, options.build)]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, reason = future.result()
            if outcome == "survived" and row["id"] in waivers:
                outcome, reason = "waived", waivers[row["id"]]
            results.append((row, outcome, reason))
            print(f"{outcome:8} {row['id']} {row['unit']:10} {row['file']}:{row['line']} "
                  f"{row['operator']} ({row['bench']} {row['test']}) {reason}")

    counts = {}
    for _, outcome, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    with open(os.path.join(work, "results.tsv"), "w") as handle:
        for row, outcome, reason in sorted(results, key=lambda item: item[0]["id"]):
            handle.write(f"{row['id']}\t{outcome}\t{reason}\n")
    dropped = [row["id"] for row, outcome, _ in results if outcome == "dropped"]
    if dropped:
        print(f"mutants: rows that did not run, to place on the line that now does the job "
              f"or to take out of the table with their reason: {' '.join(sorted(dropped))}")
    print(f"mutants: {len(results) - len(dropped)} of {len(table)} rows of the table run")
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}"
                                   for name in ("killed", "equivalent", "survived", "waived",
                                                "dropped")))
    # A row that could not run is no pass
    return 1 if counts.get("survived", 0) or counts.get("dropped", 0) else 0


if __name__ == "__main__":
    sys.exit(main())
