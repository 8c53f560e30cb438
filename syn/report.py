#!/usr/bin/env python3
import re
import sys
from pathlib import Path

UNITS = ["u_eq", "u_itr", "u_frm", "u_det1", "u_det2", "u_nnp", "u_out", "u_csr"]


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


# cell count and area from the yosys statistics, the last count being the whole design
def parse_stat(path, top):
    cells = None
    area = None
    modules = {}
    number_re = r"[\d.]+(?:[eE][+-]?\d+)?"
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        match = re.match(rf"^(\d+)\s+(?:{number_re}|-)?\s*cells$", text)
        if match:
            cells = int(match.group(1))
            continue
        match = re.match(rf"^Chip area for (top )?module '\\?(\S+)': ({number_re})$", text)
        if match:
            modules[match.group(2)] = float(match.group(3))
            if match.group(1) or match.group(2) == top:
                area = float(match.group(3))
            continue
        known = (
            text == ""
            or re.match(r"^Found gzip magic in file .*, decompressing using zlib\.$", text)
            or re.match(r"^\d+\. Printing statistics\.$", text)
            or re.match(r"^=+ .* =+$", text)
            or re.match(r"^[|+ -]*(Local|Count|Area)\b.*$", text)
            or re.match(r"^[| ]+$", text)
            or re.match(rf"^\d+\s+(?:{number_re}|-)\s+(?:(?:public )?wires?(?: bits)?|ports|port bits|memories|memory bits|processes|submodules|\S+)$", text)
            or re.match(rf"^\d+\s+\S+$", text)
            or re.match(rf"^of which used for sequential elements: {number_re} \({number_re}%\)$", text)
        )
        if not known:
            fail(f"{path.name}:{number}: unparsed line: {line}")
    if cells is None or area is None:
        fail(f"{path.name}: no cell count or chip area")
    return cells, area, modules


# worst slack, unit areas and the worst paths per endpoint unit
def parse_paths(path):
    lines = read_lines(path)
    summary = {}
    areas = {}
    units = {}
    current = None
    path_rec = None
    ended = False
    for number, line in enumerate(lines, 1):
        text = line.strip()
        where = f"{path.name}:{number}"
        if ended:
            fail(f"{where}: text after the end marker")
        match = re.match(r"^(worst_slack|total_negative_slack) (-?[\d.e+-]+)$", text)
        if match:
            summary[match.group(1)] = float(match.group(2))
            continue
        match = re.match(r"^unit_area (\S+) (\d+) ([\d.]+)$", text)
        if match:
            areas[match.group(1)] = (int(match.group(2)), float(match.group(3)))
            continue
        match = re.match(r"^unit_paths (\S+)(?: (\d+))?$", text)
        if match:
            current = match.group(1)
            units[current] = {"cells": int(match.group(2) or 0), "paths": []}
            continue
        if text == "end_of_report":
            ended = True
            continue
        match = re.match(r"^Startpoint: (\S+)", text)
        if match:
            if current is None:
                fail(f"{where}: path outside a unit section")
            path_rec = {"start": match.group(1), "end": None, "slack": None}
            units[current]["paths"].append(path_rec)
            continue
        match = re.match(r"^Endpoint: (\S+)", text)
        if match and path_rec is not None:
            path_rec["end"] = match.group(1)
            continue
        match = re.match(r"^(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", text)
        if match and path_rec is not None:
            path_rec["slack"] = float(match.group(1))
            path_rec = None
            continue
        known = (
            text == ""
            or text == "No paths found."
            or re.match(r"^-+$", text)
            or re.match(r"^\(.*\)$", text)
            or re.match(r"^Path (Group|Type): \S+$", text)
            or re.match(r"^Corner: \S+$", text)
            or re.match(r"^Delay\s+Time\s+Description$", text)
            or re.match(r"^(-?[\d.]+\s+){1,2}[\^v]?\s*\S.*$", text)
        )
        if not known:
            fail(f"{where}: unparsed line: {line}")
    if not ended:
        fail(f"{path.name}: report is truncated")
    for key in ("worst_slack", "total_negative_slack"):
        if key not in summary:
            fail(f"{path.name}: no {key}")
    for unit, record in units.items():
        for item in record["paths"]:
            if item["end"] is None or item["slack"] is None:
                fail(f"{path.name}: incomplete path from {item['start']} in {unit}")
    return summary, areas, units


def main():
    if len(sys.argv) not in (2, 3):
        fail("usage: report.py SYNTH_WORK [TOP]")
    top = sys.argv[2] if len(sys.argv) == 3 else "als_top"
    base = Path(sys.argv[1]) / "reports" / "asap7" / top / "base"
    cells, area, _ = parse_stat(base / "synth_stat.txt", top)
    summary, areas, units = parse_paths(base / "synth_paths.rpt")

    print(f"cells {cells}")
    print(f"area {area:.1f} um2")
    print(f"worst setup slack {summary['worst_slack']:.1f} ps")
    print(f"total negative slack {summary['total_negative_slack']:.1f} ps")

    # The netlist is flat, so only named cells (registers and macros) can be placed in a unit.
    print("largest units by named cells (registers and macros), footprint um2")
    for unit, (count, footprint) in sorted(areas.items(), key=lambda item: -item[1][1]):
        label = "unnamed" if unit == "top" else unit
        print(f"  {label:<10} {count:>8} {footprint:>12.1f}")

    # the block must report every unit, a unit top reports its own instances
    print("worst paths by endpoint unit")
    expected = UNITS if top == "als_top" else [unit for unit in units if unit != "all"]
    for unit in expected + ["all"]:
        if unit not in units:
            fail(f"no section for {unit}")
        record = units[unit]
        if unit != "all" and record["cells"] == 0:
            fail(f"{unit} has no cell in the netlist")
        if not record["paths"]:
            print(f"  {unit:<8} no constrained path")
            continue
        for item in record["paths"]:
            print(f"  {unit:<8} {item['slack']:>9.1f}  {item['start']} -> {item['end']}")

    if summary["worst_slack"] < 0:
        fail(f"setup not met at {summary['worst_slack']:.1f} ps")


if __name__ == "__main__":
    main()
