#!/usr/bin/env python3
"""Draw the planted-fault table: 30 RTL lines picked with shuf, half in control logic.

draw.py SEED prints a whole table. draw.py --add SEED COUNT FILE... prints COUNT more rows
drawn from FILE..., numbered after the last row of dv/mutants/table.tsv and skipping lines
the table already holds, to be appended to it. draw.py --fill SEED prints the rows that bring
every RTL file up to its quota of rows whose line still reads as drawn, in the same way.
A later draw takes a new seed and only adds rows.
"""
import hashlib
import os
import random
import re
import subprocess
import sys

# unit files and the tests that should catch a fault in them; the store's
# timer and full-size tests follow its two short ones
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
    "rtl/lcc_conn_store.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_datapath.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_feedback.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_release.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_release_records.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_window.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_profiles.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_path_update.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_issue.v": "store_scrub store store_seed2 store_timers store_full_size",
    "rtl/lcc_issue_queues.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_issue_history.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_issue_pick.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_issue_maint.v": "store store_seed2 store_command_wait store_timers store_full_size",
    "rtl/lcc_store_banks.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_maint.v": "store store_scrub_decrease store_scrub store_seed2 store_command_wait store_timers store_full_size",
    "rtl/lcc_store_insert.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_forward.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_store_record_fields.v": "store store_scrub_floor store_seed2 store_timers store_full_size",
    "rtl/lcc_store_queue_fields.v": "store store_seed2 store_timers store_full_size",
    "rtl/lcc_calendar.v": "calendar_random calendar_crowded calendar_crowded_coarse calendar_overflow calendar_jump",
    "rtl/lcc_cal_find.v": "calendar_find calendar_random",
    "rtl/lcc_cal_heads.v": "calendar_random calendar_crowded calendar_crowded_coarse",
    "rtl/lcc_cal_drain.v": "calendar_random calendar_crowded calendar_pops",
    "rtl/lcc_cal_engine.v": "calendar_crowded_coarse calendar_overflow calendar_jump calendar_random",
    "rtl/lcc_cal_ready.v": "calendar_pops calendar_random",
    "rtl/lcc_timer_wheel.v": "timer_wheel_random timer_wheel_bound timer_wheel_overflow timer_wheel_reopen",
    "rtl/lcc_timeout_op.v": "store store_timers top_timer_backoff top_timer_probe_format top_timer_lost_bytes top_timer_late_ack"
    " top_timer_recycled_probe top_timer_close_reopen top_timer_parked_timeout top_timer_path_check"
    " top_timer_late_fire",
    "rtl/lcc_store_timeout.v": "store store_scrub store_timers top_timer_backoff top_timer_probe_format top_timer_lost_bytes"
    " top_timer_late_ack top_timer_recycled_probe top_timer_close_reopen top_timer_parked_timeout top_timer_path_check",
    "rtl/lcc_scrub_walk.v": "store_scrub",
    "rtl/lcc_engine_time.v": "top_time_forward_step top_backward_step_traffic top_time_backward_credit",
    "rtl/lcc_slot_occupancy.v": "calendar_random timer_wheel_random",
    "rtl/lcc_ram_tile.v": "ram_macro",
    "rtl/lcc_top.v": "reset_ready top_reset_values top_reset_traffic top_random_seed1 top_long_backpressure",
}

# the CSR block's modules share its tests
CSR_FILES = ["rtl/lcc_csr_commands.v", "rtl/lcc_csr_counters.v", "rtl/lcc_csr_port.v",
             "rtl/lcc_csr_profiles.v"]
UNITS.update({path: UNITS["rtl/lcc_csr.v"] for path in CSR_FILES})

# top-level tests that reach each unit, broad ones first
TOP_FEEDBACK = "top_random_seed1 top_random_seed2"
TOP_STORE = "top_random_seed1 top_random_seed2 top_open_close_read top_close_reopen_stale top_fb_grant_same_cycle"
TOP_CALENDAR = "top_random_seed1 top_pace_spacing top_parked_wake top_random_classes_seed1 top_forward_step_traffic"
TOP_TIMER = ("top_timer_backoff top_timer_probe_format top_timer_lost_bytes top_timer_late_ack"
             " top_timer_late_fire top_timer_close_reopen top_timer_parked_timeout")
