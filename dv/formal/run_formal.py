#!/usr/bin/env python3
"""Runs every SymbiYosys proof under dv/formal (one folder per proof, <name>/<name>.sby), a
few at a time, and fails unless each one ends with every task passed. A failed, undecided,
crashed or timed-out proof fails the run, and so does a folder without its .sby file."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FORMAL = os.path.join(REPO, "dv", "formal")


def settings(path):
    """Mode and depth of each task, as written in the [options] section."""
    text = open(path).read()
    options = re.search(r"^\[options\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    modes = re.findall(r"^(?:\S+:\s*)?mode\s+(\S+)", options.group(1), re.M) if options else []
    depths = re.findall(r"^(?:\S+:\s*)?depth\s+(\d+)", options.group(1), re.M) if options else []
    return "/".join(modes) or "?", "/".join(depths) or "?"


def tasks(path):
    """Task names of the [tasks] section; an empty list for a configuration without tasks."""
    text = open(path).read()
    section = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    if not section:
        return []
    return [line.split()[0] for line in section.group(1).splitlines()
            if line.strip() and not line.lstrip().startswith("#")]


def prove(name, build, timeout, sby_jobs):
    config = os.path.join(FORMAL, name, name + ".sby")
    work = os.path.join(build, name)
    log_path = os.path.join(build, name + ".log")
    if not os.path.exists(config):
        return name, False, 0.0, f"{config} is missing"
    start = time.monotonic()
    # sby runs its solvers as children, so a time-out stops the whole process group
    with open(log_path, "w") as log:
        jobs = ["-j", str(sby_jobs)] if sby_jobs else []
        proc = subprocess.Popen(["sby", "-f", *jobs, "--prefix", work, config],
                                cwd=os.path.dirname(config), stdout=log,
                                stderr=subprocess.STDOUT, process_group=0)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return name, False, time.monotonic() - start, f"timed out after {timeout} s"
    seconds = time.monotonic() - start
    text = open(log_path).read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    expected = max(1, len(tasks(config)))
    if code != 0 or len(done) != expected or any(status != "PASS" for status, _ in done):
        summary = ", ".join(f"{status} rc={rc}" for status, rc in done) or "no DONE line"
        summary += f", {len(done)} of {expected} task(s) done"
        return name, False, seconds, f"sby exit {code}, {summary} (log {log_path})"
    mode, depth = settings(config)
    return name, True, seconds, f"{len(done)} task(s) passed, mode {mode}, depth {depth}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--sby-jobs", type=int, default=0,
                        help="solver processes per proof; every task at once when 0")
    parser.add_argument("names", nargs="*", help="proofs to run; every folder when none")
    args = parser.parse_args()

    names = args.names or sorted(entry for entry in os.listdir(FORMAL)
                                 if os.path.isdir(os.path.join(FORMAL, entry))
                                 and not entry.startswith((".", "_")))
    if not names:
        sys.exit("run_formal: no proofs found")
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, name, build, args.timeout, args.sby_jobs) for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, message = future.result()
            print(f"==== formal {name}: {'PASS' if ok else 'FAIL'} in {seconds:.0f} s, {message}",
                  flush=True)
            if not ok:
                failed.append(name)
    if failed:
        sys.exit(f"run_formal: {len(failed)} of {len(names)} failed: {' '.join(sorted(failed))}")
    print(f"run_formal: {len(names)} of {len(names)} passed")


if __name__ == "__main__":
    main()
