#!/usr/bin/env python3
"""Checks of the column ordering of the reference model (next release; the QR chapter of the
specification, spec/qr, section "Column ordering (next release)"), against the specification
and numpy.linalg.qr. The library holds the QR, detection and system parts of the model
(vtm_model_qr.cpp, vtm_model_det.cpp, vtm_model_sys.cpp).

(a) Permutation: for random H of every NR x NT (in range, full range, tiny) and for H built with
    equal metrics (ties), the metric and the permutation of vtm_model_col_order and of
    vtm_model_qr_ord equal those computed here from the specification (the sum over the rows of
    |Re| + |Im| of the codes; positions by ascending metric, equal metrics by column index).
(b) Ordering off: vtm_model_qr_ord with col_order 0 equals vtm_model_qr bit for bit (R, z, the
    direction record) and returns the identity; col_order outside 0 .. 1 returns -1.
(c) Ordered R and z: vtm_model_qr_ord with col_order 1 equals vtm_model_qr of H with its columns
    permuted here (bit for bit), and meets the bounds of check_qr.py against numpy.linalg.qr of
    the permuted H: forward (conditioned H, y anywhere in the Q4.11 range) |R - C R_n| <= 1.5 LSB,
    |z - clip(z_n)| <= 10 LSB; backward (any H in the range, y within +-8) |R^H R - C^2 H^H H|
    <= 8 LSB and |R^H z - C H^H y| <= 32 LSB with H permuted. The record of the ordered H replays
    a further y to the z of vtm_model_qr_ord for that y (the TILE_Y vectors of a group).
(d) LLR layout through the system model (vtm_sys_*, ordering configured, descriptor word 13
    bit 0 set): for jobs of every size, G = 1, 3, 4, 5, 12 (several H groups, TILE_Y tiles) and
    every constellation, each vector's LLR bytes (vtm_sys_vec_llr and the bytes expected in
    memory) equal an unordered detection of the permuted problem (vtm_model_qr of H with its
    columns permuted here, vtm_model_detect) with its layers put back in the original order
    here; the permutation (vtm_sys_vec_perm), R and z (vtm_sys_vec_detail) are the group's.
    Noise-free y = H x of conditioned H: every LLR sign gives the transmitted bit of its own
    layer in memory order (independent of the model's detection order).
(e) The descriptor bit: without the ordering configured (the block as built) a descriptor with
    word 13 bit 0 set halts the ring with ST_BAD_DESC; with it, any other bit of word 13 does;
    word 13 = 0 gives the same LLRs with and without the configuration; an ordered job with
    NT = 1 or with H already in ascending metric order gives the LLRs of the unordered job.
Prints TEST PASSED or TEST FAILED; exits non-zero on failure.
"""
import argparse
import ctypes
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_det  # noqa: E402  (the detection check: Model, gray_bits)
import check_qr  # noqa: E402  (the QR check: Model, bounds, reference, structure)

NT_MAX = check_qr.NT_MAX
NR_MAX = check_qr.NR_MAX
Y_PER_TILE = check_qr.Y_PER_TILE
LLR_MAX = NT_MAX * 8
SURV_WORDS = check_det.SURV_WORDS
LSB = check_qr.LSB
ST_OK, ST_BAD_DESC = 1, 2
RING_HALTED = 5
ES = [2.0, 10.0, 42.0, 170.0]


# ------------------------------------------------------------------------------------------------
# The specification, written here: metric and permutation.
# ------------------------------------------------------------------------------------------------
def spec_metric(h, nr, nt):
    """Sum over the rows of |Re| + |Im| of the codes, per column (Python integers)."""
    return [sum(abs(int(h[i][k][0])) + abs(int(h[i][k][1])) for i in range(nr))
            for k in range(nt)]


def spec_perm(h, nr, nt):
    """perm[p] = the column at position p: ascending metric, ties by column index."""
    met = spec_metric(h, nr, nt)
    order = sorted(range(nt), key=lambda k: (met[k], k))
    return order + list(range(nt, NT_MAX))


def permute_cols(h, perm, nt):
    return np.asarray(h)[:, [perm[p] for p in range(nt)], :]


def mbits(modu):
    return 2 * (modu + 1)


def unpermute_llr(det, perm, nt, m):
    """Bytes of detected layer p (column perm[p] of H) to the place of layer perm[p]."""
    mem = [0] * LLR_MAX
    for p in range(nt):
        for j in range(m):
            mem[perm[p] * m + j] = det[p * m + j]
    return mem


