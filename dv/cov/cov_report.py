#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

BAR = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
WAIVER = re.compile(r"^(rtl/\S+)\s+([\d,\-]+)\s+\S.*$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as stream:
        for number, line in enumerate(stream, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "page" not in fields or "f" not in fields:
                fail(f"{path}:{number}: point without page or file")
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"line list not understood: {text}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(lines):
    out, lines = [], sorted(lines)
    for line in lines:
        if out and out[-1][1] + 1 == line:
            out[-1][1] = line
        else:
            out.append([line, line])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def rtl_file(name):
    name = os.path.relpath(name) if os.path.isabs(name) else name
    if not name.startswith("rtl/"):
        return None
    base = os.path.basename(name)
    if base.endswith("_chk.sv") or re.match(r"bgn_ram_\w+_macro\.v$", base):
        return None
    return name


def read_waivers(path):
    waived = defaultdict(set)
    section = False
    with open(path) as stream:
        lines = stream.read().splitlines()
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.match(r"^-{3,}$", lines[index + 1]):
            section = line.strip() == "Code coverage"
        match = WAIVER.match(line) if section else None
        if match:
            waived[match.group(1)] |= line_set(match.group(2))
    return waived


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--expect", required=True, help="file of data file names, one a line")
    parser.add_argument("--test-plan", required=True)
    args = parser.parse_args()

    with open(args.expect) as stream:
        expected = [name.strip() for name in stream if name.strip()]
    missing = [name for name in expected if not os.path.isfile(os.path.join(args.data, name + ".dat"))]
    if not expected or missing:
        fail(f"{len(missing)} of {len(expected)} data files missing: {' '.join(missing[:8])}")
    print(f"coverage: {len(expected)} data files merged")

    # LINES AND BRANCHES PER UNIT
    counts = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: [0, 0])
    bins, properties = [], []
    for fields, count in read_points(args.merged):
        page = fields["page"]
        if page == "v_user/tb_cover":
            bins.append((fields.get("o", "?"), count))
            continue
        if page.startswith("v_user/"):
            properties.append((f"{fields['f']}:{fields.get('l', '?')} {fields.get('o', '')}", count))
            continue
        name = rtl_file(fields["f"])
        if name is None or not (page.startswith("v_line/") or page.startswith("v_branch/")):
            continue
        for line in line_set(fields.get("S", fields.get("l", ""))):
            counts[name][line] = max(counts[name][line], count)
        if page.startswith("v_branch/"):
            unit = name.split("/")[1]
            branches[unit][0] += count > 0
            branches[unit][1] += 1
    if not counts:
        fail("no RTL line points in the merged data")

    waived = read_waivers(args.test_plan)
    units = defaultdict(lambda: [0, 0, 0])
    unexplained = []
    for name in sorted(counts):
        unit = units[name.split("/")[1]]
        missed = {line for line, count in counts[name].items() if count == 0}
        unit[0] += len(counts[name]) - len(missed)
        unit[1] += len(counts[name])
        unit[2] += len(missed & waived[name])
        if missed - waived[name]:
            unexplained.append(f"  {name} {ranges(missed - waived[name])}")

    # The bar applies to the lines that are not listed as unreachable
    status = 0
    print(f"{'unit':8} {'lines':>13} {'line %':>7} {'listed':>7} {'unlisted %':>10} {'branches':>13} {'branch %':>8}")
    for name, (hit, total, listed) in sorted(units.items()):
        branch_hit, branch_total = branches[name]
        branch = f"{100.0 * branch_hit / branch_total:7.1f}%" if branch_total else "      -"
        percent = 100.0 * hit / total
        counted = 100.0 * hit / (total - listed) if total > listed else 100.0
        verdict = "" if counted >= BAR else f"  below {BAR:.0f}%"
        status |= counted < BAR
        print(f"{name:8} {hit:6}/{total:<6} {percent:6.1f}% {listed:7} {counted:9.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {branch}{verdict}")
    if unexplained:
        status = 1
        print("uncovered lines not listed in the test plan:")
        print("\n".join(unexplained))

    # COVER BINS
    if not bins:
        fail("no testbench cover bins in the merged data")
    holes = [name for name, count in bins if count == 0]
    print(f"testbench cover bins: {len(bins) - len(holes)} of {len(bins)} hit")
    for name, count in sorted(bins):
        print(f"  {name:45} {count:10}{'  hole' if count == 0 else ''}")
    if properties:
        print(f"RTL cover properties: {sum(count > 0 for _, count in properties)} of {len(properties)} hit")
        for name, count in sorted(properties):
            print(f"  {name:60} {count:10}{'  hole' if count == 0 else ''}")
    return status


if __name__ == "__main__":
    sys.exit(main())
