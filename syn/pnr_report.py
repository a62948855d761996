#!/usr/bin/env python3

import argparse
import glob
import json
import math
import os
import re
import sys

# stage: (result that marks it done, metrics file, metrics prefix, log steps)
STAGES = [
    ("floorplan", ["2_floorplan.odb"], "2_1_floorplan.json", "floorplan", "2_"),
    ("place", ["3_place.odb"], "3_5_place_dp.json", "detailedplace", "3_"),
    ("cts", ["4_cts.odb"], "4_1_cts.json", "cts", "4_"),
    ("grt", ["5_1_grt.odb"], "5_1_grt.json", "globalroute", "5_1_"),
    ("route", ["5_route.odb"], "5_2_route.json", "detailedroute", "5_[23]_"),
    ("finish", ["6_final.odb", "6_final.gds"], "6_report.json", "finish", "6_"),
]


def number(value):
    return "{:,.1f}".format(value)


def negative(value):
    """Below zero, including a slack that the hook rounded to -0.0."""
    return value < 0 or math.copysign(1.0, value) < 0


def read_corners(path):
    """Setup and hold figures, worst path and clock latency by corner, and
    the unrouted net count of the routed stages."""
    corners = {}
    paths = {}
    latency = {}
    unrouted = None
    if not os.path.exists(path):
        return corners, paths, latency, unrouted
    corner = None
    start = None
    for line in open(path):
        match = re.match(r"unrouted_nets (\d+)$", line.strip())
        if match:
            unrouted = int(match.group(1))
            continue
        match = re.match(r"latency corner (\S+) tree (\S+) (\S+) reference (\S+) (\S+)$", line.strip())
        if match:
            latency[match.group(1)] = [float(x) for x in match.groups()[1:]]
            continue
        match = re.match(r"corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$",
                         line.strip())
        if match:
            corners[match.group(1)] = [float(x) for x in match.groups()[1:]]
            continue
        match = re.match(r"worst setup path, corner (\S+)", line)
        if match:
            corner = match.group(1)
            start = None
            continue
        match = re.match(r"Startpoint: (\S+)", line)
        if match:
            start = match.group(1)
            continue
        match = re.match(r"Endpoint: (\S+)", line)
        if match and corner:
            paths[corner] = [start, match.group(1), None]
            continue
        match = re.match(r"\s*(-?[0-9.]+)\s+slack \((VIOLATED|MET)\)", line)
        if match and corner in paths and paths[corner][2] is None:
            paths[corner][2] = float(match.group(1))
    return corners, paths, latency, unrouted


def read_reference(path):
    """The ports' reference pin and the margins given to their delays."""
    fields = {}
    if os.path.exists(path):
        for line in open(path):
            parts = line.split()
            if len(parts) == 2:
                fields[parts[0]] = parts[1]
    if not {"reference", "early_margin", "late_margin"} <= set(fields):
        return None
    return fields["reference"], float(fields["early_margin"]), float(fields["late_margin"])


def step_usage(log_dir, pattern):
    """Wall seconds and peak memory (GB) of the finished steps of a stage."""
    seconds = 0
    peak = 0.0
    steps = 0
    for log in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        name = os.path.basename(log)
        if not re.match(pattern, name) or name.endswith(".tmp.log"):
            continue
        for line in open(log, errors="replace"):
            match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec.*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(memory) / 1024.0 / 1024.0)
                steps += 1
    return seconds, peak, steps


