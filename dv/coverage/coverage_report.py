#!/usr/bin/env python3
"""Merges the coverage data that make test left, reports line and branch coverage per unit
and checks the test plan's cover points (doc/verification.rst, Coverage)."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys
import time

# Unit by instance: the top-level testbench's instance of each unit and the design instance
# of each unit testbench. Anything else under the top-level design counts to the block only.
TOP_INSTANCE = "bmb_tb_top.u_dut"
UNITS = [
    ("ingress", "ingress", [f"{TOP_INSTANCE}.u_ingress"]),
    ("accum", "accumulator", [f"{TOP_INSTANCE}.u_accum", "tb_accum.dut"]),
    ("peak", "peak search", [f"{TOP_INSTANCE}.u_peak"]),
    ("fine", "fine estimator", [f"{TOP_INSTANCE}.u_fine", "tb_fine.dut"]),
    ("seq", "sequencer", [f"{TOP_INSTANCE}.u_seq"]),
    ("result", "result store", [f"{TOP_INSTANCE}.u_result", "tb_result.dut"]),
    ("regs", "registers", [f"{TOP_INSTANCE}.u_regs"]),
]
BLOCK = "block"
PACKAGES = {"bmb_pkg"}
TOP = "top"

ROW = re.compile(r"^(\S+)\s+(\d+)/(\d+)\s+(\d+\.\d)%\s+(\d+)/(\d+)\s+(\d+\.\d)%\s+(PASS|FAIL|KNOWN)$")


class Failures:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)
        print(f"FAIL: {text}")


def parse_point_key(text):
    """Fields of one point key: pairs of \\001 name \\002 value."""
    fields = {}
    for item in text.split("\001")[1:]:
        name, sep, value = item.partition("\002")
        if not sep:
            return None
        fields[name] = value
    return fields


def read_data(path, failures, wanted=None):
    """Points of a coverage data file as (fields, count). wanted filters on the point type
    before the key is parsed."""
    points = []
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            fields = parse_point_key(match.group(1)) if match else None
            if fields is None or "t" not in fields:
                failures.add(f"{path}:{number}: unparsed line")
                continue
            if wanted and fields["t"] not in wanted:
                continue
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    """Lines of a point's S field ("12", "8-9,11")."""
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def synthesis_off_lines(path):
    """Lines that a synthesis run leaves out: inside `ifndef SYNTHESIS, or the `else of
    `ifdef SYNTHESIS."""
    skipped = set()
    stack = []
    with open(path, errors="replace") as source:
        for number, text in enumerate(source, 1):
            word = text.split()
            directive = word[0] if word else ""
            name = word[1] if len(word) > 1 else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append([name == "SYNTHESIS", directive == "`ifndef"])
            elif directive == "`else" and stack:
                stack[-1][1] = not stack[-1][1]
            elif directive == "`elsif" and stack:
                stack[-1] = [name == "SYNTHESIS", False]
            elif directive == "`endif" and stack:
                stack.pop()
            elif any(is_synth and off for is_synth, off in stack):
                skipped.add(number)
    return skipped


def unit_of(hierarchy):
    for unit, _, instances in UNITS:
        for instance in instances:
            if hierarchy == instance or hierarchy.startswith(instance + "."):
                return unit
    if hierarchy == TOP_INSTANCE or hierarchy.startswith(TOP_INSTANCE + "."):
        return TOP
    # Verilator files the functions of a package under the package, not under the instance
    # that calls them, so they count to the block only
    if hierarchy.split(".")[0] in PACKAGES:
        return TOP
    return None


