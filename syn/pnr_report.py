#!/usr/bin/env python3
"""Checks a routed unit and writes its layout summary. Fails on anything that is not clean."""

import argparse
import re
import sys
from pathlib import Path

from sta_parse import (NUMBER, ReportError, check_worst, negative, parse_clock, parse_summary,
                       project_period, read_text)

CORNERS = {
    "WC": "slow, SS 0.63 V 100 C",
    "BC": "fast, FF 0.77 V 25 C",
}
CHECKS = ("setup", "hold")

# Every command that may appear in the SDC written back for a unit, in the form write_sdc
# gives it. Anything else fails, timing exceptions, clock uncertainty and latency included,
# because the project SDC sets none of them for a unit.
PORT = r"\[get_ports \{\S+\}\]"
SDC_COMMANDS = {
    "current_design": r"current_design \S+",
    "create_clock": rf"create_clock -name clk_i -period ({NUMBER}) \[get_ports \{{clk_i\}}\]",
    "set_propagated_clock": r"set_propagated_clock \[get_clocks \{clk_i\}\]",
    "set_input_delay": rf"set_input_delay {NUMBER} -clock \[get_clocks \{{clk_i\}}\]"
                       rf"( -rise| -fall)? -(min|max) -add_delay {PORT}",
    "set_output_delay": rf"set_output_delay {NUMBER} -clock \[get_clocks \{{clk_i\}}\]"
                        rf"( -rise| -fall)? -(min|max) -add_delay {PORT}",
    "set_load": rf"set_load -pin_load {NUMBER} {PORT}",
    "set_driving_cell": rf"set_driving_cell -lib_cell \S+ -pin \{{\S+\}}"
                        rf"( -input_transition_(rise|fall) {NUMBER})* {PORT}",
}


def parse_totals(path):
    """Worst slack and total negative slack of one corner and check."""
    values = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(rf"(worst|tns) ({NUMBER})", line.strip())
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        values[match.group(1)] = float(match.group(2))
    if set(values) != {"worst", "tns"}:
        raise ReportError(f"{path.name}: worst slack or total negative slack missing")
    return values["worst"], values["tns"]