def drc_count(stage, metrics, prefix, reports, logs):
    """The DRC figure of a stage as (text, found, violations), where
    violations is the global route overflow at grt, the DRC violations at
    route and finish, and None before grt."""
    if stage in ("floorplan", "place", "cts"):
        if stage == "floorplan":
            return "not routed", True, None
        key = prefix + "__design__violations"
        if key not in metrics:
            return None, False, None
        return "not routed; {} placement violations".format(int(metrics[key])), True, None
    if stage == "grt":
        # The last congestion report of the global router's log, and the
        # antenna check after it.
        overflow = None
        log = os.path.join(logs, "5_1_grt.log")
        if os.path.exists(log):
            for line in open(log, errors="replace"):
                match = re.match(r"Total\s+\d+\s+\d+\s+[0-9.]+%\s+\d+\s*/\s*\d+\s*/\s*(\d+)", line)
                if match:
                    overflow = int(match.group(1))
        key = prefix + "__antenna__violating__nets"
        if overflow is None or key not in metrics:
            return None, False, None
        return "not detail routed; global route overflow {}, {} nets with antenna violations".format(
            overflow, int(metrics[key])), True, overflow
    if stage == "route":
        key = prefix + "__route__drc_errors"
        if key not in metrics:
            return None, False, None
        count = int(metrics[key])
        return "{} detailed routing violations".format(count), True, count
    # finish: the flow's DRC report, the detailed router's of the final
    # routing. The flow's KLayout DRC (make drc in the flow) is not run: it
    # had not finished after 20 minutes on a design of 1,000 um2.
    path = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.exists(path):
        return None, False, None
    count = sum(1 for line in open(path, errors="replace") if line.startswith("violation type"))
    return "{} in the detailed router's DRC report of the final routing".format(count), True, count