# ------------------------------------------------------------------------------------------------
# Model access.
# ------------------------------------------------------------------------------------------------
class OrdModel(check_qr.Model):
    def __init__(self, path):
        super().__init__(path)
        ip = ctypes.POINTER(ctypes.c_int)
        ci = ctypes.c_int
        self.lib.vtm_model_col_order.argtypes = [ci, ci, ip, ip, ip]
        self.lib.vtm_model_col_order.restype = ci
        self.lib.vtm_model_qr_ord.argtypes = [ci, ci, ci, ci, ip, ci, ip, ip, ip, ip, ip]
        self.lib.vtm_model_qr_ord.restype = ci

    def col_order(self, nr, nt, h):
        ha = self._arr(max(1, nr * nt * 2), np.asarray(h).ravel())
        met = self._arr(NT_MAX, [-7] * NT_MAX)
        perm = self._arr(NT_MAX, [-7] * NT_MAX)
        rc = self.lib.vtm_model_col_order(nr, nt, ha, met, perm)
        return rc, list(met), list(perm)

    def qr_ord(self, nr, nt, modu, col_order, h, y):
        ny = len(y)
        ha = self._arr(max(1, nr * nt * 2), np.asarray(h).ravel())
        ya = self._arr(max(1, ny * nr * 2), np.asarray(y).ravel() if ny else None)
        r = self._arr(NT_MAX * NT_MAX * 2, [0x5A5A] * (NT_MAX * NT_MAX * 2))
        z = self._arr(Y_PER_TILE * NT_MAX * 2, [0x5A5A] * (Y_PER_TILE * NT_MAX * 2))
        d = self._arr(check_qr.DIRREC_WORDS, [-1] * check_qr.DIRREC_WORDS)
        perm = self._arr(NT_MAX, [-7] * NT_MAX)
        rc = self.lib.vtm_model_qr_ord(nr, nt, modu, col_order, ha, ny, ya, r, z, d, perm)
        rr = np.array(list(r)).reshape(NT_MAX, NT_MAX, 2)
        zz = np.array(list(z)).reshape(Y_PER_TILE, NT_MAX, 2)
        return rc, rr, zz, list(d), list(perm)


