#!/usr/bin/env python3
"""Supervolume tiling rules checked on random views in exact integers."""

import argparse
import math
import random
import sys

HALF = 1 << 27
ONE = 1 << 28


def trunc_div(a, b):
    q = abs(a) // abs(b)
    return q if (a >= 0) == (b > 0) else -q


def ceil_div(a, b):
    return -((-a) // b)


class Setup:
    """View setup of the rendering rules, for the permuted axes only."""

    def __init__(self, m, n, ss):
        r = [row[:3] for row in m]
        d = [r[0][1] * r[1][2] - r[0][2] * r[1][1],
             r[0][2] * r[1][0] - r[0][0] * r[1][2],
             r[0][0] * r[1][1] - r[0][1] * r[1][0]]
        if sum(d[k] * r[2][k] for k in range(3)) < 0:
            d = [-v for v in d]
        self.valid = any(d)
        if not self.valid:
            return
        a = [abs(v) for v in d]
        if a[2] >= a[0] and a[2] >= a[1]:
            perm = (0, 1, 2)
        elif a[1] >= a[0]:
            perm = (2, 0, 1)
        else:
            perm = (1, 2, 0)
        dp = [d[k] for k in perm]
        self.p = [n[k] for k in perm]
        self.dir_neg = dp[2] < 0
        self.sx = trunc_div(dp[0] << 24, abs(dp[2]))
        self.sy = trunc_div(dp[1] << 24, abs(dp[2]))
        self.ss = ss
        self.planes = ss * self.p[2]
        ax0, ax1 = self.shear(self.sx, 0), self.shear(self.sx, self.planes - 1)
        ay0, ay1 = self.shear(self.sy, 0), self.shear(self.sy, self.planes - 1)
        self.x0 = -HALF - max(ax0, ax1)
        self.y0 = -HALF - max(ay0, ay1)
        self.bw = self.p[0] + ceil_div(abs(ax1 - ax0), ONE)
        self.bh = self.p[1] + ceil_div(abs(ay1 - ay0), ONE)

    def shear(self, s, m):
        return s * 8 * (2 * m + 1 - self.ss) // self.ss

    def step(self, m):
        return (2 * m + 1 - self.ss) * HALF // self.ss

    def fx(self, m):
        return self.x0 + self.shear(self.sx, m)

    def fy(self, m):
        return self.y0 + self.shear(self.sy, m)


def tile_of(cell, size):
    return max(cell, 0) // size


def z_tile_steps(t, nz, size, dir_neg):
    """First and one past the last step of z tile t."""
    if not dir_neg:
        return t * size, min((t + 1) * size, nz)
    return nz - min((t + 1) * size, nz), nz - t * size


def z_tile_of(iw, nz, size, dir_neg):
    iw = max(iw, 0)
    return iw // size if not dir_neg else (nz - 1 - iw) // size


def span(tiles, t, size, n):
    """[lo, hi) of tile t in Q.28."""
    lo = -HALF if t == 0 else t * size * ONE
    hi = n * ONE - HALF if t == tiles - 1 else (t + 1) * size * ONE
    return lo, hi


def check_job(view, size):
    """Return a list of rule violations and the largest ring span of the job."""
    faults = []
    nx, ny, nz = view.p
    tiles = [ceil_div(nx, size), ceil_div(ny, size), ceil_div(nz, size)]

    # Owned rays and rows of every subvolume, from the samples themselves
    rays = {}
    rows = {}
    planes = {}
    count = 0
    for m in range(view.planes):
        tz = z_tile_of(view.step(m) >> 28, nz, size, view.dir_neg)
        planes.setdefault(tz, []).append(m)
        fx, fy = view.fx(m), view.fy(m)
        for u in range(view.bw):
            x = u * ONE + fx
            if -HALF <= x < nx * ONE - HALF:
                tx = tile_of(x >> 28, size)
                lo, hi = rays.get((tx, tz), (u, u))
                rays[(tx, tz)] = (min(lo, u), max(hi, u))
        for v in range(view.bh):
            y = v * ONE + fy
            if -HALF <= y < ny * ONE - HALF:
                ty = tile_of(y >> 28, size)
                lo, hi = rows.get((ty, tz), (v, v))
                rows[(ty, tz)] = (min(lo, v), max(hi, v))
        count += sum(1 for u in range(view.bw) if -HALF <= u * ONE + fx < nx * ONE - HALF) * \
            sum(1 for v in range(view.bh) if -HALF <= v * ONE + fy < ny * ONE - HALF)
    if count != view.planes * nx * ny:
        faults.append(f"{count} samples exist, expected {view.planes * nx * ny}")

    # Plane range of each z tile against its steps
    for tz in range(tiles[2]):
        tw0, tw1 = z_tile_steps(tz, nz, size, view.dir_neg)
        first = view.ss * tw0 + view.ss // 2 if tw0 > 0 else 0
        last = view.ss * tw1 + view.ss // 2 - 1 if tw1 < nz else view.planes - 1
        owned = planes.get(tz, [])
        if owned != list(range(first, last + 1)):
            faults.append(f"z tile {tz}: owned planes {owned[:1]}..{owned[-1:]}, rule gives {first}..{last}")

    # Ray and row ranges of the formulas hold every owned sample and lie in the base plane
    widest = 0
    for tz in range(tiles[2]):
        owned = planes.get(tz, [])
        if not owned:
            continue
        m_lo, m_hi = owned[0], owned[-1]
        fx_min, fx_max = sorted((view.fx(m_lo), view.fx(m_hi)))
        fy_min, fy_max = sorted((view.fy(m_lo), view.fy(m_hi)))
        for tx in range(tiles[0]):
            x_lo, x_hi = span(tiles[0], tx, size, nx)
            u_lo = ceil_div(x_lo - fx_max, ONE)
            u_hi = ceil_div(x_hi - fx_min, ONE) - 1
            if (tx, tz) in rays:
                lo, hi = rays[(tx, tz)]
                if lo < u_lo or hi > u_hi:
                    faults.append(f"x tile {tx}, z tile {tz}: rays {lo}..{hi} outside {u_lo}..{u_hi}")
            if u_lo < 0 or u_hi > view.bw - 1:
                faults.append(f"x tile {tx}, z tile {tz}: rays {u_lo}..{u_hi} outside BW {view.bw}")
        for ty in range(tiles[1]):
            y_lo, y_hi = span(tiles[1], ty, size, ny)
            v_first = ceil_div(y_lo - fy_max, ONE)
            v_last = ceil_div(y_hi - fy_min, ONE) - 1
            widest = max(widest, v_last - v_first + 1)
            if (ty, tz) in rows:
                lo, hi = rows[(ty, tz)]
                if lo < v_first or hi > v_last:
                    faults.append(f"y tile {ty}, z tile {tz}: rows {lo}..{hi} outside {v_first}..{v_last}")
            if v_first < 0 or v_last > view.bh - 1:
                faults.append(f"y tile {ty}, z tile {tz}: rows {v_first}..{v_last} outside BH {view.bh}")
    return faults, widest


def rotation(yaw, pitch, roll):
    cy, sy = math.cos(yaw), math.sin(yaw)
    cp, sp = math.cos(pitch), math.sin(pitch)
    cr, sr = math.cos(roll), math.sin(roll)
    rz = [[cr, -sr, 0], [sr, cr, 0], [0, 0, 1]]
    ry = [[cy, 0, -sy], [0, 1, 0], [sy, 0, cy]]
    rx = [[1, 0, 0], [0, cp, sp], [0, -sp, cp]]

    def mul(a, b):
        return [[sum(a[i][k] * b[k][j] for k in range(3)) for j in range(3)] for i in range(3)]

    r = mul(rz, mul(rx, ry))
    return [[int(round(v * 65536)) for v in row] + [0] for row in r]


def special_views():
    """Views along the axes and at exactly 45 degrees, both signs."""
    views = []
    for axis in range(3):
        a, b = (axis + 1) % 3, (axis + 2) % 3
        for sign in (1, -1):
            m = [[0] * 4 for _ in range(3)]
            m[0][a], m[1][b], m[2][axis] = 65536 * sign, 65536, 65536 * sign
            views.append(m)
            m = [[0] * 4 for _ in range(3)]
            m[2][axis], m[2][a], m[0][axis], m[0][a], m[1][b] = \
                46341 * sign, 46341, -46341, 46341 * sign, 65536
            views.append(m)
    return views


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", nargs="?", help="test folder, unused")
    parser.add_argument("--jobs", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args()
    rng = random.Random(opts.seed)

    failures = 0
    rejected = 0
    checked = 0
    cases = []
    for m in special_views():
        for ss in (1, 2, 4):
            cases.append((m, [rng.randint(33, 100) for _ in range(3)], ss, 32))
    for _ in range(opts.jobs):
        m = rotation(rng.uniform(-math.pi, math.pi), rng.uniform(-math.pi / 2, math.pi / 2),
                     rng.uniform(-math.pi, math.pi))
        n = [rng.choice([rng.randint(1, 32), rng.randint(33, 110)]) for _ in range(3)]
        size = rng.choice([16, 32])
        cases.append((m, n, rng.choice([1, 2, 4]), size))

    # Check each case and report progress
    for index, (m, n, ss, size) in enumerate(cases):
        view = Setup(m, n, ss)
        if not view.valid:
            continue
        faults, widest = check_job(view, size)
        if widest > 2 * size:
            rejected += 1
            if ss == 1:
                faults.append(f"SS 1 job rejected, a strip needs {widest} ring rows of {2 * size}")
        checked += 1
        if faults:
            failures += 1
            print(f"FAIL case {index}: n {n}, SS {ss}, MAX_DIM {size}, sx {view.sx}, sy {view.sy}")
            for text in faults[:4]:
                print(f"    {text}")
        if index % 100 == 99:
            print(f"{index + 1} of {len(cases)} cases checked, {failures} failed", flush=True)

    print(f"{checked} views checked, {rejected} rejected as not tileable")
    print(f"{checked - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
