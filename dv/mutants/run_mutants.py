#!/usr/bin/env python3
"""Runs the deliberate test bugs of the --table files in one pool: the drawn rows of
mutants.tsv and the faults of reported.tsv, which were found outside the draw. Each row is
applied to its own copy of rtl/ in a tree of its own under the build folder (never to the
product RTL), where the rest of the repository is linked. The copy is compiled once through
the build-<name> target of each of the row's targets, then the targets run against it, with
make started in the tree and
RTL=rtl BUILD=build MUTANT=1. Rows run side by side, up to --jobs at a time, longest first
by the measured seconds per target in --durations. Every target must pass on the unmutated
sources, either in the make test run whose results file (--test-results) carries the hash of
the sources now (--inputs-hash) or in a baseline run here. With --wait-while the rows start
beside that make test and the baselines are taken once it has ended.

The target column names one make target, or several separated by spaces when the row needs
all of them to be caught. The row is killed when any of them fails. A target may be one run
of a test (accum-run-0): --part-of names the test it belongs to,
whose pass in make test counts for it, and the Makefile gives it a build-<name> target.

Verdicts:
  killed       a target failed (a failing check, an assertion or the cycle watchdog)
  survived     every target passed with the mutant in place
  build-error  the mutated RTL does not elaborate in slang, or a build-<name> failed
  timeout      a step ran past --timeout seconds of wall clock
  stale        the row's old text is no longer in the file (redraw or fix the row)
  baseline     a target fails on the unmutated RTL, so the row proves nothing
Only killed counts as killed. A surviving row with a reason in its waiver column is proved
equivalent when dv/mutants/proofs/ holds a proof for it and its waiver does not say "by
argument" (make mutant-proofs runs the proofs, this script does not), and waived by argument
otherwise. At most two rows of mutants.tsv may be waived by argument. A surviving row without
a waiver is a known survivor when it is listed in the known-survivors file. The run exits
nonzero when any other row is left: an unlisted survivor, a build error, a time-out, a stale
row or a failing baseline.
"""

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

COLUMNS = ["id", "file", "line", "category", "old", "new", "target", "operator", "waiver"]
REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# The durations table has the format of the test runner's
sys.path.insert(0, os.path.join(REPO, "dv", "tests"))
from run_tests import read_durations  # noqa: E402
PROOFS = os.path.join("dv", "mutants", "proofs")
TREE_LINKS = ("Makefile", "dv", "sw")
PAUSE = ""
PROOF_KINDS = (".eqy", ".sby", ".ys")
ARGUED_LIMIT = 2
DRAWN_TABLE = "mutants.tsv"


def proofs_of(row_id):
    """The row's proof configurations, <id>.<kind> or <id>-<build or part>.<kind>."""
    found = []
    for kind in PROOF_KINDS:
        for pattern in (row_id + kind, row_id + "-*" + kind):
            found += glob.glob(os.path.join(REPO, PROOFS, pattern))
    return sorted(os.path.relpath(path, REPO) for path in found)


def read_table(path):
    rows = []
    for number, text in enumerate(open(path).read().split("\n"), 1):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) < 7:
            sys.exit(f"run_mutants: {path}:{number}: a row needs at least 7 columns")
        row = dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields))))
        row["targets"] = row["target"].split()
        row["table"] = os.path.basename(path)
        if not row["targets"]:
            sys.exit(f"run_mutants: {path}:{number}: the row names no target")
        rows.append(row)
    return rows


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.rstrip("\n").partition("\t")
                known[key.strip()] = reason.strip()
    return known


# A make that calls this script passes its flags down (-n, -k, its job server); the rows'
# makes must not inherit them
CHILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}


