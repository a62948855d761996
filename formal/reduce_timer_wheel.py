#!/usr/bin/env python3
"""Write a copy of lcc_timer_wheel.v with fewer slots for the timer wheel proof.

lcc_timer_wheel keeps its slot count as the localparam SLOTS = 4096 and
leaves the slot count of its head tables and occupancy search at their
defaults, so the proof cannot reduce it with a parameter. This script sets
SLOTS, derives the position and rescan period widths from it, and hands it
to the head tables and the search. Every edit must match exactly as often
as expected, so a change to the module stops the proof instead of proving
something else.

usage: reduce_timer_wheel.py SOURCE DEST SLOTS
"""
import re
import sys

source, dest, slots = sys.argv[1], sys.argv[2], int(sys.argv[3])
assert slots >= 16 and slots & (slots - 1) == 0, "SLOTS must be a power of two of at least 16"
text = open(source).read()

edits = [
    (r"localparam SLOTS = 4096;", f"localparam SLOTS = {slots};", 1),
    (r"localparam POSITION_WIDTH = 12;", "localparam POSITION_WIDTH = $clog2(SLOTS);", 1),
    (r"localparam PERIOD_LSB = 11;", "localparam PERIOD_LSB = $clog2(SLOTS) - 1;", 1),
    (r"\.COPIES(\s*)\(", r".SLOTS(SLOTS),\n      .COPIES\1(", 2),
    (r"\.BASE_WIDTH\(TICK_SLOT_WIDTH\)", ".SLOTS(SLOTS),\n      .BASE_WIDTH(TICK_SLOT_WIDTH)", 1),
]
for pattern, replacement, count in edits:
    text, made = re.subn(pattern, replacement, text)
    if made != count:
        sys.exit(f"reduce_timer_wheel: '{pattern}' matched {made} times, expected {count}")
if "4096" in text:
    sys.exit("reduce_timer_wheel: 4096 still appears in the reduced copy")
open(dest, "w").write(f"// Generated from {source} by formal/reduce_timer_wheel.py with SLOTS = {slots}.\n" + text)
