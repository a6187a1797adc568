#!/usr/bin/env python3
"""Supervolume tiling rules checked on random and diagonal views in exact integers."""

import argparse
import bisect
import math
import random
import sys
from fractions import Fraction

HALF = 1 << 27
ONE = 1 << 28
SHEAR_ONE = 1 << 24
BRICK = 4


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


class Tiling:
    """Cuts of the x, y and z tiles: cells along x and y, steps from the front along z."""

    def __init__(self, view, size, short):
        nx, ny, nz = view.p
        self.size = size
        self.short = short
        self.pad = (-nz) % BRICK if view.dir_neg else 0
        self.x = self.cuts(nx, size, size)
        self.y = self.cuts(ny, size, size - BRICK if short and ny > size else size)
        front = (nz - 1) % size + 1 if view.dir_neg else min(size, nz)
        if short and nz > size and front == size:
            front = size - BRICK
        self.z = self.cuts(nz, size, front)

    @staticmethod
    def cuts(n, size, first):
        """Tile starts followed by n."""
        return [0] + list(range(first, n, size)) + [n]

    @staticmethod
    def tile_of(cuts, cell):
        return bisect.bisect_right(cuts, max(cell, 0)) - 1

    @staticmethod
    def span(cuts, t):
        """[lo, hi) of tile t in Q.28; the first tile also holds cell -1."""
        lo = -HALF if t == 0 else cuts[t] * ONE
        hi = cuts[-1] * ONE - HALF if t == len(cuts) - 2 else cuts[t + 1] * ONE
        return lo, hi

    def faults(self):
        """Tiles of at most MAX_DIM whose every cut is a brick boundary."""
        found = []
        for name, cuts, pad in (("x", self.x, 0), ("y", self.y, 0), ("z", self.z, self.pad)):
            for t in range(len(cuts) - 1):
                if cuts[t + 1] - cuts[t] > self.size:
                    found.append(f"{name} tile {t} holds {cuts[t + 1] - cuts[t]} of {self.size}")
                if t > 0 and (cuts[t] + pad) % BRICK:
                    found.append(f"{name} cut {cuts[t]} is not a brick boundary")
        return found


def owned_planes(view, tiling, tz):
    """First and last plane owned by z tile tz."""
    tw0, tw1 = tiling.z[tz], tiling.z[tz + 1]
    nz = view.p[2]
    first = view.ss * tw0 + view.ss // 2 if tw0 > 0 else 0
    last = view.ss * tw1 + view.ss // 2 - 1 if tw1 < nz else view.planes - 1
    return first, last


def index_range(lo, hi, f):
    """Rays or rows u with lo <= u + f < hi, all in Q.28, as (first, last)."""
    return ceil_div(lo - f, ONE), ceil_div(hi - f, ONE) - 1


def row_bound(view, tiling, ty, tz):
    """ceil(Ly + |sy| Lz) in voxels, the most rows a y and z tile pair can need."""
    y_lo, y_hi = Tiling.span(tiling.y, ty)
    m_lo, m_hi = owned_planes(view, tiling, tz)
    extent = Fraction(y_hi - y_lo, ONE) + \
        Fraction(abs(view.sy), SHEAR_ONE) * Fraction(m_hi - m_lo, view.ss)
    return math.ceil(extent)


def ring_rows(view, tiling):
    """Most rows v_first .. v_last of any pair of a y tile and a z tile, samples or not."""
    widest = 0
    for tz in range(len(tiling.z) - 1):
        m_lo, m_hi = owned_planes(view, tiling, tz)
        fy_min, fy_max = sorted((view.fy(m_lo), view.fy(m_hi)))
        for ty in range(len(tiling.y) - 1):
            y_lo, y_hi = Tiling.span(tiling.y, ty)
            widest = max(widest, ceil_div(y_hi - fy_min, ONE) - ceil_div(y_lo - fy_max, ONE))
    return widest


def tiling_decision(view, size, ring):
    """Full tiles where they fit the ring, else short tiles, else a rejection with ST_REJ_FIT."""
    if ring_rows(view, Tiling(view, size, False)) <= ring:
        return "full"
    if ring_rows(view, Tiling(view, size, True)) <= ring:
        return "short"
    return "rejected"


