#!/usr/bin/env python3
"""pnr_check.py: read the reports of one routed unit of make pnr and fail on a missing
report or section, an unparsed line or a violation; print the figures.

Read: pnr_summary.txt (syn/pnr_sta.tcl on the final layout), the flow's detailed-route DRC
report 5_route_drc.rpt and route log, its final report log 6_report.log, and the elapsed
time of every step's log. Pass: every signal net routed, no router DRC violation, no
constraint-check finding (unclocked register, unconstrained endpoint, input without delay,
loop), no slew or capacitance violation, and at every corner of CORNERS and every clock a
setup and a hold path with no negative slack.
"""
import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")

SCALAR = {
    "stage": r"(\S+)",
    "design": r"(\S+)",
    "config": r"(\S+)",
    "params": r"\{(.*)\}",
    "commit": r"([0-9a-f]{40})",
    "clean": r"(yes|no)",
    "cells": r"(\d+)",
    "macros": r"(\d+)",
    "physical_cells": r"(\d+)",
    "area_um2": r"([\d.]+)",
    "core_area_um2": r"([\d.]+)",
    "utilization_pct": r"([\d.]+)",
    "signal_nets": r"(\d+)",
    "unrouted_nets": r"(\d+)",
    "check_setup_lines": r"(\d+)",
    "clocks": r"(\d+)",
    "max_slew_violations": r"(\d+)",
    "max_cap_violations": r"(\d+)",
}
SLACK = r"(-?[\d.]+|none) (\d+)"
CLOCK_RE = re.compile(
    r"corner (\S+) clock (\S+) period ([\d.]+) setup " + SLACK + " hold " + SLACK + "$")
ELAPSED_RE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec")


def fail(errors, msg):
    errors.append(msg)


def read_summary(path, errors):
    """Parse pnr_summary.txt; every line must match a known form."""
    fig = {}
    clocks = []
    if not os.path.isfile(path):
        fail(errors, f"missing report {path}")
        return fig, clocks
    with open(path, encoding="utf-8") as f:
        lines = [ln.rstrip("\n") for ln in f]
    if not lines or lines[-1] != "end":
        fail(errors, f"{path}: no end line (the report was cut short)")
    for ln in lines[:-1] if lines and lines[-1] == "end" else lines:
        m = CLOCK_RE.match(ln)
        if m:
            corner, clk, period, s_slack, s_n, h_slack, h_n = m.groups()
            clocks.append((corner, clk, float(period), s_slack, int(s_n), h_slack, int(h_n)))
            continue
        key, _, rest = ln.partition(" ")
        if key in SCALAR and re.fullmatch(SCALAR[key], rest):
            if key in fig:
                fail(errors, f"{path}: {key} given twice")
            fig[key] = re.fullmatch(SCALAR[key], rest).group(1)
            continue
        fail(errors, f"{path}: unparsed line: {ln!r}")
    for key in SCALAR:
        if key not in fig:
            fail(errors, f"{path}: no {key} line")
    return fig, clocks


def drc_count(reports, logs, errors):
    """Violations of the final detailed route: the DRC report and the router log agree."""
    rpt = os.path.join(reports, "5_route_drc.rpt")
    n_rpt = None
    if not os.path.isfile(rpt):
        fail(errors, f"missing report {rpt}")
    else:
        with open(rpt, encoding="utf-8", errors="replace") as f:
            n_rpt = sum(1 for ln in f if ln.startswith("violation type:"))
    route_logs = sorted(glob.glob(os.path.join(logs, "5_*route*.log")))
    n_log = None
    for lg in route_logs:
        with open(lg, encoding="utf-8", errors="replace") as f:
            for ln in f:
                m = re.search(r"Number of violations = (\d+)", ln)
                if m:
                    n_log = int(m.group(1))
    if n_log is None:
        fail(errors, f"no 'Number of violations' line in the route logs {route_logs}")
    if n_rpt is not None and n_log is not None and n_rpt != n_log:
        fail(errors, f"DRC report lists {n_rpt} violations, router log says {n_log}")
    return n_log if n_log is not None else n_rpt