def parse_route(path):
    """Signal net count, unrouted count and the names of the first unrouted nets."""
    values = {}
    names = []
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(signal_nets|unrouted) (\d+)", line)
        if match:
            values[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"unrouted_net (\S+)", line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        names.append(match.group(1))
    if set(values) != {"signal_nets", "unrouted"} or values["signal_nets"] == 0:
        raise ReportError(f"{path.name}: net counts missing")
    return values["signal_nets"], values["unrouted"], names


def parse_parasitics(report_path, class_path):
    """Drivers that the SPEF leaves out, and partly annotated drivers, by the class of net.

    report_parasitic_annotation lists each driver with one leading space, and under each
    partly annotated driver its missing loads with two.
    """
    sections = {"unannotated": [], "partially unannotated": []}
    counts = {}
    section = None
    for line in read_text(report_path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"Found (\d+) (unannotated|partially unannotated) drivers\.", line)
        if match:
            section = match.group(2)
            if section in counts:
                raise ReportError(f"{report_path.name}: '{line}' twice")
            counts[section] = int(match.group(1))
            continue
        driver = re.fullmatch(r" (\S+)", line)
        load = re.fullmatch(r"  (\S+)", line)
        if section is None or not (driver or load):
            raise ReportError(f"{report_path.name}: unparsed line '{line}'")
        if driver:
            sections[section].append(driver.group(1))
        elif section != "partially unannotated" or not sections[section]:
            raise ReportError(f"{report_path.name}: load without a driver '{line}'")
    if set(counts) != set(sections):
        raise ReportError(f"{report_path.name}: a driver count is missing")
    for section, names in sections.items():
        if len(names) != counts[section]:
            raise ReportError(f"{report_path.name}: {counts[section]} {section} drivers counted, "
                              f"{len(names)} listed")

    classes = {}
    for line in read_text(class_path).splitlines():
        match = re.fullmatch(r"(needed|none|unresolved) (\S+) (\S+)", line)
        if not match:
            raise ReportError(f"{class_path.name}: unparsed line '{line}'")
        classes[match.group(2)] = (match.group(1), match.group(3))
    listed = sections["unannotated"] + sections["partially unannotated"]
    if sorted(classes) != sorted(set(listed)):
        raise ReportError(f"{class_path.name}: does not classify exactly the drivers of "
                          f"{report_path.name}")

    def drivers(section, wanted):
        return [(name, classes[name][1]) for name in sections[section]
                if classes[name][0] in wanted]

    return {
        "missing": drivers("unannotated", {"needed"}),
        "partial": drivers("partially unannotated", {"needed", "none"}),
        "unresolved": drivers("unannotated", {"unresolved"})
        + drivers("partially unannotated", {"unresolved"}),
        "exempt": drivers("unannotated", {"none"}),
    }


def parse_cells(path):
    cells = {}
    sizes = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(rf"(logic|macro|physical) (\d+) ({NUMBER})", line)
        if match:
            cells[match.group(1)] = (int(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(rf"(core|die) ({NUMBER}) ({NUMBER})", line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        sizes[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    if set(cells) != {"logic", "macro", "physical"} or set(sizes) != {"core", "die"}:
        raise ReportError(f"{path.name}: a cell group or the core or die size is missing")
    if cells["logic"][0] == 0:
        raise ReportError(f"{path.name}: no logic cells")
    return cells, sizes


def parse_drc(log_path, drc_path):
    """Violations after the last detailed routing iteration, from the log and the report."""
    counts = re.findall(r"Number of violations = (\d+)\.", read_text(log_path))
    if not counts:
        raise ReportError(f"{log_path.name}: no violation count")
    count = int(counts[-1])
    listed = 0
    if drc_path.is_file():
        listed = len(re.findall(r"^\s*violation type:", drc_path.read_text(), re.MULTILINE))
    elif count:
        raise ReportError(f"{count} routing violations but no {drc_path.name}")
    if listed != count:
        raise ReportError(f"{log_path.name} counts {count} violations, {drc_path.name} lists "
                          f"{listed}")
    return count


def check_port_delays(ports_path, sdc_path):
    """Every port except the clock has a minimum and a maximum delay against clk_i."""
    ports = []
    for line in read_text(ports_path).splitlines():
        match = re.fullmatch(r"(input|output) (\S+)", line)
        if not match:
            raise ReportError(f"{ports_path.name}: unparsed line '{line}'")
        ports.append((match.group(1), match.group(2)))
    if not ports:
        raise ReportError(f"{ports_path.name}: no ports")
    found = set()
    command = re.compile(r"set_(input|output)_delay (-?\d+(?:\.\d+)?) -clock \[get_clocks \{clk_i\}\]"
                         r"( -\w+)* -(min|max)( -\w+)* \[get_ports \{(\S+)\}\]")
    for line in read_text(sdc_path).splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = command.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{sdc_path.name}: unparsed line '{line}'")
        found.add((match.group(1), match.group(6), match.group(4)))
    missing = [f"{direction} {name} {bound}" for direction, name in ports if name != "clk_i"
               for bound in ("min", "max") if (direction, name, bound) not in found]
    return len(ports), missing


def check_constraints(sdc_path, period):
    """Commands of the written SDC outside SDC_COMMANDS, and a clock other than the project's."""
    findings = []
    clocks = []
    text = read_text(sdc_path).replace("\\\n", " ")
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        command = line.split()[0]
        if command not in SDC_COMMANDS:
            findings.append(f"{command} not allowed: {line}")
            continue
        match = re.fullmatch(SDC_COMMANDS[command], line)
        if not match:
            findings.append(f"unexpected form of {command}: {line}")
        elif command == "create_clock":
            clocks.append(float(match.group(1)))
    if len(clocks) != 1:
        findings.append(f"clk_i created {len(clocks)} times in the allowed form, not once")
    elif abs(clocks[0] - period) > 0.001:
        findings.append(f"clk_i period {clocks[0]:g} ps, the project SDC sets {period:g} ps")
    return findings


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--sta", required=True, type=Path, help="folder of pnr_sta.tcl reports")
    parser.add_argument("--route-log", required=True, type=Path, help="detailed routing log")
    parser.add_argument("--drc", required=True, type=Path, help="detailed routing DRC report")
    parser.add_argument("--wall", required=True, type=Path, help="file with the flow's seconds")
    parser.add_argument("--project-sdc", required=True, type=Path,
                        help="the project SDC, for the period of clk_i")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    failures = []
    try:
        check_text = read_text(args.sta / "pnr_check.txt").strip()
        period = parse_clock(args.sta / "pnr_clock.txt")
        project = project_period(args.project_sdc)
        sdc_findings = check_constraints(args.sta / "pnr_constraints.sdc", project)
        if abs(period - project) > 0.005:
            sdc_findings.append(f"pnr_clock.txt: clk_i period {period:g} ps, the project SDC "
                                f"sets {project:g} ps")
        port_count, missing_delays = check_port_delays(args.sta / "pnr_ports.txt",
                                                       args.sta / "pnr_constraints.sdc")
        signal_nets, unrouted, unrouted_names = parse_route(args.sta / "pnr_route.txt")
        parasitics = parse_parasitics(args.sta / "pnr_parasitics.txt",
                                      args.sta / "pnr_annotation.txt")
        cells, sizes = parse_cells(args.sta / "pnr_cells.txt")
        drc = parse_drc(args.route_log, args.drc)
        wall = read_text(args.wall).strip()
        if not wall.isdigit():
            raise ReportError(f"{args.wall.name}: unparsed '{wall}'")
        timing = {}
        for corner in CORNERS:
            for check in CHECKS:
                name = f"pnr_{corner}_{check}"
                worst, tns = parse_totals(args.sta / f"{name}_totals.txt")
                paths = parse_summary(args.sta / f"{name}_summary.txt")
                read_text(args.sta / f"{name}_worst5.txt")
                check_worst(paths, worst, name)
                failing = sum(1 for _, _, slack in paths if negative(slack))
                timing[corner, check] = (worst, tns, failing, len(paths), paths)
    except ReportError as error:
        print(f"pnr {args.unit}: report FAILED: {error}", file=sys.stderr)
        return 1

    if check_text:
        failures.append("check_setup has findings")
    if missing_delays:
        failures.append(f"{len(missing_delays)} port delays missing")
    if sdc_findings:
        failures.append(f"{len(sdc_findings)} SDC findings")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} routing violations")
    if parasitics["missing"]:
        failures.append(f"{len(parasitics['missing'])} signal nets without parasitics")
    if parasitics["partial"]:
        failures.append(f"{len(parasitics['partial'])} nets with loads missing from the SPEF")
    if parasitics["unresolved"]:
        failures.append(f"{len(parasitics['unresolved'])} unannotated drivers not in the database")
    for (corner, check), (worst, _, failing, _, _) in timing.items():
        if negative(worst):
            failures.append(f"{check} slack {worst:.3f} ps at {corner}, {failing} endpoints")

    core_area = sizes["core"][0] * sizes["core"][1]
    placed_area = cells["logic"][1] + cells["macro"][1]
    seconds = int(wall)
    lines = [
        f"{args.unit} layout, ASAP7, clock clk_i {period:.0f} ps ({1e6 / period:.0f} MHz)",
        "",
        "Routing",
        f"  signal nets            {signal_nets:10d}",
        f"  unrouted nets          {unrouted:10d}",
        *(f"    {name}" for name in unrouted_names),
        f"  routing violations     {drc:10d}",
        "",
        "Parasitics (SPEF against the routed nets)",
        f"  nets without SPEF      {len(parasitics['missing']):10d}",
        f"  nets missing loads     {len(parasitics['partial']):10d}",
        f"  drivers not found      {len(parasitics['unresolved']):10d}",
        *(f"    {kind} {driver} (net {net})" for kind in ("missing", "partial", "unresolved")
          for driver, net in parasitics[kind][:20]),
        f"  not needed             {len(parasitics['exempt']):10d}   (one pin, supply or no net)",
        "",
        "Timing with extracted parasitics and propagated clock",
        f"  {'corner':<8} {'check':<6} {'worst ps':>9} {'TNS ps':>12} {'failing':>8} "
        f"{'endpoints':>9}",
    ]
    for (corner, check), (worst, tns, failing, endpoints, _) in timing.items():
        lines.append(f"  {corner:<8} {check:<6} {worst:>9.1f} {tns:>12.1f} {failing:>8d} "
                     f"{endpoints:>9d}")
    lines.extend(f"  {corner}: {text}" for corner, text in CORNERS.items())
    lines += [
        "",
        "Cells and area",
        f"  standard cells         {cells['logic'][0]:10d}   {cells['logic'][1]:12.1f} um^2",
        f"  SRAM macros            {cells['macro'][0]:10d}   {cells['macro'][1]:12.1f} um^2",
        f"  fill, decap and tap    {cells['physical'][0]:10d}   {cells['physical'][1]:12.1f} um^2",
        f"  core                   {sizes['core'][0]:.1f} x {sizes['core'][1]:.1f} um, "
        f"{core_area:.1f} um^2, {100 * placed_area / core_area:.1f}% used by cells and macros",
        f"  die                    {sizes['die'][0]:.1f} x {sizes['die'][1]:.1f} um",
        "",
        f"Ports with minimum and maximum delays: {port_count - 1 - len(missing_delays)} of "
        f"{port_count - 1} (clk_i excluded)",
        *(f"  missing {item}" for item in missing_delays[:20]),
        f"SDC against the project's: {len(sdc_findings)} findings",
        *(f"  {item}" for item in sdc_findings[:20]),
        f"Flow wall time: {seconds // 3600} h {seconds % 3600 // 60:02d} min",
        "",
        "Worst paths",
    ]
    for (corner, check), (_, _, _, _, paths) in timing.items():
        lines.append(f"  {corner} {check}")
        for start, end, slack in sorted(paths, key=lambda path: path[2])[:3]:
            lines.append(f"    {slack:8.1f} ps  from {start}")
            lines.append(f"                 to   {end}")
    lines.append("")
    lines.append("check_setup")
    lines.extend("  " + line for line in (check_text.splitlines() or ["(no findings)"]))
    lines.append("")
    lines.append("Result: " + ("CLEAN" if not failures else "FAILED: " + "; ".join(failures)))

    text = "\n".join(lines) + "\n"
    args.out.write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
