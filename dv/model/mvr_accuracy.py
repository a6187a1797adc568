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


def compare(path):
    job, fixed = load_case(path)
    view, acc, _, _ = render(job)
    if fixed.shape[:2] != acc.shape[:2]:
        print(f"{path.stem}: base plane {fixed.shape[1]}x{fixed.shape[0]} against "
              f"{acc.shape[1]}x{acc.shape[0]} in float")
        return False
    error = np.abs(fixed - acc).max(axis=-1) / 16.0
    share = float((error <= WITHIN).mean())
    worst = float(error.max())
    v, u = np.unravel_index(int(error.argmax()), error.shape)
    ok = share >= SHARE and worst <= LIMIT
    print(f"{path.stem:16s} {view.bw:3d}x{view.bh:<3d} SS {job.ss}: "
          f"{100 * share:7.3f}% within {WITHIN} LSB, max {worst:6.2f} LSB at ({u}, {v}) "
          f"{'pass' if ok else 'FAIL'}", flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", nargs="+", type=Path, help="case files or folders")
    args = parser.parse_args()
    files = []
    for item in args.dumps:
        files += sorted(item.glob("*.hex")) if item.is_dir() else [item]
    if not files:
        print("no dumps found")
        return 1
    results = [compare(f) for f in files]
    failed = results.count(False)
    print(f"{len(results) - failed} of {len(results)} cases meet the accuracy target")
    if failed == 0:
        print("TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