class Sys:
    """The job-level model (vtm_model_sys.h) over ctypes."""

    def __init__(self, lib):
        self.lib = lib
        ci, ll, ip = ctypes.c_int, ctypes.c_longlong, ctypes.POINTER(ctypes.c_int)
        lp = ctypes.POINTER(ctypes.c_longlong)
        sig = {
            "vtm_sys_init": ([ci] * 4, None),
            "vtm_sys_col_order_cfg": ([ci], None),
            "vtm_sys_mem_write32": ([ll, ci], None),
            "vtm_sys_ring_setup": ([ci, ll, ci], ci),
            "vtm_sys_ring_enable": ([ci, ci], None),
            "vtm_sys_ring_prod": ([ci, ci, ci], None),
            "vtm_sys_ring_get": ([ci, ip, ip, ip, ip, lp, ip, ip, ip], None),
            "vtm_sys_job_num": ([], ci),
            "vtm_sys_job_get": ([ci, ip, ip, lp, ip, ip, ip, ip, ip, ip, ip, ip], None),
            "vtm_sys_vec_llr": ([ci, ci, ip], ci),
            "vtm_sys_vec_detail": ([ci, ci, ip, ip, ip, ip], ci),
            "vtm_sys_vec_perm": ([ci, ci, ip], ci),
            "vtm_sys_job_exp_num": ([ci], ci),
            "vtm_sys_job_exp_get": ([ci, ci, lp, ip, ip], None),
            "vtm_sys_model_errors": ([], ci),
        }
        for name, (args, res) in sig.items():
            f = getattr(self.lib, name)
            f.argtypes = args
            f.restype = res

    def init(self, col_order):
        # The macro-cell configuration: 128-bit AXI, K up to 16, 256-QAM, eight rings.
        self.lib.vtm_sys_init(128, 16, 3, 8)
        if col_order is not None:
            self.lib.vtm_sys_col_order_cfg(col_order)

    def w32(self, addr, val):
        v = int(val) & 0xFFFFFFFF
        self.lib.vtm_sys_mem_write32(addr, v - (1 << 32) if v >= (1 << 31) else v)

    def sample(self, addr, re, im):
        self.w32(addr, (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16))

    def ring_get(self, ring):
        a = [ctypes.c_int() for _ in range(8)]
        ea = ctypes.c_longlong()
        self.lib.vtm_sys_ring_get(ring, *[ctypes.byref(x) for x in a[:4]], ctypes.byref(ea),
                                  *[ctypes.byref(x) for x in a[4:7]])
        cons, prod, state, err_code, _, _, _ = [x.value for x in a[:7]]
        return {"cons": cons, "prod": prod, "state": state, "err_code": err_code}

    def job(self, j):
        a = [ctypes.c_int() for _ in range(10)]
        da = ctypes.c_longlong()
        self.lib.vtm_sys_job_get(j, ctypes.byref(a[0]), ctypes.byref(a[1]), ctypes.byref(da),
                                 *[ctypes.byref(x) for x in a[2:]])
        names = ["ring", "index", "status", "counted", "nt", "nr", "modu", "k", "g", "count"]
        return dict(zip(names, [x.value for x in a[:10]]))

    def vec_llr(self, j, v):
        buf = (ctypes.c_int * LLR_MAX)()
        n = self.lib.vtm_sys_vec_llr(j, v, buf)
        return n, list(buf)

    def vec_detail(self, j, v):
        r = (ctypes.c_int * (NT_MAX * NT_MAX * 2))()
        z = (ctypes.c_int * (NT_MAX * 2))()
        s = (ctypes.c_int * SURV_WORDS)()
        c = (ctypes.c_int * 2)()
        rc = self.lib.vtm_sys_vec_detail(j, v, r, z, s, c)
        return rc, list(r), list(z)

    def vec_perm(self, j, v):
        p = (ctypes.c_int * NT_MAX)(*([-7] * NT_MAX))
        rc = self.lib.vtm_sys_vec_perm(j, v, p)
        return rc, list(p)

    def job_exp(self, j):
        out = {}
        a, val, fl = ctypes.c_longlong(), ctypes.c_int(), ctypes.c_int()
        for i in range(self.lib.vtm_sys_job_exp_num(j)):
            self.lib.vtm_sys_job_exp_get(j, i, ctypes.byref(a), ctypes.byref(val),
                                         ctypes.byref(fl))
            out[a.value] = (val.value, fl.value)
        return out


RING_BASE = 0x1000
RING_SIZE = 16


class Job:
    """One descriptor and its memory image: H per group, y per vector (int codes)."""

    def __init__(self, nr, nt, modu, k, g, h_groups, y, word13, scale=2048, clip=127, tag=0):
        self.nr, self.nt, self.modu, self.k, self.g = nr, nt, modu, k, g
        self.h_groups, self.y, self.word13 = h_groups, y, word13
        self.scale, self.clip, self.tag = scale, clip, tag


def run_jobs(sysm, jobs, base):
    """Writes the jobs into ring 0 (one descriptor each) and their inputs at base, runs the ring
    and returns, per job, (job index in the model, llr base)."""
    addr = base
    placed = []
    for n, jb in enumerate(jobs):
        h_base = addr
        hs = jb.nr * jb.nt * 4
        for gi, h in enumerate(jb.h_groups):
            for i in range(jb.nr):
                for c in range(jb.nt):
                    sysm.sample(h_base + gi * hs + 4 * (i * jb.nt + c), h[i][c][0], h[i][c][1])
        y_base = h_base + hs * len(jb.h_groups)
        for v, yv in enumerate(jb.y):
            for i in range(jb.nr):
                sysm.sample(y_base + 4 * (v * jb.nr + i), yv[i][0], yv[i][1])
        llr_base = y_base + 4 * jb.nr * len(jb.y) + 64
        addr = (llr_base + len(jb.y) * jb.nt * mbits(jb.modu) + 127) & ~63
        words = [0] * 16
        words[0] = jb.nt | (jb.nr << 4) | (jb.modu << 8) | (jb.k << 16)
        words[1] = 2  # status write-back
        words[2] = jb.g
        words[3] = len(jb.y)
        words[4] = jb.scale | (jb.clip << 16)
        words[5], words[6], words[7] = h_base, y_base, llr_base
        words[9], words[10], words[11] = hs, 4 * jb.nr, jb.tag
        words[13] = jb.word13
        for w in range(16):
            sysm.w32(RING_BASE + 64 * n + 4 * w, words[w])
        placed.append(llr_base)
    first = sysm.lib.vtm_sys_job_num()
    assert sysm.lib.vtm_sys_ring_setup(0, RING_BASE, RING_SIZE) == 0
    sysm.lib.vtm_sys_ring_enable(0, 0)
    sysm.lib.vtm_sys_ring_prod(0, len(jobs), 0)
    return [(first + n, placed[n]) for n in range(sysm.lib.vtm_sys_job_num() - first)]


