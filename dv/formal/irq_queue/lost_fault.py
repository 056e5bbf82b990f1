#!/usr/bin/env python3
"""Deliberate test bug for the irq_queue proof: a copy of bmb_irq_queue.sv in which a vector
dropped at a full queue no longer sets LOST, checked by bounded model checking of the same
harness. Passes when the check fails on the LOST property, and prints the step."""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))

GOOD = "if ((push_request && !push) || merged) begin"
FAULT = "if (merged) begin"

CONFIG = """[options]
mode bmc
depth {depth}

[engines]
{engine}

[script]
read_slang -D SYNTHESIS --top bmb_irq_queue_formal bmb_pkg.sv bmb_irq_queue.sv bmb_irq_queue_formal.sv
prep -top bmb_irq_queue_formal
memory_map
opt -fast

[files]
{rtl}/bmb_pkg.sv
{copy}
{harness}
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--depth", type=int, default=24)
    parser.add_argument("--engine", default="abc bmc3")
    args = parser.parse_args()

    work = os.path.abspath(os.path.join(args.build, "irq_queue_lost_fault"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Fault on a copy
    source = open(os.path.join(REPO, "rtl", "bmb_irq_queue.sv")).read()
    if source.count(GOOD) != 1:
        sys.exit("lost_fault: the LOST condition was not found once in bmb_irq_queue.sv")
    copy = os.path.join(work, "bmb_irq_queue.sv")
    open(copy, "w").write(source.replace(GOOD, FAULT))

    config = os.path.join(work, "lost_fault.sby")
    open(config, "w").write(CONFIG.format(
        depth=args.depth, engine=args.engine, rtl=os.path.join(REPO, "rtl"), copy=copy,
        harness=os.path.join(HERE, "bmb_irq_queue_formal.sv")))
    log_path = os.path.join(work, "lost_fault.log")
    with open(log_path, "w") as log:
        subprocess.run(["sby", "-f", "--prefix", os.path.join(work, "run"), config],
                       cwd=work, stdout=log, stderr=subprocess.STDOUT)
    text = open(log_path).read()

    # Expected outcome: FAIL with a trace, on the LOST assertion of the harness
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    frame = re.search(r"was asserted in frame (\d+)", text)
    lines = sorted({int(line) for line in
                    re.findall(r"failed assertion \S+ at bmb_irq_queue_formal\.sv:(\d+)\.", text)})
    harness = open(os.path.join(HERE, "bmb_irq_queue_formal.sv")).read().splitlines()
    failed = [harness[line - 1].strip() for line in lines]
    if done != ["FAIL"] or not frame or "assert (!full_drop_q || lost);" not in failed:
        sys.exit(f"lost_fault: not caught at depth {args.depth} ({', '.join(done) or 'no DONE'},"
                 f" log {log_path})")
    print(f"lost_fault: FAIL at step {frame.group(1)}")
    for line, statement in zip(lines, failed):
        print(f"  bmb_irq_queue_formal.sv:{line}: {statement}")

if __name__ == "__main__":
    main()
