#!/usr/bin/env python3
"""Runs the mutants of mutants.tsv: each row is applied to its own copy of rtl/ under the
build folder (never to the product RTL) and the row's make target is run against the copy
with RTL=<copy> BUILD=<folder of the row>.

Verdicts:
  killed       the target failed (a failing check, an assertion or a cycle watchdog)
  survived     the target passed with the mutant in place
  build-error  the mutated RTL does not elaborate in slang, or build-<name> failed
  timeout      the target ran past --timeout seconds of wall clock
  stale        the row's old text is no longer in the file (redraw or fix the row)
  baseline     the target fails on the unmutated RTL, so the row proves nothing
Only killed counts as killed. The run exits nonzero if any other row has no waiver, except a
survivor listed in the known-survivors file, which is printed as such and must be in the
known-issues list until a test kills it.
"""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time

COLUMNS = ["id", "file", "line", "category", "old", "new", "target", "operator", "waiver"]
REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def read_table(path):
    rows = []
    for number, text in enumerate(open(path).read().split("\n"), 1):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) < 7:
            sys.exit(f"run_mutants: {path}:{number}: a row needs at least 7 columns")
        row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
        rows.append(row)
    return rows


def run_cmd(cmd, log, timeout, cwd=REPO):
    """Runs cmd in a process group of its own; returns its exit code or None on time-out."""
    log.write(f"$ {' '.join(shlex.quote(c) for c in cmd)}\n")
    log.flush()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        return proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        log.write(f"\n[run_mutants] killed after {timeout} s of wall clock\n")
        return None


def has_target(make, target):
    probe = subprocess.run(shlex.split(make) + ["-n", target], cwd=REPO, capture_output=True,
                           text=True, stdin=subprocess.DEVNULL)
    return probe.returncode == 0


def apply_row(row, rtl, copy):
    """Copies rtl/ to copy and applies the row there. Returns (ok, message)."""
    rel = os.path.relpath(os.path.join(REPO, row["file"]), os.path.join(REPO, rtl))
    if rel.startswith(".."):
        return False, f"{row['file']} is not under {rtl}/"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(REPO, rtl), copy)
    target = os.path.join(copy, rel)
    if not os.path.exists(target):
        return False, f"no file {row['file']}"
    lines = open(target).read().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"].strip()):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if len(matches) != 1:
            return False, f"old text found {len(matches)} times in {row['file']}"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    if lines[index].strip() == row["old"].strip():
        return False, "new text equals old text"
    with open(target, "w") as out:
        out.write("\n".join(lines))
    return True, f"line {index + 1}"


def slang_check(args, copy, log):
    cmd = [args.slang, "--top", "bmb_lint_top", "-Wnone", "-F", os.path.join(copy, "bmb_tcspc.f"),
           "-F", "dv/models/models.f", "dv/lint/bmb_lint_top.sv"]
    return run_cmd(cmd, log, args.timeout)


def make_cmd(args, target, copy, build, jobs_per_row):
    return shlex.split(args.make) + ["--no-print-directory", target, f"RTL={copy}",
                                     f"BUILD={build}", f"NPROC={jobs_per_row}"]