def ccache_env(args):
    """Environment of the rows' compiles with ccache, or of plain compiles without --ccache.
    The base folder turns the trees' absolute paths into relative ones, and the sloppiness
    lets the precompiled headers that Verilator makes and the fresh headers hit."""
    if not args.ccache:
        return {}
    return {"OBJCACHE": "ccache", "CCACHE_DIR": os.path.abspath(args.ccache),
            "CCACHE_BASEDIR": os.path.abspath(args.build), "CCACHE_MAXSIZE": "8G",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


def run_cmd(cmd, log, timeout, cwd=REPO, env=None, cpu=None):
    """Runs cmd in a process group of its own; returns its exit code or None on time-out.
    The CPU seconds of cmd and of every process it waited for are added to cpu[0].
    The group stays in our session: a new session gets a scheduler autogroup of its own, and
    the autogroups share the CPU equally whatever their nice values, so a niced row would
    take as much as the whole test stage."""
    log.write(f"$ {' '.join(shlex.quote(c) for c in cmd)}\n")
    log.flush()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL, process_group=0,
                            env={**CHILD_ENV, **(env or {})})
    # Beside make test the rows run at the lowest priority and may hardly run at all, so the
    # time-out counts only the wall clock after make test (PAUSE, the --wait-while file)
    charged = 0.0
    last = time.monotonic()
    while True:
        code = reap(proc, cpu)
        if code is not None:
            return code
        time.sleep(1)
        now = time.monotonic()
        if not (PAUSE and os.path.exists(PAUSE)):
            charged += now - last
        last = now
        if charged > timeout:
            os.killpg(proc.pid, signal.SIGKILL)
            while reap(proc, cpu) is None:
                time.sleep(0.2)
            log.write(f"\n[run_mutants] stopped after {timeout:.0f} s of wall clock\n")
            return None


def reap(proc, cpu):
    """Exit code of proc once it has ended, else None; its rusage goes into cpu[0]."""
    pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
    if pid == 0:
        return None
    if cpu is not None:
        cpu[0] += usage.ru_utime + usage.ru_stime
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode


def has_target(make, target):
    probe = subprocess.run(shlex.split(make) + ["-n", target], cwd=REPO, capture_output=True,
                           text=True, stdin=subprocess.DEVNULL, env=CHILD_ENV)
    return probe.returncode == 0


def build_target(make, target):
    name = "build-" + (target[len("test-"):] if target.startswith("test-") else target)
    return name if has_target(make, name) else None


