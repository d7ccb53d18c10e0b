#!/usr/bin/env python3
"""Remove the response-slot fix from a copy of the RTL."""
import re
import sys
from pathlib import Path

root = Path(sys.argv[1])

# Each edit is a file, a pattern, the number of places it must match, and its replacement.
EDITS = [
    # A parked request keeps its response slot, at each of the three places a request parks
    ("rtl/bank/lt_tp_req.v",
     r"(req_rb_state = RB_PARKED;\s*\n\s*req_rsp_release = )rsp_t4;",
     3,
     r"\g<1>1'b0;"),
    # A woken request needs no free slot
    ("rtl/bank/lt_tp_arb.v",
     r"\(\s*!\s*\w+\[mshr_wake_slot[^\]]*\][^()|]*\|\|\s*rsp_ok\[mshr_wake_slot\[[^\]]*\]\]\s*\)",
     1,
     "1'b1"),
    # A woken request takes no new slot
    ("rtl/bank/lt_tp_arb.v",
     r"sel_rsp_t0 && sel_core_t0",
     1,
     "sel_rsp_t0 && !tp_wake_take && sel_core_t0"),
]

for name, pattern, count, replacement in EDITS:
    path = root / name
    text = path.read_text()
    found = len(re.findall(pattern, text))
    if found != count:
        sys.exit(f"r3_unfix: expected {count} matches in {name}, found {found}")
    path.write_text(re.sub(pattern, replacement, text))
    print(f"r3_unfix: edited {name}")
