#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0


def read_file_list(path):
    files = []
    base = os.path.dirname(path)
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-F") or line.startswith("-f"):
                files += read_file_list(os.path.normpath(os.path.join(base, line[2:].strip())))
            elif not line.startswith("-"):
                files.append(os.path.normpath(os.path.join(base, line)))
    return files


def read_points(path):
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t", "")
            if kind not in ("line", "branch", "user"):
                continue
            source = os.path.normpath(fields.get("f", ""))
            key = (source, int(fields.get("l", "0")), fields.get("n", ""), kind,
                   fields.get("o", ""), fields.get("S", ""), fields.get("h", "") if kind == "user" else "")
            points[key] += int(match.group(2))
    return points


def read_plan(path):
    # A plan that cannot be read, or that names no point or a point twice, fails the target. A
    # fifth column "known" marks a point whose test is a known failure under verilator, which is
    # reported but does not fail the target.
    try:
        with open(path) as handle:
            rows = [raw.rstrip("\n").split("\t") for raw in handle
                    if raw.strip() and not raw.startswith("#")]
    except OSError as error:
        sys.exit(f"coverage: cannot read the cover points: {error}")
    names = []
    known = set()
    for row in rows:
        if len(row) < 4 or not all(column.strip() for column in row[:4]):
            sys.exit(f"coverage: cover point row without name, unit, event and test: {row}")
        if row[0] in names:
            sys.exit(f"coverage: cover point {row[0]} listed twice")
        names.append(row[0].strip())
        if len(row) > 4 and row[4].strip() == "known":
            known.add(row[0].strip())
        elif len(row) > 4 and row[4].strip():
            sys.exit(f"coverage: unknown mark {row[4]!r} on cover point {row[0]}")
    if not names:
        sys.exit(f"coverage: no cover points in {path}")
    return names, known


def line_span(span, first):
    lines = set()
    for part in span.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {first}


def read_exclusions(path):
    rules = []
    if not path or not os.path.exists(path):
        return rules
    with open(path) as handle:
        for raw in handle:
            if not raw.strip() or raw.startswith("#"):
                continue
            columns = raw.rstrip("\n").split("\t")
            if len(columns) < 4 or not columns[3].strip():
                sys.exit(f"coverage: exclusion without a reason: {raw.strip()}")
            rules.append({"file": columns[0], "text": None if columns[1] == "@assertions" else re.compile(columns[1]),
                          "kind": columns[2], "reason": columns[3], "used": 0})
    return rules


def assertion_lines(path):
    # lines between `ifndef SYNTHESIS and its `endif, which hold checker logic only
    lines = set()
    depth = 0
    inside = 0
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, raw in enumerate(handle, 1):
                text = raw.strip()
                if text.startswith("`ifdef") or text.startswith("`ifndef"):
                    depth += 1
                    if text.split()[:2] == ["`ifndef", "SYNTHESIS"] and not inside:
                        inside = depth
                elif text.startswith("`endif"):
                    if inside == depth:
                        inside = 0
                    depth -= 1
                if inside:
                    lines.add(number)
    except OSError:
        pass
    return lines


