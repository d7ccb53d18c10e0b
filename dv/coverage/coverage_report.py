#!/usr/bin/env python3
# Coverage figures of the shipped RTL

import argparse
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Units by file name, first match wins
UNITS = [
    ("lt_ingress", r"lt_ingress\.v$"),
    ("lt_egress", r"lt_egress\.v$"),
    ("lt_tagpipe", r"(lt_tagpipe|lt_tp_\w+)\.v$"),
    ("lt_dir", r"lt_dir\w*\.v$"),
    ("lt_mshr", r"lt_mshr\w*\.v$"),
    ("lt_replay", r"lt_replay\.v$"),
    ("lt_data", r"lt_data\w*\.v$"),
    ("lt_evict", r"lt_evict\.v$"),
    ("lt_plru", r"lt_plru\.v$"),
    ("lt_wbb", r"lt_wbb\.v$"),
    ("lt_bank", r"lt_bank\w*\.v$"),
    ("lt_fabric", r"lt_fabric\.v$"),
    ("lt_snoop_tracker", r"lt_snoop_tracker\.v$"),
    ("lt_umon", r"lt_umon\.v$"),
    ("lt_prefetch", r"lt_prefetch\w*\.v$"),
    ("lt_part", r"lt_part\w*\.v$"),
    ("lt_ras", r"lt_ras\w*\.v$"),
    ("lt_maint", r"lt_maint\w*\.v$"),
    ("lt_csr", r"lt_csr\w*\.v$"),
    ("common", r"^rtl/(common|include)/"),
    ("lt_l2", r"^rtl/lt_l2\.v$"),
]

# Comments of the points that are one arm of a decision
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class CoverageError(Exception):
    pass


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return None


def shipped(path):
    return (path.startswith("rtl/") and path.endswith((".v", ".vh"))
            and not path.startswith(("rtl/chk/", "rtl/macros/", "rtl/lint/")))


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    while path.startswith("./"):
        path = path[2:]
    return path


# Read Verilator's coverage data: one "C '<keys>' <count>" line per point
def read_points(path, root):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise CoverageError(f"coverage data {path} is missing or empty")
    points = []
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = record.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse: {text[:80]}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                if "\x02" not in field:
                    raise CoverageError(f"{path}:{number}: key without value: {field[:40]}")
                key, value = field.split("\x02", 1)
                keys[key] = value
            if "t" not in keys or "f" not in keys:
                raise CoverageError(f"{path}:{number}: point without type or file")
            keys["f"] = relative(keys["f"], root)
            points.append((keys, int(match.group(2))))
    if not points:
        raise CoverageError(f"coverage data {path} holds no points")
    return points


# Read the DA records of the lcov file that verilator_coverage wrote
def read_lines(path, root):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise CoverageError(f"lcov file {path} is missing or empty")
    lines = {}
    source = None
    known = re.compile(r"^(TN:.*|BRDA:\d+,\d+,[^,]*,(\d+|-)|BRF:\d+|BRH:\d+|LF:\d+|LH:\d+|FN:.*|FNDA:.*|FNF:\d+|FNH:\d+)$")
    with open(path, encoding="utf-8") as info:
        for number, text in enumerate(info, 1):
            text = text.rstrip("\n")
            if text.startswith("SF:"):
                source = relative(text[3:], root)
            elif text == "end_of_record":
                source = None
            elif text.startswith("DA:"):
                match = re.match(r"^DA:(\d+),(\d+)(,.*)?$", text)
                if not match or source is None:
                    raise CoverageError(f"{path}:{number}: cannot parse: {text}")
                key = (source, int(match.group(1)))
                lines[key] = max(lines.get(key, 0), int(match.group(2)))
            elif not known.match(text):
                raise CoverageError(f"{path}:{number}: cannot parse: {text}")
    if not lines:
        raise CoverageError(f"lcov file {path} holds no DA records")
    return lines


# Read the entries of a list file: every line that is neither empty nor a comment
def read_listing(path, what):
    if not os.path.isfile(path):
        raise CoverageError(f"{what} {path} is missing")
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if text and not text.startswith("#"):
                yield number, text


