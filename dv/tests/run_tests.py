#!/usr/bin/env python3
"""Runs the make targets test-<name> for the names given, a few at a time, and fails if any
fails. Each test's output goes to BUILD/logs/test-<name>.log and is printed when it ends."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time


def run(make, build, name):
    log_path = os.path.join(build, "logs", f"test-{name}.log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        proc = subprocess.run(shlex.split(make) + ["--no-print-directory", f"test-{name}"],
                              stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    return name, proc.returncode, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--make", default="make")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    if not args.names:
        print("test: no tests are listed in dv/tests/Makefile.inc (TESTS is empty)")
        print("0 passed, 0 failed")
        return 1
    if len(set(args.names)) != len(args.names):
        print("test: a name is listed twice in TESTS")
        return 1
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, args.make, args.build, name) for name in args.names]
        for future in concurrent.futures.as_completed(futures):
            name, code, seconds, log_path = future.result()
            results[name] = code
            verdict = "PASS" if code == 0 else f"FAIL (exit {code})"
            print(f"==== test-{name}: {verdict} in {seconds:.0f} s, log {log_path}")
            with open(log_path, errors="replace") as log:
                sys.stdout.write(log.read())
            sys.stdout.flush()

    failed = [name for name in args.names if results[name] != 0]
    for name in failed:
        print(f"FAILED: test-{name}")
    print(f"test: {len(args.names) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
