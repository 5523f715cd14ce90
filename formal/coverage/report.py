#!/usr/bin/env python3
# =============================================================================
# report.py : per-unit line and branch coverage from a merged coverage file
# =============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path):
    """Verilator points of the RTL, merged over instances and tests."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                if line.startswith("C "):
                    sys.exit(f"coverage: unparsed line in {path}: {line[:80]}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            kind = fields.get("t")
            source = fields.get("f", "")
            if kind not in ("line", "branch") or not source.startswith("rtl/"):
                continue
            key = (kind, source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            points[key] = max(points.get(key, 0), int(match.group(2)))
    return points


def read_rules(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 4 or not parts[3].strip():
            sys.exit(f"coverage: {path}:{number} needs kind, pattern, argument and reason")
        rules.append((number, *parts))
    return rules


def read_known(path):
    known = set()
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def read_cover_table(path):
    """Cover points of the test plan: point, test, case and event."""
    table = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 4 or not all(part.strip() for part in parts):
            sys.exit(f"coverage: {path}:{number} needs point, test, case and event")
        table.append(tuple(part.strip() for part in parts))
    return table


def excluded_lines(source, rules, root):
    """Lines of one RTL file that a rule leaves out, with the rule that does."""
    lines = {}
    text = (root / source).read_text().splitlines()
    for number, kind, pattern, argument, _reason in rules:
        if not fnmatch.fnmatch(source, pattern):
            continue
        if kind == "file":
            span = range(1, len(text) + 1)
        elif kind == "lines":
            first, last = (int(value) for value in argument.split("-"))
            span = range(first, last + 1)
        elif kind == "function":
            start = next((index for index, body in enumerate(text, 1)
                          if re.search(rf"\bfunction\b.*\b{re.escape(argument)}\s*\(", body)), None)
            if start is None:
                continue
            end = next((index for index in range(start, len(text) + 1)
                        if re.match(r"\s*endfunction", text[index - 1])), len(text))
            span = range(start, end + 1)
        elif kind == "section":
            title = next((index for index, body in enumerate(text, 1)
                          if re.fullmatch(rf"\s*// {re.escape(argument)}", body)), None)
            if title is None:
                continue
            end = next((index for index in range(title, len(text) + 1)
                        if text[index - 1].startswith("endmodule")), len(text))
            span = range(title, end + 1)
        else:
            sys.exit(f"coverage: unknown rule kind {kind} on line {number}")
        for index in span:
            lines.setdefault(index, number)
    return lines


# -----------------------------------------------------------------------------
# Cover points of the test plan
# -----------------------------------------------------------------------------
def report_points(table_path, logs, known):
    """Counts of each point from its test's log, one COVER line per point."""
    table = read_cover_table(table_path)
    if not table:
        print(f"coverage: no cover points in {table_path}")
        return True
    pattern = re.compile(r"^COVER (\S+) (\d+)$")
    counts = {}
    print()
    print(f"{'cover point':<28} {'test':<24} {'case':<20} {'count':>7}  state")
    failed = False
    for point, test, case, _event in table:
        if test not in counts:
            counts[test] = None
            log = logs / test / "run.log"
            if log.exists():
                counts[test] = {}
                for line in log.read_text(errors="replace").splitlines():
                    match = pattern.match(line.strip())
                    if match:
                        counts[test][match.group(1)] = int(match.group(2))
        status_file = logs / test / "status"
        status = status_file.read_text().strip() if status_file.exists() else "no status"
        seen = counts[test]
        if seen is None:
            count, state = "-", "test not run"
        elif point not in seen:
            count, state = "-", "no count in the log"
        else:
            count = seen[point]
            state = "reached" if count > 0 else "not reached"
        if state == "reached" and status != "PASS":
            state = "reached, test failed"
        bad = state != "reached"
        if bad and test in known:
            state += ", test listed as a known failure"
        elif bad:
            failed = True
        print(f"{point:<28} {test:<24} {case:<20} {count:>7}  {state}")
    reached = sum(1 for point, test, _case, _event in table
                  if counts.get(test) and counts[test].get(point, 0) > 0)
    print(f"coverage: {reached} of {len(table)} cover points reached")
    if failed:
        print("coverage: a cover point is not reached, not counted or its test did not pass")
    return failed


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("--root", default=".")
    parser.add_argument("--missed", help="file for the list of missed points")
    parser.add_argument("--points", help="table of the test plan's cover points")
    parser.add_argument("--logs", default="build/test", help="folder of the test runs")
    parser.add_argument("--known", help="list of known test failures")
    args = parser.parse_args()
    root = Path(args.root)

    points = read_points(args.merged)
    if not points:
        sys.exit("coverage: no RTL points in the merged coverage")
    rules = read_rules(args.exclusions)

    sources = sorted(str(path.relative_to(root)) for path in root.glob("rtl/**/*.sv"))
    unit_of = {source: (source.split("/")[1] if source.count("/") > 1 else "top") for source in sources}
    exclusions = {source: excluded_lines(source, rules, root) for source in sources}

    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    missed = []
    for (kind, source, line, column, comment), count in sorted(points.items()):
        if source not in unit_of:
            continue
        unit = unit_of[source]
        if line in exclusions[source]:
            totals[unit][4] += 1
            continue
        slot = 0 if kind == "line" else 2
        totals[unit][slot + 1] += 1
        if count > 0:
            totals[unit][slot] += 1
        else:
            missed.append(f"{source}:{line} {kind} {comment}")

    # Files that hold a module not excluded whole but gave no points
    with_points = {source for (_kind, source, _line, _column, _comment) in points}
    silent = [source for source in sources
              if source not in with_points and
              re.search(r"^\s*module\b", (root / source).read_text(), re.M) and
              len(exclusions[source]) < len((root / source).read_text().splitlines())]

    units_with_rtl = sorted(set(unit_of.values()))
    print(f"{'unit':<10} {'lines':>16} {'branches':>16} {'excluded':>9}")
    grand = [0, 0, 0, 0, 0]
    unmeasured = []
    for unit in units_with_rtl:
        line_hit, line_all, branch_hit, branch_all, skipped = totals[unit]
        # A unit with no points is measured only if it holds a module that is
        # not excluded whole; packages alone have no points of their own
        whole = all(len(exclusions[source]) >= len((root / source).read_text().splitlines()) or
                    not re.search(r"^\s*module\b", (root / source).read_text(), re.M)
                    for source in sources if unit_of[source] == unit)
        if line_all + branch_all == 0:
            if skipped or whole:
                print(f"{unit:<10} {'excluded':>16} {'excluded':>16} {skipped:>9}")
            else:
                print(f"{unit:<10} {'not measured':>16} {'not measured':>16} {0:>9}")
                unmeasured.append(unit)
            continue
        for index, value in enumerate(totals[unit]):
            grand[index] += value
        flag = "" if min(percent(line_hit, line_all), percent(branch_hit, branch_all)) >= TARGET else "  below 90%"
        print(f"{unit:<10} {percent(line_hit, line_all):6.1f}% {line_hit:>4}/{line_all:<4} "
              f"{percent(branch_hit, branch_all):6.1f}% {branch_hit:>4}/{branch_all:<4} {skipped:>9}{flag}")
    line_total = percent(grand[0], grand[1])
    branch_total = percent(grand[2], grand[3])
    print(f"{'all':<10} {line_total:6.1f}% {grand[0]:>4}/{grand[1]:<4} "
          f"{branch_total:6.1f}% {grand[2]:>4}/{grand[3]:<4} {grand[4]:>9}")

    if args.missed:
        Path(args.missed).write_text("\n".join(missed) + "\n")

    failed = False
    if args.points:
        failed |= report_points(args.points, Path(args.logs), read_known(args.known))

    listed = [source for source in silent if unit_of[source] not in unmeasured]
    if listed:
        # A module of instances and assigns alone has no line or branch points
        print("coverage: no points in " + " ".join(listed))
    # A file whose procedural code outside its exclusions gave no point was built by no coverage run
    unbuilt = [source for source in listed
               if any(re.search(r"\balways(_ff|_comb|_latch)?\b", body)
                      for number, body in enumerate((root / source).read_text().splitlines(), 1)
                      if number not in exclusions[source])]
    if unbuilt:
        print("coverage: procedural code with no points in " + " ".join(unbuilt))
        failed = True
    if unmeasured:
        print(f"coverage: no points for {' '.join(unmeasured)}")
        failed = True
    if line_total < TARGET or branch_total < TARGET:
        print(f"coverage: below the 90% target, {line_total:.1f}% of line points and "
              f"{branch_total:.1f}% of branch points")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
