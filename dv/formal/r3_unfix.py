#!/usr/bin/env python3
"""Remove the response-slot fix from a copy of the RTL."""
import re
import sys
from pathlib import Path

root = Path(sys.argv[1])

# Each edit is a file, a pattern that must match exactly once, and its replacement.
EDITS = [
    # A parked request keeps its response slot
    ("rtl/bank/lt_tp_decide.v",
     r"(rb_upd_state_t4 = RB_PARKED;\s*\n\s*rsp_release_valid_t4 = )rsp_t4;",
     r"\g<1>1'b0;"),
    # A woken request needs no free slot
    ("rtl/bank/lt_tp_arb.v",
     r"\(\s*!\s*\w+\[mshr_wake_slot[^\]]*\][^()|]*\|\|\s*rsp_ok\[mshr_wake_slot\[[^\]]*\]\]\s*\)",
     "1'b1"),
    # A woken request takes no new slot
    ("rtl/bank/lt_tp_arb.v",
     r"sel_valid_t0 && sel_rsp_t0 && sel_core_t0",
     "sel_valid_t0 && sel_rsp_t0 && !tp_wake_take && sel_core_t0"),
]

for name, pattern, replacement in EDITS:
    path = root / name
    text = path.read_text()
    found = len(re.findall(pattern, text))
    if found != 1:
        sys.exit(f"r3_unfix: expected one match in {name}, found {found}")
    path.write_text(re.sub(pattern, replacement, text))
    print(f"r3_unfix: edited {name}")