# Read the exclusions: "<file>:<first>[-<last>] | <text on the first line> | <reason>"
def read_exclusions(path, root):
    ranges = []
    for number, text in read_listing(path, "exclusions file"):
        fields = [field.strip() for field in text.split("|")]
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?$", fields[0])
        if len(fields) != 3 or not match or not fields[1] or not fields[2]:
            raise CoverageError(f"{path}:{number}: cannot parse: {text}")
        source, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        try:
            with open(os.path.join(root, source), encoding="utf-8") as rtl:
                body = rtl.read().split("\n")
        except OSError:
            raise CoverageError(f"{path}:{number}: no file {source}")
        if last < first or last > len(body) or fields[1] not in body[first - 1]:
            raise CoverageError(f"{path}:{number}: line {first} of {source} no longer reads '{fields[1]}'")
        ranges.append((source, first, last, fields[2], number))
    return ranges


# Read a list of bins: "<covergroup type>::<coverpoint or cross>::<bin> <text>"
def read_bins(path, what):
    entries = []
    for number, text in read_listing(path, what):
        fields = text.split(None, 1)
        parts = fields[0].split("::")
        if len(parts) != 3 or not all(parts):
            raise CoverageError(f"{path}:{number}: cannot parse: {text}")
        entries.append((tuple(parts), number, fields[1] if len(fields) > 1 else ""))
    return entries


# Read the cover points, each with its description
def read_cover_points(path):
    wanted = [(key, number) for key, number, _ in read_bins(path, "cover point list")]
    if not wanted:
        raise CoverageError(f"cover point list {path} names no bin")
    return wanted


