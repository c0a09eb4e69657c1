#!/usr/bin/env python3
"""Checks of the QR reference model (vtm_model_qr, vtm_model_replay) against the QR chapter of
the specification (spec/qr), with numpy.linalg.qr as the floating-point reference.

(a) Forward bound: random H (every |Re|, |Im| <= 2, cond2 <= 8, smallest singular value >= 0.25)
    and y anywhere in the Q4.11 range, every NR x NT, every constellation, 1..4 y vectors, fixed
    seeds. After phase normalisation, |R - C R_n| <= 1.5 LSB and |z - clip(z_n)| <= 10 LSB of
    Q5.10.
(b) Backward bound: random H in the same range with no conditioning limit and y with
    |Re|, |Im| <= 8: max |R^H R - C^2 H^H H| <= 8 LSB, max |R^H z - C H^H y| <= 32 LSB.
(c) Corner cases: zero columns, rank-deficient H, identical columns, tiny entries (defined result
    and the backward bound), full-range entries (defined result, saturation to the right code).
(d) Every call: structure of R and z (zero outside the used part, real non-negative diagonal,
    16-bit codes), the direction record (sizes, zero unused bits, coarse flags of the first Im
    pass), and the replay: vtm_model_replay on the tile's own y vectors gives exactly the z of
    vtm_model_qr, and on a further y exactly the z of vtm_model_qr for that y with the same H.
(e) Illegal sizes return -1.
(g) Groups above Y_PER_TILE: for each random H, G = 12 and G = 64 y vectors; the first four
    through vtm_model_qr, the others through vtm_model_replay with that tile's record (as the
    rotation replay computes them). Each replayed z equals bit for bit the z of vtm_model_qr for
    the same H and y, and the replayed z meet the forward bound (conditioned H, y anywhere in
    the Q4.11 range) and the backward bound of z (any H in the range, y within +-8) against
    numpy.linalg.qr.
(f) A second, independent implementation of the chapter in plain Python (integers, constants and
    sequences typed from the specification's tables): R, z and the direction record must be
    identical to the model's, for in-range, full-range and tiny H with a zero column.
Prints TEST PASSED or TEST FAILED; exits non-zero on failure.
"""
import argparse
import ctypes
import sys

import numpy as np

NT_MAX = 4
NR_MAX = 4
Y_PER_TILE = 4
DIRREC_WORDS = 64
LSB = 2.0 ** -10
SAMPLE_SCALE = 2.0 ** 11
CONST = [1 / np.sqrt(2), 1 / np.sqrt(10), 1 / np.sqrt(42), 1 / np.sqrt(170)]

# Bounds of the specification (section "Quantization bound and the NumPy check").
BOUND_R_LSB = 1.5
BOUND_Z_LSB = 10.0
BOUND_GRAM_R_LSB = 8.0
BOUND_GRAM_Z_LSB = 32.0
COND_MAX = 8.0
SIGMA_MIN = 0.25

# Direction record layout (spec/qr, "Direction record").
IT2D, ITH3, IT4D = 16, 17, 23
RE_BITS = 3 * IT4D
IM_BITS = IT2D + 1
IM_BASE = 4 * RE_BITS
NT_POS = IM_BASE + 16 * IM_BITS
NR_POS = NT_POS + 3
REC_BITS = NR_POS + 3


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        ip = ctypes.POINTER(ctypes.c_int)
        ci = ctypes.c_int
        self.lib.vtm_model_qr.argtypes = [ci, ci, ci, ip, ci, ip, ip, ip, ip]
        self.lib.vtm_model_qr.restype = ci
        self.lib.vtm_model_replay.argtypes = [ci, ci, ip, ip, ip]
        self.lib.vtm_model_replay.restype = ci

    @staticmethod
    def _arr(n, init=None):
        a = (ctypes.c_int * n)()
        if init is not None:
            for i, v in enumerate(init):
                a[i] = int(v)
        return a

    def qr(self, nr, nt, modu, h, y):
        """h: int array (nr, nt, 2); y: int array (ny, nr, 2). Returns rc, R, Z, rec words."""
        ny = len(y)
        ha = self._arr(max(1, nr * nt * 2), np.asarray(h).ravel())
        ya = self._arr(max(1, ny * nr * 2), np.asarray(y).ravel() if ny else None)
        r = self._arr(NT_MAX * NT_MAX * 2, [0x5A5A] * (NT_MAX * NT_MAX * 2))
        z = self._arr(Y_PER_TILE * NT_MAX * 2, [0x5A5A] * (Y_PER_TILE * NT_MAX * 2))
        d = self._arr(DIRREC_WORDS, [-1] * DIRREC_WORDS)
        rc = self.lib.vtm_model_qr(nr, nt, modu, ha, ny, ya, r, z, d)
        rr = np.array(list(r)).reshape(NT_MAX, NT_MAX, 2)
        zz = np.array(list(z)).reshape(Y_PER_TILE, NT_MAX, 2)
        return rc, rr, zz, list(d)

    def replay(self, nr, nt, rec, yv):
        da = self._arr(DIRREC_WORDS, rec)
        ya = self._arr(max(1, nr * 2), np.asarray(yv).ravel())
        z = self._arr(NT_MAX * 2, [0x5A5A] * (NT_MAX * 2))
        rc = self.lib.vtm_model_replay(nr, nt, da, ya, z)
        return rc, np.array(list(z)).reshape(NT_MAX, 2)