def make_tree(folder, rtl):
    """A tree of the repository in folder/tree with its own copy of rtl/ and links to the rest.
    Every row builds from such a tree with RTL=rtl, so the generated C++ names the same paths
    in every row and ccache can share all but the mutated code."""
    tree = os.path.join(folder, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for name in TREE_LINKS:
        os.symlink(os.path.join(REPO, name), os.path.join(tree, name))
    shutil.copytree(os.path.join(REPO, rtl), os.path.join(tree, "rtl"))
    return tree


def apply_row(row, rtl, copy):
    """Applies the row to copy, a copy of rtl/. Returns (ok, message)."""
    rel = os.path.relpath(os.path.join(REPO, row["file"]), os.path.join(REPO, rtl))
    if rel.startswith(".."):
        return False, f"{row['file']} is not under {rtl}/"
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


def slang_check(args, copy, log, cpu=None):
    cmd = [args.slang, "--top", "bmb_lint_top", "-Wnone", "-F", os.path.join(copy, "bmb_tcspc.f"),
           "-F", "dv/models/models.f", "dv/lint/bmb_lint_top.sv"]
    return run_cmd(cmd, log, args.timeout, cpu=cpu)


def make_cmd(args, target, cores, only=()):
    """The make command of a target, run from a tree (make_tree)."""
    # No known failure is excused in a mutation run, so any failing check kills
    cmd = shlex.split(args.make) + ["--no-print-directory", target, "RTL=rtl", "BUILD=build",
                                    f"NPROC={cores}", "MUTANT=1", "TB_TOP_KNOWN_FAIL="]
    # Verilator joins the generated files into one per compile job, and a joined file holding
    # the mutated code misses the cache whole, so the rows with ccache keep every file apart
    if args.ccache:
        cmd += [f"VERILATOR={args.verilator} --output-groups {args.groups}",
                f"TB_TOP_JOIN={args.groups}"]
    if only:
        cmd.append("TB_TOP_ONLY=" + " ".join(only))
    return cmd


def top_tests(targets):
    """Names in run_test of the top-level targets. Every top-level row compiles the tests of
    all top-level targets in the table, so that the rows build the same simulator apart from
    the mutated code and share its objects through ccache. A test name never holds a hyphen,
    so test-top-<test>-<run> names a run of <test>."""
    names = set()
    for target in targets:
        if target.startswith("test-top-"):
            name = target[len("test-top-"):]
            for build in ("small-", "wide-"):
                if name.startswith(build):
                    name = name[len(build):]
            names.add(name.split("-")[0])
    return sorted(names)


def read_part_of(text):
    """Pattern=test pairs: a target matching the pattern is one run of the test."""
    pairs = []
    for item in text.split():
        pattern, _, test = item.partition("=")
        if not test:
            sys.exit(f"run_mutants: --part-of needs PATTERN=TEST, not {item}")
        pairs.append((pattern, test))
    return pairs


class Outcome:
    def __init__(self, row, verdict, build_seconds=0.0, test_seconds=0.0, note="", cpu=0.0):
        self.row = row
        self.verdict = verdict
        self.build_seconds = build_seconds
        self.test_seconds = test_seconds
        self.note = note
        self.cpu = cpu


def share_key(row):
    """Rows with the same key compile the same simulators apart from their mutation."""
    keys = set()
    for target in row["targets"]:
        if target.startswith("test-top-small-"):
            keys.add("top-1")
        elif target.startswith("test-top-wide-"):
            keys.add("top-2")
        elif target.startswith("test-top-"):
            keys.add("top-0")
        else:
            keys.add(target)
    return " ".join(sorted(keys))


def run_row(args, row, baseline_ok, builds, cores, built, only):
    cpu = [0.0]
    out = row_steps(args, row, baseline_ok, builds, cores, built, only, cpu)
    out.cpu = cpu[0]
    return out


def row_steps(args, row, baseline_ok, builds, cores, built, only, cpu):
    if not any(target.startswith("test-top-") for target in row["targets"]):
        only = ()
    folder = os.path.abspath(os.path.join(args.build, row["id"]))
    os.makedirs(folder, exist_ok=True)
    env = ccache_env(args)
    with open(os.path.join(folder, "run.log"), "w") as log:
        failing = [t for t in row["targets"] if not baseline_ok.get(t, True)]
        if failing:
            return Outcome(row, "baseline", note=" ".join(failing))
        tree = make_tree(folder, args.rtl)
        copy = os.path.join(tree, "rtl")
        ok, message = apply_row(row, args.rtl, copy)
        log.write(f"[run_mutants] {row['id']}: {message}\n")
        if not ok:
            return Outcome(row, "stale", note=message)

        # Compile once, every build the targets need
        start = time.monotonic()
        if slang_check(args, copy, log, cpu) != 0:
            return Outcome(row, "build-error", time.monotonic() - start, note="slang")
        for name in sorted({builds[t] for t in row["targets"] if builds[t]}):
            code = run_cmd(make_cmd(args, name, cores, only), log, args.timeout, tree, env, cpu)
            if code is None:
                return Outcome(row, "timeout", time.monotonic() - start, note=name)
            if code != 0:
                return Outcome(row, "build-error", time.monotonic() - start, note=name)
        build_seconds = time.monotonic() - start
        built(row)

        # The targets in turn; the first failure kills
        start = time.monotonic()
        for target in row["targets"]:
            code = run_cmd(make_cmd(args, target, cores, only), log, args.timeout, tree, env,
                           cpu)
            if code is None:
                return Outcome(row, "timeout", build_seconds, time.monotonic() - start, target)
            if code != 0:
                return Outcome(row, "killed", build_seconds, time.monotonic() - start, target)
    return Outcome(row, "survived", build_seconds, time.monotonic() - start)


def run_baselines(args, targets, builds, jobs, cores, only):
    """Every target on one unmutated copy must pass, or its rows prove nothing. The targets
    share one build folder, so each simulator is compiled once, the top-level one with the
    rows' tests alone, so that it is the rows' simulator and fills the cache for them."""
    folder = os.path.abspath(os.path.join(args.build, "baseline"))
    shutil.rmtree(folder, ignore_errors=True)
    tree = make_tree(folder, args.rtl)
    env = ccache_env(args)
    logs = os.path.join(folder, "logs")
    os.makedirs(logs)

    # Builds first, one at a time, so parallel targets never wait on one another's compile
    with open(os.path.join(logs, "builds.log"), "w") as log:
        for name in sorted({builds[t] for t in targets if builds[t]}):
            if run_cmd(make_cmd(args, name, max(cores, 1) * max(jobs, 1), top_only(name, only)),
                       log, args.timeout, tree, env) != 0:
                print(f"baseline: {name} does not build, log {log.name}", flush=True)

    def one(target):
        with open(os.path.join(logs, f"{target}.log"), "w") as log:
            return target, run_cmd(make_cmd(args, target, cores, top_only(target, only)), log,
                                   args.timeout, tree, env) == 0

    result = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for target, ok in pool.map(one, targets):
            result[target] = ok
            note = "passes" if ok else f"FAILS unmutated, log {logs}/{target}.log"
            print(f"baseline {target}: {note}", flush=True)
    return result


def top_only(target, only):
    return only if target.startswith(("test-top-", "build-top-")) else ()


def baselines(args, targets, builds, jobs, cores, only):
    """Verdicts of the targets on the unmutated sources: from make test where it passed them
    on the same sources, from a run here otherwise."""
    start = time.monotonic()
    result = passed_in_tests(args.test_results, args.inputs_hash, targets,
                             read_part_of(args.part_of))
    for target in sorted(result):
        print(f"baseline {target}: passed in make test on the same sources "
              f"({args.test_results})", flush=True)
    remaining = [t for t in targets if t not in result]
    if remaining:
        result.update(run_baselines(args, remaining, builds, jobs, cores, only))
    print(f"baseline: {len(remaining)} of {len(targets)} targets run, "
          f"{time.monotonic() - start:.0f} s", flush=True)
    return result


def wait_for_tests(path):
    """Waits while path exists, which .ci/run keeps while make test runs beside the rows."""
    start = time.monotonic()
    if os.path.exists(path):
        print(f"baseline: waiting for make test to end ({path})", flush=True)
    while os.path.exists(path):
        time.sleep(5)
    return time.monotonic() - start


def free_megabytes():
    for line in open("/proc/meminfo"):
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) // 1024
    return 0