def check_job(view, tiling):
    """Return a list of rule violations and the largest ring span of the job."""
    faults = tiling.faults()
    nx, ny, nz = view.p

    # Owned rays and rows of every subvolume, one interval per tile and plane
    rays = {}
    rows = {}
    planes = {}
    count = 0
    for m in range(view.planes):
        tz = Tiling.tile_of(tiling.z, view.step(m) >> 28)
        planes.setdefault(tz, []).append(m)
        fx, fy = view.fx(m), view.fy(m)
        ray_count = 0
        for tx in range(len(tiling.x) - 1):
            lo, hi = index_range(*Tiling.span(tiling.x, tx), fx)
            if lo > hi:
                continue
            if lo < 0 or hi > view.bw - 1:
                faults.append(f"plane {m}: rays {lo}..{hi} of x tile {tx} outside BW {view.bw}")
            ray_count += hi - lo + 1
            old = rays.get((tx, tz), (lo, hi))
            rays[(tx, tz)] = (min(old[0], lo), max(old[1], hi))
        row_count = 0
        for ty in range(len(tiling.y) - 1):
            lo, hi = index_range(*Tiling.span(tiling.y, ty), fy)
            if lo > hi:
                continue
            if lo < 0 or hi > view.bh - 1:
                faults.append(f"plane {m}: rows {lo}..{hi} of y tile {ty} outside BH {view.bh}")
            row_count += hi - lo + 1
            old = rows.get((ty, tz), (lo, hi))
            rows[(ty, tz)] = (min(old[0], lo), max(old[1], hi))
        count += ray_count * row_count
    if count != view.planes * nx * ny:
        faults.append(f"{count} samples exist, expected {view.planes * nx * ny}")

    # Plane range of each z tile against its steps
    for tz in range(len(tiling.z) - 1):
        first, last = owned_planes(view, tiling, tz)
        owned = planes.get(tz, [])
        if owned != list(range(first, last + 1)):
            faults.append(f"z tile {tz}: owned planes {owned[:1]}..{owned[-1:]}, rule gives {first}..{last}")

    # Ray and row ranges of the formulas hold every owned sample and lie in the base plane
    widest = 0
    for tz in range(len(tiling.z) - 1):
        m_lo, m_hi = owned_planes(view, tiling, tz)
        fx_min, fx_max = sorted((view.fx(m_lo), view.fx(m_hi)))
        fy_min, fy_max = sorted((view.fy(m_lo), view.fy(m_hi)))
        for tx in range(len(tiling.x) - 1):
            x_lo, x_hi = Tiling.span(tiling.x, tx)
            u_lo = ceil_div(x_lo - fx_max, ONE)
            u_hi = ceil_div(x_hi - fx_min, ONE) - 1
            if (tx, tz) in rays:
                lo, hi = rays[(tx, tz)]
                if lo < u_lo or hi > u_hi:
                    faults.append(f"x tile {tx}, z tile {tz}: rays {lo}..{hi} outside {u_lo}..{u_hi}")
            if u_lo < 0 or u_hi > view.bw - 1:
                faults.append(f"x tile {tx}, z tile {tz}: rays {u_lo}..{u_hi} outside BW {view.bw}")
        for ty in range(len(tiling.y) - 1):
            y_lo, y_hi = Tiling.span(tiling.y, ty)
            v_first = ceil_div(y_lo - fy_max, ONE)
            v_last = ceil_div(y_hi - fy_min, ONE) - 1
            widest = max(widest, v_last - v_first + 1)
            if v_last - v_first + 1 > row_bound(view, tiling, ty, tz):
                faults.append(f"y tile {ty}, z tile {tz}: {v_last - v_first + 1} rows, "
                              f"bound {row_bound(view, tiling, ty, tz)}")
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


