#!/usr/bin/env python3
"""Float64 renderer of the Mildura-VR base-plane algorithm."""

import numpy as np

MAT_ONE = 65536.0
LUT_GM_OFFSET = 4096 * 8
LUT_REFL_OFFSET = LUT_GM_OFFSET + 256 * 8
ACC_ONE = 65520.0


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value & (1 << (width - 1)) else value


class Job:
    """Descriptor fields and the memory regions the job reads."""

    def __init__(self, words, regions):
        w = words
        self.words = w
        self.format = field(w[0], 16, 2)
        self.mode = field(w[0], 18, 2)
        self.ss = 1 << field(w[0], 20, 2)
        self.skip_en = field(w[0], 23, 1)
        self.crop = field(w[0], 25, 2)
        self.cut = field(w[0], 27, 2)
        self.threshold = field(w[1], 8, 12)
        self.gm_shift = field(w[1], 20, 4)
        self.n = [field(w[2], 0, 12), field(w[2], 16, 12), field(w[3], 0, 12)]
        self.win_lo = field(w[4], 0, 16)
        self.win_scale = field(w[4], 16, 16)
        self.win_shift = field(w[5], 0, 5)
        self.vol_base = w[6] | (field(w[7], 0, 8) << 32)
        self.map_base = w[8] | (field(w[9], 0, 8) << 32)
        self.lut_base = w[10] | (field(w[11], 0, 8) << 32)
        self.m = np.array([[signed(w[20 + 4 * r + c], 32) / MAT_ONE for c in range(4)]
                           for r in range(3)])
        self.ke = field(w[32], 0, 12)
        self.kd = field(w[32], 16, 12)
        self.ks = field(w[33], 0, 12)
        self.spec = [field(w[34], 8 * k, 8) for k in range(3)]
        self.crop_lo = [signed(field(w[36 + k], 0, 16), 16) / 16.0 for k in range(3)]
        self.crop_hi = [signed(field(w[36 + k], 16, 16), 16) / 16.0 for k in range(3)]
        self.cut_abc = [signed(field(w[40], 0, 16), 16), signed(field(w[40], 16, 16), 16),
                        signed(field(w[41], 0, 16), 16)]
        self.cut_near = signed(w[42], 32)
        self.cut_far = signed(w[43], 32)
        self.regions = regions

    def read(self, addr, count):
        for base, data in self.regions:
            if base <= addr and addr + count <= base + len(data):
                return data[addr - base:addr + count - base]
        raise ValueError(f"address {addr:#x} outside the dumped regions")

    def volume(self):
        """Normalised voxels as [z][y][x], unbricked from the skewed layout."""
        nx, ny, nz = self.n
        size = 1 if self.format == 0 else 2
        bx_n, by_n, bz_n = [(v + 3) // 4 for v in self.n]
        row = (bx_n + 7) // 8 * 8
        raw = self.read(self.vol_base, bz_n * by_n * row * 64 * size)
        z, y, x = np.meshgrid(np.arange(nz), np.arange(ny), np.arange(nx), indexing="ij")
        bx, by, bz = x // 4, y // 4, z // 4
        slot = (bx // 8) * 8 + (bx + by + bz) % 8
        offset = ((bz * by_n + by) * row + slot) * 64 + (x % 4) + 4 * (y % 4) + 16 * (z % 4)
        data = np.frombuffer(bytes(raw), dtype=np.uint8 if size == 1 else "<u2")
        values = data[offset].astype(np.int64)
        if self.format == 0:
            values = values << 8
        elif self.format == 1:
            values = (values & 0xFFF) << 4
        return values.astype(np.float64)

    def empty_bricks(self):
        bx_n, by_n, bz_n = [(v + 3) // 4 for v in self.n]
        count = bx_n * by_n * bz_n
        if not self.skip_en:
            return np.zeros((bz_n, by_n, bx_n), dtype=bool)
        bits = np.unpackbits(np.frombuffer(bytes(self.read(self.map_base, (count + 7) // 8)),
                                           dtype=np.uint8), bitorder="little")[:count]
        return (bits == 0).reshape(bz_n, by_n, bx_n)

    def luts(self):
        color = np.frombuffer(bytes(self.read(self.lut_base, 4096 * 8)), dtype="<u8")
        gm = np.frombuffer(bytes(self.read(self.lut_base + LUT_GM_OFFSET, 256 * 8)), dtype="<u8")
        refl = np.frombuffer(bytes(self.read(self.lut_base + LUT_REFL_OFFSET, 1734 * 4)),
                             dtype="<u4")
        rgb = np.stack([(color >> (8 * k)) & 0xFF for k in range(3)], axis=1).astype(np.float64)
        rgb12 = (rgb * 16) + np.floor(rgb / 16)
        alpha = ((color >> 24) & 0xFFF).astype(np.float64)
        gm_fields = np.stack([(gm >> (12 * k)) & 0xFFF for k in range(3)], axis=1)
        refl_fields = np.stack([refl & 0xFFF, (refl >> 16) & 0xFFF], axis=1)
        return rgb12, alpha, gm_fields.astype(np.float64), \
            refl_fields.reshape(6, 17, 17, 2).astype(np.float64)


class View:
    """View setup in float: permutation, shear and base-plane geometry."""

    def __init__(self, job):
        r = job.m[:, :3]
        d = np.cross(r[0], r[1])
        if d @ r[2] < 0:
            d = -d
        mag = np.abs(d)
        if mag[2] >= mag[0] and mag[2] >= mag[1]:
            self.major = 2
        elif mag[1] >= mag[0]:
            self.major = 1
        else:
            self.major = 0
        self.perm = {0: (1, 2, 0), 1: (2, 0, 1), 2: (0, 1, 2)}[self.major]
        dp = d[list(self.perm)]
        self.d = d
        self.dir_neg = dp[2] < 0
        self.sx = dp[0] / abs(dp[2])
        self.sy = dp[1] / abs(dp[2])
        self.p = [job.n[k] for k in self.perm]
        self.ss = job.ss
        self.planes = self.ss * self.p[2]
        self.w = (2 * np.arange(self.planes) + 1 - self.ss) / (2.0 * self.ss)
        ax = self.sx * self.w
        ay = self.sy * self.w
        self.x0 = -0.5 - max(ax[0], ax[-1])
        self.y0 = -0.5 - max(ay[0], ay[-1])
        self.fx = self.x0 + ax
        self.fy = self.y0 + ay
        self.bw = self.p[0] + int(np.ceil(abs(ax[-1] - ax[0]) - 1e-9))
        self.bh = self.p[1] + int(np.ceil(abs(ay[-1] - ay[0]) - 1e-9))
        self.z_front = self.p[2] - 1 if self.dir_neg else 0

    def permuted(self, volume):
        """Volume as [step][y][x] in plane axes, step counted from the front."""
        axes_zyx = [2 - self.perm[2], 2 - self.perm[1], 2 - self.perm[0]]
        out = np.transpose(volume, axes_zyx)
        if self.dir_neg:
            out = out[::-1]
        return out


def trilinear(vol, x, y, w):
    """Sample vol[step][y][x] with edge clamping; x, y, w broadcast together."""
    nz, ny, nx = vol.shape
    ix, iy, iw = np.floor(x), np.floor(y), np.floor(w)
    fx, fy, fw = x - ix, y - iy, w - iw
    ix, iy, iw = ix.astype(int), iy.astype(int), iw.astype(int)

    def at(a, b, c):
        return vol[np.clip(c, 0, nz - 1), np.clip(b, 0, ny - 1), np.clip(a, 0, nx - 1)]

    # Lerp form, so that equal voxels give exactly their value and flat regions no gradient
    def lerp(a, b, f):
        return a + (b - a) * f

    c00 = lerp(at(ix, iy, iw), at(ix + 1, iy, iw), fx)
    c10 = lerp(at(ix, iy + 1, iw), at(ix + 1, iy + 1, iw), fx)
    c01 = lerp(at(ix, iy, iw + 1), at(ix + 1, iy, iw + 1), fx)
    c11 = lerp(at(ix, iy + 1, iw + 1), at(ix + 1, iy + 1, iw + 1), fx)
    return lerp(lerp(c00, c10, fy), lerp(c01, c11, fy), fw)


def sample_planes(job, view, volume):
    """Samples and existence of every plane, shaped [m][v][u]."""
    vol = view.permuted(volume)
    u = np.arange(view.bw)[None, :]
    v = np.arange(view.bh)[:, None]
    samples = np.zeros((view.planes, view.bh, view.bw))
    exists = np.zeros((view.planes, view.bh, view.bw), dtype=bool)
    for m in range(view.planes):
        x = u + view.fx[m] + 0 * v
        y = v + view.fy[m] + 0 * u
        inside = (x >= -0.5) & (x < view.p[0] - 0.5) & (y >= -0.5) & (y < view.p[1] - 0.5)
        samples[m] = np.where(inside, trilinear(vol, x, y, np.full_like(x, view.w[m])), 0.0)
        exists[m] = inside
    return samples, exists


def shifted(samples, exists, axis, step):
    """Neighbour samples along an axis, the centre sample where the neighbour is missing."""
    out = np.array(samples)
    ok = np.zeros_like(exists)
    src = [slice(None)] * 3
    dst = [slice(None)] * 3
    if step > 0:
        src[axis], dst[axis] = slice(1, None), slice(None, -1)
    else:
        src[axis], dst[axis] = slice(None, -1), slice(1, None)
    out[tuple(dst)] = samples[tuple(src)]
    ok[tuple(dst)] = exists[tuple(src)]
    return np.where(ok, out, samples)


def cube_lookup(g, refl):
    """Bilinear reflectance per sample; g has shape [..., 3] in object axes."""
    mag = np.abs(g)
    axis = np.where((mag[..., 2] >= mag[..., 0]) & (mag[..., 2] >= mag[..., 1]), 2,
                    np.where(mag[..., 1] >= mag[..., 0], 1, 0))
    gmax = np.take_along_axis(mag, axis[..., None], -1)[..., 0]
    gsign = np.take_along_axis(g, axis[..., None], -1)[..., 0]
    face = 2 * axis + (gsign < 0)
    a = np.take_along_axis(g, ((axis + 1) % 3)[..., None], -1)[..., 0]
    b = np.take_along_axis(g, ((axis + 2) % 3)[..., None], -1)[..., 0]
    zero = gmax == 0
    safe = np.where(zero, 1.0, gmax)
    qa = np.where(zero, 512.0, (a + gmax) * 512.0 / safe)
    qb = np.where(zero, 512.0, (b + gmax) * 512.0 / safe)
    face = np.where(zero, 4, face)
    ia = np.minimum(np.floor(qa / 64), 15).astype(int)
    ib = np.minimum(np.floor(qb / 64), 15).astype(int)
    fa = qa / 64 - ia
    fb = qb / 64 - ib
    e00 = refl[face, ia, ib]
    e10 = refl[face, ia + 1, ib]
    e01 = refl[face, ia, ib + 1]
    e11 = refl[face, ia + 1, ib + 1]
    out = (e00 * ((1 - fa) * (1 - fb))[..., None] + e10 * (fa * (1 - fb))[..., None]
           + e01 * ((1 - fa) * fb)[..., None] + e11 * (fa * fb)[..., None])
    return out[..., 0], out[..., 1]


def removed(job, pos):
    """Crop and cut on object positions pos[..., 3]."""
    out = np.zeros(pos.shape[:-1], dtype=bool)
    if job.crop:
        inside = np.ones_like(out)
        for k in range(3):
            inside &= (pos[..., k] >= job.crop_lo[k]) & (pos[..., k] <= job.crop_hi[k])
        out |= ~inside if job.crop == 1 else inside
    if job.cut:
        dist = sum(job.cut_abc[k] * np.floor(pos[..., k] * 16) for k in range(3))
        inside = (dist >= job.cut_near) & (dist <= job.cut_far)
        out |= ~inside if job.cut == 1 else inside
    return out


def render(job):
    """Base plane as float RGBA in 12.4 units, shaped [v][u][4]."""
    view = View(job)
    volume = job.volume()
    rgb12, alpha_lut, gm_lut, refl = job.luts()
    samples, exists = sample_planes(job, view, volume)

    # Gradients in plane axes, shear removed, then object axes
    gx = shifted(samples, exists, 2, 1) - shifted(samples, exists, 2, -1)
    gy = shifted(samples, exists, 1, 1) - shifted(samples, exists, 1, -1)
    gw = (shifted(samples, exists, 0, 1) - shifted(samples, exists, 0, -1)) * view.ss
    gz = gw - view.sx * gx - view.sy * gy
    if view.dir_neg:
        gz = -gz
    grad = np.zeros(samples.shape + (3,))
    for k, comp in enumerate((gx, gy, gz)):
        grad[..., view.perm[k]] = comp

    # Positions in object axes and the brick footprint
    u = np.arange(view.bw)[None, None, :]
    v = np.arange(view.bh)[None, :, None]
    m = np.arange(view.planes)[:, None, None]
    px = u + view.fx[m] + 0 * v
    py = v + view.fy[m] + 0 * u
    pw = view.w[m] + 0 * u + 0 * v
    pos = np.zeros(samples.shape + (3,))
    pos[..., view.perm[0]] = px
    pos[..., view.perm[1]] = py
    pos[..., view.perm[2]] = view.z_front + (-pw if view.dir_neg else pw)
    take = exists & ~removed(job, pos)
    empty = job.empty_bricks()
    if empty.any():
        lo = [None] * 3
        hi = [None] * 3
        for k, (coord, size) in enumerate(zip((px, py, pw), view.p)):
            lo[k] = np.clip(np.floor(coord) - 1, 0, size - 1).astype(int)
            hi[k] = np.clip(np.floor(coord) + 2, 0, size - 1).astype(int)
        if view.dir_neg:
            lo[2], hi[2] = view.z_front - hi[2], view.z_front - lo[2]
        blo = [None] * 3
        bhi = [None] * 3
        for k in range(3):
            blo[view.perm[k]] = lo[k] // 4
            bhi[view.perm[k]] = hi[k] // 4
        hit = np.zeros_like(take)
        for dz in (0, 1):
            for dy in (0, 1):
                for dx in (0, 1):
                    bz = np.minimum(blo[2] + dz, bhi[2])
                    by = np.minimum(blo[1] + dy, bhi[1])
                    bx = np.minimum(blo[0] + dx, bhi[0])
                    hit |= empty[bz, by, bx]
        take &= ~hit

    # Classification and lighting
    index = np.clip(np.floor((samples - job.win_lo) * job.win_scale / 2.0 ** job.win_shift),
                    0, 4095).astype(int)
    mag = np.sqrt((grad ** 2).sum(-1))
    gm_index = np.minimum(np.floor(mag / 2.0 ** job.gm_shift), 255).astype(int)
    i_d, i_s = cube_lookup(grad, refl)
    gd, gs, ga = gm_lut[gm_index, 0], gm_lut[gm_index, 1], gm_lut[gm_index, 2]
    alpha = alpha_lut[index] * ga / 4096.0
    f = job.ke + job.kd * (i_d * gd / 4096.0) / 4096.0
    sp = job.ks * (i_s * gs / 4096.0) / 4096.0
    spec12 = [c * 16 + c // 16 for c in job.spec]
    lit = np.stack([np.minimum(4095.0, f * rgb12[index, k] / 4096.0 + sp * spec12[k] / 4096.0)
                    for k in range(3)], axis=-1)

    # Composite front to back, or keep the extreme index
    acc = np.zeros((view.bh, view.bw, 4))
    for plane in range(view.planes):
        t = take[plane]
        if job.mode == 0:
            t = t & (np.floor(acc[..., 3] / 16) < job.threshold)
            wa = (ACC_ONE - acc[..., 3]) * alpha[plane] / 4096.0
            wa = np.where(t, wa, 0.0)
            acc[..., :3] += wa[..., None] * lit[plane] / 4096.0
            acc[..., 3] += wa
        else:
            best = acc[..., 0] / 16
            idx = index[plane]
            better = idx > best if job.mode == 1 else idx < best
            t = t & ((acc[..., 3] == 0) | better)
            acc[..., 0:3] = np.where(t[..., None], (idx * 16.0)[..., None], acc[..., 0:3])
            acc[..., 3] = np.where(t, ACC_ONE, acc[..., 3])
    return view, acc, samples, exists


def hex_lines(lines, start, count, digits, what):
    """Next count lines of exactly digits hex digits each."""
    chunk = lines[start:start + count]
    if len(chunk) != count:
        raise ValueError(f"{what}: {len(chunk)} of {count} lines present")
    for number, text in enumerate(chunk, start + 1):
        if len(text) != digits or any(c not in "0123456789abcdefABCDEF" for c in text):
            raise ValueError(f"{what}: line {number} is not {digits} hex digits")
    return chunk


def load_case(path):
    """Read a dump of a job's descriptor, input regions and base plane."""
    words = None
    regions = []
    base_plane = None
    lines = open(path).read().split("\n")
    i = 0
    while i < len(lines):
        parts = lines[i].split()
        i += 1
        if not parts:
            continue
        if parts[0] == "desc":
            if len(parts) != 65:
                raise ValueError(f"line {i}: descriptor has {len(parts) - 1} words, not 64")
            words = [int(x, 16) for x in parts[1:]]
        elif parts[0] == "region" and len(parts) == 3:
            base, size = int(parts[1], 16), int(parts[2])
            count = (size + 15) // 16
            data = bytes.fromhex("".join(hex_lines(lines, i, count, 32, f"region {base:#x}")))
            regions.append((base, data))
            i += count
        elif parts[0] == "bp" and len(parts) == 3:
            bw, bh = int(parts[1]), int(parts[2])
            pixels = [int(x, 16) for x in hex_lines(lines, i, bw * bh, 16, "base plane")]
            i += bw * bh
            arr = np.array(pixels, dtype=np.uint64).reshape(bh, bw)
            base_plane = np.stack([(arr >> np.uint64(16 * k)) & np.uint64(0xFFFF)
                                   for k in range(4)], axis=-1).astype(np.float64)
        else:
            raise ValueError(f"line {i}: '{parts[0]}' not understood")
    if words is None or base_plane is None or len(regions) != 3:
        raise ValueError("descriptor, three regions and a base plane expected")
    return Job(words, regions), base_plane