def run_row(args, row, baseline_ok, jobs_per_row):
    folder = os.path.abspath(os.path.join(args.build, row["id"]))
    os.makedirs(folder, exist_ok=True)
    copy = os.path.join(folder, "rtl")
    build = os.path.join(folder, "build")
    os.makedirs(build, exist_ok=True)
    start = time.monotonic()
    with open(os.path.join(folder, "run.log"), "w") as log:
        if not baseline_ok.get(row["target"], True):
            return row, "baseline", 0.0
        ok, message = apply_row(row, args.rtl, copy)
        log.write(f"[run_mutants] {row['id']}: {message}\n")
        if not ok:
            return row, "stale", 0.0
        if slang_check(args, copy, log) != 0:
            return row, "build-error", time.monotonic() - start
        build_target = "build-" + row["target"][len("test-"):] if row["target"].startswith("test-") else None
        if build_target and has_target(args.make, build_target):
            code = run_cmd(make_cmd(args, build_target, copy, build, jobs_per_row), log, args.timeout)
            if code is None:
                return row, "timeout", time.monotonic() - start
            if code != 0:
                return row, "build-error", time.monotonic() - start
        code = run_cmd(make_cmd(args, row["target"], copy, build, jobs_per_row), log, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return row, "timeout", seconds
    return row, ("killed" if code != 0 else "survived"), seconds


def run_baseline(args, target, jobs_per_row):
    """The target on an unmutated copy must pass, or its rows prove nothing."""
    folder = os.path.abspath(os.path.join(args.build, "baseline-" + target))
    os.makedirs(folder, exist_ok=True)
    copy = os.path.join(folder, "rtl")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(REPO, args.rtl), copy)
    os.makedirs(os.path.join(folder, "build"), exist_ok=True)
    with open(os.path.join(folder, "run.log"), "w") as log:
        code = run_cmd(make_cmd(args, target, copy, os.path.join(folder, "build"), jobs_per_row),
                       log, args.timeout)
    return target, code == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900, help="wall clock seconds per step")
    parser.add_argument("--make", default="make")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--known", default="dv/mutants/known_survivors.tsv",
                        help="survivors still waiting for a test: id and reason per line")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the check that each target passes unmutated")
    args = parser.parse_args()
    os.chdir(REPO)

    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"mutants: {args.table} has no rows to run")
        print("mutants: 0 killed, 0 not killed")
        return 0
    jobs = max(1, args.jobs)
    jobs_per_row = max(1, (os.cpu_count() or 2) // jobs)

    baseline_ok = {}
    targets = sorted({row["target"] for row in rows})
    if not args.no_baseline:
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            for target, ok in pool.map(lambda t: run_baseline(args, t, jobs_per_row), targets):
                baseline_ok[target] = ok
                note = "passes" if ok else f"FAILS unmutated, log {args.build}/baseline-{target}/run.log"
                print(f"baseline {target}: {note}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_row, args, row, baseline_ok, jobs_per_row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            results.append((row, verdict, seconds))
            print(f"{row['id']} {verdict} in {seconds:.0f} s ({row['file']}:{row['line']})", flush=True)

    results.sort(key=lambda item: item[0]["id"])
    print()
    print(f"{'id':<6} {'verdict':<12} {'category':<8} {'target':<16} {'where':<30} change / waiver")
    known = {}
    if args.known and os.path.exists(args.known):
        for line in open(args.known):
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.rstrip("\n").partition("\t")
                known[key.strip()] = reason.strip()
    bad = []
    known_hit = []
    for row, verdict, _ in results:
        where = f"{os.path.basename(row['file'])}:{row['line']}"
        print(f"{row['id']:<6} {verdict:<12} {row['category']:<8} {row['target']:<16} {where:<30} "
              f"{row['old'].strip()}  =>  {row['new'].strip()}")
        if verdict != "killed":
            if row["waiver"].strip():
                print(f"{'':<6} waived: {row['waiver'].strip()}")
            elif row["id"] in known and verdict == "survived":
                print(f"{'':<6} KNOWN SURVIVOR, needs a test: {known[row['id']]}")
                known_hit.append(row["id"])
            else:
                bad.append(row["id"])
        elif row["id"] in known:
            print(f"{'':<6} killed now: take it off {args.known}")
    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print()
    print("mutants: " + ", ".join(f"{counts[v]} {v}" for v in sorted(counts)))
    for category in ("control", "data"):
        cat = [v for r, v, _ in results if r["category"] == category]
        if cat:
            print(f"mutants: {category}: {cat.count('killed')} of {len(cat)} killed")
    if known_hit:
        print(f"mutants: known survivors, listed in {args.known} and the known issues: "
              f"{' '.join(known_hit)}")
    if bad:
        print(f"mutants: not killed and not waived: {' '.join(bad)} (logs in {args.build}/<id>/run.log)")
        return 1
    print("mutants: every row killed or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
