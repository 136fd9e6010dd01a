#!/usr/bin/env python3
"""Pass or fail the layout of one unit from the reports of its ORFS run."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"
# OpenSTA reports a corner without any timed path as a slack of 1e30
NO_PATH = 1e29


# STA warnings of the timing logs that are known and harmless. The FF
# library of ORFS (SIMPLE 250407, linked under the 211120 name) gives these
# cells an unconditional non-unate arc beside the two arcs conditioned on the
# other input, and the SS library has only the conditioned ones. OpenSTA
# builds the graph from the WC cells and maps both conditioned arcs to their
# FF tables, so BC times every arc with FF data and the extra arc goes unused.
ODD_ARCS = {(cell, pin, "Y") for cell in ("XOR2xp5", "XOR2x1", "XOR2x2", "XNOR2xp5",
                                          "XNOR2x1", "XNOR2x2") for pin in "AB"}
ODD_ARCS |= {("HAxp5", "A", "SN"), ("HAxp5", "B", "SN")}
ODD_ARC = re.compile(r"\[WARNING STA-1111\] cell asap7sc7p5t_SIMPLE_RVT_FF_nldm_250407/"
                     r"(\w+)_ASAP7_75t_R (\w+) -> (\w+) timing group combinational not found in"
                     r" cell asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120/\1_ASAP7_75t_R\.")
# The macro libraries have one set of tables and are read for both corners.
MACRO_LIBRARY = re.compile(r"\[WARNING STA-1140\] \S+/(fakeram7_64x256|fakeram_256x128|"
                           r"fakeram_512x8)\.lib line 1, library \1 already exists\.")

PORT_DELAY = re.compile(r"(input|output) (\S+) (\w+): (.*)")
DELAY = r"(-?\d+\.\d+|---)"
ARRIVAL = re.compile(rf"\((\S+) [\^v]\) r {DELAY}:{DELAY} f {DELAY}:{DELAY}")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def sections(lines):
    # a rule of '=', the title, a rule of '-', then the body
    found = {}
    for index in range(len(lines) - 2):
        if lines[index].startswith("=====") and lines[index + 2].startswith("-----"):
            body = []
            for text in lines[index + 3:]:
                if text.startswith("====="):
                    break
                if text.strip():
                    body.append(text.strip())
            found[lines[index + 1].strip()] = body
    return found


def section_count(found, title, label):
    if title not in found:
        raise CheckError(f"missing section '{title}' in 6_finish.rpt")
    body = found[title]
    match = re.fullmatch(rf"{label} (\d+)", body[0]) if len(body) == 1 else None
    if not match:
        raise CheckError(f"unparsed line in '{title}': {body}")
    return int(match.group(1))


def cell_usage(lines):
    # report_cell_usage: one line per class up to the total
    start = [index for index, line in enumerate(lines) if line.startswith("Cell type report:")]
    if len(start) != 1:
        raise CheckError("6_report.log needs exactly one cell type report")
    usage = {}
    for line in lines[start[0] + 1:]:
        match = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+(\d+(?:\.\d+)?)", line)
        if not match:
            raise CheckError(f"unparsed line in the cell type report: '{line}'")
        usage[match.group(1)] = int(match.group(2))
        if match.group(1) == "Total":
            return usage
    raise CheckError("the cell type report has no total")


def corner_timing(lines):
    routed = [line for line in lines if line.startswith("routed ")]
    if routed != ["routed 1"]:
        raise CheckError(f"routing state not reported as routed: {routed}")

    if lines.count("check_setup begin") != 1 or lines.count("check_setup end") != 1:
        raise CheckError("missing check_setup section in 6_corners.log")
    begin = lines.index("check_setup begin")
    warnings = lines[begin + 1:lines.index("check_setup end")]

    timing = {}
    pattern = (rf"corner (\w+) setup wns {NUMBER} tns {NUMBER} hold wns {NUMBER} tns {NUMBER}")
    for line in lines:
        if line.startswith("corner "):
            match = re.fullmatch(pattern, line)
            if not match:
                raise CheckError(f"unparsed line in 6_corners.log: '{line}'")
            timing[match.group(1)] = [float(value) for value in match.groups()[1:]]
    missing = [corner for corner in CORNERS if corner not in timing]
    if missing:
        raise CheckError(f"no timing of corner {' '.join(missing)} in 6_corners.log")
    return warnings, timing


def port_delays(lines):
    # report_arrival at each input and report_required at each output, min:max
    if lines.count("port delays begin") != 1 or lines.count("port delays end") != 1:
        raise CheckError("missing port delay section in 6_corners.log")
    body = lines[lines.index("port delays begin") + 1:lines.index("port delays end")]
    counts = re.fullmatch(r"ports inputs (\d+) outputs (\d+)", body[0]) if body else None
    if not counts:
        raise CheckError("no port count in the port delay section")

    clocks, clock_ports, reports = set(), set(), {}
    for line in body[1:]:
        match = re.fullmatch(r"clock (\S+) sources (.+)", line)
        if match:
            clocks.add(match.group(1))
            clock_ports.update(match.group(2).split())
            continue
        match = PORT_DELAY.fullmatch(line)
        if not match:
            raise CheckError(f"unparsed line in the port delay section: '{line}'")
        direction, port, corner, text = match.groups()
        reports.setdefault((direction, port), {}).setdefault(corner, []).append(text)
    if not clocks:
        raise CheckError("no clock in the port delay section")

    failures, constants = [], set()
    for direction, total in zip(("input", "output"), map(int, counts.groups())):
        ports = [port for kind, port in reports if kind == direction]
        clocked = len(clock_ports) if direction == "input" else 0
        if len(ports) + clocked != total:
            raise CheckError(f"{len(ports)} of {total - clocked} {direction}s in the port"
                             " delay section")
        kind = "input delay" if direction == "input" else "output delay"
        for port in ports:
            for corner in CORNERS:
                texts = reports[(direction, port)].get(corner)
                if not texts:
                    raise CheckError(f"no {corner} delays of {direction} {port}")
                for text in texts:
                    match = ARRIVAL.fullmatch(text)
                    tied = re.fullmatch(r"none, constant ([01])", text)
                    if tied and direction == "output":
                        constants.add(port)
                    elif text.startswith("none"):
                        failures.append(f"{direction} {port} has no timed {kind} at {corner}")
                    elif re.fullmatch(rf"r {DELAY}:{DELAY} f {DELAY}:{DELAY}", text):
                        failures.append(f"{direction} {port} has no {kind} at {corner}")
                    elif not match:
                        raise CheckError(f"unparsed delays of {direction} {port}: '{text}'")
                    elif match.group(1) not in clocks:
                        raise CheckError(f"unknown clock of {direction} {port}: '{text}'")
                    elif "---" in match.groups()[1:]:
                        failures.append(f"{direction} {port} lacks a minimum or maximum"
                                        f" {kind} at {corner}: {text}")
    return failures, sorted(constants)


def sta_warnings(lines, log):
    failures = []
    for line in lines:
        if "[WARNING STA-" not in line:
            continue
        odd = ODD_ARC.fullmatch(line.strip())
        if odd and odd.groups() in ODD_ARCS or MACRO_LIBRARY.fullmatch(line.strip()):
            continue
        failures.append(f"{log}: {line.strip()}")
    return failures


def check(work, unit):
    logs = work / "logs/asap7/cu_ifu" / unit
    reports = work / "reports/asap7/cu_ifu" / unit
    final = work / "results/asap7/cu_ifu" / unit / "6_final.odb"
    corners = logs / "6_corners.log"
    if not final.is_file():
        raise CheckError(f"missing {final}")
    if not corners.is_file() or corners.stat().st_mtime < final.stat().st_mtime:
        raise CheckError("6_corners.log is missing or older than 6_final.odb")

    corner_log = read(corners)
    warnings, timing = corner_timing(corner_log)
    delay_failures, constants = port_delays(corner_log)
    report = read(logs / "6_report.log")
    usage = cell_usage(report)
    areas = [re.fullmatch(rf"Design area {NUMBER} um\^2 {NUMBER}% utilization\.", line)
             for line in report if line.startswith("Design area")]
    if not areas or not all(areas):
        raise CheckError("unparsed or missing design area in 6_report.log")
    finish = sections(read(reports / "6_finish.rpt"))

    # the router's count, once from its report and once from its metrics
    drc_report = [line for line in read(reports / "5_route_drc.rpt")
                  if line.startswith("violation type:")]
    metrics = json.loads("\n".join(read(logs / "5_2_route.json")))
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError("5_2_route.json has no DRC count")
    drc = metrics["detailedroute__route__drc_errors"]
    if drc != len(drc_report):
        raise CheckError(f"DRC count {drc} disagrees with 5_route_drc.rpt ({len(drc_report)})")

    cells = usage["Total"] - usage.get("Fill cell", 0) - usage.get("Tap cell", 0)
    print(f"{unit}: cells {cells} flops {usage.get('Sequential cell', 0)}"
          f" macros {usage.get('Macro', 0)} utilization {areas[-1].group(2)}%"
          f" area {areas[-1].group(1)} um^2")
    for corner in CORNERS:
        setup, setup_total, hold, hold_total = timing[corner]
        print(f"{unit}: {corner} setup {setup:.1f} ps (total {setup_total:.1f})"
              f" hold {hold:.1f} ps (total {hold_total:.1f})")

    # A tied output has no path to time, so its delays cannot be read back
    if constants:
        print(f"{unit}: delays not checked at {len(constants)} outputs tied to a constant:"
              f" {' '.join(constants)}")

    failures = [f"check_setup: {line}" for line in warnings] + delay_failures
    failures += sta_warnings(corner_log, "6_corners.log") + sta_warnings(report, "6_report.log")
    for corner in CORNERS:
        for kind, slack in zip(("setup", "hold"), timing[corner][0::2]):
            if slack >= NO_PATH:
                failures.append(f"no {kind} path timed at {corner}")
            elif slack < 0:
                failures.append(f"negative {kind} slack {slack:.1f} ps at {corner}")
    if drc:
        failures.append(f"{drc} DRC violations after routing")
    for title, label in (("setup_violation_count", "setup violation count"),
                         ("hold_violation_count", "hold violation count"),
                         ("max_slew_violation_count", "max slew violation count"),
                         ("max_cap_violation_count", "max cap violation count")):
        violations = section_count(finish, f"finish {title}", label)
        if violations:
            failures.append(f"final report: {label} {violations}")
    return failures


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py <work folder> <unit>")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    try:
        failures = check(work, unit)
    except (CheckError, OSError, ValueError) as error:
        failures = [f"cannot check: {error}"]
    for failure in failures:
        print(f"{unit}: FAIL {failure}")
    if failures:
        sys.exit(1)
    print(f"{unit}: pass")


if __name__ == "__main__":
    main()