TOP_TESTS = {
    "rtl/lcc_fb_validate.v": "top_fb_validation top_fb_timestamp_wrap top_mp_disabled_fb_validation " + TOP_FEEDBACK,
    "rtl/lcc_delay_est.v": "top_rtt_floor top_rtt_outlier top_latency_probe " + TOP_FEEDBACK,
    "rtl/lcc_ecn_est.v": "top_ecn_decrease " + TOP_FEEDBACK,
    "rtl/lcc_ctrl_law.v": "top_ecn_decrease top_additive_increase " + TOP_FEEDBACK,
    "rtl/lcc_recip.v": "top_reciprocal_bound top_pace_spacing " + TOP_FEEDBACK,
    "rtl/lcc_pace.v": "top_pace_spacing top_reciprocal_bound " + TOP_FEEDBACK + " top_pace_ceiling",
    "rtl/lcc_sched.v": "top_pace_spacing top_parked_wake top_back_to_back " + TOP_FEEDBACK,
    "rtl/lcc_release_time.v": "top_pace_spacing top_parked_wake top_back_to_back " + TOP_FEEDBACK,
    "rtl/lcc_release_product.v": "top_pace_spacing top_parked_wake top_back_to_back " + TOP_FEEDBACK,
    "rtl/lcc_wrr.v": "top_random_classes_seed1 top_random_classes_seed2",
    "rtl/lcc_path_sel.v": "top_trim_recycle top_random_seed1 top_timer_path_check top_timer_nack_recycle"
    " top_mp_disabled_trim_recycle",
    "rtl/lcc_admit.v": "top_reject_intake top_reject_pending top_long_backpressure top_random_seed1",
    "rtl/lcc_out.v": "top_long_backpressure top_fb_grant_same_cycle top_random_seed1",
    "rtl/lcc_csr.v": "top_reset_values top_open_close_read top_profile_swap top_apply_refused top_apply_latency",
    "rtl/lcc_skid.v": "top_long_backpressure top_back_to_back top_random_seed1",
    "rtl/lcc_fifo.v": "top_long_backpressure top_back_to_back top_random_seed1",
    "rtl/lcc_ram_1r1w.v": "top_random_seed1 top_random_seed2 top_open_close_read",
    "rtl/lcc_ram_tile.v": "",
    "rtl/lcc_conn_store.v": TOP_STORE,
    "rtl/lcc_store_datapath.v": TOP_STORE,
    "rtl/lcc_store_feedback.v": TOP_STORE,
    "rtl/lcc_store_release.v": TOP_STORE,
    "rtl/lcc_store_release_records.v": TOP_STORE,
    "rtl/lcc_store_window.v": TOP_STORE,
    "rtl/lcc_store_profiles.v": TOP_STORE,
    "rtl/lcc_store_path_update.v": TOP_STORE + " top_timer_nack_recycle top_timer_last_live_slot",
    "rtl/lcc_store_issue.v": TOP_STORE,
    "rtl/lcc_issue_queues.v": TOP_STORE,
    "rtl/lcc_issue_history.v": TOP_STORE,
    "rtl/lcc_issue_pick.v": TOP_STORE,
    "rtl/lcc_issue_maint.v": TOP_STORE,
    "rtl/lcc_store_banks.v": TOP_STORE,
    "rtl/lcc_store_maint.v": "top_open_close_read top_profile_swap top_apply_latency top_scrub_busy top_random_seed1",
    "rtl/lcc_store_insert.v": TOP_STORE,
    "rtl/lcc_store_forward.v": TOP_STORE,
    "rtl/lcc_store_record_fields.v": TOP_STORE,
    "rtl/lcc_store_queue_fields.v": TOP_STORE,
    "rtl/lcc_calendar.v": TOP_CALENDAR,
    "rtl/lcc_cal_find.v": TOP_CALENDAR,
    "rtl/lcc_cal_heads.v": TOP_CALENDAR,
    "rtl/lcc_cal_drain.v": TOP_CALENDAR,
    "rtl/lcc_cal_engine.v": TOP_CALENDAR,
    "rtl/lcc_cal_ready.v": TOP_CALENDAR,
    "rtl/lcc_slot_occupancy.v": "top_random_seed1 top_pace_spacing top_timer_backoff",
    "rtl/lcc_timer_wheel.v": TOP_TIMER + " top_timer_far_due",
    "rtl/lcc_timeout_op.v": TOP_TIMER,
    "rtl/lcc_store_timeout.v": TOP_TIMER + " top_timer_held_fires",
    "rtl/lcc_scrub_walk.v": "top_scrub_busy top_random_seed1",
    "rtl/lcc_engine_time.v": "top_time_forward_step top_backward_step_traffic top_time_backward_credit"
    " top_forward_step_traffic",
    "rtl/lcc_top.v": "top_reset_values top_reset_traffic top_random_seed1 top_long_backpressure",
}
TOP_TESTS.update({path: TOP_TESTS["rtl/lcc_csr.v"] for path in CSR_FILES})

