#!/usr/bin/env python3
"""Check the layout reports of one or more units and print their figures."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^(WC|BC) (setup|hold)_(wns|tns)_ps (-?\d+\.\d+|-?inf)$", re.IGNORECASE)
ASYNC_LINE = re.compile(r"^(WC|BC) (recovery|removal)_wns_ps (-?\d+\.\d+|none)$")
COUNT_LINE = re.compile(r"^(cells|nets_routed|nets_unrouted|async_pins) (\d+)$")
# the synchronizer's input is asynchronous, so its two registers have no timed reset path
UNTIMED_RESET_UNITS = ("mel_rst_sync",)
LIMITS = ("max_slew", "max_capacitance", "max_fanout")
LIMIT_LINE = re.compile(r"^(WC|BC|all) (max_slew|max_capacitance|max_fanout)_violations (\d+)$")
FANOUT_LIMIT_LINE = re.compile(r"^max_fanout_limit (none|\d+(?:\.\d+)?(?:e[+-]?\d+)?)$")
DRC_LINE = re.compile(r"^\s*violation type: ")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|congestion|comment)\b")


def read_corners(path, errors):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        slack = SLACK_LINE.match(line)
        async_slack = ASYNC_LINE.match(line)
        count = COUNT_LINE.match(line)
        limit = LIMIT_LINE.match(line)
        fanout_limit = FANOUT_LIMIT_LINE.match(line)
        if slack:
            corner, check, kind, value = slack.groups()
            figures[(corner.upper(), check, kind)] = float(value)
        elif async_slack:
            corner, check, value = async_slack.groups()
            figures[(corner, check, "wns")] = None if value == "none" else float(value)
        elif count:
            figures[count.group(1)] = int(count.group(2))
        elif limit:
            scope, kind, value = limit.groups()
            figures[(scope, kind)] = int(value)
        elif fanout_limit:
            figures["max_fanout_limit"] = fanout_limit.group(1)
        else:
            errors.append(f"{path}:{number}: unparsed line: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for kind in ("wns", "tns"):
                if (corner, check, kind) not in figures:
                    errors.append(f"{path}: no {check} {kind} at {corner}")
        for check in ("recovery", "removal"):
            if (corner, check, "wns") not in figures:
                errors.append(f"{path}: no {check} wns at {corner}")
    for scope in CORNERS + ("all",):
        for kind in LIMITS:
            if (scope, kind) not in figures:
                errors.append(f"{path}: no {kind} violation count for {scope}")
    for key in ("cells", "nets_routed", "nets_unrouted", "async_pins", "max_fanout_limit"):
        if key not in figures:
            errors.append(f"{path}: no {key}")
    return figures


def count_drc(path, errors):
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_LINE.match(line):
            violations += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            errors.append(f"{path}:{number}: unparsed line: {line!r}")
    return violations


def check_unit(folder):
    errors = []
    unit = folder.name
    reports = folder / "reports" / "asap7" / unit / "base"
    required = {
        "corners": reports / "6_corners.rpt",
        "finish": reports / "6_finish.rpt",
        "drc": reports / "5_route_drc.rpt",
        "netlist": folder / "results" / "asap7" / unit / "base" / "6_final.v",
    }
    for name, path in required.items():
        if not path.is_file():
            errors.append(f"{unit}: missing {name} file {path}")
    if errors:
        return None, errors

    figures = read_corners(required["corners"], errors)
    figures["drc"] = count_drc(required["drc"], errors)
    if figures.get("nets_unrouted", 0):
        errors.append(f"{unit}: {figures['nets_unrouted']} unrouted nets")
    if figures["drc"]:
        errors.append(f"{unit}: {figures['drc']} router DRC violations")
    for kind in LIMITS:
        counts = [figures.get((corner, kind)) for corner in CORNERS]
        total = figures.get(("all", kind))
        if None in counts or total is None:
            continue
        for corner, count in zip(CORNERS, counts):
            if count:
                errors.append(f"{unit}: {count} {kind} violations at {corner}")
        # the per-corner counts are read from report text, so they must agree with the timer's own
        if total < max(counts) or (total > 0) != (sum(counts) > 0):
            errors.append(f"{unit}: {kind} counts by corner {counts} disagree with {total} over all corners")
    for corner in CORNERS:
        for check in ("setup", "hold", "recovery", "removal"):
            wns = figures.get((corner, check, "wns"))
            if wns is not None and wns < 0:
                errors.append(f"{unit}: negative {check} slack at {corner} ({wns:.1f} ps)")
        for check in ("recovery", "removal"):
            key = (corner, check, "wns")
            if key in figures and figures[key] is None and figures.get("async_pins") \
                    and unit not in UNTIMED_RESET_UNITS:
                errors.append(f"{unit}: {figures['async_pins']} reset pins but no {check} path at {corner}")
    return figures, errors


def row(unit, figures):
    def slack(corner, check, kind):
        value = figures[(corner, check, kind)]
        return "-" if value is None or abs(value) > 1e20 else f"{value:.1f}"

    columns = [unit, str(figures["cells"])]
    for corner in CORNERS:
        columns += [slack(corner, "setup", "wns"), slack(corner, "setup", "tns"), slack(corner, "hold", "wns"),
                    slack(corner, "recovery", "wns"), slack(corner, "removal", "wns")]
    for corner in CORNERS:
        columns.append("/".join(str(figures[(corner, kind)]) for kind in LIMITS))
    columns += [figures["max_fanout_limit"], str(figures["drc"]), str(figures["nets_routed"]), str(figures["nets_unrouted"])]
    return " ".join(f"{column:>10}" for column in columns)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="unit folders under build/pnr")
    args = parser.parse_args()

    header = ["unit", "cells", "wc_wns", "wc_tns", "wc_hold", "wc_recov", "wc_remov",
              "bc_wns", "bc_tns", "bc_hold", "bc_recov", "bc_remov",
              "wc_s/c/f", "bc_s/c/f", "fo_limit", "drc", "routed", "unrouted"]
    print(" ".join(f"{column:>10}" for column in header))
    failed = False
    for folder in args.folders:
        figures, errors = check_unit(folder)
        if figures is not None and not any("unparsed" in error or "no " in error for error in errors):
            print(row(folder.name, figures))
        for error in errors:
            print(f"error: {error}", file=sys.stderr)
        failed |= bool(errors)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
