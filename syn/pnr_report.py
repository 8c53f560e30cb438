#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
# 575 MHz
CLOCK_PERIOD_MAX = 1739.1
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][+-]?\d+)?"


# a slack printed as -0.000 is still negative
def slack(text):
    value = float(text)
    return -1e-9 if value == 0 and text.startswith("-") else value


def fail(message):
    print(f"pnr report: {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


# figures written by syn/pnr_checks.tcl after the final extraction
def parse_signoff(path):
    record = {"corners": {}, "resets": {}, "unrouted": [], "clocks": {}, "warnings": []}
    ended = False
    for number, line in enumerate(read_lines(path), 1):
        where = f"{path.name}:{number}"
        if ended:
            fail(f"{where}: text after the end marker")
        match = re.fullmatch(rf"cells (\d+) ({NUMBER}) ({NUMBER})", line)
        if match:
            record["cells"] = (int(match.group(1)), float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(r"nets (\d+) (\d+)", line)
        if match:
            record["nets"] = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.fullmatch(r"unrouted_net (\S+)", line)
        if match:
            record["unrouted"].append(match.group(1))
            continue
        match = re.fullmatch(r"ports (\d+) (\d+) ([01])", line)
        if match:
            record["ports"] = tuple(int(group) for group in match.groups())
            continue
        match = re.fullmatch(r"setup_warning (.+)", line)
        if match:
            record["warnings"].append(match.group(1))
            continue
        match = re.fullmatch(rf"clock (\S+) ({NUMBER})", line)
        if match:
            record["clocks"][match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(rf"corner (\S+) setup ({NUMBER}) hold ({NUMBER})", line)
        if match:
            record["corners"][match.group(1)] = (slack(match.group(2)), slack(match.group(3)))
            continue
        match = re.fullmatch(rf"reset (\S+) (max|min) (\d+) ({NUMBER}|none)", line)
        if match:
            worst = None if match.group(4) == "none" else slack(match.group(4))
            record["resets"][(match.group(1), match.group(2))] = (int(match.group(3)), worst)
            continue
        if line == "end_of_report":
            ended = True
            continue
        fail(f"{where}: unparsed line: {line}")
    if not ended:
        fail(f"{path.name}: report is truncated")
    for key in ("cells", "nets", "ports"):
        if key not in record:
            fail(f"{path.name}: no {key} section")
    if "clk" not in record["clocks"]:
        fail(f"{path.name}: no clock clk")
    for corner in CORNERS:
        if corner not in record["corners"]:
            fail(f"{path.name}: no timing of corner {corner}")
        for check in ("max", "min"):
            if (corner, check) not in record["resets"]:
                fail(f"{path.name}: no reset {check} check at {corner}")
    return record


# violations listed by the detailed router, an empty file when there is none
def parse_drc(path):
    violations = {}
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        match = re.fullmatch(r"violation type: (.+)", text)
        if match:
            kind = match.group(1)
            violations[kind] = violations.get(kind, 0) + 1
            continue
        known = (
            text == ""
            or re.fullmatch(r"srcs:.*", text)
            or re.fullmatch(r"comment:.*", text)
            or re.fullmatch(rf"bbox = \( ?{NUMBER}, {NUMBER} ?\) - \( ?{NUMBER}, {NUMBER} ?\) on Layer \S+", text)
        )
        if not known:
            fail(f"{path.name}:{number}: unparsed line: {line}")
    return violations


# the router's own count after its last iteration, which must agree with the report
def parse_route_log(path):
    if not path.is_file():
        fail(f"missing log {path}")
    counts = re.findall(r"Number of violations = (\d+)\.", path.read_text())
    if not counts:
        fail(f"{path.name}: no violation count of the detailed router")
    return int(counts[-1])


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK TOP")
    work = Path(sys.argv[1])
    top = sys.argv[2]
    reports = work / "reports" / "asap7" / top / "base"
    signoff = parse_signoff(reports / "6_signoff.rpt")
    drc = parse_drc(reports / "5_route_drc.rpt")
    routed = parse_route_log(work / "logs" / "asap7" / top / "base" / "5_2_route.log")
    if routed != sum(drc.values()):
        fail(f"the router counted {routed} violations and its report lists {sum(drc.values())}")

    cells, area, core_area = signoff["cells"]
    nets, unrouted = signoff["nets"]
    print(f"{top}: {cells} cells, {area:.1f} um2 in a core of {core_area:.1f} um2")
    print(f"nets {nets}, unrouted {unrouted}")
    print(f"router drc violations {sum(drc.values())}")
    for kind, count in sorted(drc.items()):
        print(f"  {kind}: {count}")
    print(f"clock period {signoff['clocks']['clk']:.1f} ps")
    for corner in CORNERS:
        setup, hold = signoff["corners"][corner]
        pins, recovery = signoff["resets"][(corner, "max")]
        _, removal = signoff["resets"][(corner, "min")]
        text = f"{corner}: setup {setup:.1f} ps, hold {hold:.1f} ps"
        if recovery is not None:
            text += f", recovery {recovery:.1f} ps, removal {removal:.1f} ps on {pins} reset pins"
        print(text)

    errors = []
    inputs, outputs, reset_port = signoff["ports"]
    if cells == 0 or inputs == 0 or outputs == 0:
        errors.append("a layout without cells, inputs or outputs")
    for warning in signoff["warnings"]:
        errors.append(f"timing set-up: {warning}")
    if reset_port and signoff["resets"][("WC", "max")][0] == 0:
        errors.append("the unit has rst_n but no reset pin is timed")
    if len(signoff["clocks"]) != 1 or signoff["clocks"]["clk"] > CLOCK_PERIOD_MAX:
        errors.append(f"timed at a clock other than clk at {CLOCK_PERIOD_MAX} ps")
    if unrouted != len(signoff["unrouted"]):
        errors.append("unrouted net count does not match the listed nets")
    if unrouted > 0:
        errors.append(f"{unrouted} unrouted nets, first {signoff['unrouted'][0]}")
    if drc:
        errors.append(f"{sum(drc.values())} router drc violations")
    for corner in CORNERS:
        setup, hold = signoff["corners"][corner]
        if setup < 0:
            errors.append(f"negative setup slack at {corner}")
        if hold < 0:
            errors.append(f"negative hold slack at {corner}")
        pins, recovery = signoff["resets"][(corner, "max")]
        _, removal = signoff["resets"][(corner, "min")]
        if pins > 0 and (recovery is None or removal is None):
            errors.append(f"reset pins without a recovery or removal check at {corner}")
        if recovery is not None and recovery < 0:
            errors.append(f"negative recovery slack at {corner}")
        if removal is not None and removal < 0:
            errors.append(f"negative removal slack at {corner}")
    if errors:
        fail("; ".join(errors))


if __name__ == "__main__":
    main()
