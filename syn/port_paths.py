#!/usr/bin/env python3
"""Paths from an input to an output of a gate-level Yosys netlist that pass no flop."""

import argparse
import json
import sys
from collections import defaultdict

# Cells that end a path: flops, latches, memories, and every cell that is not a Yosys
# primitive (the SRAM macros)
STATE_PREFIXES = ("$_DFF", "$_SDFF", "$_DFFE", "$_SDFFE", "$_ALDFF", "$_DFFSR", "$_DLATCH",
                  "$_SR", "$mem", "$dff", "$adff", "$sdff", "$aldff", "$dlatch")
CLOCK_AND_RESET = ("clk_i", "rst_ni")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="Yosys JSON netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as file:
        modules = json.load(file)["modules"]
    if args.top not in modules:
        print(f"port_paths: {args.top} not in {args.netlist}", file=sys.stderr)
        return 1
    module = modules[args.top]

    # Bit to the output bits of the gates it feeds
    fanout = defaultdict(list)
    gates = 0
    for cell in module["cells"].values():
        kind = cell["type"]
        if not kind.startswith("$") or kind.startswith(STATE_PREFIXES):
            continue
        if not kind.startswith("$_"):
            print(f"port_paths: word-level cell {kind} left in the netlist", file=sys.stderr)
            return 1
        gates += 1
        inputs, outputs = [], []
        for pin, bits in cell["connections"].items():
            side = outputs if cell["port_directions"][pin] == "output" else inputs
            side.extend(bit for bit in bits if isinstance(bit, int))
        for bit in inputs:
            fanout[bit].extend(outputs)
    if gates == 0:
        print("port_paths: no gates in the netlist", file=sys.stderr)
        return 1

    output_of = defaultdict(set)
    for name, port in module["ports"].items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                if isinstance(bit, int):
                    output_of[bit].add(name)

    # Longest path in gates from each input, level by level. The netlist has no loop
    # (syn/elab.sh checks that), so the levels end.
    paths = {}
    for name, port in module["ports"].items():
        if port["direction"] != "input" or name in CLOCK_AND_RESET:
            continue
        depth = {bit: 0 for bit in port["bits"] if isinstance(bit, int)}
        frontier = set(depth)
        level = 0
        while frontier:
            level += 1
            if level > gates:
                print(f"port_paths: a loop behind {name}", file=sys.stderr)
                return 1
            reached = set()
            for bit in frontier:
                for target in fanout[bit]:
                    if depth.get(target, -1) < level:
                        depth[target] = level
                        reached.add(target)
            frontier = reached
        for bit, level in depth.items():
            for output in output_of[bit]:
                paths[name, output] = max(paths.get((name, output), 0), level)

    with open(args.out, "w") as file:
        for (source, target), level in sorted(paths.items()):
            file.write(f"{source} -> {target} depth {level}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
