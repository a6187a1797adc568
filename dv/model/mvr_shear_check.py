#!/usr/bin/env python3
"""Check the shear-warp sample positions against a plain object-space ray caster."""

import argparse
import sys
from pathlib import Path

import numpy as np

from mvr_render import View, load_case, sample_planes

TOLERANCE = 1e-6


def object_samples(job, view, volume, sign=1.0):
    """March each base-plane ray through the volume in object axes.

    The ray through pixel (u, v) is the line whose image x and y stay at the pixel's image
    position, taken from the matrix alone. Samples lie where the line meets the planes at
    (m + 0.5) / SS - 0.5 of the major axis, in order of increasing depth.
    """
    r, t = view_rows(job)
    d = np.cross(r[0], r[1])
    if d @ r[2] < 0:
        d = -d
    d = d * sign
    k = int(np.argmax(np.abs(d)))
    if np.abs(d)[2] >= np.abs(d).max():
        k = 2
    elif np.abs(d)[1] >= np.abs(d)[0]:
        k = 1
    a, b = (k + 1) % 3, (k + 2) % 3
    nz = job.n[k]
    levels = (np.arange(job.ss * nz) + 0.5) / job.ss - 0.5
    out = np.zeros((job.ss * nz, view.bh, view.bw))
    inside = np.zeros(out.shape, dtype=bool)
    vol = volume
    for v in range(view.bh):
        for u in range(view.bw):
            image = image_position(job, view, u, v)
            # Point on the line with the major coordinate at 0
            lhs = np.array([[r[0][a], r[0][b]], [r[1][a], r[1][b]]])
            rhs = image - t[:2]
            pa, pb = np.linalg.solve(lhs, rhs)
            base = np.zeros(3)
            base[a], base[b] = pa, pb
            lam = (levels - base[k]) / d[k]
            order = np.argsort(lam)
            for step, index in enumerate(order):
                # Snap to the 2^-28 grid of the fixed-point positions to avoid float noise at
                # the volume boundary
                p = np.round((base + lam[index] * d) * 2.0 ** 28) / 2.0 ** 28
                ok = all(-0.5 <= p[i] < job.n[i] - 0.5 for i in range(3))
                inside[step, v, u] = ok
                if ok:
                    out[step, v, u] = sample_object(vol, p)
    return out, inside


def view_rows(job):
    return job.m[:, :3], job.m[:, 3]


def image_position(job, view, u, v):
    """Image x and y of base-plane pixel (u, v): A (u + X0, v + Y0) + m_z z_front + t."""
    r, t = view_rows(job)
    obj = np.zeros(3)
    obj[view.perm[0]] = u + view.x0
    obj[view.perm[1]] = v + view.y0
    obj[view.perm[2]] = view.z_front
    return r[:2] @ obj + t[:2]


def sample_object(vol, p):
    """Trilinear sample of vol[z][y][x] at object point p, edge clamped."""
    nz, ny, nx = vol.shape
    i = np.floor(p).astype(int)
    f = p - i
    total = 0.0
    for dz in (0, 1):
        for dy in (0, 1):
            for dx in (0, 1):
                weight = ((f[0] if dx else 1 - f[0]) * (f[1] if dy else 1 - f[1])
                          * (f[2] if dz else 1 - f[2]))
                total += weight * vol[min(max(i[2] + dz, 0), nz - 1),
                                      min(max(i[1] + dy, 0), ny - 1),
                                      min(max(i[0] + dx, 0), nx - 1)]
    return total


def check(path):
    job, _ = load_case(path)
    view = View(job)
    volume = job.volume()
    sheared, exists = sample_planes(job, view, volume)
    print(f"{path.stem}: major axis {'XYZ'[view.major]}, "
          f"{'against' if view.dir_neg else 'along'} the object axis, "
          f"sx {view.sx:+.4f}, sy {view.sy:+.4f}", flush=True)
    marched, inside = object_samples(job, view, volume)
    same_set = np.array_equal(exists, inside)
    error = float(np.abs(np.where(exists, sheared - marched, 0.0)).max())
    mip_error = float(np.abs(np.where(exists, sheared, 0).max(0) -
                             np.where(inside, marched, 0).max(0)).max())
    print(f"  object-space caster: same samples {same_set}, max sample difference "
          f"{error:.3g}, max MIP difference {mip_error:.3g}", flush=True)
    flipped, flipped_inside = object_samples(job, view, volume, sign=-1.0)
    flip_error = float(np.abs(np.where(exists & flipped_inside, sheared - flipped, 0.0)).max())
    print(f"  caster with the ray reversed: max sample difference {flip_error:.3g} "
          f"(must be large, or the check has no power)", flush=True)
    return same_set and error <= TOLERANCE * 65535 and flip_error > 1.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", nargs="+", type=Path)
    args = parser.parse_args()
    results = [check(p) for p in args.dumps]
    if all(results):
        print("TEST PASSED")
        return 0
    print(f"{results.count(False)} cases disagree")
    return 1


if __name__ == "__main__":
    sys.exit(main())
