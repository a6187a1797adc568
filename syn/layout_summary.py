#!/usr/bin/env python3
"""Layout summary of the routed units."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    slacks = {}
    unrouted = None
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        header = re.fullmatch(r"corner (\w+) (setup|hold)", text)
        group = re.fullmatch(r"(\S+)\s+(-?\d+\.\d+)", text)
        count = re.fullmatch(r"unrouted nets (\d+)", text)
        if header:
            section = (header.group(1), header.group(2))
            slacks[section] = []
        elif count:
            unrouted = int(count.group(1))
        elif group and section:
            slacks[section].append(float(group.group(2)))
        elif text == "" or text.startswith("---") or re.fullmatch(r"Group\s+Slack", text):
            continue
        else:
            raise ReportError(f"{path}:{number}: cannot read '{text}'")

    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            if not slacks.get((corner, check)):
                raise ReportError(f"{path}: no {check} slack at the {corner} corner")
            worst[(corner, check)] = min(slacks[(corner, check)])
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return worst, unrouted


def read_drc(path, route_metrics, metrics_path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    violations = 0
    inside = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            violations += 1
            inside = True
        elif line.strip() == "":
            continue
        elif inside and line[0] in " \t":
            continue
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")

    # Check the count against the router's own figure
    counted = metric(route_metrics, metrics_path, "detailedroute__route__drc_errors")
    if counted != violations:
        raise ReportError(f"{path}: {violations} violations, but the router counted {counted}")
    return violations


def summarize(unit, reports, logs):
    unit_reports = reports / unit
    unit_logs = logs / unit

    finish_path = unit_logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = unit_logs / "5_2_route.json"
    route = read_metrics(route_path)

    cells = metric(finish, finish_path, "finish__design__instance__count__stdcell")
    macros = metric(finish, finish_path, "finish__design__instance__count__macros")
    area = metric(finish, finish_path, "finish__design__instance__area")
    worst, unrouted = read_corners(unit_reports / "6_corners.rpt")
    drc = read_drc(unit_reports / "5_route_drc.rpt", route, route_path)

    met = drc == 0 and unrouted == 0 and min(worst.values()) >= 0.0
    return {
        "unit": unit,
        "cells": cells + macros,
        "area": area,
        "macros": macros,
        "worst": worst,
        "drc": drc,
        "unrouted": unrouted,
        "status": "met" if met else "MISSED",
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--out", type=Path)
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    rows = []
    failed = False
    for unit in arguments.units:
        print(f"layout summary: reading {unit}", flush=True)
        try:
            rows.append(summarize(unit, arguments.reports, arguments.logs))
        except ReportError as error:
            print(f"layout summary: {unit} FAILED, {error}")
            rows.append({"unit": unit, "status": "FAILED", "error": str(error)})
            failed = True

    # Print the table
    slack_columns = [f"{check}_{corner}" for corner in CORNERS for check in CHECKS]
    header = f"{'unit':<16} {'cells':>7} {'area_um2':>10} {'macros':>6} " + " ".join(
        f"{column:>10}" for column in slack_columns
    ) + f" {'drc':>5} {'unrouted':>8}  status"
    lines = ["Layout at the slow and fast corners, clock 10.417 ns, slack in ns", "", header]
    for row in rows:
        if row["status"] == "FAILED":
            lines.append(f"{row['unit']:<16} FAILED: {row['error']}")
            continue
        slacks = " ".join(
            f"{row['worst'][(corner, check)]:>10.3f}" for corner in CORNERS for check in CHECKS
        )
        lines.append(
            f"{row['unit']:<16} {row['cells']:>7} {row['area']:>10.0f} {row['macros']:>6} "
            f"{slacks} {row['drc']:>5} {row['unrouted']:>8}  {row['status']}"
        )
    table = "\n".join(lines) + "\n"
    print(table, end="")
    if arguments.out:
        arguments.out.write_text(table)

    missed = [row["unit"] for row in rows if row["status"] == "MISSED"]
    print(f"layout summary: {len(rows)} units, missed: {' '.join(missed) or 'none'},"
          f" unreadable: {sum(row['status'] == 'FAILED' for row in rows)}")
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main())
