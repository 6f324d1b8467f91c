#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# pnr_table.py : results table of the unit layouts
# ----------------------------------------------------------------------------

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")

# ============================================================================
# Report readers
# ============================================================================


def read_summary(path):
    """Key and value of each line of unit_summary.txt (syn/unit_report.tcl)."""
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split(None, 1)
        if len(words) == 2:
            figures[words[0]] = words[1].strip()
    return figures


def count_drc(report, log):
    """Violations of the last detailed-route run.

    The router writes one marker block a violation into its DRC report and
    closes its log with the count of the last iteration. Both must exist and
    agree on zero or the count is taken from the log.
    """
    if not report.exists() or not log.exists():
        return None
    markers = sum(1 for line in report.read_text(errors="replace").splitlines()
                  if re.match(r"\s*violation type", line, re.IGNORECASE))
    counts = re.findall(r"Number of violations\s*=\s*(\d+)",
                        log.read_text(errors="replace"))
    if not counts:
        return None
    return max(markers, int(counts[-1]))


# ============================================================================
# One unit
# ============================================================================


def unit_row(folder):
    unit = folder.name
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    row = {"unit": unit, "missing": []}

    summary = reports / "unit_summary.txt"
    figures = read_summary(summary) if summary.exists() else {}
    if not figures:
        row["missing"].append("unit_summary.txt")

    def figure(key):
        value = figures.get(key)
        if value is None or value == "none":
            if figures:
                row["missing"].append(key)
            return None
        return value

    row["cells"] = figure("cells")
    row["macros"] = figure("macros")
    cell_area = figure("cell_area_um2")
    macro_area = figure("macro_area_um2")
    row["area"] = (float(cell_area) + float(macro_area)
                   if cell_area is not None and macro_area is not None else None)
    row["utilization"] = figure("utilization_pct")
    row["unrouted"] = figure("unrouted_nets")
    for corner in CORNERS:
        for kind in KINDS:
            value = figure(f"{kind}_slack_{corner}")
            row[f"{kind}_{corner}"] = float(value) if value is not None else None

    row["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    if row["drc"] is None:
        row["missing"].append("router DRC count")

    failures = list(row["missing"])
    for corner in CORNERS:
        for kind in KINDS:
            slack = row[f"{kind}_{corner}"]
            if slack is not None and slack < 0:
                failures.append(f"{kind} {corner}")
    if row["drc"]:
        failures.append("DRC")
    if row["unrouted"] is not None and int(row["unrouted"]) > 0:
        failures.append("unrouted")
    row["failures"] = failures
    return row


# ============================================================================
# Table
# ============================================================================


def show(value, form="{}"):
    return "-" if value is None else form.format(value)


def main(folders):
    if not folders:
        print("no unit folder given")
        return 1
    header = ["unit", "cells", "macros", "area um2", "util %"]
    header += [f"{kind} {corner}" for corner in CORNERS for kind in KINDS]
    header += ["DRC", "unrouted", "result"]
    rows = []
    status = 0
    for name in folders:
        row = unit_row(Path(name))
        result = "pass" if not row["failures"] else "FAIL: " + ", ".join(row["failures"])
        status |= bool(row["failures"])
        line = [row["unit"], show(row["cells"]), show(row["macros"]),
                show(row["area"], "{:.0f}"), show(row["utilization"])]
        line += [show(row[f"{kind}_{corner}"], "{:.1f}")
                 for corner in CORNERS for kind in KINDS]
        line += [show(row["drc"]), show(row["unrouted"]), result]
        rows.append(line)

    widths = [max(len(str(line[i])) for line in rows + [header])
              for i in range(len(header))]
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    for line in rows:
        print("  ".join(str(text).ljust(width) for text, width in zip(line, widths)).rstrip())
    print("slack in ps, area of cells and macros, utilization of the core")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
