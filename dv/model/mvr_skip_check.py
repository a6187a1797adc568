#!/usr/bin/env python3
"""Check the skip decisions in dumped base planes against the float renderer."""

import argparse
import sys
from pathlib import Path

import numpy as np

from mvr_render import View, load_case, render

# Alpha in 12.4 units above which a pixel surely took a sample in either renderer
CLEAR = 64

# Distance from a half-voxel step below which a float ray position may round either way
EDGE = 1e-6


def near_edge(job):
    """Pixels whose ray lies, on some plane, a rounding error away from a voxel or cell
    boundary. The fixed-point position there is exact, and the float one can fall on either
    side, so its existence and footprint are not compared."""
    view = View(job)
    u = np.arange(view.bw)
    v = np.arange(view.bh)
    near_u = np.zeros(view.bw, dtype=bool)
    near_v = np.zeros(view.bh, dtype=bool)
    for m in range(view.planes):
        for near, pos in ((near_u, u + view.fx[m]), (near_v, v + view.fy[m])):
            gap = np.abs(2 * pos - np.round(2 * pos)) / 2
            near |= (gap > 0) & (gap < EDGE)
    return near_v[:, None] | near_u[None, :]


def check(path):
    """Print one case's figures and return whether the taken-sample patterns agree."""
    try:
        job, fixed = load_case(path)
        _, acc, _, _ = render(job)
    except (ValueError, IndexError, KeyError, TypeError) as exc:
        print(f"{path.name}: FAIL, dump not readable ({exc})", flush=True)
        return False
    if fixed.shape != acc.shape:
        print(f"{path.name}: FAIL, base plane {fixed.shape[1]}x{fixed.shape[0]} against "
              f"{acc.shape[1]}x{acc.shape[0]} in float", flush=True)
        return False

    # A pixel that one renderer left empty and the other filled shows a different skip
    fixed_alpha = fixed[..., 3]
    float_alpha = acc[..., 3]
    edge = near_edge(job)
    wrong = (((fixed_alpha == 0) & (float_alpha > CLEAR)) |
             ((fixed_alpha > CLEAR) & (float_alpha == 0))) & ~edge
    empty = int((fixed_alpha == 0).sum())
    ok = not wrong.any() and job.skip_en == 1
    text = f"{path.name}: skip_en {job.skip_en}, {empty} of {fixed_alpha.size} pixels empty, " \
        f"{int(edge.sum())} on an edge and not compared, {int(wrong.sum())} disagree"
    if wrong.any():
        v, u = [int(i[0]) for i in wrong.nonzero()]
        text += f", first at (u {u}, v {v}): alpha {fixed_alpha[v, u]:.0f} against " \
            f"{float_alpha[v, u]:.1f} in float"
    print(f"{text} {'pass' if ok else 'FAIL'}", flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", nargs="+", type=Path, help="case files or folders of them")
    args = parser.parse_args()
    cases = []
    for item in args.dumps:
        cases += sorted(item.glob("*.hex")) if item.is_dir() else [item]
    if not cases:
        print("FAIL: no dumps found")
        return 1
    print(f"{len(cases)} cases: empty pixels against the float renderer", flush=True)
    failed = [check(path) for path in cases].count(False)
    print(f"{len(cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
