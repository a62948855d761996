#!/usr/bin/env python3
"""Draw the planted-fault table: 30 RTL lines picked with shuf, half in control logic.

draw.py SEED prints a whole table. draw.py --add SEED COUNT FILE... prints COUNT more rows
drawn from FILE..., numbered after the last row of dv/mutants/table.tsv and skipping lines
the table already holds, to be appended to it. A later draw takes a new seed and only adds rows.
"""
import hashlib
import os
import random
import re
import subprocess
import sys

# unit files and the tests that should catch a fault in them
UNITS = {
    "rtl/lcc_fb_validate.v": "fbmath_validate",
    "rtl/lcc_delay_est.v": "fbmath_delay",
    "rtl/lcc_ecn_est.v": "fbmath_ecn",
    "rtl/lcc_ctrl_law.v": "fbmath_law",
    "rtl/lcc_recip.v": "fbmath_recip",
    "rtl/lcc_pace.v": "fbmath_pace",
    "rtl/lcc_sched.v": "txpath_sched",
    "rtl/lcc_release_time.v": "txpath_sched",
    "rtl/lcc_release_product.v": "txpath_sched",
    "rtl/lcc_wrr.v": "txpath_wrr",
    "rtl/lcc_path_sel.v": "txpath_path_sel",
    "rtl/lcc_admit.v": "txpath_admit",
    "rtl/lcc_out.v": "txpath_out",
    "rtl/lcc_csr.v": "csr_registers csr_counters csr_commands csr_apply",
    "rtl/lcc_skid.v": "skid",
    "rtl/lcc_fifo.v": "fifo",
    "rtl/lcc_ram_1r1w.v": "ram ram_macro",
    "rtl/lcc_conn_store.v": "store store_seed2",
    "rtl/lcc_store_feedback.v": "store store_seed2",
    "rtl/lcc_store_release.v": "store store_seed2",
    "rtl/lcc_store_issue.v": "store store_seed2",
    "rtl/lcc_issue_queues.v": "store store_seed2",
    "rtl/lcc_issue_history.v": "store store_seed2",
    "rtl/lcc_issue_maint.v": "store store_seed2 store_command_wait",
    "rtl/lcc_issue_pick.v": "store store_seed2",
    "rtl/lcc_store_banks.v": "store store_seed2",
    "rtl/lcc_store_maint.v": "store store_seed2 store_command_wait",
    "rtl/lcc_store_insert.v": "store store_seed2",
    "rtl/lcc_store_forward.v": "store store_seed2",
    "rtl/lcc_store_record_fields.v": "store store_seed2",
    "rtl/lcc_store_queue_fields.v": "store store_seed2",
    "rtl/lcc_calendar.v": "calendar_random calendar_crowded calendar_crowded_coarse calendar_overflow calendar_jump",
    "rtl/lcc_cal_find.v": "calendar_find calendar_random",
    "rtl/lcc_cal_heads.v": "calendar_random calendar_crowded calendar_crowded_coarse",
    "rtl/lcc_cal_drain.v": "calendar_random calendar_crowded calendar_pops",
    "rtl/lcc_cal_engine.v": "calendar_crowded_coarse calendar_overflow calendar_jump calendar_random",
    "rtl/lcc_cal_ready.v": "calendar_pops calendar_random",
    "rtl/lcc_timer_wheel.v": "timer_wheel_random timer_wheel_bound timer_wheel_overflow timer_wheel_reopen",
    "rtl/lcc_timeout_op.v": "store top_timer_backoff top_timer_probe_format top_timer_lost_bytes top_timer_late_ack"
    " top_timer_recycled_probe top_timer_close_reopen top_timer_parked_timeout top_timer_path_check"
    " top_timer_late_fire",
    "rtl/lcc_store_timeout.v": "store store_scrub top_timer_backoff top_timer_probe_format top_timer_lost_bytes"
    " top_timer_late_ack top_timer_recycled_probe top_timer_close_reopen top_timer_parked_timeout top_timer_path_check",
    "rtl/lcc_scrub_walk.v": "store_scrub",
    "rtl/lcc_engine_time.v": "top_time_forward_step top_backward_step_traffic top_time_backward_credit",
}

# fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", "<"),
    (" > ", " <= "),
    (" < ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (">>", "<<"),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

DECLARATION = re.compile(r"^\s*(input|output|wire|reg|localparam|parameter|integer|genvar|module|endmodule|`include|\.)")
# a net declared with its driver is logic, like an assign
NET_ASSIGNMENT = re.compile(r"^\s*wire\b[^=;]*=(?!=)")
LOOP = re.compile(r"\bfor\s*\(")
ARITHMETIC = re.compile(r"[+*]| - |>>|<<| < | > |>=")
CONTROL = re.compile(r"\b(if|case|else)\b|\?|&&|\|\||valid|ready|state|hold|issue|grant|credit|busy|done")


def in_replication(text, index):
    opening = text.rfind("{(", 0, index)
    return opening >= 0 and text.find(")", opening, index) < 0


def mutation(text):
    for old, new in OPERATORS:
        if old == "!" and "!=" in text:
            continue
        index = text.find(old)
        if index >= 0 and not in_replication(text, index):
            return old, new
    return None


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            body = line.split("//")[0].rstrip()
            declaration = DECLARATION.match(body) and not NET_ASSIGNMENT.match(body)
            if not body.strip() or declaration or "<=" not in body and "=" not in body:
                if not (body.strip().startswith("if") or "?" in body):
                    continue
            if declaration:
                continue
            if LOOP.search(body):
                continue
            change = mutation(body)
            if change is None:
                continue
            if CONTROL.search(body):
                kind = "control"
            elif ARITHMETIC.search(body) and change[0] not in ("1'b0", "1'b1"):
                kind = "data"
            else:
                continue
            rows.append((path, number, kind, body, change))
    return rows


def shuf(lines, seed, count):
    if count == 0:
        return []
    source = f"/tmp/lcc_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        for index in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{index}".encode()).digest())
    text = "\n".join(lines) + "\n"
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True).stdout
    os.remove(source)
    return picked.splitlines()


def add(seed, count, paths):
    table = [line.rstrip("\n").split("\t") for line in open("dv/mutants/table.tsv")
             if line.strip() and not line.startswith("#")]
    taken = {(row[1], row[4]) for row in table}
    last = max(int(row[0][1:]) for row in table)
    pool = []
    for path in sorted(paths):
        pool.extend(row for row in candidates(path) if (row[0], row[3].strip()) not in taken)
    keyed = {f"{path}:{number}": (path, number, kind, body, change) for path, number, kind, body, change in pool}
    control = [key for key, row in keyed.items() if row[2] == "control"]
    data = [key for key, row in keyed.items() if row[2] == "data"]
    # a file short of one kind gives the rest of its rows to the other
    data_count = min(len(data), count // 2)
    control_count = min(len(control), count - data_count)
    data_count = min(len(data), count - control_count)
    chosen = shuf(control, seed + "c", control_count) + shuf(data, seed + "d", data_count)
    for index, key in enumerate(chosen, last + 1):
        path, number, kind, body, (old, new) = keyed[key]
        text = body.strip()
        print(f"M{index:02d}\t{path}\t{number}\t{kind}\t{text}\t{text.replace(old, new, 1)}\t{UNITS[path]}")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--add":
        add(sys.argv[2], int(sys.argv[3]), sys.argv[4:])
        return
    seed = sys.argv[1] if len(sys.argv) > 1 else "1"
    pool = []
    for path in sorted(UNITS):
        pool.extend(candidates(path))
    keyed = {f"{path}:{number}": (path, number, kind, body, change) for path, number, kind, body, change in pool}
    control = [key for key, row in keyed.items() if row[2] == "control"]
    data = [key for key, row in keyed.items() if row[2] == "data"]
    chosen = shuf(control, seed + "c", 15) + shuf(data, seed + "d", 15)
    print("# Deliberate test bugs: each row plants one fault in a copy of the RTL to show that its test fails.")
    print("# id\tfile\tline\tkind\told\tnew\ttests")
    for index, key in enumerate(chosen, 1):
        path, number, kind, body, (old, new) = keyed[key]
        text = body.strip()
        print(f"M{index:02d}\t{path}\t{number}\t{kind}\t{text}\t{text.replace(old, new, 1)}\t{UNITS[path]}")


main()