def wall_time(reports, logs, errors):
    """Seconds: end minus start of the make pnr step, and the sum of the steps' logs."""
    total = 0.0
    found = 0
    for lg in sorted(glob.glob(os.path.join(logs, "*.log"))):
        with open(lg, encoding="utf-8", errors="replace") as f:
            for ln in f:
                m = ELAPSED_RE.search(ln)
                if m:
                    h, mi, s = m.groups()
                    total += int(h or 0) * 3600 + int(mi) * 60 + float(s)
                    found += 1
    if found == 0:
        fail(errors, f"no elapsed time in the logs of {logs}")
    span = None
    try:
        with open(os.path.join(reports, "pnr_start.txt"), encoding="utf-8") as f:
            t0 = int(f.read().strip())
        with open(os.path.join(reports, "pnr_end.txt"), encoding="utf-8") as f:
            t1 = int(f.read().strip())
        span = t1 - t0
    except (OSError, ValueError):
        fail(errors, "missing or unreadable pnr_start.txt / pnr_end.txt")
    return total, span


def hms(sec):
    sec = int(round(sec))
    return f"{sec // 3600}:{sec // 60 % 60:02d}:{sec % 60:02d}"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--reports", required=True, help="the unit's report folder")
    ap.add_argument("--logs", required=True, help="the unit's log folder")
    a = ap.parse_args()
    errors = []

    fig, clocks = read_summary(os.path.join(a.reports, "pnr_summary.txt"), errors)
    if not os.path.isfile(os.path.join(a.logs, "6_report.log")):
        fail(errors, "missing the flow's final report log 6_report.log")
    drc = drc_count(a.reports, a.logs, errors)
    steps, span = wall_time(a.reports, a.logs, errors)

    print(f"pnr_check: {fig.get('design', '?')} ({fig.get('config', '?')},"
          f" {fig.get('params', '?')}), commit {fig.get('commit', '?')}"
          f"{'' if fig.get('clean') == 'yes' else ' with uncommitted changes'}")
    print(f"  cells {fig.get('cells', '?')}, macros {fig.get('macros', '?')},"
          f" area {fig.get('area_um2', '?')} um^2 in a core of"
          f" {fig.get('core_area_um2', '?')} um^2, utilization {fig.get('utilization_pct', '?')} %")
    print(f"  signal nets {fig.get('signal_nets', '?')}, unrouted {fig.get('unrouted_nets', '?')},"
          f" router DRC violations {drc}")
    print(f"  constraint-check lines {fig.get('check_setup_lines', '?')}, slew violations"
          f" {fig.get('max_slew_violations', '?')}, capacitance violations"
          f" {fig.get('max_cap_violations', '?')}")
    print(f"  wall time: {hms(span) if span is not None else '?'} (make pnr step),"
          f" {hms(steps)} (sum of the flow's steps)")
    print("  corner clock            period   setup slack (viol)   hold slack (viol)")
    for corner, clk, period, s_sl, s_n, h_sl, h_n in clocks:
        print(f"  {corner:6} {clk:16} {period:7.1f} {s_sl:>12} ({s_n:3}) {h_sl:>14} ({h_n:3})")

    if fig.get("stage", "6_final") != "6_final":
        fail(errors, f"figures of stage {fig['stage']}, not of the final layout 6_final")
    for key in ("unrouted_nets", "check_setup_lines", "max_slew_violations",
                "max_cap_violations"):
        if key in fig and int(fig[key]) != 0:
            fail(errors, f"{key} {fig[key]}")
    if drc is not None and drc != 0:
        fail(errors, f"router DRC violations {drc}")
    if "clocks" in fig:
        want = int(fig["clocks"])
        for corner in CORNERS:
            got = [c for c in clocks if c[0] == corner]
            if len(got) != want:
                fail(errors, f"corner {corner}: {len(got)} clock lines, {want} clocks")
    for corner, clk, _, s_sl, s_n, h_sl, h_n in clocks:
        for kind, sl, n in (("setup", s_sl, s_n), ("hold", h_sl, h_n)):
            if sl == "none":
                fail(errors, f"{corner} {clk}: no {kind} path captured by the clock")
            elif float(sl) < 0 or n != 0:
                fail(errors, f"{corner} {clk}: {kind} slack {sl} ps, {n} violating endpoints")

    if errors:
        for e in errors:
            print(f"pnr_check: FAIL: {e}")
        return 1
    print("pnr_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
