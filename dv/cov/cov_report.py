#!/usr/bin/env python3
"""Line, branch and cover-point figures of rtl/ from a merged Verilator coverage file.

usage: cov_report.py MERGED_DAT EXCLUSIONS [--known FILE] [--list-missed]
"""
import re
import sys
from collections import defaultdict

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "page", "o"):
                if key not in fields:
                    fail(f"{path}:{number}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage points")
    return points


def read_exclusions(path):
    lines = {}
    covers = {}
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("line", "cover"):
                fail(f"{path}:{number}: expected 'line FILE:LINE reason' or 'cover NAME reason'")
            kind, name, reason = parts
            if len(reason.split()) < 4:
                fail(f"{path}:{number}: the reason is too short")
            if kind == "line":
                file_name, _, line = name.rpartition(":")
                if not file_name or not line.isdigit():
                    fail(f"{path}:{number}: expected FILE:LINE")
                lines[(file_name, int(line))] = number
            else:
                covers[name] = number
    return lines, covers


def read_known(path):
    """cover points listed as known misses, one "cover NAME" line each"""
    names = set()
    with open(path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if len(words) == 2 and words[0] == "cover":
                names.add(words[1])
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) < 3:
        fail("usage: cov_report.py MERGED_DAT EXCLUSIONS [--known FILE] [--list-missed]")
    list_missed = "--list-missed" in sys.argv[3:]
    known_misses = set()
    if "--known" in sys.argv[3:]:
        known_misses = read_known(sys.argv[sys.argv.index("--known") + 1])
    points = read_points(sys.argv[1])
    excluded_lines, excluded_covers = read_exclusions(sys.argv[2])
    used_lines = set()
    used_covers = set()

    # points of all instances and runs summed by source position; a line counts as covered when every
    # block that spans it ran at least once
    line_blocks = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    for fields, count in points:
        page = fields["page"].split("/")[0]
        file_name = fields["f"]
        if page == "v_user":
            name = fields["o"]
            cover_hits[(file_name, int(fields["l"]), name)] += count
            continue
        if not file_name.startswith("rtl/"):
            continue
        if page == "v_line":
            block = (fields["l"], fields.get("n", ""), fields["o"])
            for line in parse_lines(fields.get("S", fields["l"])):
                key = (file_name, line)
                if key in excluded_lines:
                    used_lines.add(key)
                else:
                    line_blocks[key][block] += count
        elif page == "v_branch":
            key = (file_name, int(fields["l"]))
            if key in excluded_lines:
                used_lines.add(key)
            else:
                branch_hits[(file_name, int(fields["l"]), fields.get("n", ""), fields["o"])] += count
        else:
            fail(f"unexpected coverage page {fields['page']}")

    line_covered = {key: all(v > 0 for v in blocks.values()) for key, blocks in line_blocks.items()}

    files = sorted({key[0] for key in line_covered} | {key[0] for key in branch_hits})
    rows = []
    missed = []
    for file_name in files:
        lines = [key for key in line_covered if key[0] == file_name]
        branches = [key for key in branch_hits if key[0] == file_name]
        line_hit = sum(line_covered[key] for key in lines)
        branch_hit = sum(branch_hits[key] > 0 for key in branches)
        rows.append((file_name, line_hit, len(lines), branch_hit, len(branches)))
        missed += [f"line   {k[0]}:{k[1]}" for k in sorted(lines) if not line_covered[k]]
        missed += [f"branch {k[0]}:{k[1]} col {k[2]} {k[3]}" for k in sorted(branches) if not branch_hits[k]]

    print(f"{'file':42} {'lines':>16} {'branches':>16}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    for file_name, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{file_name:42} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
        unit = units[file_name.split("/")[1]]
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            unit[index] += value
    print()
    total = [0, 0, 0, 0]
    for unit_name in sorted(units):
        figures = units[unit_name]
        print(f"unit {unit_name:8} lines {figures[0]}/{figures[1]} {percent(figures[0], figures[1]):.1f}%  "
              f"branches {figures[2]}/{figures[3]} {percent(figures[2], figures[3]):.1f}%")
        total = [a + b for a, b in zip(total, figures)]
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    silent = sorted({fields["f"] for fields, _ in points if fields["f"].startswith("rtl/")} - set(files))
    if silent:
        print(f"rtl files with no line or branch point left: {' '.join(silent)}")
    print(f"total rtl lines {total[0]}/{total[1]} {line_percent:.1f}%  "
          f"branches {total[2]}/{total[3]} {branch_percent:.1f}%")

    # cover points of the bound checkers
    print()
    cover_missed = []
    for (file_name, line, name), count in sorted(cover_hits.items()):
        if name in excluded_covers:
            used_covers.add(name)
            state = "excluded"
        elif count:
            state = "hit"
            if name in known_misses:
                print(f"coverage: {name} is listed as a known miss but was hit")
        elif name in known_misses:
            state = "KNOWN"
        else:
            state = "MISSED"
            cover_missed.append(name)
        print(f"cover {state:8} {count:10} {name} ({file_name}:{line})")

    status = 0
    for key, number in excluded_lines.items():
        if key not in used_lines:
            print(f"coverage: exclusion on line {number} matches no point ({key[0]}:{key[1]})")
            status = 1
    for name, number in excluded_covers.items():
        if name not in used_covers:
            print(f"coverage: exclusion on line {number} matches no cover point ({name})")
            status = 1
    if list_missed:
        print()
        print("\n".join(missed))
    if line_percent < TARGET:
        print(f"coverage: lines {line_percent:.1f}% below {TARGET:.0f}%")
        status = 1
    if branch_percent < TARGET:
        print(f"coverage: branches {branch_percent:.1f}% below {TARGET:.0f}%")
        status = 1
    if cover_missed:
        print(f"coverage: {len(cover_missed)} cover points missed: {' '.join(cover_missed)}")
        status = 1
    print(f"coverage: {'PASS' if status == 0 else 'FAIL'}")
    sys.exit(status)


if __name__ == "__main__":
    main()
