#!/usr/bin/env python3
"""Compare base planes of the bit-exact model or the design with the float renderer."""

import argparse
import sys
from pathlib import Path

import numpy as np

from mvr_render import load_case, render

WITHIN = 4
LIMIT = 16
SHARE = 0.99
INDEX = "cases.txt"


def compare(path, label):
    """Print one case's figures and return whether it meets both limits."""
    if not path.is_file():
        print(f"{label}: FAIL, dump {path} missing", flush=True)
        return False
    try:
        job, fixed = load_case(path)
        view, acc, _, _ = render(job)
    except (ValueError, IndexError, KeyError, TypeError) as exc:
        print(f"{label}: FAIL, dump {path} not readable ({exc})", flush=True)
        return False
    if fixed.shape[:2] != acc.shape[:2]:
        print(f"{label}: FAIL, base plane {fixed.shape[1]}x{fixed.shape[0]} against "
              f"{acc.shape[1]}x{acc.shape[0]} in float", flush=True)
        return False

    # Error in LSB of the 12-bit channel, worst channel per pixel
    error = np.abs(fixed - acc).max(axis=-1) / 16.0
    share = float((error <= WITHIN).mean())
    worst = float(error.max())
    v, u = np.unravel_index(int(error.argmax()), error.shape)
    ok = share >= SHARE and worst <= LIMIT
    print(f"{label} {view.bw:3d}x{view.bh:<3d}: {100 * share:7.3f}% within {WITHIN} LSB, "
          f"max {worst:6.2f} LSB at ({u}, {v}) {'pass' if ok else 'FAIL'}", flush=True)
    return ok


def indexed_cases(index):
    """Cases listed by a test: dump name, phantom, SS and GM table per line."""
    cases = []
    for number, line in enumerate(index.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != 4:
            raise ValueError(f"{index} line {number} not understood: {line}")
        name, phantom, ss, table = parts
        label = f"{phantom:6s} SS {ss} {table:9s} {name:14s}"
        cases.append((index.parent / f"{name}.hex", label))
    if not cases:
        raise ValueError(f"{index} lists no case")
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", nargs="+", type=Path,
                        help=f"case files, or folders with a {INDEX} or with case files")
    args = parser.parse_args()

    # Collect the cases, from a test's index where there is one
    cases = []
    for item in args.dumps:
        if item.is_dir() and (item / INDEX).is_file():
            try:
                cases += indexed_cases(item / INDEX)
            except ValueError as exc:
                print(f"FAIL: {exc}")
                return 1
        elif item.is_dir():
            cases += [(f, f"{f.stem:16s}") for f in sorted(item.glob("*.hex"))]
        else:
            cases.append((item, f"{item.stem:16s}"))
    if not cases:
        print("FAIL: no dumps found")
        return 1

    # Compare each case and count the misses
    print(f"{len(cases)} cases against the float renderer: {WITHIN} LSB on "
          f"{100 * SHARE:.0f}% of pixels, {LIMIT} LSB on every pixel", flush=True)
    results = [compare(path, label) for path, label in cases]
    failed = results.count(False)
    print(f"{len(results) - failed} of {len(results)} cases meet the accuracy target")
    if failed == 0:
        print("TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