class RowQueue:
    """Hands out the rows in order. With ccache, a row waits until a row that compiles the
    same simulators (share_key) has been built, so that it finds that build's objects in the
    cache, and the other rows go ahead meanwhile."""

    def __init__(self, rows, shared):
        self.pending = list(rows)
        self.shared = shared
        self.started = set()
        self.built = set()
        self.ready = threading.Condition()

    def take(self):
        with self.ready:
            while self.pending:
                for row in self.pending:
                    key = share_key(row)
                    if not self.shared or key in self.built or key not in self.started:
                        self.pending.remove(row)
                        self.started.add(key)
                        return row
                self.ready.wait()
            return None

    def mark_built(self, row):
        with self.ready:
            self.built.add(share_key(row))
            self.ready.notify_all()


class MemoryGate:
    """Holds back the start of a row until the machine has memory for it. A compile reaches
    its peak some seconds after it starts, so every row started in the last minute counts
    as taking its share already. With no row running the next one always starts."""

    def __init__(self, reserve_mb, row_mb):
        self.reserve_mb = reserve_mb
        self.row_mb = row_mb
        self.starts = []
        self.running = 0
        self.lock = threading.Lock()

    def enter(self):
        while True:
            with self.lock:
                now = time.monotonic()
                self.starts = [t for t in self.starts if now - t < 60]
                free = free_megabytes() - self.row_mb * len(self.starts)
                if self.reserve_mb <= 0 or self.running == 0 or free >= self.reserve_mb:
                    self.starts.append(now)
                    self.running += 1
                    return
            time.sleep(2)

    def leave(self):
        with self.lock:
            self.running -= 1


