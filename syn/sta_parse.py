"""Parsers of the OpenSTA and OpenROAD reports that synth_report.py and pnr_report.py share.
Each raises ReportError on a missing report or a line it does not recognize."""

import math
import re

NUMBER = r"-?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


def negative(slack):
    """True for a negative slack, including one printed as -0.0 after rounding."""
    return slack < 0 or math.copysign(1.0, slack) < 0


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    return path.read_text()


def parse_clock(path):
    """report_clock_properties: the period of the one clock clk_i."""
    match = re.search(r"^clk_i\s+(\d+(?:\.\d+)?)\s", read_text(path), re.MULTILINE)
    if not match:
        raise ReportError(f"{path.name}: no clock clk_i")
    return float(match.group(1))


def project_period(path):
    """Period of clk_i as the project SDC sets it, through its variable clk_period."""
    text = read_text(path)
    values = re.findall(r"^set clk_period (\d+(?:\.\d+)?)$", text, re.MULTILINE)
    clocks = re.findall(r"^\s*create_clock\b.*$", text, re.MULTILINE)
    if len(values) != 1 or clocks != ["create_clock -name clk_i -period $clk_period "
                                      "[get_ports clk_i]"]:
        raise ReportError(f"{path.name}: clk_i is not created once from one clk_period")
    return float(values[0])


def parse_summary(path):
    """report_checks -format summary: start point, end point and slack of every endpoint."""
    header = [r"Startpoint\s+Endpoint\s+Slack", r"-+"]
    row = re.compile(r"(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+\.\d+)")
    lines = [line.strip() for line in read_text(path).splitlines() if line.strip()]
    if len(lines) <= len(header):
        raise ReportError(f"{path.name}: no paths")
    for line, pattern in zip(lines, header):
        if not re.fullmatch(pattern, line):
            raise ReportError(f"{path.name}: unexpected header line '{line}'")
    paths = []
    for line in lines[len(header):]:
        match = row.fullmatch(line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        paths.append((match.group(1), match.group(2), float(match.group(3))))
    return paths


def check_worst(paths, worst, name=""):
    """The worst slack of the totals report must be the summary's worst, to a rounding step."""
    summary_worst = min(slack for _, _, slack in paths)
    if abs(summary_worst - worst) > 0.1:
        prefix = f"{name}: " if name else ""
        raise ReportError(f"{prefix}worst slack {worst} but the summary's worst is "
                          f"{summary_worst}")
    return summary_worst
