#!/usr/bin/env python3
"""Builds the synthesis summary of bmb_tcspc from the Yosys statistics and OpenSTA reports."""

import argparse
import re
import sys
from pathlib import Path

from sta_parse import (ReportError, check_worst, negative, parse_clock, parse_summary,
                       project_period, read_text)

# Instance of each unit in bmb_tcspc
UNITS = {
    "u_ingress": "bmb_ingress",
    "u_accum": "bmb_accum",
    "u_peak": "bmb_peak",
    "u_fine": "bmb_fine",
    "u_seq": "bmb_seq",
    "u_result": "bmb_result",
    "u_regs": "bmb_regs",
}
TOP_GROUP = "bmb_tcspc (ports, reset synchronizer)"
# Banks of the accumulator in the default build, listed under it
BANKS = 8
BANK_PATH = "u_accum.g_bank[{}].u_bank"
MACRO_PATTERN = re.compile(r"^fakeram7_\w+$")
WORST_PATHS = 10


def unit_of(name):
    """Unit of a netlist pin or port name, from the instance name ahead of the first dot."""
    head = name.lstrip("\\").split(".", 1)[0]
    return UNITS.get(head, TOP_GROUP)


def parse_single_value(path, label):
    """report_worst_slack and report_tns: one line 'label value'."""
    lines = [line for line in read_text(path).splitlines() if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path.name}: expected one line, got {len(lines)}")
    match = re.fullmatch(rf"{label} (-?\d+(?:\.\d+)?)", lines[0].strip())
    if not match:
        raise ReportError(f"{path.name}: unparsed line '{lines[0]}'")
    return float(match.group(1))


def register_of(pin):
    """Register or macro of a pin, without the bit index and the Yosys cell suffix."""
    name = pin.rsplit("/", 1)[0]
    name = name.split("$", 1)[0]
    return re.sub(r"\[\d+\]$", "", name)


def parse_stat(path):
    """Yosys stat -liberty of the flat run: the count of each cell type and the chip area.

    The flat run keeps the modules marked keep_hierarchy (bmb_ts_age), so the file can hold
    several module sections. Their cells and areas are added to those of bmb_tcspc.
    """
    modules = parse_unit_stat(path, single=True)
    if "bmb_tcspc" not in modules:
        raise ReportError(f"{path.name}: no section of bmb_tcspc")
    cells = {}
    for module in modules.values():
        for cell, count in module["cells"].items():
            cells[cell] = cells.get(cell, 0) + count
    if not cells:
        raise ReportError(f"{path.name}: no cell table")
    area = sum(module["area"] for module in modules.values())
    return cells, area


def parse_unit_stat(path, single=False):
    """Yosys stat -liberty of the hierarchical run: local cells and area of every module.

    slang names each elaborated module after its one instance (bmb_accum$bmb_tcspc.u_accum),
    so a module stands for exactly one instance path.
    """
    number = r"\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
    header = re.compile(r"=== (.+?) ===")
    # Every line must have one of these shapes: the log lines ahead of the first section,
    # the column legend, a count row and the area lines
    preamble = re.compile(r"Found gzip magic in file .*|\d+\. Printing statistics\.")
    legend = re.compile(r"\s*(?:\+-+|\|).*")
    row = re.compile(rf"\s+(?:\d+|-)\s+(?:{number}|-)\s+\S.*")
    area_line = re.compile(r"\s+(?:Chip area for (?:top )?module .*|of which used for sequential .*)")
    modules = {}
    hierarchy_total = None
    name = None
    in_cells = False
    in_hierarchy = False
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        if name is None and preamble.fullmatch(line.strip()):
            continue
        if not (header.fullmatch(line.strip()) or legend.fullmatch(line) or row.fullmatch(line)
                or area_line.fullmatch(line)):
            raise ReportError(f"{path.name}: unparsed line '{line.strip()}'")
        match = header.fullmatch(line.strip())
        if match:
            in_cells = False
            name = match.group(1).lstrip("\\")
            in_hierarchy = name == "design hierarchy"
            if not in_hierarchy:
                if name in modules:
                    raise ReportError(f"{path.name}: module {name} twice")
                modules[name] = {"cells": {}, "area": None, "total": None, "submodules": 0}
            continue
        if name is None:
            continue
        if in_hierarchy:
            match = re.fullmatch(rf"\s+(\d+)\s+{number}\s+cells", line)
            if match:
                hierarchy_total = int(match.group(1))
            continue
        module = modules[name]
        match = re.fullmatch(rf"\s+(\d+)\s+{number}\s+cells", line)
        if match:
            module["total"] = int(match.group(1))
            in_cells = True
            continue
        if in_cells:
            cell = re.fullmatch(rf"\s+(\d+)\s+{number}\s+(\S+)", line)
            if cell:
                module["cells"][cell.group(2)] = int(cell.group(1))
                continue
            in_cells = False
        match = re.fullmatch(r"\s+(\d+)\s+-\s+submodules", line)
        if match:
            module["submodules"] = int(match.group(1))
            continue
        match = re.search(rf"Chip area for module '\\?(\S+)':\s+({number})", line)
        if match:
            if match.group(1) != name:
                raise ReportError(f"{path.name}: area of {match.group(1)} in section {name}")
            module["area"] = float(match.group(2))
    if not modules:
        raise ReportError(f"{path.name}: no module sections")
    if hierarchy_total is None and single and len(modules) == 1:
        # One module and no hierarchy section, as Yosys prints a netlist without submodules
        hierarchy_total = next(iter(modules.values()))["total"]
    if hierarchy_total is None:
        raise ReportError(f"{path.name}: no cell total in the design hierarchy")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"{path.name}: no chip area of module {name}")
        if module["total"] is None:
            # A module with no cells of its own must still hold submodules
            if module["submodules"] == 0:
                raise ReportError(f"{path.name}: module {name} has neither cells nor submodules")
            module["total"] = 0
        if sum(module["cells"].values()) != module["total"]:
            raise ReportError(f"{path.name}: cell types of {name} do not add up")
    local_sum = sum(module["total"] for module in modules.values())
    if local_sum != hierarchy_total:
        raise ReportError(f"{path.name}: modules add up to {local_sum} cells, the hierarchy to "
                          f"{hierarchy_total}")
    return modules


