#!/usr/bin/env python3
"""Proves waived mutants of mutants.tsv equivalent to the unmutated design.

Each file dv/mutants/proofs/<id>.eqy (eqy), <id>.sby (SymbiYosys) or <id>.ys (a Yosys
script of sat checks) is a configuration in which @GOLD@ and @GATE@ stand for a copy of rtl/
and a copy with row <id> applied, @MACROS@ for the SRAM macro black boxes and @REPO@ for the
repository. A row may have one proof per build or part, <id>-<name>.<kind>. A row counts
as proved only when the tool exits 0 and reports the designs equivalent (eqy), the
properties proved (SymbiYosys) or the script finished (Yosys). Every sat command of a Yosys
script must carry -verify or -falsify, so that a failed or timed-out check stops it. A
failed, undecided or timed-out proof fails the run.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402

REPO = run_mutants.REPO
PROOFS = os.path.join("dv", "mutants", "proofs")
MACROS = os.path.join("syn", "bmb_macros_bb.v")
PROVED = {".eqy": "Successfully proved designs equivalent", ".sby": "DONE (PASS, rc=0)",
          ".ys": "End of script."}


def row_of(name):
    """Row id of a proof configuration's name, M0030 for M0030-wide."""
    return name.split("-")[0]


def unchecked_sat(text):
    """Returns the sat commands of a Yosys script whose failure would not stop it."""
    commands = [line.strip() for line in text.split("\n") if line.strip().startswith("sat ")]
    return [c for c in commands
            if not ({"-verify", "-falsify"} & set(c.split()))]


def prove(args, row, config):
    name = os.path.splitext(os.path.basename(config))[0]
    folder = os.path.abspath(os.path.join(args.build, name))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    shutil.copytree(os.path.join(REPO, args.rtl), gold)
    shutil.copytree(os.path.join(REPO, args.rtl), gate)
    ok, message = run_mutants.apply_row(row, args.rtl, gate)
    if not ok:
        return "stale", message
    differing = [name for name in sorted(os.listdir(gold))
                 if open(os.path.join(gold, name), "rb").read()
                 != open(os.path.join(gate, name), "rb").read()]
    if differing != [os.path.basename(row["file"])]:
        return "not proved", f"the copies differ in {differing or 'nothing'}"
    text = open(config).read()
    for key, value in (("@GOLD@", gold), ("@GATE@", gate),
                       ("@MACROS@", os.path.join(REPO, MACROS)), ("@REPO@", REPO)):
        text = text.replace(key, value)
    kind = os.path.splitext(config)[1]
    if kind == ".ys" and unchecked_sat(text):
        return "not proved", f"sat without -verify or -falsify in {config}"
    job_file = os.path.join(folder, name + kind)
    with open(job_file, "w") as out:
        out.write(text)
    work = os.path.join(folder, "work")
    log_path = os.path.join(folder, kind[1:] + ".log")
    if kind == ".eqy":
        tool = [args.eqy, "-f", "-j", str(args.jobs), "-d", work, job_file]
    elif kind == ".sby":
        tool = [args.sby, "-f", "-d", work, job_file]
    else:
        tool = [args.yosys, "-s", job_file]
    with open(log_path, "w") as log:
        proc = subprocess.Popen(tool, cwd=folder,
                                stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                process_group=0)
        try:
            code = proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            return "timeout", f"stopped after {args.timeout:.0f} s, log {log_path}"
    text = open(log_path, errors="replace").read()
    if code == 0 and PROVED[kind] in text:
        return "proved", f"log {log_path}"
    return "not proved", f"{os.path.basename(tool[0])} exit {code}, log {log_path}"


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--build", default="build/mutant_proofs")
    parser.add_argument("--eqy", default="eqy")
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=2, help="proofs run side by side")
    parser.add_argument("--timeout", type=float, default=3600, help="wall clock seconds per proof")
    parser.add_argument("--ids", nargs="*", help="prove only these rows (spaces or commas)")
    parser.add_argument("--proofs", default=PROOFS, help="folder of the proof configurations")
    args = parser.parse_args()
    os.chdir(REPO)

    for tool in (args.eqy, args.sby, args.yosys):
        if shutil.which(tool) is None:
            print(f"mutant-proofs: {tool} is not on PATH")
            return 1
    rows = {row["id"]: row for row in run_mutants.read_table(args.table)}
    configs = {os.path.splitext(name)[0]: name for name in sorted(os.listdir(args.proofs))
               if os.path.splitext(name)[1] in PROVED}
    failed = []

    # Every proof a waiver names must be there
    for row in rows.values():
        for named in re.findall(r"dv/mutants/proofs/([\w.-]+)", row["waiver"]):
            if os.path.splitext(named)[0] not in configs:
                print(f"{row['id']}: its waiver names {named}, which is not in {args.proofs}")
                failed.append(row["id"])

    names = sorted(configs)
    if args.ids:
        wanted = {i for item in args.ids for i in item.split(",") if i}
        missing = sorted(i for i in wanted if not any(row_of(n) == i for n in names))
        if missing:
            print(f"mutant-proofs: no proof in {args.proofs} for {' '.join(missing)}")
            return 1
        names = [n for n in names if row_of(n) in wanted]
    if not names:
        print(f"mutant-proofs: no proofs to run in {args.proofs}")
        return 1

    def run(name):
        start = time.monotonic()
        verdict, note = prove(args, rows[row_of(name)], os.path.join(args.proofs, configs[name]))
        return name, verdict, note, time.monotonic() - start

    # Proofs side by side, each with its own folder
    for name in names:
        if row_of(name) not in rows:
            print(f"{name}: no row {row_of(name)} in {args.table}")
            failed.append(name)
    known = [name for name in names if row_of(name) in rows]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        for name, verdict, note, seconds in pool.map(run, known):
            print(f"{name} {verdict} in {seconds:.0f} s ({note})", flush=True)
            if verdict != "proved":
                failed.append(name)
    print(f"mutant-proofs: {len(known) - len([n for n in failed if n in known])} of "
          f"{len(names)} proved" + (f", failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
