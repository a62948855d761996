#!/usr/bin/env python3
# usage: plant_drain.py SOURCE DEST
import sys

# The copy of lcc_cal_drain drops the second direct sub-list of every slot
# it loads, so a slot's second node inserted there is never released. The
# edit must match exactly once, so that a change to the module stops the
# proof rather than letting it run on an unaltered copy.
source, dest = sys.argv[1], sys.argv[2]
text = open(source).read()
pattern = "direct_heads_valid & {SUBLISTS{load2_sources_reg[0]}}"
planted = "direct_heads_valid & 4'b1101 & {SUBLISTS{load2_sources_reg[0]}}"
if text.count(pattern) != 1:
    sys.exit(f"plant_drain: '{pattern}' matched {text.count(pattern)} times, expected 1")
open(dest, "w").write(f"// Planted fault copy of {source} written by formal/plant_drain.py.\n"
                      + text.replace(pattern, planted))