def source_text(cache, path, number):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions")
    parser.add_argument("--cover-points")
    parser.add_argument("--skipped")
    parser.add_argument("--results")
    parser.add_argument("--known-tests")
    parser.add_argument("--missed", help="write every point not hit to this file")
    parser.add_argument("--enforce", action="store_true",
                        help="fail when the whole or a unit is below the line or branch target")
    parser.add_argument("--enforce-points", action="store_true",
                        help="fail also when a cover point is not hit")
    args = parser.parse_args()

    rtl_files = set(read_file_list(args.files))
    rules = read_exclusions(args.exclusions)
    try:
        points = read_points(args.data)
    except (OSError, ValueError) as error:
        sys.exit(f"coverage: cannot read the coverage data: {error}")
    if not any(kind == "user" for (_, _, _, kind, _, _, _) in points):
        sys.exit(f"coverage: no cover property in {args.data}")
    cache = {}
    checker_lines = {}

    # unit of a file is its folder under rtl/
    def unit_of(path):
        parts = path.split(os.sep)
        return parts[1] if len(parts) > 2 and parts[0] == "rtl" else "other"

    missed_points = []
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(lambda: [0, 0])
    excluded = []
    user_points = []
    for (source, number, column, kind, comment, span, hier), count in sorted(points.items()):
        if kind == "user":
            user_points.append((comment, hier, source, count))
            continue
        if source not in rtl_files:
            continue
        text = source_text(cache, source, number)
        if source not in checker_lines:
            checker_lines[source] = assertion_lines(source)

        def matches(rule):
            if not fnmatch.fnmatch(source, rule["file"]) or rule["kind"] not in (kind, "all"):
                return False
            if rule["text"] is None:
                return number in checker_lines[source]
            return rule["text"].search(text) is not None

        rule = next((r for r in rules if matches(r)), None)
        if rule:
            rule["used"] += 1
            excluded.append((source, number, kind, comment, count, rule["reason"]))
            continue
        unit = unit_of(source)
        if not count:
            missed_points.append(f"{source}:{number} {kind} {comment} {text.strip()}")
        if kind == "branch":
            branch_hits[unit][1] += 1
            branch_hits[unit][0] += 1 if count else 0
        for line in line_span(span, number):
            key = (source, line)
            line_hits[unit][key] = line_hits[unit].get(key, False) or count > 0

    units = sorted(set(unit_of(f) for f in rtl_files))
    print(f"{'unit':<10} {'lines':>14} {'line %':>7} {'branches':>14} {'branch %':>8}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    below = []
    measured = []
    for unit in units:
        hit_lines = sum(1 for v in line_hits[unit].values() if v)
        all_lines = len(line_hits[unit])
        hit_branches, all_branches = branch_hits[unit]
        total_lines[0] += hit_lines
        total_lines[1] += all_lines
        total_branches[0] += hit_branches
        total_branches[1] += all_branches
        if all_lines == 0:
            print(f"{unit:<10} {'no coverage points':>14}")
            continue
        line_percent = percent(hit_lines, all_lines)
        branch_percent = percent(hit_branches, all_branches)
        note = ""
        if line_percent < TARGET or branch_percent < TARGET:
            note = "  below target"
            below.append(unit)
        print(f"{unit:<10} {hit_lines:>6}/{all_lines:<7} {line_percent:>6.1f} "
              f"{hit_branches:>6}/{all_branches:<7} {branch_percent:>7.1f}{note}")
        measured.append(f"MEASURED coverage_line_{unit} {line_percent:.1f} %")
        measured.append(f"MEASURED coverage_branch_{unit} {branch_percent:.1f} %")

    line_percent = percent(*total_lines)
    branch_percent = percent(*total_branches)
    for line in measured:
        print(line)
    print(f"MEASURED coverage_line {line_percent:.1f} % ({total_lines[0]}/{total_lines[1]} lines, target {TARGET:.0f} %)")
    print(f"MEASURED coverage_branch {branch_percent:.1f} % ({total_branches[0]}/{total_branches[1]} branches, target {TARGET:.0f} %)")

    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed_points) + "\n")

    # exclusions
    print(f"excluded points: {len(excluded)}")
    for rule in rules:
        pattern = rule["text"].pattern if rule["text"] else "assertion sections"
        print(f"  {rule['used']:>4}  {rule['file']}  {pattern}  ({rule['reason']})")
        if rule["used"] == 0:
            print("        matches nothing in this build")

    # cover points of the test plan
    missed = []
    if args.cover_points:
        plan, known_points = read_plan(args.cover_points)
        print("cover points:")
        for name in plan:
            hits = sum(count for comment, hier, _, count in user_points
                       if comment == name or comment.endswith("." + name) or hier.endswith("." + name))
            found = any(comment == name or comment.endswith("." + name) or hier.endswith("." + name)
                        for comment, hier, _, _ in user_points)
            state = "hit" if hits else ("not hit" if found else "not in the build")
            if not hits and name in known_points:
                state += ", known"
            print(f"  {name:<32} {hits:>8}  {state}")
            if not hits:
                missed.append(name)
        print(f"MEASURED coverage_points {len(plan) - len(missed)} of {len(plan)} hit")
        missed = [name for name in missed if name not in known_points]

    if args.skipped and os.path.exists(args.skipped):
        with open(args.skipped) as handle:
            skipped = [line.strip() for line in handle if line.strip()]
        if skipped:
            print(f"regression lines left out of the coverage run: {len(skipped)}")

    # a failing line counts against the target unless the regression list marks it known
    failed = []
    if args.results:
        if not os.path.exists(args.results):
            sys.exit(f"coverage: no test results in {args.results}")
        known_tests = set()
        if args.known_tests and os.path.exists(args.known_tests):
            with open(args.known_tests) as handle:
                known_tests = {" ".join(line.split()[:3]) for line in handle if line.strip()}
        with open(args.results) as handle:
            for line in handle:
                if not line.startswith("FAIL"):
                    continue
                test = " ".join(line.split()[1:4])
                print(f"failing under verilator: {line.strip()}"
                      + (", known" if test in known_tests else ""))
                if test not in known_tests:
                    failed.append(test)
        print(f"tests failing under verilator: {len(failed)}")

    if args.enforce and (below or line_percent < TARGET or branch_percent < TARGET or failed):
        return 1
    if args.enforce_points and missed:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