def main():
    parser = argparse.ArgumentParser(description="figures of a make pnr run by stage")
    parser.add_argument("--work", default="build/orfs", help="the flow's WORK_HOME")
    parser.add_argument("--variant", default="pnr", help="the flow variant")
    parser.add_argument("--top", default="lcc_top")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--out", help="also write the report here")
    args = parser.parse_args()

    base = "asap7/lcc/" + args.variant
    results = os.path.join(args.work, "results", base)
    reports = os.path.join(args.work, "reports", base)
    logs = os.path.join(args.work, "logs", base)
    corner_names = args.corners.split()

    out = []
    failed = []
    out.append("Layout of {}, flow variant {}, under {}".format(args.top, args.variant, args.work))
    seconds, peak, steps = step_usage(logs, r"1_")
    out.append("synthesis: {:.0f} min, peak {:.1f} GB".format(seconds / 60, peak) if steps
               else "synthesis: no finished step logs")
    running = [os.path.basename(p)[:-len(".tmp.log")] for p in glob.glob(os.path.join(logs, "*.tmp.log"))]

    # A result older than that of the stage before is left from an earlier
    # run, since the flow does not remove the later stages' results.
    previous = 0.0
    last_stage = None
    last_faults = []
    for stage, marks, metrics_file, prefix, step_prefix in STAGES:
        paths = [os.path.join(results, m) for m in marks]
        reached = all(os.path.exists(p) and os.path.getmtime(p) >= previous for p in paths)
        if reached:
            previous = max(os.path.getmtime(p) for p in paths)
        seconds, peak, steps = step_usage(logs, step_prefix)
        if not reached:
            note = ""
            current = [r for r in running if re.match(step_prefix, r)]
            if current:
                note = " (step {} running or stopped)".format(", ".join(sorted(current)))
            elif steps:
                note = " ({} step logs ended, {:.1f} min, peak {:.1f} GB, without the stage's result)".format(
                    steps, seconds / 60, peak)
            out.append("{}: not reached{}".format(stage, note))
            failed.append(stage + " not reached")
            continue
        out.append("{}: reached, {:.1f} min, peak {:.1f} GB".format(stage, seconds / 60, peak))
        missing = []
        # what fails the layout when this stage is the last one reached
        faults = []

        corners, paths, latency, unrouted = read_corners(
            os.path.join(reports, "lcc_{}_corners.rpt".format(stage)))
        setup = []
        hold = []
        for corner in corner_names:
            if corner not in corners:
                missing.append("setup and hold at corner " + corner)
                continue
            setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
            setup.append("{} {} / {}".format(corner, number(setup_ws), number(setup_tns)))
            hold.append("{} {} / {}".format(corner, number(hold_ws), number(hold_tns)))
            if negative(setup_ws) or negative(setup_tns):
                faults.append("setup WNS {} ps at {}".format(number(setup_ws), corner))
            if negative(hold_ws) or negative(hold_tns):
                faults.append("hold WNS {} ps at {}".format(number(hold_ws), corner))

        metrics = {}
        metrics_path = os.path.join(logs, metrics_file)
        if os.path.exists(metrics_path):
            metrics = json.load(open(metrics_path))
        else:
            missing.append("metrics " + metrics_file)

        def metric(name):
            key = prefix + "__" + name
            if key not in metrics:
                missing.append(key)
                return None
            return metrics[key]

        flow_setup = (metric("timing__setup__ws"), metric("timing__setup__tns"))
        flow_hold = (metric("timing__hold__ws"), metric("timing__hold__tns"))
        if None not in flow_setup:
            setup.append("flow, worst of both {} / {}".format(*map(number, flow_setup)))
        if None not in flow_hold:
            hold.append("flow, worst of both {} / {}".format(*map(number, flow_hold)))
        out.append("  setup WNS / TNS (ps)   " + ";  ".join(setup))
        out.append("  hold WNS / TNS (ps)    " + ";  ".join(hold))

        area = metric("design__instance__area")
        count = metric("design__instance__count")
        core = metric("design__core__area")
        util = metric("design__instance__utilization")
        macros = metric("design__instance__count__macros")
        macro_area = metric("design__instance__area__macros")
        if None not in (area, count, core, util):
            out.append("  area                   {} um2 in {:,} instances, core {} um2, utilization {:.1f}%"
                       .format(number(area), int(count), number(core), 100 * util))
        if None not in (macros, macro_area):
            out.append("  macros                 {} ({} um2)".format(int(macros), number(macro_area)))

        # From CTS on the port delays are taken from a register of the tree,
        # widened to the tree's earliest and latest register. A stage whose
        # tree has since moved past those bounds fails.
        if stage not in ("floorplan", "place"):
            reference = read_reference(os.path.join(reports, "lcc_port_reference.rpt"))
            if reference is None:
                missing.append("port reference")
            else:
                pin, early_margin, late_margin = reference
                spans = []
                for corner in corner_names:
                    if corner not in latency:
                        missing.append("clock latency at corner " + corner)
                        continue
                    tree_early, tree_late, pin_early, pin_late = latency[corner]
                    port_early = pin_early - early_margin
                    port_late = pin_late + late_margin
                    spans.append("{} tree {} to {}, ports {} to {}".format(
                        corner, number(tree_early), number(tree_late), number(port_early), number(port_late)))
                    if port_early > tree_early + 0.01 or port_late < tree_late - 0.01:
                        failed.append("{} ports' clock bounds inside the tree at {}".format(stage, corner))
                out.append("  clock latency (ps)     " + ";  ".join(spans))
                out.append("  ports referenced to    {}, early {} ps, late {} ps".format(
                    pin, number(early_margin), number(late_margin)))

        drc, found, violations = drc_count(stage, metrics, prefix, reports, logs)
        if found:
            out.append("  DRC                    " + drc)
            if stage == "grt" and violations:
                faults.append("global route overflow {}".format(violations))
            elif violations:
                faults.append("{} DRC violations".format(violations))
        else:
            missing.append("DRC count")

        if stage in ("route", "finish"):
            if unrouted is None:
                missing.append("unrouted net count")
            else:
                out.append("  unrouted nets          {}".format(unrouted))
                if unrouted:
                    faults.append("{} unrouted nets".format(unrouted))

        for corner in corner_names:
            if corner in paths and None not in paths[corner]:
                start, end, slack = paths[corner]
                out.append("  worst setup path {}    {} -> {}, slack {} ps".format(
                    corner, start, end, number(slack)))
            else:
                missing.append("worst setup path at corner " + corner)

        if missing:
            out.append("  missing: " + ", ".join(missing))
            failed.append(stage + " lacks " + ", ".join(missing))
        last_stage = stage
        last_faults = faults

    # The slack, DRC, overflow and routing figures of the last stage reached
    # decide, since later stages repair what earlier ones leave.
    if last_faults:
        failed.append("{}, the last stage reached, has {}".format(last_stage, ", ".join(last_faults)))

    out.append("FAIL: " + "; ".join(failed) if failed else
               "PASS: every stage reached with every figure, and finish has no negative slack at any corner, "
               "DRC violation or unrouted net")
    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.out:
        os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
        open(args.out, "w").write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
