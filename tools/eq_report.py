#!/usr/bin/env python3
# eqcheck report reader
# Usage: eq_report.py [--counted] REPORT_JSON EXIT_STATUS SECONDS
# Prints one line that starts with proved, open, failed or unread, and exits 0 only on a full proof.
import json
import sys

args = sys.argv[1:]
counted_wanted = bool(args) and args[0] == "--counted"
if counted_wanted:
    args = args[1:]
if len(args) != 3:
    print("unread usage: eq_report.py [--counted] REPORT_JSON EXIT_STATUS SECONDS")
    sys.exit(1)
path, status, seconds = args[0], int(args[1]), int(args[2])

# Read the verdict and the compare points
try:
    with open(path) as handle:
        report = json.load(handle)
    comparison = report["comparison"]
    points = report["designs"][1]["compare_points"]
    verdict = report["verdict"]
    compared = comparison["compare_points_compared"]
    comparable = comparison["compare_points_comparable"]
    open_points = points["open"] + points["agreed_open"] + points["broken"]
    differences = comparison["differences_found"]
    counted = ""
    if counted_wanted:
        stores = report["counted"]["stores"]
        counted = (f" (counted: {report['counted']['outputs_compared']} outputs, "
                   f"{report['counted']['box_pins_compared']} macro pins, registers {stores[0]} and {stores[1]})")
except (OSError, ValueError, KeyError, IndexError, TypeError) as error:
    print(f"unread exit {status}, {seconds} s, report not read ({error})")
    sys.exit(1)

# Pass only on exit 0 and a report that shows a full proof
proved = (status == 0 and verdict == "EQUIVALENT" and not open_points and not differences
          and compared and compared == comparable)
word = "proved" if proved else ("open" if status == 2 else "failed")
line = (f"{word} exit {status}, {seconds} s, verdict {verdict}, {compared} of {comparable} points{counted}, "
        f"{open_points} open, {differences} differences")
if status != 0 and report.get("why"):
    line += ", " + " ".join(str(report["why"]).split())
print(line)
sys.exit(0 if proved else 1)