# rows a file keeps: one control and one data line where it has both, four in the
# store, calendar, timer and path units
UNIT_QUOTA = 2
LARGE_QUOTA = 4
LARGE_UNITS = re.compile(r"rtl/lcc_(conn_store|store_\w+|issue_\w+|calendar|cal_\w+|timer_wheel|timeout_op|path_sel)\.v$")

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
# the header of a loop that Verible wrapped, whose "for (" sits on the line above
LOOP_HEADER = re.compile(r"^[^;]*;[^;]*;[^;]*$")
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
            if LOOP.search(body) or LOOP_HEADER.match(body.strip()):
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


def row_text(index, path, number, kind, body, change):
    old, new = change
    text = body.strip()
    top = TOP_TESTS[path] or "-"
    return f"M{index:02d}\t{path}\t{number}\t{kind}\t{text}\t{text.replace(old, new, 1)}\t{UNITS[path]}\t{top}"


def read_table():
    return [line.rstrip("\n").split("\t") for line in open("dv/mutants/table.tsv")
            if line.strip() and not line.startswith("#")]


def code(text):
    return text.split("//")[0].strip()


def live(row):
    lines = open(row[1]).read().split("\n")
    number = int(row[2])
    return number <= len(lines) and code(lines[number - 1]) == row[4]


def fill(seed):
    table = read_table()
    taken = {(row[1], row[4]) for row in table}
    index = max(int(row[0][1:]) for row in table) + 1
    for path in sorted(UNITS):
        rows = [row for row in table if row[1] == path and live(row)]
        have = {kind: sum(row[3] == kind for row in rows) for kind in ("control", "data")}
        pool = {"control": [], "data": []}
        for row in candidates(path):
            if (row[0], row[3].strip()) not in taken:
                pool[row[2]].append(row)
        quota = LARGE_QUOTA if LARGE_UNITS.search(path) else UNIT_QUOTA
        want = {kind: 1 if have[kind] == 0 and pool[kind] else 0 for kind in pool}
        while sum(have.values()) + sum(want.values()) < quota:
            # the kind with fewer rows first, control on a tie
            order = sorted(pool, key=lambda kind: (have[kind] + want[kind], kind != "control"))
            kind = next((kind for kind in order if len(pool[kind]) > want[kind]), None)
            if kind is None:
                break
            want[kind] += 1
        for kind in ("control", "data"):
            keyed = {f"{row[0]}:{row[1]}": row for row in pool[kind]}
            for key in shuf(list(keyed), f"{seed}:{os.path.basename(path)}:{kind}", want[kind]):
                print(row_text(index, *keyed[key]))
                index += 1


def lines_reading(path, text):
    lines = open(path).read().split("\n") if os.path.exists(path) else []
    return [number for number, line in enumerate(lines, 1) if code(line) == text]


def repoint():
    """Move each row whose line moved to the one line that reads as drawn, and
    drop a row whose line is gone or now reads the same in several places."""
    kept = []
    for line in open("dv/mutants/table.tsv"):
        if not line.strip() or line.startswith("#"):
            kept.append(line)
            continue
        row = line.rstrip("\n").split("\t")
        if os.path.exists(row[1]) and live(row):
            kept.append(line)
            continue
        places = [(row[1], number) for number in lines_reading(row[1], row[4])]
        if not places:
            # a module split moves the line to a file of its own
            places = [(path, number) for path in sorted(UNITS) if path != row[1]
                      for number in lines_reading(path, row[4])]
        if len(places) == 1:
            row[1], row[2] = places[0][0], str(places[0][1])
            kept.append("\t".join(row) + "\n")
            print(f"{row[0]} moved to {row[1]}:{row[2]}", file=sys.stderr)
        elif places:
            where = ", ".join(f"{path}:{number}" for path, number in places)
            print(f"{row[0]} dropped, its line reads the same in {where}", file=sys.stderr)
        else:
            print(f"{row[0]} dropped, its line of {row[1]} is gone", file=sys.stderr)
    open("dv/mutants/table.tsv", "w").write("".join(kept))


def add(seed, count, paths):
    table = read_table()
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
        print(row_text(index, *keyed[key]))


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--add":
        add(sys.argv[2], int(sys.argv[3]), sys.argv[4:])
        return
    if len(sys.argv) > 1 and sys.argv[1] == "--repoint":
        repoint()
        return
    if len(sys.argv) > 1 and sys.argv[1] == "--fill":
        fill(sys.argv[2])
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
    print("# id\tfile\tline\tkind\told\tnew\ttests\ttop-level tests")
    for index, key in enumerate(chosen, 1):
        print(row_text(index, *keyed[key]))


main()