# ------------------------------------------------------------------------------------------------
# Checks.
# ------------------------------------------------------------------------------------------------
def tie_cases(rng, nr, nt):
    """H whose columns share metrics: every column a sign/conjugate/swap variant of column 0,
    and pairs of equal columns at the two ends."""
    base = rng.integers(-3000, 3001, size=(nr, 2))
    h = np.zeros((nr, nt, 2), dtype=np.int64)
    for k in range(nt):
        col = base.copy()
        if k % 2:
            col = col[:, ::-1]  # swap Re and Im
        if k % 3 == 2:
            col = -col
        h[:, k, :] = col
    yield "all equal metrics", h
    h2 = rng.integers(-3000, 3001, size=(nr, nt, 2))
    h2[:, nt - 1, :] = h2[:, 0, :]
    yield "first and last equal", h2
    h3 = np.zeros((nr, nt, 2), dtype=np.int64)
    yield "zero H", h3


def test_perm(ck, model, n_per):
    for (nr, nt) in check_qr.sizes():
        rng = np.random.default_rng(7000 + 10 * nr + nt)
        cases = []
        for t in range(n_per):
            kind = t % 3
            if kind == 0:
                h = check_qr.random_h(rng, nr, nt)
            elif kind == 1:
                h = rng.integers(-32768, 32768, size=(nr, nt, 2))
            else:
                h = rng.integers(-4, 5, size=(nr, nt, 2))
            cases.append(("random %d" % t, h))
        cases.append(("full range -32768", np.full((nr, nt, 2), -32768, dtype=np.int64)))
        cases.extend(tie_cases(rng, nr, nt))
        for name, h in cases:
            tag = "perm %dx%d %s" % (nr, nt, name)
            rc, met, perm = model.col_order(nr, nt, h)
            want_m = spec_metric(h, nr, nt) + [0] * (NT_MAX - nt)
            want_p = spec_perm(h, nr, nt)
            ck.ok(rc == 0, "%s: return code %d" % (tag, rc))
            ck.ok(met == want_m, "%s: metric %s, specification %s" % (tag, met, want_m))
            ck.ok(perm == want_p, "%s: permutation %s, specification %s" % (tag, perm, want_p))
            rc2, _, _, _, perm2 = model.qr_ord(nr, nt, 0, 1, h, np.zeros((0, nr, 2)))
            ck.ok(rc2 == 0 and perm2 == want_p, "%s: vtm_model_qr_ord permutation %s" %
                  (tag, perm2))
    # Illegal sizes.
    buf = (ctypes.c_int * 64)()
    for (nr, nt) in ((2, 3), (5, 4), (0, 0), (4, 0)):
        rc = model.lib.vtm_model_col_order(nr, nt, buf, buf, buf)
        ck.ok(rc == -1, "col_order accepted nr=%d nt=%d" % (nr, nt))


def test_off(ck, model, n_per):
    for (nr, nt) in check_qr.sizes():
        rng = np.random.default_rng(7100 + 10 * nr + nt)
        for t in range(n_per):
            modu, ny = t % 4, 1 + t % Y_PER_TILE
            h = check_qr.random_h(rng, nr, nt)
            y = rng.integers(-32768, 32768, size=(ny, nr, 2))
            rc, r, z, rec = model.qr(nr, nt, modu, h, y)
            rc2, r2, z2, rec2, perm = model.qr_ord(nr, nt, modu, 0, h, y)
            tag = "off %dx%d #%d" % (nr, nt, t)
            ck.ok(rc == 0 and rc2 == 0 and np.array_equal(r, r2) and np.array_equal(z, z2) and
                  rec == rec2, "%s: col_order 0 differs from vtm_model_qr" % tag)
            ck.ok(perm == list(range(NT_MAX)), "%s: permutation %s not the identity" %
                  (tag, perm))
    for bad in (-1, 2):
        rc, *_ = model.qr_ord(4, 4, 0, bad, np.ones((4, 4, 2), dtype=int),
                              np.ones((1, 4, 2), dtype=int))
        ck.ok(rc == -1, "qr_ord accepted col_order %d" % bad)


