#!/usr/bin/env python3
"""Summary of a whole-design synthesis run."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = re.compile(r"^-?\d+(\.\d+)?$")
REQUIRED = ["unit", "top", "cells", "registers", "area", "macro_area", "macro_count", "macros",
            "kept", "slack", "start", "end", "depth", "estimate_slack"]


class SummaryError(Exception):
    pass


def read_record(path):
    if not path.is_file():
        raise SummaryError(f"{path} is missing")
    record = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key, sep, value = line.partition("=")
        if not sep or not key:
            raise SummaryError(f"{path}:{number}: line not understood: {line}")
        record[key] = value
    if record.get("status") == "failed":
        raise SummaryError(f"synthesis failed: {record.get('error', 'no error line')}")
    missing = [key for key in REQUIRED if key not in record]
    if missing:
        raise SummaryError(f"{path} lacks {', '.join(missing)}")
    for key in ("cells", "registers", "area", "macro_area", "macro_count", "slack",
                "estimate_slack", "depth"):
        if not NUMBER.match(record[key]):
            raise SummaryError(f"{path}: {key} is not a number: {record[key]!r}")
    return record


def read_units(path):
    """Lines of unit, worst slack, failing endpoints, endpoints, worst end and its start."""
    if not path.is_file():
        raise SummaryError(f"{path} is missing")
    units = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 6 or not NUMBER.match(fields[1]) or not fields[2].isdigit() \
                or not fields[3].isdigit():
            raise SummaryError(f"{path}:{number}: line not understood: {line}")
        units.append(fields)
    if not units:
        raise SummaryError(f"{path} is empty")
    return units


def read_groups(path):
    """Failing register groups: unit, worst slack, endpoints, end <- start."""
    if not path.is_file():
        raise SummaryError(f"{path} is missing")
    groups = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"^(\S+)\s+(-?\d+\.\d+)\s+(\d+)\s+(\S+ <- \S+)$", line)
        if not match:
            raise SummaryError(f"{path}:{number}: line not understood: {line}")
        groups.setdefault(match.group(1), []).append(match.groups()[1:])
    return groups


def summarize(folder, period, corner, groups_per_unit):
    record = read_record(folder / "record.txt")
    units = read_units(folder / "unit_paths.txt")
    groups = read_groups(folder / "unit_groups.txt")
    area = float(record["area"])
    macro_area = float(record["macro_area"])
    lines = [
        f"Synthesis of {record['top']} at the {corner} corner, clock {period} ns",
        "",
        f"{'cells':<34} {int(record['cells']):>12,}",
        f"{'flops':<34} {int(record['registers']):>12,}",
        f"{'logic area (um2)':<34} {area - macro_area:>12,.0f}",
        f"{'macros':<34} {int(record['macro_count']):>12,}",
        f"{'macro area (um2)':<34} {macro_area:>12,.0f}",
        f"{'total area (um2)':<34} {area:>12,.0f}",
        f"{'worst setup slack, report (ns)':<34} {float(record['slack']):>12.3f}",
        f"{'worst setup slack, estimate (ns)':<34} {float(record['estimate_slack']):>12.3f}",
        f"{'clock out of reach':<34} {'yes' if record.get('out_of_reach') == 'yes' else 'no':>12}",
        f"{'worst path, cells':<34} {int(record['depth']):>12}",
        f"  {record['start']} -> {record['end']}",
    ]
    if record.get("estimate_path"):
        lines.append(f"  estimate: {record['estimate_path']}")
    kept = record["kept"].replace(",", " ") or "none"
    lines += ["", f"Modules kept apart: {kept}"]
    lines += ["", "Macros"]
    if record["macros"] == "none":
        lines.append("  none")
    else:
        for macro in record["macros"].split(","):
            count, sep, cell = macro.partition("x")
            if not sep or not count.isdigit():
                raise SummaryError(f"macro list not understood: {record['macros']}")
            lines.append(f"  {int(count):>5}  {cell}")
    lines += ["", "Worst path of each unit in the timing report",
              f"{'unit':<16} {'slack_ns':>9} {'failing':>8} {'endpoints':>10}  worst end <- start"]
    for unit, slack, failing, endpoints, end, start in sorted(units, key=lambda u: float(u[1])):
        lines.append(f"{unit:<16} {float(slack):>9.3f} {int(failing):>8} {int(endpoints):>10}"
                     f"  {end} <- {start}")
    lines += ["", "Failing register groups of each unit: worst slack (ns), endpoints, end <- start"]
    for unit, slack, *_ in sorted(units, key=lambda u: float(u[1])):
        for worst, count, path in groups.get(unit, [])[:groups_per_unit]:
            lines.append(f"{unit:<16} {float(worst):>8.3f} {int(count):>5}  {path}")
    if not groups:
        lines.append("  none")
    return "\n".join(lines) + "\n", record


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="output folder of the run")
    parser.add_argument("--period", default="10.417")
    parser.add_argument("--corner", default="slow (1.08 V, 125 C)")
    parser.add_argument("--groups", type=int, default=4, help="failing register groups per unit")
    opts = parser.parse_args()
    try:
        text, record = summarize(opts.folder, opts.period, opts.corner, opts.groups)
    except SummaryError as error:
        print(f"summary: FAILED: {error}", file=sys.stderr)
        return 1
    (opts.folder / "summary.txt").write_text(text)
    print(text, end="")
    if float(record["estimate_slack"]) < 0:
        print("summary: the layout estimate misses the clock")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