def instance_path(module_name):
    """Instance path below bmb_tcspc of a module named after its instance."""
    if module_name == "bmb_tcspc":
        return ""
    if module_name.startswith("fakeram7_"):
        return None
    match = re.fullmatch(r"[^$]+\$bmb_tcspc\.(\S+)", module_name)
    if not match:
        raise ReportError(f"module {module_name} is not named after an instance of bmb_tcspc")
    return match.group(1)


def unit_cells(modules, units, macro_area):
    """Standard cells, macros and area of each instance path, with everything below it."""
    rows = {unit: {"cells": 0, "macros": 0, "area": 0.0, "modules": 0} for unit in units}
    rows[TOP_GROUP] = {"cells": 0, "macros": 0, "area": 0.0, "modules": 0}
    for name, module in modules.items():
        path = instance_path(name)
        if path is None:
            continue
        owners = [unit for unit in units if path == unit or path.startswith(unit + ".")]
        targets = owners if owners else [TOP_GROUP]
        macros = sum(count for cell, count in module["cells"].items() if MACRO_PATTERN.match(cell))
        for cell in module["cells"]:
            if MACRO_PATTERN.match(cell) and cell not in macro_area:
                raise ReportError(f"no Liberty area for macro {cell}")
        for target in targets:
            rows[target]["cells"] += module["total"] - macros
            rows[target]["macros"] += macros
            rows[target]["area"] += module["area"]
            rows[target]["modules"] += 1
    for unit, row in rows.items():
        if row["modules"] == 0 or row["cells"] == 0:
            raise ReportError(f"hierarchical statistics: no cells for {unit}")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, type=Path, help="Yosys stat report")
    parser.add_argument("--unit-stat", required=True, type=Path,
                        help="Yosys stat report of the run that keeps the hierarchy")
    parser.add_argument("--sta", required=True, type=Path, help="folder of the OpenSTA reports")
    parser.add_argument("--macro-area", action="append", default=[],
                        help="NAME=AREA of an SRAM macro, from its Liberty file")
    parser.add_argument("--build", default="default", help="build name for the title")
    parser.add_argument("--project-sdc", required=True, type=Path,
                        help="the project SDC, for the period of clk_i")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    try:
        macro_area = {}
        for item in args.macro_area:
            name, value = item.split("=", 1)
            macro_area[name] = float(value)
        check_text = read_text(args.sta / "sta_check.txt").strip()
        period = parse_clock(args.sta / "sta_clock.txt")
        project = project_period(args.project_sdc)
        if abs(period - project) > 0.005:
            raise ReportError(f"sta_clock.txt: clk_i period {period:g} ps, the project SDC sets "
                              f"{project:g} ps")
        wns = parse_single_value(args.sta / "sta_wns.txt", "worst slack max")
        tns = parse_single_value(args.sta / "sta_tns.txt", "tns max")
        paths = parse_summary(args.sta / "sta_summary.txt")
        read_text(args.sta / "sta_worst10.txt")
        cells, area = parse_stat(args.stat)
        unit_paths = list(UNITS) + [BANK_PATH.format(bank) for bank in range(BANKS)]
        unit_rows = unit_cells(parse_unit_stat(args.unit_stat), unit_paths, macro_area)
        hier_macros = sum(unit_rows[unit]["macros"] for unit in list(UNITS) + [TOP_GROUP])
        flat_macros = sum(count for name, count in cells.items() if MACRO_PATTERN.match(name))
        if hier_macros != flat_macros:
            raise ReportError(f"{hier_macros} macros in the hierarchical run, {flat_macros} flat")

        # The summary and the totals must agree, to a rounding step per failing endpoint
        check_worst(paths, wns)
        summary_tns = sum(slack for _, _, slack in paths if slack < 0)
        failing = sum(1 for _, _, slack in paths if negative(slack))
        if abs(summary_tns - tns) > 0.05 * failing + 0.1:
            raise ReportError(f"total negative slack {tns} but the summary adds to {summary_tns}")

        macro_count = 0
        macro_total = 0.0
        macro_lines = []
        for name, count in sorted(cells.items()):
            if MACRO_PATTERN.match(name):
                if name not in macro_area:
                    raise ReportError(f"no Liberty area for macro {name}")
                macro_count += count
                macro_total += count * macro_area[name]
                macro_lines.append(f"    {name:<20} {count:>6} x {macro_area[name]:.1f} um^2")
    except ReportError as error:
        print(f"synth: report FAILED: {error}", file=sys.stderr)
        return 1

    total_cells = sum(cells.values())
    std_cells = total_cells - macro_count
    std_area = area - macro_total

    # Paths by the unit of their endpoint
    groups = {name: [] for name in list(UNITS.values()) + [TOP_GROUP]}
    for path in paths:
        groups[unit_of(path[1])].append(path)

    # Ten worst, one per register so that one wide register does not fill the list
    worst = []
    registers = set()
    for path in sorted(paths, key=lambda path: path[2]):
        register = register_of(path[1])
        if register not in registers:
            registers.add(register)
            worst.append(path)
        if len(worst) == WORST_PATHS:
            break

    lines = [
        f"bmb_tcspc synthesis, {args.build} build, ASAP7 slow corner (SS, 0.63 V, 100 C)",
        f"Clock clk_i {period:.0f} ps ({1e6 / period:.0f} MHz), ideal clock, no wire parasitics",
        "",
        "Timing (setup)",
        f"  worst slack            {wns:10.1f} ps",
        f"  total negative slack   {tns:10.1f} ps",
        f"  failing endpoints      {failing:10d} of {len(paths)}",
        "  result                 "
        + ("VIOLATED: 450 MHz is not met" if negative(wns) else "MET"),
        "",
        "Cells and area",
        f"  standard cells         {std_cells:10d}   {std_area:12.1f} um^2",
        f"  SRAM macros            {macro_count:10d}   {macro_total:12.1f} um^2",
        *macro_lines,
        f"  total                  {total_cells:10d}   {area:12.1f} um^2",
        "",
        "Cells and area by unit (hierarchical run, see doc/synthesis.rst)",
        f"  {'instance':<40} {'module':<16} {'cells':>9} {'macros':>6} {'area um^2':>12}",
    ]
    hier_cells = 0
    hier_area = 0.0
    for unit in list(UNITS) + [TOP_GROUP]:
        row = unit_rows[unit]
        hier_cells += row["cells"]
        hier_area += row["area"]
        module = UNITS.get(unit, "")
        lines.append(f"  {unit:<40} {module:<16} {row['cells']:>9} {row['macros']:>6} "
                     f"{row['area']:>12.1f}")
        if unit == "u_accum":
            for bank in range(BANKS):
                path = BANK_PATH.format(bank)
                row = unit_rows[path]
                lines.append(f"    {path:<38} {'bmb_accum_bank':<16} {row['cells']:>9} "
                             f"{row['macros']:>6} {row['area']:>12.1f}")
    lines += [
        f"  {'total of the hierarchical run':<40} {'':<16} {hier_cells:>9} {hier_macros:>6} "
        f"{hier_area:>12.1f}",
        f"  {'total of the flat run (above)':<40} {'':<16} {std_cells:>9} {macro_count:>6} "
        f"{area:>12.1f}",
        "",
        "Setup by unit (endpoint in the unit)",
        f"  {'unit':<40} {'endpoints':>9} {'failing':>8} {'worst ps':>9} {'TNS ps':>10}",
    ]
    for unit, unit_paths in groups.items():
        slacks = [slack for _, _, slack in unit_paths]
        if not slacks:
            lines.append(f"  {unit:<40} {0:>9} {'-':>8} {'-':>9} {'-':>10}")
            continue
        unit_tns = sum(slack for slack in slacks if slack < 0)
        unit_failing = sum(1 for slack in slacks if negative(slack))
        lines.append(f"  {unit:<40} {len(slacks):>9} {unit_failing:>8} {min(slacks):>9.1f} "
                     f"{unit_tns:>10.1f}")
    lines.append("")
    lines.append("Ten worst paths, one per register, by the unit of the endpoint")
    for unit in groups:
        unit_paths = [path for path in worst if unit_of(path[1]) == unit]
        if unit_paths:
            lines.append(f"  {unit}")
        for start, end, slack in unit_paths:
            lines.append(f"    {slack:8.1f} ps  from {start}")
            lines.append(f"                 to   {end}")
    lines.append("")
    lines.append("Worst path into each unit")
    for unit, unit_paths in groups.items():
        if unit_paths:
            start, end, slack = min(unit_paths, key=lambda path: path[2])
            lines.append(f"  {unit}")
            lines.append(f"    {slack:8.1f} ps  from {start}")
            lines.append(f"                 to   {end}")
    lines.append("")
    lines.append("check_setup")
    lines.extend("  " + line for line in (check_text.splitlines() or ["(no findings)"]))

    text = "\n".join(lines) + "\n"
    args.out.write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