# Read the known misses, each with its reason
def read_known_misses(path):
    known = {}
    for key, number, reason in read_bins(path, "known-miss list"):
        if not reason:
            raise CoverageError(f"{path}:{number}: needs a bin and a reason")
        known[key] = number
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point figures")
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--info", required=True, help="lcov file written from the merged data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-misses", required=True, help="listed bins not hit yet, each with its reason")
    parser.add_argument("--report", required=True, help="file for the uncovered lines and branches")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    failures = []

    try:
        points = read_points(args.data, root)
        lines = read_lines(args.info, root)
        exclusions = read_exclusions(args.exclusions, root)
    except CoverageError as error:
        print(f"coverage: FAIL, {error}")
        return 1

    # Keep the RTL's lines, merged over instances
    rtl_lines = {key: count for key, count in lines.items() if shipped(key[0])}

    # Keep the RTL's branch arms, merged over instances and configurations
    branches = {}
    comments = {}
    for keys, count in points:
        if keys["t"] not in ("line", "branch") or not shipped(keys["f"]):
            continue
        comment = keys.get("o", "")
        comments[(keys["t"], comment)] = comments.get((keys["t"], comment), 0) + 1
        if keys["t"] == "branch" or comment in BRANCH_ARMS:
            key = (keys["f"], int(keys.get("l", 0)), int(keys.get("n", 0)), comment)
            branches[key] = branches.get(key, 0) + count
    unknown = [item for item in comments if item[0] == "line" and item[1] not in BRANCH_ARMS | {"block"}]
    if unknown:
        print(f"coverage: FAIL, line points of an unknown kind: {sorted(unknown)}")
        return 1

    # Every module with procedural code must have been instrumented. Continuous assignments without a
    # conditional operator carry no coverage point, so a purely structural module has no records.
    sources = {key[0] for key in rtl_lines}
    for path in sorted(os.path.relpath(os.path.join(folder, name), root)
                       for folder, _, names in os.walk(os.path.join(root, "rtl")) for name in names):
        if not shipped(path):
            continue
        if unit_of(path) is None:
            failures.append(f"{path} belongs to no unit")
        if path.endswith(".v") and path not in sources:
            with open(os.path.join(root, path), encoding="utf-8") as rtl:
                body = rtl.read()
            if re.search(r"\b(always|initial)\b|\?", body):
                failures.append(f"{path} has procedural code but no coverage records")
            else:
                print(f"coverage: {path} is structural and has no coverage points")

    # Apply the exclusions
    def excluded(source, line):
        return any(source == item[0] and item[1] <= line <= item[2] for item in exclusions)

    used = set()
    for item in exclusions:
        if any(key[0] == item[0] and item[1] <= key[1] <= item[2] for key in rtl_lines):
            used.add(item[4])
    for item in exclusions:
        if item[4] not in used:
            failures.append(f"exclusion at line {item[4]} of {args.exclusions} covers no coverage record")
    excluded_lines = sum(1 for key in rtl_lines if excluded(*key))
    excluded_branches = sum(1 for key in branches if excluded(key[0], key[1]))
    rtl_lines = {key: count for key, count in rtl_lines.items() if not excluded(*key)}
    branches = {key: count for key, count in branches.items() if not excluded(key[0], key[1])}

    # Sum per unit
    figures = {name: [0, 0, 0, 0] for name, _ in UNITS}
    for (source, _), count in rtl_lines.items():
        figure = figures[unit_of(source)]
        figure[0] += 1
        figure[1] += count > 0
    for (source, *_), count in branches.items():
        figure = figures[unit_of(source)]
        figure[2] += 1
        figure[3] += count > 0

    print(f"{'unit':<18} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for name, _ in UNITS:
        total, hit, branch_total, branch_hit = figures[name]
        print(f"{name:<18} {hit:>7}/{total:<7} {percent(hit, total):>6.1f}% "
              f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>6.1f}%")
    line_total = sum(figure[0] for figure in figures.values())
    line_hit = sum(figure[1] for figure in figures.values())
    branch_total = sum(figure[2] for figure in figures.values())
    branch_hit = sum(figure[3] for figure in figures.values())
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':<18} {line_hit:>7}/{line_total:<7} {line_percent:>6.1f}% "
          f"{branch_hit:>7}/{branch_total:<7} {branch_percent:>6.1f}%")
    print(f"coverage: {excluded_lines} lines and {excluded_branches} branches excluded by {len(exclusions)} entries")

    # Write every uncovered line and branch, per unit
    texts = {}

    def source_text(source, line):
        if source not in texts:
            with open(os.path.join(root, source), encoding="utf-8") as rtl:
                texts[source] = rtl.read().split("\n")
        body = texts[source]
        return body[line - 1].strip() if 0 < line <= len(body) else ""

    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as report:
        for name, _ in UNITS:
            missed_lines = sorted(key for key, count in rtl_lines.items() if count == 0 and unit_of(key[0]) == name)
            missed_branches = sorted(key for key, count in branches.items() if count == 0 and unit_of(key[0]) == name)
            total, hit, unit_branches, unit_branch_hit = figures[name]
            report.write(f"== {name}: lines {hit}/{total}, branches {unit_branch_hit}/{unit_branches}\n")
            for source, line in missed_lines:
                report.write(f"line   {source}:{line}: {source_text(source, line)}\n")
            for source, line, column, comment in missed_branches:
                report.write(f"branch {source}:{line}.{column} {comment}: {source_text(source, line)}\n")
    print(f"coverage: uncovered lines and branches in {args.report}")

    # Check the targets
    if line_percent < LINE_TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%")

    # Check the cover points against the covergroup bins
    bins = {}
    for keys, count in points:
        if keys["t"] != "covergroup":
            continue
        page = keys.get("page", "")
        hier = keys.get("h", "")
        if not page.startswith("v_covergroup/") or hier.count(".") < 2:
            print(f"coverage: FAIL, covergroup point that cannot be read: page {page}, hierarchy {hier}")
            return 1
        group = page[len("v_covergroup/"):]
        _, point, name = hier.split(".", 2)
        key = (group, point, name)
        bins[key] = bins.get(key, 0) + count
    try:
        wanted = read_cover_points(args.cover_points)
        known = read_known_misses(args.known_misses)
    except CoverageError as error:
        failures.append(str(error))
        wanted = []
        known = {}
    listed = {key for key, _ in wanted}
    missing = [(key, number) for key, number in wanted if key not in bins]
    unhit = [(key, number) for key, number in wanted if key in bins and bins[key] == 0]
    hit = len(wanted) - len(missing) - len(unhit)
    print(f"coverage: {hit} of {len(wanted)} listed cover points hit, {len(bins)} covergroup bins in the data")
    for key, number in missing:
        failures.append(f"cover point {'::'.join(key)} (line {number}) is not in the coverage data")
    known_unhit = 0
    for key, number in unhit:
        if key in known:
            known_unhit += 1
            print(f"coverage: known miss, not counted: {'::'.join(key)}")
        else:
            failures.append(f"cover point {'::'.join(key)} (line {number}) has no hit")
    for key, number in sorted(known.items()):
        if key not in listed:
            failures.append(f"known miss {'::'.join(key)} (line {number} of {args.known_misses}) is not a listed cover point")
        elif bins.get(key, 0) > 0:
            print(f"coverage: listed as a known miss but hit now: {'::'.join(key)}")
    if known_unhit:
        print(f"coverage: {known_unhit} listed cover points not hit and listed as known misses")

    for failure in failures:
        print(f"coverage: FAIL, {failure}")
    if failures:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
