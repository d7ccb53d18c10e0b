#!/usr/bin/env python3
"""Print the sign-off figures of the layout block from the flow's reports.

Fails on a missing report or section, a line it cannot parse, an unrouted net,
a router DRC violation or a negative setup or hold slack at any corner."""
import glob
import os
import re
import sys

DESIGN = "asap7/lt_l2_layout/base"
CORNERS = ["WC", "BC"]
NUM = r"-?[0-9]+(?:\.[0-9]+)?"
SECTIONS = ["area", "routing"] + [f"corner {corner}" for corner in CORNERS] + ["end"]
PATTERNS = {
    "area": [rf"die (?P<die_x>{NUM}) x (?P<die_y>{NUM}) um",
             rf"core area (?P<core>{NUM}) um2",
             rf"standard cells (?P<cells>[0-9]+), area (?P<cell_area>{NUM}) um2",
             rf"macros (?P<macros>[0-9]+), area (?P<macro_area>{NUM}) um2",
             r"fill, decap and tap cells (?P<physical>[0-9]+)",
             r"hold buffers (?P<hold_buffers>[0-9]+)",
             rf"utilization (?P<util>{NUM}) %"],
    "routing": [r"signal nets (?P<nets>[0-9]+), unrouted (?P<unrouted>[0-9]+)"],
    "corner": [rf"(?P<check>setup|hold) worst slack (?P<wns>{NUM}) ps, total negative slack "
               rf"(?P<tns>{NUM}) ps, failing endpoints (?P<failing>[0-9]+)"],
    "end": [],
}
DRC_PATTERNS = [r"violation type: (?P<type>.+)", r"srcs:.*", r"congestion information:.*",
                rf"bbox = \( ?{NUM}, {NUM} ?\) - \( ?{NUM}, {NUM} ?\) on Layer \S+",
                r"comment:.*"]
HOLD_BUFFERS = re.compile(r"\[INFO RSZ-0032\] Inserted (?P<count>[0-9]+) hold buffers")
HOLD_STAGES = ["4_1_cts", "5_1_grt"]
ELAPSED = re.compile(r"Elapsed time: (?:(?P<h>[0-9]+):)?(?P<m>[0-9]+):(?P<s>[0-9.]+)\[h:\]min:sec\. "
                     r".*Peak memory: (?P<mem>[0-9]+)KB\.")


def fail(message):
    sys.exit(f"layout report: {message}")


def read_lines(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def read_checks(path):
    body = {}
    current = None
    for line in read_lines(path):
        if line.startswith("=== "):
            current = line[4:]
            if current not in SECTIONS:
                fail(f"unknown section {current} in {path}")
            body[current] = []
        elif current is None:
            fail(f"line before the first section in {path}: {line}")
        else:
            body[current].append(line.strip())
    missing = [name for name in SECTIONS if name not in body]
    if missing:
        fail(f"missing sections in {path}: {', '.join(missing)}")

    found = {}
    for name in SECTIONS:
        patterns = PATTERNS[name.split()[0]]
        for text in body[name]:
            if not text:
                continue
            match = next((m for m in (re.fullmatch(p, text) for p in patterns) if m), None)
            if match is None:
                fail(f"unparsed line in section {name}: {text}")
            values = match.groupdict()
            key = values.pop("check", None)
            for field, value in values.items():
                found[(name, f"{key} {field}" if key else field)] = value
    return found


def read_drc(path):
    count = 0
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        match = next((m for m in (re.fullmatch(p, text) for p in DRC_PATTERNS) if m), None)
        if match is None:
            fail(f"unparsed line in {path}: {text}")
        if match.groupdict().get("type"):
            count += 1
    return count


def read_times(log_dir):
    times = []
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        for line in read_lines(path):
            match = ELAPSED.search(line)
            if match:
                seconds = int(match["h"] or 0) * 3600 + int(match["m"]) * 60 + float(match["s"])
                times.append((os.path.basename(path)[:-4], seconds, int(match["mem"]) / 1e6))
    if not times:
        fail(f"no stage times in {log_dir}")
    return times


def read_hold_buffers(log_dir):
    counts = []
    for stage in HOLD_STAGES:
        lines = read_lines(os.path.join(log_dir, f"{stage}.log"))
        counts.append((stage, sum(int(m["count"]) for m in map(HOLD_BUFFERS.search, lines) if m)))
    return counts


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: layout_report.py FLOW_DIR")
    flow_dir = sys.argv[1]
    reports = os.path.join(flow_dir, "reports", DESIGN)
    checks = read_checks(os.path.join(reports, "6_layout_checks.rpt"))
    drc = read_drc(os.path.join(reports, "5_route_drc.rpt"))
    times = read_times(os.path.join(flow_dir, "logs", DESIGN))
    hold_buffers = read_hold_buffers(os.path.join(flow_dir, "logs", DESIGN))

    def value(section, field):
        if (section, field) not in checks:
            fail(f"no {field} in section {section}")
        return checks[(section, field)]

    # Print the figures
    print(f"die: {value('area', 'die_x')} x {value('area', 'die_y')} um, "
          f"core area {float(value('area', 'core')):.0f} um2")
    print(f"area: standard cells {float(value('area', 'cell_area')):.0f} um2, "
          f"macros {float(value('area', 'macro_area')):.0f} um2")
    print(f"cells: {value('area', 'cells')} standard cells, {value('area', 'macros')} macros, "
          f"{value('area', 'physical')} fill, decap and tap cells")
    print(f"utilization: {float(value('area', 'util')):.1f}%")
    print(f"routing: {value('routing', 'nets')} signal nets, {value('routing', 'unrouted')} unrouted, "
          f"{drc} router DRC violations")
    misses = []
    for corner in CORNERS:
        section = f"corner {corner}"
        for check in ("setup", "hold"):
            wns = float(value(section, f"{check} wns"))
            tns = float(value(section, f"{check} tns"))
            failing = int(value(section, f"{check} failing"))
            print(f"{corner} {check}: worst slack {wns:.1f} ps, total negative slack {tns:.1f} ps, "
                  f"failing endpoints {failing}")
            if wns < 0 or failing:
                misses.append(f"{corner} {check} slack")
    print("hold buffers inserted: " + ", ".join(f"{count} in {stage}" for stage, count in hold_buffers) +
          f", {sum(count for _, count in hold_buffers)} in all, {value('area', 'hold_buffers')} in the routed layout")
    for stage, seconds, memory in times:
        print(f"stage {stage}: {seconds:.0f} s, peak memory {memory:.1f} GB")
    print(f"flow total: {sum(seconds for _, seconds, _ in times):.0f} s")

    # Judge the block
    if int(value("routing", "unrouted")):
        misses.append("unrouted nets")
    if drc:
        misses.append("router DRC violations")
    if misses:
        fail("failed: " + ", ".join(misses))
    print("layout report: every net routed, no DRC violation, no negative slack at WC or BC")


if __name__ == "__main__":
    main()
