#!/usr/bin/env python3
"""Usage: pnr_report.py PNR_DIR UNIT..."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
DRC_LINE = re.compile(r"\s*(violation type:|srcs:|congestion information:|bbox = |comment:)")
EQUIVALENCE_LINE = re.compile(r"^(\S+) equivalence exit (\d+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if len(words) == 4 and words[0] == "slack" and words[1] in CORNERS and words[2] in CHECKS:
            figures[(words[1], words[2])] = float(words[3])
        elif len(words) == 2 and words[0] in ("unrouted", "cells", "macros"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "area":
            figures["area"] = float(words[1])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    needed = [(corner, check) for corner in CORNERS for check in CHECKS]
    needed += ["unrouted", "cells", "macros", "area"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no figure for {key}")
    return figures


def count_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if "violation type:" in line:
            count += 1
    return count


def read_equivalence(path, unit):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one result line")
    match = EQUIVALENCE_LINE.match(lines[0])
    if not match or match.group(1) != unit:
        raise ReportError(f"{path}:1: unparsed line: {lines[0]}")
    return int(match.group(2))


def unit_row(pnr_dir, unit):
    reports = pnr_dir / unit / "flow" / "reports" / "asap7" / unit / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    figures["equivalence"] = read_equivalence(pnr_dir / unit / "eq" / "result.txt", unit)
    slacks = [figures[(corner, check)] for corner in CORNERS for check in CHECKS]
    figures["pass"] = (
        min(slacks) >= 0
        and figures["drc"] == 0
        and figures["unrouted"] == 0
        and figures["equivalence"] == 0
    )
    return figures


# a missing report or figure, or a line that no rule reads, fails the run like a missed criterion
def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    pnr_dir = Path(argv[1])
    header = ["unit", "cells", "area um2", "macros"]
    header += [f"{corner} {check} ps" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "equivalence", "result"]
    rows = []
    status = 0
    for unit in argv[2:]:
        try:
            figures = unit_row(pnr_dir, unit)
        except ReportError as error:
            print(f"{unit}: {error}", file=sys.stderr)
            rows.append([unit] + ["-"] * (len(header) - 2) + ["no report"])
            status = 1
            continue
        row = [unit, str(figures["cells"]), f"{figures['area']:.0f}", str(figures["macros"])]
        row += [f"{figures[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
        row += [str(figures["drc"]), str(figures["unrouted"])]
        row += ["pass" if figures["equivalence"] == 0 else f"exit {figures['equivalence']}"]
        row += ["pass" if figures["pass"] else "fail"]
        if not figures["pass"]:
            status = 1
        rows.append(row)
    widths = [max(len(line[column]) for line in rows + [header]) for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
