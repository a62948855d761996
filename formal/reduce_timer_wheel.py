#!/usr/bin/env python3
# usage: reduce_timer_wheel.py SOURCE DEST SLOTS
import re
import sys

# lcc_timer_wheel keeps its slot count in the localparam SLOTS and leaves
# its head tables and occupancy search at their default of 4,096 slots, so
# the copy sets SLOTS, derives the widths from it and hands it on. Each edit
# must match as often as expected, so that a change to the module stops the
# proof rather than letting it prove the full-size wheel or a broken copy.
source, dest, slots = sys.argv[1], sys.argv[2], int(sys.argv[3])
assert slots >= 16 and slots & (slots - 1) == 0, "SLOTS must be a power of two of at least 16"
text = open(source).read()

edits = [
    (r"localparam SLOTS = 4096;", f"localparam SLOTS = {slots};", 1),
    (r"localparam POSITION_WIDTH = 12;", "localparam POSITION_WIDTH = $clog2(SLOTS);", 1),
    (r"localparam PERIOD_LSB = 11;", "localparam PERIOD_LSB = $clog2(SLOTS) - 1;", 1),
    (r"(lcc_cal_heads\s*#\(\s*)", r"\1.SLOTS(SLOTS),\n      ", 2),
    (r"(lcc_cal_find\s*#\(\s*)", r"\1.SLOTS(SLOTS),\n      ", 1),
]
for pattern, replacement, count in edits:
    text, made = re.subn(pattern, replacement, text)
    if made != count:
        sys.exit(f"reduce_timer_wheel: '{pattern}' matched {made} times, expected {count}")
if "4096" in text:
    sys.exit("reduce_timer_wheel: 4096 still appears in the reduced copy")
open(dest, "w").write(f"// Generated from {source} by formal/reduce_timer_wheel.py with SLOTS = {slots}.\n" + text)