class Checker:
    def __init__(self):
        self.fails = 0
        self.checks = 0
        self.worst = {}

    def ok(self, cond, msg):
        self.checks += 1
        if not cond:
            self.fails += 1
            if self.fails <= 25:
                print("FAIL:", msg)
        return cond

    def note(self, key, val):
        self.worst[key] = max(self.worst.get(key, 0.0), float(val))


def cplx(a):
    return a[..., 0] + 1j * a[..., 1]


def rec_bits(words):
    return sum(((w & 0xFFFFFFFF) << (32 * i)) for i, w in enumerate(words))


def used_mask(nr, nt):
    """Bits of the record that (nr, nt) may use, from the layout of the specification."""
    m = 0
    for j in range(nt):
        for i in range(j, nr):
            m |= ((1 << IM_BITS) - 1) << (IM_BASE + IM_BITS * (4 * j + i))
        mre = nr - 1 - j
        if mre >= 1:
            nbits, nit = {1: (1, IT2D), 2: (2, ITH3), 3: (3, IT4D)}[mre]
            for n in range(nit):
                for b in range(nbits):
                    m |= 1 << (RE_BITS * j + 3 * n + b)
    m |= 7 << NT_POS
    m |= 7 << NR_POS
    return m


def to_codes(x, scale=SAMPLE_SCALE):
    """Complex array -> int array (..., 2) of 16-bit codes (round to nearest, saturate)."""
    re = np.clip(np.round(np.real(x) * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(np.imag(x) * scale), -32768, 32767).astype(np.int64)
    return np.stack([re, im], axis=-1)


def check_structure(ck, tag, nr, nt, ny, rc, r, z, rec):
    if not ck.ok(rc == 0, "%s: return code %d" % (tag, rc)):
        return False
    good = True
    for i in range(NT_MAX):
        for k in range(NT_MAX):
            for p in range(2):
                v = int(r[i, k, p])
                good &= ck.ok(-32768 <= v <= 32767, "%s: R[%d][%d] code %d" % (tag, i, k, v))
                if i >= nt or k >= nt or k < i or (k == i and p == 1):
                    good &= ck.ok(v == 0, "%s: R[%d][%d][%d] = %d must be 0" % (tag, i, k, p, v))
        if i < nt:
            good &= ck.ok(r[i, i, 0] >= 0, "%s: R[%d][%d] negative diagonal" % (tag, i, i))
    for v in range(Y_PER_TILE):
        for i in range(NT_MAX):
            for p in range(2):
                c = int(z[v, i, p])
                good &= ck.ok(-32768 <= c <= 32767, "%s: z code %d" % (tag, c))
                if v >= ny or i >= nt:
                    good &= ck.ok(c == 0, "%s: z[%d][%d] = %d must be 0" % (tag, v, i, c))
    bits = rec_bits(rec)
    good &= ck.ok(bits >> REC_BITS == 0 and all(w == 0 for w in rec[(REC_BITS + 31) // 32:]),
                  "%s: record bits above %d set" % (tag, REC_BITS))
    good &= ck.ok(bits & ~used_mask(nr, nt) == 0, "%s: unused record bits set" % tag)
    good &= ck.ok((bits >> NR_POS) & 7 == nr and (bits >> NT_POS) & 7 == nt,
                  "%s: record sizes" % tag)
    return good


def check_coarse_im0(ck, tag, h, rec, nr):
    """IM 0 sees the input directly: its coarse flag is 1 exactly when Re H[i][0] < 0."""
    bits = rec_bits(rec)
    for i in range(nr):
        flag = (bits >> (IM_BASE + IM_BITS * i + IT2D)) & 1
        ck.ok(flag == (1 if h[i, 0, 0] < 0 else 0), "%s: coarse flag IM 0 row %d" % (tag, i))


def check_replay(ck, model, tag, nr, nt, modu, h, y, z, rec, rng):
    for v in range(len(y)):
        rc, zr = model.replay(nr, nt, rec, y[v])
        ck.ok(rc == 0 and np.array_equal(zr, z[v]),
              "%s: replay of own y %d differs from vtm_model_qr" % (tag, v))
    # A further y of the group: replay equals the engine's own y path for the same H.
    yn = rng.integers(-32768, 32768, size=(nr, 2))
    rc, zr = model.replay(nr, nt, rec, yn)
    rc2, _, z2, rec2 = model.qr(nr, nt, modu, h, yn[None, :, :])
    ck.ok(rc == 0 and rc2 == 0 and np.array_equal(zr, z2[0]) and rec2 == rec,
          "%s: replay of a further y differs from vtm_model_qr" % tag)
    # Size mismatch with the record is rejected.
    other = (nr, nt - 1) if nt > 1 else ((nr - 1, nt) if nr > nt else (nr + 1, nt))
    if other[0] <= NR_MAX:
        rc, _ = model.replay(other[0], other[1], rec, np.zeros((other[0], 2), dtype=int))
        ck.ok(rc == -1, "%s: replay accepted a record of other sizes" % tag)


def reference(h, y, modu):
    """NumPy thin QR of the quantised inputs, rows phase-normalised. Returns C*R_n, z_n or None."""
    hf = cplx(h) / SAMPLE_SCALE
    yf = cplx(y) / SAMPLE_SCALE
    q, rf = np.linalg.qr(hf)
    d = np.diag(rf)
    if np.any(np.abs(d) == 0):
        return None
    ph = d / np.abs(d)
    rn = rf / ph[:, None]
    zn = (q.conj().T @ yf.T).T / ph[None, :]
    return CONST[modu] * rn, zn


def gram_errors(h, y, r, z, nt, modu):
    hf = cplx(h) / SAMPLE_SCALE
    yf = cplx(y) / SAMPLE_SCALE
    rb = cplx(r[:nt, :nt]) * LSB
    zb = cplx(z[:len(y), :nt]) * LSB
    c = CONST[modu]
    g_r = np.abs(rb.conj().T @ rb - c * c * (hf.conj().T @ hf)).max() / LSB
    g_z = np.abs(rb.conj().T @ zb.T - c * (hf.conj().T @ yf.T)).max() / LSB if len(y) else 0.0
    return g_r, g_z


def run_tile(ck, model, rng, tag, nr, nt, modu, h, y, forward=False, backward=False):
    rc, r, z, rec = model.qr(nr, nt, modu, h, y)
    if not check_structure(ck, tag, nr, nt, len(y), rc, r, z, rec):
        return None
    check_coarse_im0(ck, tag, h, rec, nr)
    check_replay(ck, model, tag, nr, nt, modu, h, y, z, rec, rng)
    if forward:
        ref = reference(h, y, modu)
        if ck.ok(ref is not None, "%s: reference QR singular" % tag):
            rref, zref = ref
            lim = 32.0 - LSB
            zc = np.clip(zref.real, -32, lim) + 1j * np.clip(zref.imag, -32, lim)
            dr = cplx(r[:nt, :nt]) * LSB - np.triu(rref)
            dz = cplx(z[:len(y), :nt]) * LSB - zc
            er = max(np.abs(dr.real).max(), np.abs(dr.imag).max()) / LSB
            ez = max(np.abs(dz.real).max(), np.abs(dz.imag).max()) / LSB
            ck.note("forward R %dx%d" % (nr, nt), er)
            ck.note("forward z %dx%d" % (nr, nt), ez)
            ck.ok(er <= BOUND_R_LSB, "%s: |R - C R_n| = %.3f LSB > %.1f" % (tag, er, BOUND_R_LSB))
            ck.ok(ez <= BOUND_Z_LSB, "%s: |z - z_n| = %.3f LSB > %.1f" % (tag, ez, BOUND_Z_LSB))
    if backward:
        g_r, g_z = gram_errors(h, y, r, z, nt, modu)
        ck.note("backward R", g_r)
        ck.note("backward z", g_z)
        ck.ok(g_r <= BOUND_GRAM_R_LSB, "%s: |R^H R - C^2 H^H H| = %.2f LSB" % (tag, g_r))
        ck.ok(g_z <= BOUND_GRAM_Z_LSB, "%s: |R^H z - C H^H y| = %.2f LSB" % (tag, g_z))
    return r, z, rec


def sizes():
    return [(nr, nt) for nr in range(1, NR_MAX + 1) for nt in range(1, nr + 1)]


def random_h(rng, nr, nt, amp=2.0, conditioned=False):
    while True:
        h = to_codes(rng.uniform(-amp, amp, (nr, nt)) + 1j * rng.uniform(-amp, amp, (nr, nt)))
        if not conditioned:
            return h
        sv = np.linalg.svd(cplx(h) / SAMPLE_SCALE, compute_uv=False)
        if sv[-1] >= SIGMA_MIN and sv[0] / sv[-1] <= COND_MAX:
            return h


def random_y(rng, ny, nr, amp):
    if amp >= 16:
        return rng.integers(-32768, 32768, size=(ny, nr, 2))
    return to_codes(rng.uniform(-amp, amp, (ny, nr)) + 1j * rng.uniform(-amp, amp, (ny, nr)))


def test_forward(ck, model, n_per):
    for (nr, nt) in sizes():
        rng = np.random.default_rng(1000 + 10 * nr + nt)
        for t in range(n_per):
            modu, ny = t % 4, 1 + (t // 4) % Y_PER_TILE
            h = random_h(rng, nr, nt, conditioned=True)
            y = random_y(rng, ny, nr, 16)
            run_tile(ck, model, rng, "fwd %dx%d #%d" % (nr, nt, t), nr, nt, modu, h, y,
                     forward=True, backward=False)


def test_backward(ck, model, n_per):
    for (nr, nt) in sizes():
        rng = np.random.default_rng(2000 + 10 * nr + nt)
        for t in range(n_per):
            modu, ny = (t + 1) % 4, 1 + t % Y_PER_TILE
            h = random_h(rng, nr, nt)
            y = random_y(rng, ny, nr, 8)
            run_tile(ck, model, rng, "bwd %dx%d #%d" % (nr, nt, t), nr, nt, modu, h, y,
                     backward=True)


def group_z(ck, model, tag, nr, nt, modu, h, y):
    """z of a whole group of G = len(y) y vectors sharing H, as the block computes it: the first
    min(G, Y_PER_TILE) through vtm_model_qr with H (the TILE_H tile), every further one through
    vtm_model_replay with that tile's direction record (the TILE_Y tiles). Each replayed z must
    also equal, bit for bit, the z of vtm_model_qr for the same H with that y as one of its y
    vectors. Returns R and z (G, NT_MAX, 2), or None when a call fails."""
    g = len(y)
    n0 = min(g, Y_PER_TILE)
    rc, r, z0, rec = model.qr(nr, nt, modu, h, y[:n0])
    if not check_structure(ck, tag, nr, nt, n0, rc, r, z0, rec):
        return None
    z = np.zeros((g, NT_MAX, 2), dtype=np.int64)
    z[:n0] = z0[:n0]
    for v in range(n0, g):
        rc, zr = model.replay(nr, nt, rec, y[v])
        if not ck.ok(rc == 0, "%s: replay of y %d returned %d" % (tag, v, rc)):
            return None
        # The engine's own y path for the same y: y v as the last of up to four vectors.
        first = max(n0 - 3, 0)
        ys = np.concatenate([y[first:min(n0, first + 3)], y[v:v + 1]])
        rc2, r2, z2, rec2 = model.qr(nr, nt, modu, h, ys)
        ck.ok(rc2 == 0 and np.array_equal(zr, z2[len(ys) - 1]) and rec2 == rec and
              np.array_equal(r2, r), "%s: replay of y %d differs from vtm_model_qr" % (tag, v))
        z[v] = zr
    return r, z


def test_groups(ck, model, n_per, group_sizes):
    """Groups of G > Y_PER_TILE y vectors per H: z of the replayed vectors against NumPy's QR,
    with the forward bound (conditioned H, y anywhere in the Q4.11 range) and the backward bound
    (any H in the range, y within +-8)."""
    for (nr, nt) in sizes():
        rng = np.random.default_rng(5000 + 10 * nr + nt)
        for t in range(n_per):
            for g in group_sizes:
                modu = (t + g) % 4
                tag = "group G=%d fwd %dx%d #%d" % (g, nr, nt, t)
                h = random_h(rng, nr, nt, conditioned=True)
                y = random_y(rng, g, nr, 16)
                res = group_z(ck, model, tag, nr, nt, modu, h, y)
                ref = reference(h, y, modu)
                if res is not None and ck.ok(ref is not None, "%s: reference singular" % tag):
                    lim = 32.0 - LSB
                    zref = ref[1]
                    zc = np.clip(zref.real, -32, lim) + 1j * np.clip(zref.imag, -32, lim)
                    dz = cplx(res[1][Y_PER_TILE:, :nt]) * LSB - zc[Y_PER_TILE:]
                    ez = max(np.abs(dz.real).max(), np.abs(dz.imag).max()) / LSB
                    ck.note("group fwd z %dx%d" % (nr, nt), ez)
                    ck.ok(ez <= BOUND_Z_LSB, "%s: |z - z_n| = %.3f LSB > %.1f on a replayed y"
                          % (tag, ez, BOUND_Z_LSB))
                tag = "group G=%d bwd %dx%d #%d" % (g, nr, nt, t)
                h = random_h(rng, nr, nt)
                y = random_y(rng, g, nr, 8)
                res = group_z(ck, model, tag, nr, nt, modu, h, y)
                if res is not None:
                    _, g_z = gram_errors(h, y[Y_PER_TILE:], res[0], res[1][Y_PER_TILE:], nt,
                                         modu)
                    ck.note("group bwd z", g_z)
                    ck.ok(g_z <= BOUND_GRAM_Z_LSB, "%s: |R^H z - C H^H y| = %.2f LSB on the "
                          "replayed y" % (tag, g_z))


def test_corners(ck, model):
    rng = np.random.default_rng(3000)
    for (nr, nt) in sizes():
        for modu in range(4):
            y = random_y(rng, 2, nr, 8)
            # Zero column at every position; the all-zero H.
            for j in range(nt):
                h = random_h(rng, nr, nt)
                h[:, j, :] = 0
                res = run_tile(ck, model, rng, "zero col %d %dx%d" % (j, nr, nt), nr, nt, modu,
                               h, y, backward=True)
                if res is not None:
                    r = res[0]
                    ck.ok(np.all(r[:, j, :] == 0), "zero col %d %dx%d: R column not 0" %
                          (j, nr, nt))
                    if j == 0:
                        bits = rec_bits(res[2])
                        ck.ok((bits >> IM_BASE) & ((1 << (IM_BITS * nr)) - 1) == 0,
                              "zero col 0 %dx%d: IM 0 direction bits not 0" % (nr, nt))
            h = np.zeros((nr, nt, 2), dtype=np.int64)
            res = run_tile(ck, model, rng, "zero H %dx%d" % (nr, nt), nr, nt, modu, h, y,
                           backward=True)
            if res is not None:
                ck.ok(np.all(res[0] == 0), "zero H %dx%d: R not 0" % (nr, nt))
            if nt >= 2:
                # Identical columns (exact copy) and a rank-deficient H (one column the sum of
                # two others, or twice another, in exact integer codes).
                h = random_h(rng, nr, nt, amp=1.0)
                h[:, nt - 1, :] = h[:, 0, :]
                run_tile(ck, model, rng, "identical %dx%d" % (nr, nt), nr, nt, modu, h, y,
                         backward=True)
                h = random_h(rng, nr, nt, amp=1.0)
                if nt >= 3:
                    h[:, nt - 1, :] = h[:, 0, :] + h[:, 1, :]
                else:
                    h[:, 1, :] = -2 * h[:, 0, :]
                run_tile(ck, model, rng, "rank-deficient %dx%d" % (nr, nt), nr, nt, modu, h, y,
                         backward=True)
            # Tiny entries: a few LSBs of Q4.11.
            h = rng.integers(-4, 5, size=(nr, nt, 2))
            run_tile(ck, model, rng, "tiny %dx%d" % (nr, nt), nr, nt, modu, h, y, backward=True)
            # Full-range entries and y: defined result; entries far beyond the Q5.10 range
            # saturate to the code of their sign.
            h = rng.choice([-32768, -32767, 32767, 32000, -30000], size=(nr, nt, 2))
            yl = rng.integers(-32768, 32768, size=(Y_PER_TILE, nr, 2))
            res = run_tile(ck, model, rng, "large %dx%d" % (nr, nt), nr, nt, modu, h, yl)
            if res is not None:
                ref = reference(h, yl, modu)
                if ref is not None:
                    rref = np.triu(ref[0])
                    for i in range(nt):
                        for k in range(i, nt):
                            for p, val in ((0, rref[i, k].real), (1, rref[i, k].imag)):
                                if abs(val) > 32.1:
                                    want = 32767 if val > 0 else -32768
                                    ck.ok(res[0][i, k, p] == want,
                                          "large %dx%d: R[%d][%d] %d not saturated" %
                                          (nr, nt, i, k, res[0][i, k, p]))
            # No y vector at all (the record and R only).
            rc, r, z, rec = model.qr(nr, nt, modu, random_h(rng, nr, nt), np.zeros((0, nr, 2)))
            check_structure(ck, "ny=0 %dx%d" % (nr, nt), nr, nt, 0, rc, r, z, rec)


# ------------------------------------------------------------------------------------------------
# Second implementation of the chapter in plain Python (integers), typed from the specification's
# tables: compared bit for bit with the model (R, z and the direction record).
# ------------------------------------------------------------------------------------------------
PY_SHIFT_4D = [0, 1, 1, 2, 3, 4, 4, 5, 6, 7, 7, 8, 9, 10, 10, 11, 12, 13, 13, 14, 15, 16, 16]
PY_K2 = [+1, +3, -6, -9, -12, +14, +16]            # digit +p: +2^-p, -p: -2^-p
PY_K3 = [+1, +4, +7, -9, +11, -13, -15, +18]
PY_K4 = [+2, +8, -10, -13, -15, -17, -19]
PY_NORM = [[+0, -2, -4, +6, +8, +14, +16], [+2, +4, +8, -12, +14, +18], [+3, +5, -9, +17, -20],
           [+4, +6, -9, +11, +15, +17, -19]]
PY_W_BITS = 22


def _digits(lst):
    # "+0" and "-0" cannot be told apart as ints: the only zero digit (QPSK) is positive.
    return [(1 if d >= 0 else -1, abs(d)) for d in lst]


def _rs(x, k):
    return x if k == 0 else (x + (1 << (k - 1))) >> k


def _sat(x, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, x))


def _csd_acc(x, digits):
    p = max(q for _, q in digits)
    return sum(c * (x << (p - q)) for c, q in digits), p


def _csd(x, digits):
    acc, p = _csd_acc(x, digits)
    return (acc + (1 << (p - 1))) >> p


def _sgn(x):
    return 1 if x >= 0 else -1


def _c2d(x, y, dirs):
    for n in range(IT2D):
        if dirs[n] is None:
            dirs[n] = 1 if y < 0 else 0
        s = 1 - 2 * dirs[n]
        x, y = x + s * _rs(y, n), y - s * _rs(x, n)
    return x, y


def _ch3(v, dirs):
    x1, x2, x3 = v
    for n in range(ITH3):
        i = n + 1
        if dirs[n] is None:
            dirs[n] = (1 if x2 < 0 else 0, 1 if x3 < 0 else 0)
        s1, s2 = 1 - 2 * dirs[n][0], 1 - 2 * dirs[n][1]
        a1, a2, a3 = _rs(x1, i - 1), _rs(x2, i - 1), _rs(x3, i - 1)
        b1, b2, b3 = _rs(x1, 2 * i - 1), _rs(x2, 2 * i - 1), _rs(x3, 2 * i - 1)
        x1, x2, x3 = (x1 - b1 + s1 * a2 + s2 * a3, x2 - s1 * a1 - s1 * s2 * b3,
                      x3 - s2 * a1 - s1 * s2 * b2)
    return [x1, x2, x3]


def _c4d(v, dirs):
    x1, x2, x3, x4 = v
    for n in range(IT4D):
        i = PY_SHIFT_4D[n]
        if dirs[n] is None:
            dirs[n] = tuple(1 if q < 0 else 0 for q in (x2, x3, x4))
        s1, s2, s3 = (1 - 2 * b for b in dirs[n])
        r1, r2, r3, r4 = (_rs(q, i) for q in (x1, x2, x3, x4))
        x1, x2, x3, x4 = (x1 + s1 * r2 + s2 * r3 + s3 * r4, x2 - s1 * r1 - s3 * r3 + s2 * r4,
                          x3 - s2 * r1 + s3 * r2 - s1 * r4, x4 - s3 * r1 - s2 * r2 + s1 * r3)
    return [x1, x2, x3, x4]


def py_qr(nr, nt, modu, h, y):
    """Returns R (4, 4, 2), z (4, 4, 2) and the record as an integer, from the chapter."""
    k2, k3, k4 = _digits(PY_K2), _digits(PY_K3), _digits(PY_K4)
    a = [[[int(h[i][k][p]) << 4 for p in (0, 1)] for k in range(nt)] for i in range(nr)]
    ys = [[[int(yv[i][p]) << 4 for p in (0, 1)] for i in range(nr)] for yv in y]
    rec = (nr << NR_POS) | (nt << NT_POS)
    for j in range(nt):
        # IM j
        for i in range(j, nr):
            x, yy = a[i][j]
            coarse = 1 if x < 0 else 0
            if coarse:
                x, yy = -x, -yy
            dirs = [None] * IT2D
            x, _ = _c2d(x, yy, dirs)
            a[i][j] = [_sat(_csd(x, k2), PY_W_BITS), 0]
            base = IM_BASE + IM_BITS * (4 * j + i)
            rec |= sum(d << (base + n) for n, d in enumerate(dirs)) | (coarse << (base + IT2D))
            for elem in [a[i][k] for k in range(j + 1, nt)] + [yv[i] for yv in ys]:
                u, w = _c2d(elem[0], elem[1], list(dirs))
                u, w = _csd(u, k2), _csd(w, k2)
                if coarse:
                    u, w = -u, -w
                elem[0], elem[1] = _sat(u, PY_W_BITS), _sat(w, PY_W_BITS)
        # RE j
        m = nr - 1 - j
        if m < 1:
            continue
        vec = [a[j + q][j][0] for q in range(m + 1)]
        if m == 1:
            dirs = [None] * IT2D
            out0, _ = _c2d(vec[0], vec[1], dirs)
            const = k2
            rot = lambda u, d=dirs: list(_c2d(u[0], u[1], list(d)))  # noqa: E731
            for n, d in enumerate(dirs):
                rec |= d << (RE_BITS * j + 3 * n)
        elif m == 2:
            dirs = [None] * ITH3
            out0 = _ch3(vec, dirs)[0]
            const = k3
            rot = lambda u, d=dirs: _ch3(u, list(d))  # noqa: E731
            for n, d in enumerate(dirs):
                rec |= (d[0] | (d[1] << 1)) << (RE_BITS * j + 3 * n)
        else:
            dirs = [None] * IT4D
            out0 = _c4d(vec, dirs)[0]
            const = k4
            rot = lambda u, d=dirs: _c4d(u, list(d))  # noqa: E731
            for n, d in enumerate(dirs):
                rec |= (d[0] | (d[1] << 1) | (d[2] << 2)) << (RE_BITS * j + 3 * n)
        a[j][j][0] = _sat(_csd(out0, const), PY_W_BITS)
        for q in range(1, m + 1):
            a[j + q][j] = [0, 0]
        cols = [[a[j + q][k] for q in range(m + 1)] for k in range(j + 1, nt)]
        cols += [[yv[j + q] for q in range(m + 1)] for yv in ys]
        for col in cols:
            for p in (0, 1):
                w = rot([e[p] for e in col])
                for q, e in enumerate(col):
                    e[p] = _sat(_csd(w[q], const), PY_W_BITS)
    r = np.zeros((NT_MAX, NT_MAX, 2), dtype=np.int64)
    norm = _digits(PY_NORM[modu])
    for i in range(nt):
        for k in range(i, nt):
            for p in ((0,) if k == i else (0, 1)):
                acc, pp = _csd_acc(a[i][k][p], norm)
                r[i, k, p] = _sat((acc + (1 << (pp + 4))) >> (pp + 5), 16)
    z = np.zeros((Y_PER_TILE, NT_MAX, 2), dtype=np.int64)
    for v, yv in enumerate(ys):
        for i in range(nt):
            for p in (0, 1):
                z[v, i, p] = _sat(_rs(yv[i][p], 5), 16)
    return r, z, rec


def test_second_impl(ck, model, n_per):
    for (nr, nt) in sizes():
        rng = np.random.default_rng(4000 + 10 * nr + nt)
        for t in range(n_per):
            modu, ny = t % 4, 1 + t % Y_PER_TILE
            kind = t % 3
            if kind == 0:
                h = random_h(rng, nr, nt)
            elif kind == 1:
                h = rng.integers(-32768, 32768, size=(nr, nt, 2))
            else:
                h = rng.integers(-8, 9, size=(nr, nt, 2))
                h[:, t % nt, :] = 0
            y = rng.integers(-32768, 32768, size=(ny, nr, 2))
            rc, r, z, rec = model.qr(nr, nt, modu, h, y)
            pr, pz, prec = py_qr(nr, nt, modu, h.tolist(), y.tolist())
            tag = "second impl %dx%d #%d" % (nr, nt, t)
            ck.ok(rc == 0 and np.array_equal(r, pr), "%s: R differs" % tag)
            ck.ok(rc == 0 and np.array_equal(z, pz), "%s: z differs" % tag)
            ck.ok(rc == 0 and rec_bits(rec) == prec, "%s: direction record differs" % tag)


def test_illegal(ck, model):
    buf = (ctypes.c_int * 64)(*([1] * 64))
    out = (ctypes.c_int * 64)()
    d = (ctypes.c_int * DIRREC_WORDS)()
    for (nr, nt, modu, ny) in ((2, 3, 0, 1), (5, 4, 0, 1), (0, 0, 0, 1), (4, 0, 0, 1),
                               (4, 4, 4, 1), (4, 4, -1, 1), (4, 4, 0, 5), (4, 4, 0, -1)):
        rc = model.lib.vtm_model_qr(nr, nt, modu, buf, ny, buf, out, out, d)
        ck.ok(rc == -1, "illegal sizes nr=%d nt=%d modu=%d ny=%d accepted" % (nr, nt, modu, ny))
    rec = [0] * DIRREC_WORDS
    rc, _ = model.replay(4, 1, rec, np.zeros((4, 2), dtype=int))
    ck.ok(rc == -1, "replay of a record of other sizes (0 x 0) accepted")
    rc = model.lib.vtm_model_replay(5, 1, d, buf, out)
    ck.ok(rc == -1, "replay of illegal sizes accepted")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--lib", required=True)
    ap.add_argument("--n", type=int, default=400, help="random tiles per size and test")
    ap.add_argument("--n2", type=int, default=30, help="tiles per size for the second impl.")
    ap.add_argument("--ng", type=int, default=20,
                    help="random H per size and group size G (12, 64) for the group check")
    args = ap.parse_args()
    try:
        model = Model(args.lib)
    except OSError as e:
        print("cannot load the model:", e)
        print("TEST FAILED")
        return 1
    ck = Checker()
    try:
        test_forward(ck, model, args.n)
        test_backward(ck, model, args.n // 2)
        test_groups(ck, model, args.ng, (12, 64))
        test_corners(ck, model)
        test_illegal(ck, model)
        test_second_impl(ck, model, args.n2)
    except Exception as e:  # a crash of the check is a failure, never a pass
        print("check crashed:", repr(e))
        print("TEST FAILED")
        return 1
    for k in sorted(ck.worst):
        print("worst %-16s %.3f LSB" % (k, ck.worst[k]))
    print("%d checks, %d failures" % (ck.checks, ck.fails))
    if ck.fails or ck.checks == 0:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