def passed_in_tests(path, inputs_hash, targets, part_of=()):
    """Targets that passed in a make test run on the same sources, from its results file.
    Only a file whose inputs line matches the hash of the sources now counts, and a known
    failure never does. A run of a test (part_of) passed when the whole test passed, because
    make stops a test at its first failing run."""
    if not path or not inputs_hash or not os.path.exists(path):
        return {}
    lines = open(path).read().split("\n")
    if not lines or lines[0].strip() != f"# inputs {inputs_hash}":
        return {}
    whole = {}
    for target in targets:
        whole[target] = target
        for pattern, test in part_of:
            if fnmatch.fnmatchcase(target, pattern):
                whole[target] = test
                break
    passed = {}
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) == 2 and fields[1] == "PASS":
            for target, test in whole.items():
                if test == fields[0]:
                    passed[target] = True
    return passed


def write_durations(path, outcomes, jobs, cores):
    """CPU seconds of each target, the most of its killed or surviving rows."""
    seconds = {}
    for out in outcomes:
        if out.verdict in ("killed", "survived") and len(out.row["targets"]) == 1:
            target = out.row["targets"][0]
            seconds[target] = max(seconds.get(target, 0.0), out.cpu)
    with open(path, "w") as table:
        table.write(f"# CPU seconds of slang, compile and test of a row, by target, the most of "
                    f"its rows, {jobs} rows at a time\n# with {cores} cores each, written by "
                    "dv/mutants/run_mutants.py --record. make mutants starts\n# the longest "
                    "rows first; nothing else depends on these figures.\n")
        for target, value in sorted(seconds.items(), key=lambda item: (-round(item[1]), item[0])):
            table.write(f"{target}\t{value:.0f}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", action="append",
                        help="a table of rows; give it again for more tables "
                             "(default: dv/mutants/mutants.tsv)")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--cores", type=int, default=len(os.sched_getaffinity(0)),
                        help="cores to use in all (default: those this process may run on)")
    parser.add_argument("--jobs", type=int, default=0, help="rows at a time (default: --cores)")
    parser.add_argument("--timeout", type=float, default=900, help="wall clock seconds per step")
    parser.add_argument("--make", default="make")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--ids", nargs="*", help="run only these rows (spaces or commas)")
    parser.add_argument("--known", default="dv/mutants/known_survivors.tsv",
                        help="survivors still waiting for a test: id and reason per line")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the check that each target passes unmutated")
    parser.add_argument("--test-results", default="",
                        help="results of make test; targets that passed there on the same "
                             "sources need no baseline run")
    parser.add_argument("--inputs-hash", default="", help="hash of the sources now")
    parser.add_argument("--part-of", default="",
                        help="PATTERN=TEST pairs: targets that are single runs of a make test "
                             "target")
    parser.add_argument("--durations", default="dv/mutants/durations.tsv",
                        help="measured seconds per target, for the order of the rows only")
    parser.add_argument("--record", default="", help="write this run's durations here")
    parser.add_argument("--ccache", default="",
                        help="ccache folder of the rows' C++ compiles (none: no ccache)")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--groups", type=int, default=0,
                        help="joined C++ files of a row's build with --ccache (0: none)")
    parser.add_argument("--wait-while", default="",
                        help="make test runs beside the rows while this file exists: start the "
                             "rows at once and take the baselines once it is gone")
    parser.add_argument("--reserve-mb", type=int, default=4000,
                        help="start a row only while this much memory stays available")
    parser.add_argument("--row-mb", type=int, default=1500,
                        help="memory counted for each row started in the last minute")
    args = parser.parse_args()
    os.chdir(REPO)
    global PAUSE
    PAUSE = os.path.abspath(args.wait_while) if args.wait_while else ""
    run_start = time.monotonic()

    tables = args.table or ["dv/mutants/mutants.tsv"]
    rows = [row for table in tables for row in read_table(table)]
    doubled = sorted(i for i, n in collections.Counter(row["id"] for row in rows).items() if n > 1)
    if doubled:
        sys.exit(f"run_mutants: rows {' '.join(doubled)} are in more than one table")
    only = top_tests({t for row in rows for t in row["targets"]})
    if args.ids:
        wanted = {i for item in args.ids for i in item.split(",") if i}
        missing = sorted(wanted - {row["id"] for row in rows})
        if missing:
            sys.exit(f"run_mutants: no rows {' '.join(missing)} in {' '.join(tables)}")
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print(f"mutants: {' '.join(tables)} have no rows to run")
        return 1
    cores = max(1, args.cores)
    jobs = max(1, args.jobs or cores)
    cores_per_row = max(1, cores // jobs)
    targets = sorted({t for row in rows for t in row["targets"]})
    builds = {t: build_target(args.make, t) for t in targets}
    print(f"mutants: {len(rows)} rows, {jobs} at a time, {cores_per_row} cores each", flush=True)

    if args.ccache and not shutil.which("ccache"):
        print("mutants: ccache is not on PATH, the rows compile without it", flush=True)
        args.ccache = ""
    if args.ccache:
        os.makedirs(args.ccache, exist_ok=True)
        subprocess.run(["ccache", "--zero-stats"], env={**CHILD_ENV, **ccache_env(args)},
                       stdout=subprocess.DEVNULL)

    # Beside make test the baselines wait for its verdicts, and until then no row counts
    baseline_ok = {}
    deferred = bool(args.wait_while) and not args.no_baseline
    if not args.no_baseline and not deferred:
        baseline_ok = baselines(args, targets, builds, jobs, cores_per_row, only)

    # Rows in the order of their measured cost, longest first, so the last ones are short
    durations = read_durations(args.durations, "run_mutants")
    cost = {row["id"]: sum(durations.get(t, float("inf")) for t in row["targets"])
            for row in rows}
    rows.sort(key=lambda row: -cost[row["id"]])
    unknown = sorted({t for row in rows for t in row["targets"] if t not in durations})
    if durations and unknown:
        print(f"mutants: no measured duration for {' '.join(unknown)}, their rows go first")

    outcomes = []
    queue = RowQueue(rows, bool(args.ccache))
    gate = MemoryGate(args.reserve_mb, args.row_mb)
    printing = threading.Lock()

    def worker():
        while (row := queue.take()) is not None:
            gate.enter()
            try:
                out = run_row(args, row, baseline_ok, builds, cores_per_row, queue.mark_built,
                              only)
            finally:
                gate.leave()
                queue.mark_built(row)
            note = f", {out.note}" if out.note else ""
            with printing:
                outcomes.append(out)
                print(f"{row['id']} {out.verdict} (build {out.build_seconds:.0f} s, test "
                      f"{out.test_seconds:.0f} s, cpu {out.cpu:.0f} s{note}) "
                      f"{row['file']}:{row['line']} {row['target']}", flush=True)

    rows_start = time.monotonic()
    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if len(outcomes) != len(rows):
        print(f"mutants: only {len(outcomes)} of {len(rows)} rows ended with a verdict")
        return 1
    rows_seconds = time.monotonic() - rows_start
    busy = sum(out.build_seconds + out.test_seconds for out in outcomes)
    print(f"mutants: rows took {rows_seconds:.0f} s, {busy:.0f} s of row time "
          f"({100 * busy / max(1.0, jobs * rows_seconds):.0f}% of the jobs' wall time), "
          f"cpu {sum(out.cpu for out in outcomes):.0f} s", flush=True)
    if args.ccache:
        stats = subprocess.run(["ccache", "--print-stats"], env={**CHILD_ENV, **ccache_env(args)},
                               capture_output=True, text=True).stdout.split("\n")
        counts = dict(line.split("\t", 1) for line in stats if "\t" in line)
        hits = sum(int(counts.get(key, 0)) for key in ("direct_cache_hit",
                                                        "preprocessed_cache_hit"))
        misses = int(counts.get("cache_miss", 0))
        print(f"mutants: ccache {hits} hits, {misses} misses ({args.ccache})", flush=True)

    if deferred:
        waited = wait_for_tests(args.wait_while)
        print(f"baseline: make test ended {waited:.0f} s after the last row", flush=True)
        baseline_ok = baselines(args, targets, builds, jobs, cores_per_row, only)
        for index, out in enumerate(outcomes):
            failing = [t for t in out.row["targets"] if not baseline_ok.get(t, False)]
            if failing:
                outcomes[index] = Outcome(out.row, "baseline", out.build_seconds,
                                          out.test_seconds, " ".join(failing))
                print(f"{out.row['id']} baseline (was {out.verdict}): {' '.join(failing)} "
                      "fails unmutated", flush=True)

    if args.record:
        write_durations(args.record, outcomes, jobs, cores_per_row)
        print(f"mutants: durations written to {args.record}")

    known = read_known(args.known)
    table_names = [os.path.basename(table) for table in tables]
    table_of = {out.row["id"]: out.row["table"] for out in outcomes}
    outcomes.sort(key=lambda out: out.row["id"])
    print()
    print(f"{'id':<6} {'verdict':<12} {'category':<8} {'target':<24} {'where':<26} change / waiver")
    groups = {"killed": [], "proved": [], "argued": [], "known": [], "survived": [],
              "build-error": [], "other": []}
    for out in outcomes:
        row = out.row
        where = f"{os.path.basename(row['file'])}:{row['line']}"
        print(f"{row['id']:<6} {out.verdict:<12} {row['category']:<8} {row['target']:<24} "
              f"{where:<26} {row['old'].strip()}  =>  {row['new'].strip()}")
        proofs = proofs_of(row["id"])
        if out.verdict == "killed":
            groups["killed"].append(row["id"])
            if row["id"] in known:
                print(f"{'':<6} killed now: take it off {args.known}")
            if row["waiver"].strip():
                print(f"{'':<6} killed although waived: take the waiver off")
        elif (out.verdict == "survived" and row["waiver"].strip() and proofs
              and "by argument" not in row["waiver"]):
            groups["proved"].append(row["id"])
            print(f"{'':<6} proved equivalent by {' '.join(proofs)} (make mutant-proofs): "
                  f"{row['waiver'].strip()}")
        elif out.verdict == "survived" and row["waiver"].strip():
            groups["argued"].append(row["id"])
            print(f"{'':<6} waived by argument: {row['waiver'].strip()}")
        elif out.verdict == "survived" and row["id"] in known:
            groups["known"].append(row["id"])
            print(f"{'':<6} KNOWN SURVIVOR, needs a test: {known[row['id']]}")
        elif out.verdict == "survived":
            groups["survived"].append(row["id"])
        elif out.verdict == "build-error":
            groups["build-error"].append(row["id"])
        else:
            groups["other"].append(row["id"])

    print()
    for category in ("control", "data"):
        verdicts = [out.verdict for out in outcomes if out.row["category"] == category]
        if verdicts:
            print(f"mutants: {category}: {verdicts.count('killed')} of {len(verdicts)} killed")
    for name, ids in (("proved equivalent", groups["proved"]),
                      ("waived by argument", groups["argued"]),
                      ("known survivors", groups["known"]), ("survived", groups["survived"]),
                      ("build errors", groups["build-error"]), ("other", groups["other"])):
        if ids:
            print(f"mutants: {name}: {' '.join(ids)}")
    failed = groups["survived"] + groups["build-error"] + groups["other"]
    drawn_argued = [i for i in groups["argued"] if table_of[i] == DRAWN_TABLE]
    if len(drawn_argued) > ARGUED_LIMIT:
        print(f"mutants: {len(drawn_argued)} rows of {DRAWN_TABLE} waived by argument, at most "
              f"{ARGUED_LIMIT} are allowed")
        failed = failed + drawn_argued
    if failed:
        print(f"mutants: logs in {args.build}/<id>/run.log")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {time.monotonic() - run_start:.0f} s wall clock, cpu "
          f"{usage.ru_utime + usage.ru_stime:.0f} s, largest process "
          f"{usage.ru_maxrss / 1024:.0f} MB")
    for table in [None] + (table_names if len(table_names) > 1 else []):
        def count(name):
            return sum(1 for i in groups[name] if table is None or table_of[i] == table)
        rows_in = sum(1 for out in outcomes if table is None or out.row["table"] == table)
        survived = count("known") + count("survived")
        print(f"mutants: {rows_in} rows{'' if table is None else ' of ' + table}: "
              f"{count('killed')} killed, {count('proved')} proved equivalent, "
              f"{count('argued')} waived by argument, {survived} survived ({count('known')} "
              f"known), {count('build-error')} build errors, {count('other')} other "
              "(time-out, stale or baseline)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