def forward_errors(h, y, r, z, nt, modu):
    ref = check_qr.reference(h, y, modu)
    if ref is None:
        return None
    rref, zref = ref
    lim = 32.0 - LSB
    zc = np.clip(zref.real, -32, lim) + 1j * np.clip(zref.imag, -32, lim)
    dr = check_qr.cplx(r[:nt, :nt]) * LSB - np.triu(rref)
    dz = check_qr.cplx(z[:len(y), :nt]) * LSB - zc
    er = max(np.abs(dr.real).max(), np.abs(dr.imag).max()) / LSB
    ez = max(np.abs(dz.real).max(), np.abs(dz.imag).max()) / LSB
    return er, ez


def test_ordered_qr(ck, model, n_per):
    non_identity = 0
    tiles = 0
    for (nr, nt) in check_qr.sizes():
        rng = np.random.default_rng(7200 + 10 * nr + nt)
        for t in range(n_per):
            modu, ny = t % 4, 1 + (t // 4) % Y_PER_TILE
            for kind in ("fwd", "bwd"):
                if kind == "fwd":
                    h = check_qr.random_h(rng, nr, nt, conditioned=True)
                    y = check_qr.random_y(rng, ny, nr, 16)
                else:
                    h = check_qr.random_h(rng, nr, nt)
                    y = check_qr.random_y(rng, ny, nr, 8)
                tag = "ordered %s %dx%d #%d" % (kind, nr, nt, t)
                perm = spec_perm(h, nr, nt)
                hp = permute_cols(h, perm, nt)
                tiles += nt > 1
                non_identity += nt > 1 and perm != list(range(NT_MAX))
                rc, r, z, rec, mperm = model.qr_ord(nr, nt, modu, 1, h, y)
                if not check_qr.check_structure(ck, tag, nr, nt, ny, rc, r, z, rec):
                    continue
                ck.ok(mperm == perm, "%s: permutation %s, specification %s" % (tag, mperm, perm))
                rc2, r2, z2, rec2 = model.qr(nr, nt, modu, hp, y)
                ck.ok(rc2 == 0 and np.array_equal(r, r2) and np.array_equal(z, z2) and
                      rec == rec2, "%s: differs from vtm_model_qr of the permuted H" % tag)
                # A further y of the group through the record of the ordered H.
                yn = check_qr.random_y(rng, 1, nr, 16 if kind == "fwd" else 8)
                rc3, zr = model.replay(nr, nt, rec, yn[0])
                rc4, _, z4, _, _ = model.qr_ord(nr, nt, modu, 1, h, yn)
                ck.ok(rc3 == 0 and rc4 == 0 and np.array_equal(zr, z4[0]),
                      "%s: replay of a further y differs from vtm_model_qr_ord" % tag)
                if kind == "fwd":
                    errs = forward_errors(hp, np.concatenate([y, yn]),
                                          r, np.concatenate([z[:ny], zr[None]]), nt, modu)
                    if ck.ok(errs is not None, "%s: reference QR singular" % tag):
                        er, ez = errs
                        ck.note("ordered forward R", er)
                        ck.note("ordered forward z", ez)
                        ck.ok(er <= check_qr.BOUND_R_LSB, "%s: |R - C R_n| = %.3f LSB > %.1f" %
                              (tag, er, check_qr.BOUND_R_LSB))
                        ck.ok(ez <= check_qr.BOUND_Z_LSB, "%s: |z - z_n| = %.3f LSB > %.1f" %
                              (tag, ez, check_qr.BOUND_Z_LSB))
                else:
                    g_r, g_z = check_qr.gram_errors(hp, np.concatenate([y, yn]), r,
                                                    np.concatenate([z[:ny], zr[None]]), nt, modu)
                    ck.note("ordered backward R", g_r)
                    ck.note("ordered backward z", g_z)
                    ck.ok(g_r <= check_qr.BOUND_GRAM_R_LSB, "%s: |R^H R - C^2 H^H H| = %.2f LSB"
                          % (tag, g_r))
                    ck.ok(g_z <= check_qr.BOUND_GRAM_Z_LSB, "%s: |R^H z - C H^H y| = %.2f LSB"
                          % (tag, g_z))
    # Random H: most permutations are not the identity (else the check would not test one).
    ck.ok(non_identity * 2 > tiles, "ordered QR: only %d of %d permutations differ from the "
          "identity" % (non_identity, tiles))


def conditioned_h(rng, nr, nt, amp=1.0):
    while True:
        hf = rng.uniform(-amp, amp, (nr, nt)) + 1j * rng.uniform(-amp, amp, (nr, nt))
        sv = np.linalg.svd(hf, compute_uv=False)
        if sv[-1] >= 0.2 and sv[0] / sv[-1] <= 8.0:
            return check_qr.to_codes(hf)


def symbol_bits(a, b, p):
    """Bits b(0) .. b(2p-1) of the symbol a + jb (odd integers): b(2t) from a, b(2t+1) from b."""
    ga, gb = check_det.gray_bits(a, p), check_det.gray_bits(b, p)
    out = []
    for t in range(p):
        out += [ga[t], gb[t]]
    return out


def make_job(rng, nr, nt, modu, k, g, count, noise_free):
    """A job of `count` vectors with G = g; for noise_free, y = H x and the transmitted bits."""
    ngroups = (count + g - 1) // g
    p = modu + 1
    big_m = 1 << p
    hs = [conditioned_h(rng, nr, nt) if noise_free else check_qr.random_h(rng, nr, nt, amp=1.0)
          for _ in range(ngroups)]
    ys, bits = [], []
    for v in range(count):
        h = hs[v // g]
        if noise_free:
            s = rng.choice(np.arange(-(big_m - 1), big_m, 2), size=(nt, 2))
            x = (s[:, 0] + 1j * s[:, 1]) / math.sqrt(ES[modu])
            ys.append(check_qr.to_codes(check_qr.cplx(h) / check_qr.SAMPLE_SCALE @ x))
            bits.append([bt for l in range(nt) for bt in symbol_bits(s[l, 0], s[l, 1], p)])
        else:
            ys.append(check_qr.random_y(rng, 1, nr, 4)[0])
    return hs, ys, bits


def reference_llr(qrm, detm, jb, v, inv=0):
    """Unordered detection of the permuted problem, layers put back here."""
    h = jb.h_groups[v // jb.g]
    perm = spec_perm(h, jb.nr, jb.nt) if (jb.word13 & 1) else list(range(NT_MAX))
    hp = permute_cols(h, perm, jb.nt)
    rc, r, z, _ = qrm.qr(jb.nr, jb.nt, jb.modu, hp, np.asarray(jb.y[v])[None])
    rc2, det, _, _ = detm.detect(jb.nt, jb.modu, jb.k, jb.scale, jb.clip, inv, r.ravel(),
                                 z[0].ravel())
    m = mbits(jb.modu)
    return rc, rc2, perm, r.ravel().tolist(), z[0].ravel().tolist(), \
        unpermute_llr(det, perm, jb.nt, m)


def check_job_llrs(ck, sysm, qrm, detm, jb, jid, llr_base, tag, bits=None):
    info = sysm.job(jid)
    if not ck.ok(info["status"] == ST_OK, "%s: status %d" % (tag, info["status"])):
        return
    m = mbits(jb.modu)
    nb = jb.nt * m
    exp = sysm.job_exp(jid)
    for v in range(len(jb.y)):
        vt = "%s vec %d" % (tag, v)
        rc, rc2, perm, r, z, want = reference_llr(qrm, detm, jb, v)
        if not ck.ok(rc == 0 and rc2 == 0, "%s: reference refused (%d, %d)" % (vt, rc, rc2)):
            continue
        n, got = sysm.vec_llr(jid, v)
        ck.ok(n == nb and got[:nb] == want[:nb], "%s: LLRs %s, permuted detection put back %s" %
              (vt, got[:nb], want[:nb]))
        mem = [exp.get(llr_base + v * nb + b, (None, None)) for b in range(nb)]
        ck.ok(all(f == 0 for _, f in mem) and [val for val, _ in mem] ==
              [w & 0xFF for w in want[:nb]], "%s: expected memory bytes differ" % vt)
        rcp, mperm = sysm.vec_perm(jid, v)
        ck.ok(rcp == 0 and mperm == perm, "%s: permutation %s, specification %s" %
              (vt, mperm, perm))
        rcd, dr, dz = sysm.vec_detail(jid, v)
        ck.ok(rcd == 0 and dr == r and dz == z[:NT_MAX * 2], "%s: R or z of the lane differ" % vt)
        if bits is not None:
            # Sign of each LLR byte against the transmitted bit of its own layer (positive: 0).
            signs = [0 if got[b] > 0 else (1 if got[b] < 0 else None) for b in range(nb)]
            ck.ok(signs == bits[v], "%s: LLR signs %s, transmitted bits %s" %
                  (vt, signs, bits[v]))


def test_llr_layout(ck, sysm, qrm, detm):
    stats = {"groups": 0, "non_identity": 0}
    base = 0x100000
    for (nr, nt) in check_qr.sizes():
        rng = np.random.default_rng(7300 + 10 * nr + nt)
        sysm.init(1)
        jobs, extra = [], []
        for n, (g, count, noise_free) in enumerate(((1, 3, False), (3, 7, False), (4, 9, True),
                                                    (5, 11, False), (12, 30, True))):
            modu = (n + nt) % 4
            k = (1, 4, 10, 16, 7)[n]
            hs, ys, bits = make_job(rng, nr, nt, modu, k, g, count, noise_free)
            # Noise-free jobs at the largest scale, so that no LLR of a decided bit rounds to 0
            # (R is normalised by the constellation constant: one grid step of 64-QAM is a PED
            # difference of about 0.1).
            jobs.append(Job(nr, nt, modu, k, g, hs, ys, 1, scale=65535 if noise_free else 12000,
                            tag=n))
            extra.append(bits if noise_free else None)
            for h in hs:
                stats["groups"] += nt > 1
                stats["non_identity"] += nt > 1 and spec_perm(h, nr, nt) != list(range(NT_MAX))
        placed = run_jobs(sysm, jobs, base)
        if not ck.ok(len(placed) == len(jobs), "layout %dx%d: %d of %d jobs evaluated" %
                     (nr, nt, len(placed), len(jobs))):
            continue
        for n, (jid, llr_base) in enumerate(placed):
            jb = jobs[n]
            tag = "layout %dx%d G=%d mod %d K=%d" % (nr, nt, jb.g, jb.modu, jb.k)
            check_job_llrs(ck, sysm, qrm, detm, jb, jid, llr_base, tag, extra[n])
        ck.ok(sysm.lib.vtm_sys_model_errors() == 0, "layout %dx%d: model errors" % (nr, nt))
    ck.ok(stats["non_identity"] * 2 > stats["groups"], "layout: only %d of %d groups permuted"
          % (stats["non_identity"], stats["groups"]))


def test_desc_bit(ck, sysm, qrm, detm):
    rng = np.random.default_rng(7400)
    nr, nt, modu, k, g = 4, 4, 2, 10, 5
    hs, ys, _ = make_job(rng, nr, nt, modu, k, g, 12, False)
    # The block as built: word 13 bit 0 is refused; with the ordering, bits 31:1 are.
    for cfg, w13, want in ((None, 1, ST_BAD_DESC), (0, 1, ST_BAD_DESC), (1, 2, ST_BAD_DESC),
                           (1, 0x80000001, ST_BAD_DESC), (1, 1, ST_OK), (None, 0, ST_OK)):
        sysm.init(cfg)
        placed = run_jobs(sysm, [Job(nr, nt, modu, k, g, hs, ys, w13)], 0x100000)
        tag = "descriptor bit (ordering %s, word 13 = 0x%x)" % (cfg, w13)
        if not ck.ok(len(placed) == 1, "%s: no job evaluated" % tag):
            continue
        st = sysm.job(placed[0][0])["status"]
        ck.ok(st == want, "%s: status %d, want %d" % (tag, st, want))
        ring = sysm.ring_get(0)
        if want == ST_BAD_DESC:
            ck.ok(ring["state"] == RING_HALTED and ring["err_code"] == ST_BAD_DESC and
                  ring["cons"] == 0 and sysm.job_exp(placed[0][0]) == {},
                  "%s: ring %s, expected bytes %d" % (tag, ring,
                                                      len(sysm.job_exp(placed[0][0]))))
    # Word 13 = 0: the same LLRs with and without the ordering configured.

    def llrs(cfg, w13, h_groups, ntt):
        sysm.init(cfg)
        placed = run_jobs(sysm, [Job(nr, ntt, modu, k, g, h_groups, ys, w13)], 0x100000)
        if len(placed) != 1 or sysm.job(placed[0][0])["status"] != ST_OK:
            return None
        return [sysm.vec_llr(placed[0][0], v)[1] for v in range(len(ys))]
    plain = llrs(None, 0, hs, nt)
    ck.ok(plain is not None and plain == llrs(1, 0, hs, nt),
          "word 13 = 0: LLRs differ with the ordering configured")
    # NT = 1: the permutation is the identity.
    h1 = [h[:, :1, :] for h in hs]
    one = llrs(None, 0, h1, 1)
    ck.ok(one is not None and llrs(1, 1, h1, 1) == one,
          "NT = 1: ordered LLRs differ from the unordered ones")
    # H already in ascending metric order: the ordered job is the unordered one.
    hsort = [permute_cols(h, spec_perm(h, nr, nt), nt) for h in hs]
    ck.ok(all(spec_perm(h, nr, nt) == list(range(NT_MAX)) for h in hsort),
          "sorted H: permutation not the identity")
    srt = llrs(None, 0, hsort, nt)
    ck.ok(srt is not None and llrs(1, 1, hsort, nt) == srt,
          "sorted H: ordered LLRs differ from the unordered ones")
    # H that is not sorted: the ordered bytes differ from the unordered ones.
    ck.ok(any(spec_perm(h, nr, nt) != list(range(NT_MAX)) for h in hs) and
          llrs(1, 1, hs, nt) != plain,
          "ordered and unordered LLRs are identical for H that is not sorted")


def stat_l1_vs_l2(rng, n):
    """For i.i.d. complex Gaussian 4 x 4 H: how often the metric's order equals the order by
    Euclidean column norm, how often the column detected first is the one of largest norm, how
    often its norm is at least 0.9 of the largest, and the smallest such ratio (figures printed
    for the specification, not pass criteria)."""
    same, first, near, worst = 0, 0, 0, 1.0
    for _ in range(n):
        hf = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) * 0.5
        h = check_qr.to_codes(hf)
        p1 = spec_perm(h, 4, 4)
        nrm = [sum(int(h[i][c][0]) ** 2 + int(h[i][c][1]) ** 2 for i in range(4))
               for c in range(4)]
        p2 = sorted(range(4), key=lambda c: (nrm[c], c))
        same += p1 == p2
        first += p1[3] == p2[3]
        ratio = math.sqrt(nrm[p1[3]] / max(nrm)) if max(nrm) else 1.0
        near += ratio >= 0.9
        worst = min(worst, ratio)
    return same / n, first / n, near / n, worst


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--lib", required=True)
    ap.add_argument("--n", type=int, default=40, help="random H per size and test")
    ap.add_argument("--stat", type=int, default=10000, help="H for the L1/L2 order figure")
    args = ap.parse_args()
    try:
        qrm = OrdModel(args.lib)
        detm = check_det.Model(args.lib)
        sysm = Sys(qrm.lib)
    except (OSError, AttributeError) as e:
        print("cannot load the model:", e)
        print("TEST FAILED")
        return 1
    ck = check_qr.Checker()
    try:
        test_perm(ck, qrm, args.n)
        test_off(ck, qrm, args.n)
        test_ordered_qr(ck, qrm, args.n)
        test_llr_layout(ck, sysm, qrm, detm)
        test_desc_bit(ck, sysm, qrm, detm)
        same, first, near, worst = stat_l1_vs_l2(np.random.default_rng(7500), args.stat)
    except Exception as e:  # a crash of the check is a failure, never a pass
        print("check crashed:", repr(e))
        print("TEST FAILED")
        return 1
    for key in sorted(ck.worst):
        print("worst %-20s %.3f LSB" % (key, ck.worst[key]))
    print("i.i.d. complex Gaussian 4 x 4 H (%d): metric order = Euclidean norm order in %.1f %%;"
          " first-detected column = largest norm in %.1f %%, within 0.9 of it in %.1f %%, "
          "smallest ratio %.3f" % (args.stat, 100 * same, 100 * first, 100 * near, worst))
    print("%d checks, %d failures" % (ck.checks, ck.fails))
    if ck.fails or ck.checks == 0:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
