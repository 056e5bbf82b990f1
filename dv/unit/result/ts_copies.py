#!/usr/bin/env python3
"""Synthesizes bmb_result alone in Yosys and checks that the wrap sweep's time copies survive
as flops, each bit with at most --max-loads gate inputs."""

import argparse
import collections
import json
import os
import subprocess
import sys

TS_BITS = 16


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--copies", type=int, required=True)
    parser.add_argument("--max-loads", type=int, required=True)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    netlist = os.path.join(args.build, "bmb_result.json")
    script = "; ".join([
        "read_slang -D SYNTHESIS " + " ".join(args.sources) + " --top bmb_result",
        "synth -flatten -top bmb_result -noabc",
        "opt -full",
        "opt -purge",
        "write_json " + netlist,
    ])
    log = os.path.join(args.build, "yosys.log")
    if os.path.exists(netlist):
        os.remove(netlist)
    result = subprocess.run(["yosys", "-q", "-l", log, "-p", script],
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0 or not os.path.exists(netlist):
        sys.exit(f"ts_copies: FAILED: Yosys exit {result.returncode}, log {log}")

    module = json.load(open(netlist))["modules"]["bmb_result"]
    drivers = {}
    loads = collections.Counter()
    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if cell["port_directions"][port] == "output":
                    drivers[bit] = cell["type"]
                else:
                    loads[bit] += 1

    if "sweep_ts" not in module["netnames"]:
        sys.exit("ts_copies: FAILED: no net sweep_ts in the netlist")
    bits = module["netnames"]["sweep_ts"]["bits"]
    if len(bits) != args.copies * TS_BITS:
        sys.exit(f"ts_copies: FAILED: sweep_ts has {len(bits)} bits, expected "
                 f"{args.copies * TS_BITS}")
    if len(set(bits)) != len(bits):
        sys.exit("ts_copies: FAILED: copies of the sweep time were merged")

    failed = False
    flops = 0
    for copy in range(args.copies):
        copy_bits = bits[copy * TS_BITS:(copy + 1) * TS_BITS]
        kinds = sorted({drivers.get(bit, "undriven") for bit in copy_bits})
        copy_loads = [loads[bit] for bit in copy_bits]
        flops += sum(1 for bit in copy_bits if "DFF" in drivers.get(bit, ""))
        print(f"ts_copies: copy {copy}: drivers {', '.join(kinds)}, "
              f"{min(copy_loads)} to {max(copy_loads)} gate inputs per bit")
        if any("DFF" not in kind for kind in kinds) or max(copy_loads) > args.max_loads:
            failed = True
    print(f"ts_copies: {flops} flops in {args.copies} copies")
    if failed or flops != args.copies * TS_BITS:
        sys.exit("ts_copies: FAILED")
    print("ts_copies: passed")


if __name__ == "__main__":
    main()