def diagonal_views(size, rng):
    """Views whose |sy| is exactly 1 or lies within 1/size of it, on every major axis."""
    views = []
    for perm in ((0, 1, 2), (2, 0, 1), (1, 2, 0)):
        for y_sign in (1, -1):
            for z_sign in (1, -1):
                for ratio in (1.0, 1.0 - 0.25 / size, 1.0 - 0.5 / size, 1.0 - 1.0 / size):
                    angle = math.atan(ratio)
                    s = round(65536 * math.sin(angle)) * y_sign
                    c = round(65536 * math.cos(angle)) * z_sign
                    if ratio == 1.0:
                        s, c = 46341 * y_sign, 46341 * z_sign
                    m = [[0] * 4 for _ in range(3)]
                    m[0][perm[1]], m[0][perm[2]], m[1][perm[0]] = -c, s, 65536
                    m[2][perm[1]], m[2][perm[2]] = s, c
                    views.append(m)
    for _ in range(12):
        while True:
            m = rotation(rng.uniform(-math.pi, math.pi), rng.uniform(-math.pi / 2, math.pi / 2),
                         rng.uniform(-math.pi, math.pi))
            view = Setup(m, [1, 1, 1], 1)
            if view.valid and abs(view.sy) > SHEAR_ONE - SHEAR_ONE // size:
                views.append(m)
                break
    return views


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", nargs="?", help="test folder, unused")
    parser.add_argument("--jobs", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args()
    rng = random.Random(opts.seed)

    # Fixed views at both MAX_DIM of the builds, then random views
    cases = []
    for m in special_views():
        for ss in (1, 2, 4):
            cases.append((m, [rng.randint(33, 100) for _ in range(3)], ss, 32))
    for size, low, high in ((32, 33, 110), (512, 513, 1100)):
        for m in diagonal_views(size, rng):
            for ss in (1, 2, 4):
                n = [rng.randint(low, high) for _ in range(3)]
                if size == 32 and rng.random() < 0.3:
                    n[rng.randrange(3)] = size * rng.randint(2, 3)
                cases.append((m, n, ss, size))
    for _ in range(opts.jobs):
        m = rotation(rng.uniform(-math.pi, math.pi), rng.uniform(-math.pi / 2, math.pi / 2),
                     rng.uniform(-math.pi, math.pi))
        n = [rng.choice([rng.randint(1, 32), rng.randint(33, 110)]) for _ in range(3)]
        size = rng.choice([16, 32])
        cases.append((m, n, rng.choice([1, 2, 4]), size))

    # Check each case and report progress
    failures = 0
    checked = 0
    short_jobs = {}
    widest_seen = {}
    decisions = {}
    for index, (m, n, ss, size) in enumerate(cases):
        view = Setup(m, n, ss)
        if not view.valid:
            continue
        faults, widest = check_job(view, Tiling(view, size, False))
        key = (size, ss, False)
        widest_seen[key] = max(widest_seen.get(key, 0), widest)

        # Cut the tiles short where a strip overflows the ring, then it must fit
        if widest > 2 * size:
            if ss == 1:
                faults.append(f"SS 1 job needs {widest} ring rows of {2 * size}")
            faults_short, widest = check_job(view, Tiling(view, size, True))
            faults += faults_short
            if widest > 2 * size:
                faults.append(f"a strip of short tiles needs {widest} ring rows of {2 * size}")
            short_jobs[(size, ss)] = short_jobs.get((size, ss), 0) + 1
            key = (size, ss, True)
            widest_seen[key] = max(widest_seen.get(key, 0), widest)

        # Decide the tiling at the specified ring and at a ring one row smaller
        for ring_name, ring in (("2 * MAX_DIM", 2 * size), ("2 * MAX_DIM - 1", 2 * size - 1)):
            decision = tiling_decision(view, size, ring)
            decisions[(ring_name, decision)] = decisions.get((ring_name, decision), 0) + 1
            if ring == 2 * size and decision == "rejected":
                faults.append(f"rejected for its tiling at the ring of {ring} rows")
        checked += 1
        if faults:
            failures += 1
            print(f"FAIL case {index}: n {n}, SS {ss}, MAX_DIM {size}, sx {view.sx}, sy {view.sy}")
            for text in faults[:4]:
                print(f"    {text}")
        if index % 100 == 99:
            print(f"{index + 1} of {len(cases)} cases checked, {failures} failed", flush=True)

    # Summarize the ring spans
    for (size, ss, short), widest in sorted(widest_seen.items()):
        tiles = "short tiles, jobs cut short" if short else "full tiles, every job"
        print(f"MAX_DIM {size}, SS {ss}, {tiles}: widest strip {widest} rows of {2 * size}")
    for (size, ss), count in sorted(short_jobs.items()):
        print(f"MAX_DIM {size}, SS {ss}: {count} jobs cut short")
    for (ring_name, decision), count in sorted(decisions.items()):
        print(f"ring of {ring_name} rows: {count} jobs {decision}")
    print(f"{checked} views checked, {sum(short_jobs.values())} with short tiles")

    # The smaller ring must reach the rejection rule, or the rule goes untested
    if decisions.get(("2 * MAX_DIM - 1", "rejected"), 0) == 0:
        failures += 1
        print("FAIL no job is rejected at the ring of 2 * MAX_DIM - 1 rows")
    print(f"{checked - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