def read_table(path, columns, failures):
    """Rows of a tab-separated table with a header line that names its columns."""
    if not os.path.exists(path):
        failures.add(f"{path} is missing")
        return []
    rows = []
    with open(path) as table:
        header = table.readline().rstrip("\n").split("\t")
        if header != columns:
            failures.add(f"{path}: header is {header}, expected {columns}")
            return []
        for number, line in enumerate(table, 2):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != len(columns) or not all(field.strip() for field in fields):
                failures.add(f"{path}:{number}: expected {len(columns)} non-empty fields")
                continue
            rows.append((number, [field.strip() for field in fields]))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--target", type=float, required=True,
                        help="least line and branch percentage of the block and each unit")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--build-of", default="",
                        help="test=build pairs, %% a wildcard, first match wins; a test that "
                             "matches none counts for cover points of builds 'any' only")
    parser.add_argument("--known-short", action="append", default=[],
                        help="unit=reason, a known shortfall that is reported, not failed")
    parser.add_argument("--known-missed", action="append", default=[],
                        help="point=reason, a known missed cover point that is reported, not "
                             "failed")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    start = time.monotonic()
    failures = Failures()
    out = os.path.join(args.build, "coverage")
    if not args.tests:
        failures.add("no tests given (TESTS is empty)")

    # Data files and verdicts of make test
    files = {}
    for test in args.tests:
        path = os.path.join(out, f"test-{test}.dat")
        if os.path.exists(path):
            files[test] = path
        else:
            failures.add(f"test-{test} left no data file {path}")
    results = os.path.join(args.build, "logs", "results.tsv")
    verdicts = {}
    if os.path.exists(results):
        for line in open(results):
            if not line.startswith("#") and "\t" in line:
                target, verdict = line.split()[:2]
                verdicts[target] = verdict
    else:
        failures.add(f"no test verdicts in {results}; run make test first")
    for test in args.tests:
        verdict = verdicts.get(f"test-{test}")
        if verdicts and verdict not in ("PASS", "KNOWN"):
            failures.add(f"test-{test} did not pass in the last make test "
                         f"({verdict or 'not run'})")

    # Merged database and annotated sources
    merged = os.path.join(out, "merged.dat")
    if files:
        for command in ([args.verilator_coverage, "--write", merged] + list(files.values()),
                        [args.verilator_coverage, "--annotate", os.path.join(out, "annotated"),
                         "--annotate-min", "1", merged]):
            run = subprocess.run(command, capture_output=True, text=True)
            if run.returncode != 0:
                failures.add(f"{' '.join(command[:2])} failed: {run.stderr.strip()[:500]}")
                break

    # Design points: every line and branch point in a file of the RTL folder
    rtl_files = {name for name in os.listdir(args.rtl) if name.endswith(".sv")}
    skipped = {name: synthesis_off_lines(os.path.join(args.rtl, name)) for name in rtl_files}
    points = read_data(merged, failures, {"line", "branch"}) if os.path.exists(merged) else []
    lines = collections.defaultdict(list)      # (unit, file, line) -> indices of points
    branches = collections.defaultdict(int)    # (unit, file, line, column, comment) -> count
    design = []                                # (unit, file, fields, count)
    unattributed = collections.Counter()
    for fields, count in points:
        name = os.path.basename(fields.get("f", ""))
        if name not in rtl_files:
            continue
        unit = unit_of(fields.get("h", ""))
        if unit is None:
            unattributed[fields.get("h", "")] += 1
            continue
        if int(fields.get("l", 0)) in skipped[name]:
            continue
        design.append((unit, name, fields, count))
    for hierarchy, number in sorted(unattributed.items()):
        failures.add(f"{number} points under {hierarchy} belong to no unit")
    if files and not design:
        failures.add(f"no line or branch point of {args.rtl} in {merged}")

    # Branches are the arms of every decision: every point of type branch (if and else, the
    # two arms of ?:) and every line point that Verilator files for a case item or an arm of
    # an if-else-if chain. Lines are the source lines in a point's line set.
    for index, (unit, name, fields, count) in enumerate(design):
        if fields["t"] == "branch" or fields.get("o") != "block":
            key = (unit, name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
        for number in line_set(fields.get("S", "")):
            if number not in skipped[name]:
                lines[(unit, name, number)].append(index)

    # Exclusions
    excluded_points = set()
    excluded_lines = {}
    excluded_branches = {}
    excluded_covers = {}
    for number, (kind, where, reason) in read_table(args.exclusions,
                                                     ["kind", "where", "reason"], failures):
        place = f"{args.exclusions}:{number}"
        if kind == "point":
            excluded_covers[where] = reason
            continue
        file_name, _, line_text = where.rpartition(":")
        if kind not in ("line", "branch") or not line_text.isdigit():
            failures.add(f"{place}: expected kind line, branch or point and file:line")
            continue
        file_name, line_number = os.path.basename(file_name), int(line_text)
        if kind == "line":
            keys = [key for key in lines if key[1:] == (file_name, line_number)]
            excluded_lines.update((key, reason) for key in keys)
        else:
            keys = [key for key in branches if key[1:3] == (file_name, line_number)]
            excluded_branches.update((key, reason) for key in keys)
            excluded_points.update(index for index, (_, name, fields, _) in enumerate(design)
                                   if (name, int(fields["l"])) == (file_name, line_number)
                                   and (fields["t"] == "branch" or fields.get("o") != "block"))
        if not keys:
            failures.add(f"{place}: {kind} exclusion {where} matches nothing")

    # A line counts when some point that is not excluded covers it, and is hit when one of
    # those points is
    counted_lines = {}
    for key, indices in lines.items():
        kept = [index for index in indices if index not in excluded_points]
        if kept and key not in excluded_lines:
            counted_lines[key] = any(design[index][3] > 0 for index in kept)
    counted_branches = {key: count > 0 for key, count in branches.items()
                        if key not in excluded_branches}

    # Figures of the block and each unit
    names = [BLOCK] + [unit for unit, _, _ in UNITS]
    known = {}
    for item in args.known_short:
        unit, _, reason = item.partition("=")
        if unit not in names:
            failures.add(f"COVERAGE_KNOWN_SHORT names {unit}, which is not a unit")
        known[unit] = reason.strip() or "no reason given"

    def figures(unit):
        line_hits = [hit for key, hit in counted_lines.items() if unit in (BLOCK, key[0])]
        branch_hits = [hit for key, hit in counted_branches.items() if unit in (BLOCK, key[0])]
        return sum(line_hits), len(line_hits), sum(branch_hits), len(branch_hits)

    table = [f"{'unit':<9} {'lines':>13} {'%':>7} {'branches':>13} {'%':>7}  verdict"]
    for unit in names:
        line_hit, line_total, branch_hit, branch_total = figures(unit)
        short = (line_total == 0 or branch_total == 0
                 or 100 * line_hit < args.target * line_total
                 or 100 * branch_hit < args.target * branch_total)
        verdict = ("KNOWN" if unit in known else "FAIL") if short else "PASS"
        table.append(f"{unit:<9} {f'{line_hit}/{line_total}':>13} "
                     f"{percent(line_hit, line_total):6.1f}% "
                     f"{f'{branch_hit}/{branch_total}':>13} "
                     f"{percent(branch_hit, branch_total):6.1f}%  {verdict}")

    # Cover points of the test plan, per build where the plan names builds
    build_patterns = [item.split("=", 1) for item in args.build_of.split()]
    cover_hits = collections.defaultdict(lambda: collections.Counter())
    cover_seen = set()
    for test, path in files.items():
        build = next((b for pattern, b in build_patterns
                      if fnmatch.fnmatchcase(test, pattern.replace("%", "*"))), None)
        for fields, count in read_data(path, failures, {"user", "covergroup"}):
            names_of_point = {fields.get("h", "")}
            if fields["t"] == "user":
                names_of_point.add(fields.get("o", ""))
            for name in names_of_point:
                cover_seen.add(name)
                cover_hits[name]["any"] += count
                if build is not None:
                    cover_hits[name][build] += count
    plan = read_table(args.cover_points, ["name", "builds", "description"], failures)
    known_missed = {}
    for item in args.known_missed:
        name, _, reason = item.partition("=")
        if name not in {row[1][0] for row in plan}:
            failures.add(f"COVERAGE_KNOWN_MISSED names {name}, which is not a planned point")
        known_missed[name] = reason.strip() or "no reason given"
    cover_lines = []
    planned = set()
    for number, (name, builds, _) in plan:
        planned.add(name)
        wanted = ["any"] if builds == "any" else builds.split()
        if not all(build in ("any", "0", "1", "2") for build in wanted):
            failures.add(f"{args.cover_points}:{number}: builds must be 'any' or of 0, 1, 2")
            continue
        # A covergroup's coverpoint or cross stands for every bin below it
        bins = [seen for seen in cover_seen if seen == name or seen.startswith(name + ".")]
        if name in excluded_covers:
            cover_lines.append(f"cover {name}: excluded, {excluded_covers[name]}")
            continue
        if not bins:
            failures.add(f"cover point {name} is not in the coverage database")
            continue
        for build in wanted:
            missed = [seen for seen in bins if cover_hits[seen][build] == 0]
            where = "any build" if build == "any" else f"build {build}"
            hits = sum(cover_hits[seen][build] for seen in bins)
            if missed and name in known_missed:
                print(f"KNOWN MISSED cover point {name} in {where}: {known_missed[name]} "
                      f"(COVERAGE_KNOWN_MISSED, not counted)")
            elif missed:
                bins_missed = f" ({' '.join(sorted(missed))})" if missed != [name] else ""
                failures.add(f"cover point {name} missed in {where}{bins_missed}")
            elif name in known_missed:
                print(f"cover point {name} is hit although listed in COVERAGE_KNOWN_MISSED: "
                      f"take it off the list")
            cover_lines.append(f"cover {name}: {where} {hits} hits"
                               + ((", KNOWN MISSED" if name in known_missed else ", MISSED")
                                  if missed else ""))
    for name in excluded_covers:
        if name not in planned:
            failures.add(f"{args.exclusions}: point exclusion {name} is not in "
                         f"{args.cover_points}")

    # Report, then the verdict from the report as written
    report_path = os.path.join(out, "report.txt")
    os.makedirs(out, exist_ok=True)
    with open(report_path, "w") as report:
        report.write(f"Line and branch coverage of {args.rtl}/ over {len(files)} of "
                     f"{len(args.tests)} tests, target {args.target:g}%\n\n")
        report.write("\n".join(table) + "\n\n")
        for unit, reason in known.items():
            report.write(f"known shortfall {unit}: {reason}\n")
        report.write(f"{len(excluded_lines)} lines and {len(excluded_branches)} branches "
                     f"excluded by {args.exclusions}, lines under `ifndef SYNTHESIS left out\n")
        report.write("\n".join(cover_lines) + "\n")
        unplanned = sorted(seen for seen in cover_seen if "." not in seen
                           and seen not in planned)
        if unplanned:
            report.write(f"{len(unplanned)} cover points not in {args.cover_points}: "
                         f"{' '.join(unplanned)}\n")
    rows = {}
    for text in open(report_path):
        match = ROW.match(text.rstrip("\n"))
        if match:
            rows[match.group(1)] = match
    for unit in names:
        row = rows.get(unit)
        if row is None:
            failures.add(f"no report line for {unit}")
        elif row.group(8) == "FAIL":
            failures.add(f"{unit} below {args.target:g}%: lines {row.group(4)}%, "
                         f"branches {row.group(7)}%")
        elif row.group(8) == "KNOWN":
            print(f"KNOWN SHORTFALL {unit}: lines {row.group(4)}%, branches {row.group(7)}%, "
                  f"{known[unit]} (COVERAGE_KNOWN_SHORT, not counted)")
        elif unit in known:
            print(f"{unit} meets the target although listed in COVERAGE_KNOWN_SHORT: take it "
                  f"off the list")

    # Holes of each unit, by module first
    sources = {}

    def text_of(name, number):
        if name not in sources:
            sources[name] = open(os.path.join(args.rtl, name), errors="replace").read().split("\n")
        return sources[name][number - 1].strip() if number <= len(sources[name]) else ""

    for unit, title, _ in UNITS + [(TOP, "top level glue", [])]:
        missed_lines = sorted(key[1:] for key, hit in counted_lines.items()
                              if key[0] == unit and not hit)
        missed_branches = sorted(key[1:] for key, hit in counted_branches.items()
                                 if key[0] == unit and not hit)
        per_file = collections.Counter(name for name, _ in missed_lines)
        per_file_branches = collections.Counter(key[0] for key in missed_branches)
        with open(os.path.join(out, f"holes_{unit}.txt"), "w") as holes:
            holes.write(f"Uncovered lines and branches of the {title}\n\n")
            for name in sorted(set(per_file) | set(per_file_branches)):
                holes.write(f"{name:<28} {per_file[name]:5} lines {per_file_branches[name]:5} "
                            f"branches\n")
            holes.write("\nlines\n")
            for name, number in missed_lines:
                holes.write(f"{args.rtl}/{name}:{number}\t{text_of(name, number)}\n")
            holes.write("\nbranches\n")
            for name, number, _, comment in missed_branches:
                holes.write(f"{args.rtl}/{name}:{number}\t{comment}\t{text_of(name, number)}\n")

    print(open(report_path).read(), end="")
    print(f"coverage: database {merged}, annotated sources {os.path.join(out, 'annotated')}, "
          f"holes in {os.path.join(out, 'holes_<unit>.txt')}, "
          f"{time.monotonic() - start:.0f} s")
    if failures.lines:
        print(f"coverage: FAILED, {len(failures.lines)} problems")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
