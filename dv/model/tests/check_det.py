#!/usr/bin/env python3
"""Checks of the detection reference model (libvtm_model_det.so) against the detection chapter
of the specification (spec/detect).

(a) Exhaustive sizes (the search keeps every path at every level and the last-level expansion
    reaches every leaf): the minimum-PED table equals a brute-force max-log search in NumPy over
    all symbol vectors with the same fixed-point PED arithmetic; survivors are the K smallest.
    Sizes that keep every path only above the last level: upper-level bits exact, last-level
    entries either exact or absent only where the exact minimum is not among the 2K-1 smallest.
(b) Random vectors over NT 1..4, all constellations, K 1..16, several SNRs and special R
    (zero, tiny and negative diagonal, zero z): structural facts (return code, survivor format,
    order and PEDs recomputed independently, the best path's entries, LLR signs and the LLR
    formula, clip, sign inversion, counter bounds, determinism).
(c) A second, independent implementation of the chapter in plain Python (full sort instead of
    the on-demand merge): LLRs, survivors and counters must be identical, and so must the lists
    of every level that vtm_model_detect_levels returns (K_l, DP_l, the last-level expansion).
Prints TEST PASSED or TEST FAILED; exits non-zero on failure.
"""
import argparse
import ctypes
import itertools
import math
import sys

import numpy as np

NT_MAX = 4
K_LIMIT = 16
LLR_MAX = 32
SURV_WORDS = K_LIMIT * (2 * NT_MAX + 1)
PED_MAX = (1 << 20) - 1
ERR_SAT = (1 << 15) - 1
ES = {1: 2.0, 2: 10.0, 3: 42.0, 4: 170.0}  # average energy of the odd-integer grid


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        ip = ctypes.POINTER(ctypes.c_int)
        self.lib.vtm_model_detect.argtypes = [ctypes.c_int] * 6 + [ip] * 5
        self.lib.vtm_model_detect.restype = ctypes.c_int
        self.lib.vtm_model_detect_raw.argtypes = [ctypes.c_int] * 3 + [ip] * 7
        self.lib.vtm_model_detect_raw.restype = ctypes.c_int
        self.lib.vtm_model_detect_levels.argtypes = [ctypes.c_int] * 3 + [ip] * 8
        self.lib.vtm_model_detect_levels.restype = ctypes.c_int

    @staticmethod
    def _arr(n, init=None):
        a = (ctypes.c_int * n)()
        if init is not None:
            for i, v in enumerate(init):
                a[i] = int(v)
        return a

    def detect(self, nt, modu, k, scale, clip, inv, r, z):
        ra, za = self._arr(NT_MAX * NT_MAX * 2, r), self._arr(NT_MAX * 2, z)
        llr, surv, cnt = self._arr(LLR_MAX), self._arr(SURV_WORDS), self._arr(2)
        rc = self.lib.vtm_model_detect(nt, modu, k, scale, clip, inv, ra, za, llr, surv, cnt)
        return rc, list(llr), list(surv), list(cnt)

    def raw(self, nt, modu, k, r, z):
        ra, za = self._arr(NT_MAX * NT_MAX * 2, r), self._arr(NT_MAX * 2, z)
        p0, p1, fl = self._arr(LLR_MAX), self._arr(LLR_MAX), self._arr(LLR_MAX)
        surv, cnt = self._arr(SURV_WORDS), self._arr(2)
        rc = self.lib.vtm_model_detect_raw(nt, modu, k, ra, za, p0, p1, fl, surv, cnt)
        return rc, list(p0), list(p1), list(fl), list(surv), list(cnt)

    def levels(self, nt, modu, k, r, z):
        """Lists of every level: {'kb': [[(sym, ped)] per level 1..8], 'dp': likewise,
        'exp': [(sym, ped)]}, symbols of every level 1..8 (0 where not decided)."""
        ra, za = self._arr(NT_MAX * NT_MAX * 2, r), self._arr(NT_MAX * 2, z)
        lv_max, pw = 2 * NT_MAX, 2 * NT_MAX + 1
        kb, kbc = self._arr(lv_max * K_LIMIT * pw), self._arr(lv_max)
        dp, dpc = self._arr(lv_max * (K_LIMIT - 1) * pw), self._arr(lv_max)
        ex, exc = self._arr((2 * K_LIMIT - 1) * pw), self._arr(1)
        rc = self.lib.vtm_model_detect_levels(nt, modu, k, ra, za, kb, kbc, dp, dpc, ex, exc)

        def paths(buf, base, n):
            return [(list(buf[(base + e) * pw:(base + e) * pw + lv_max]),
                     buf[(base + e) * pw + lv_max]) for e in range(n)]
        out = {"kb": [paths(kb, lv * K_LIMIT, kbc[lv]) for lv in range(lv_max)],
               "dp": [paths(dp, lv * (K_LIMIT - 1), dpc[lv]) for lv in range(lv_max)],
               "exp": paths(ex, 0, exc[0]),
               "unused_zero": all(kb[(lv * K_LIMIT + e) * pw + w] == 0
                                  for lv in range(lv_max) for e in range(kbc[lv], K_LIMIT)
                                  for w in range(pw))}
        return rc, out


# ------------------------------------------------------------------------------------------
# Fixed-point arithmetic of the chapter, written independently of the model.
# ------------------------------------------------------------------------------------------
def layer_of(nt, level):
    return nt - 1 - (level - 1) // 2


def gray_bits(x, p):
    """Bits c(0)..c(p-1) of one real-dimension value (3GPP TS 38.211, section 5.1)."""
    bits = [1 if x < 0 else 0]
    a = abs(x)
    for t in range(1, p):
        h = 1 << (p - t)
        bits.append(1 if a > h else 0)
        a = abs(a - h)
    return bits


def gray_value(bits):
    """Inverse: the 38.211 formula (1-2c0) * f_p(c1..)."""
    p = len(bits)

    def f(q, rest):
        if q == 1:
            return 1
        return (1 << (q - 1)) - (1 - 2 * rest[0]) * f(q - 1, rest[1:])
    return (1 - 2 * bits[0]) * f(p, bits[1:])


def bit_byte(nt, m, level, t):
    i = layer_of(nt, level)
    return i * m + (2 * t + 1 if level % 2 == 1 else 2 * t)


class Fx:
    """R and z of one vector as the lane reads them (codes), with the diagonal clamp."""

    def __init__(self, nt, r, z):
        self.nt = nt
        self.xr = [[r[(i * NT_MAX + j) * 2] for j in range(NT_MAX)] for i in range(NT_MAX)]
        self.yr = [[r[(i * NT_MAX + j) * 2 + 1] for j in range(NT_MAX)] for i in range(NT_MAX)]
        self.d = [max(r[(i * NT_MAX + i) * 2], 0) for i in range(NT_MAX)]
        self.zr = [z[2 * i] for i in range(NT_MAX)]
        self.zi = [z[2 * i + 1] for i in range(NT_MAX)]

    def cancel(self, level, sym):
        """L of `level` for a path whose symbols by level are sym[0..]."""
        nt = self.nt
        i = layer_of(nt, level)
        imag = level % 2 == 1
        acc = self.zi[i] if imag else self.zr[i]
        for j in range(i + 1, nt):
            a = sym[2 * (nt - 1 - j) + 1]
            b = sym[2 * (nt - 1 - j)]
            if imag:
                acc -= self.xr[i][j] * b + self.yr[i][j] * a
            else:
                acc -= self.xr[i][j] * a - self.yr[i][j] * b
        return acc


def inc_of(e):
    u = min(abs(e), ERR_SAT)
    return (u * u + 512) >> 10


def path_ped(fx, sym):
    ped = 0
    for level in range(1, len(sym) + 1):
        i = layer_of(fx.nt, level)
        ped = min(ped + inc_of(fx.cancel(level, sym) - fx.d[i] * sym[level - 1]), PED_MAX)
    return ped


def brute_peds(fx, big_m, nt):
    """All M^(2NT) paths (symbols by level) and their PEDs, vectorised in NumPy (int64)."""
    omega = np.arange(-(big_m - 1), big_m, 2, dtype=np.int64)
    levels = 2 * nt
    grids = np.meshgrid(*([omega] * levels), indexing="ij")
    sym = np.stack([g.reshape(-1) for g in grids], axis=1)
    ped = np.zeros(sym.shape[0], dtype=np.int64)
    for level in range(1, levels + 1):
        i = layer_of(nt, level)
        imag = level % 2 == 1
        acc = np.full(sym.shape[0], fx.zi[i] if imag else fx.zr[i], dtype=np.int64)
        for j in range(i + 1, nt):
            a = sym[:, 2 * (nt - 1 - j) + 1]
            b = sym[:, 2 * (nt - 1 - j)]
            if imag:
                acc -= fx.xr[i][j] * b + fx.yr[i][j] * a
            else:
                acc -= fx.xr[i][j] * a - fx.yr[i][j] * b
        e = acc - fx.d[i] * sym[:, level - 1]
        u = np.minimum(np.abs(e), ERR_SAT)
        ped = np.minimum(ped + ((u * u + 512) >> 10), PED_MAX)
    return sym, ped


def brute_table(sym, ped, nt, p):
    m = 2 * p
    big = np.iinfo(np.int64).max
    t0 = [big] * (nt * m)
    t1 = [big] * (nt * m)
    for level in range(1, 2 * nt + 1):
        for t in range(p):
            bits = np.array([gray_bits(int(x), p)[t] for x in sym[:, level - 1]])
            b = bit_byte(nt, m, level, t)
            if np.any(bits == 0):
                t0[b] = int(ped[bits == 0].min())
            if np.any(bits == 1):
                t1[b] = int(ped[bits == 1].min())
    return t0, t1


def llr_of(p0, p1, f, scale, clip, inv):
    if f == 3:
        d = p1 - p0
        mag = min((scale * abs(d) + (1 << 17)) >> 18, clip)
        v = mag if d > 0 else (-mag if d < 0 else 0)
    elif f == 1:
        v = clip
    elif f == 2:
        v = -clip
    else:
        raise AssertionError("bit without hypothesis")
    return -v if inv else v


# ------------------------------------------------------------------------------------------
# Independent implementation of the chapter (full sort by key instead of the on-demand merge).
# ------------------------------------------------------------------------------------------
def se_children(fx, big_m, level, parent_sym, parent_ped):
    i = layer_of(fx.nt, level)
    d = fx.d[i]
    lv = fx.cancel(level, parent_sym + [0])
    thresholds = [2 * k * d for k in range(-(big_m // 2 - 1), big_m // 2)]
    c1 = -(big_m - 1) + 2 * sum(1 for th in thresholds if lv >= th)
    direction = 1 if lv - d * c1 >= 0 else -1
    order = [c1]
    for step in range(2, 2 * big_m, 2):
        order += [c1 + step * direction, c1 - step * direction]
    order = [c for c in order if -(big_m - 1) <= c <= big_m - 1][:big_m]
    return [(min(parent_ped + inc_of(lv - d * c), PED_MAX), c) for c in order]


def reference(fx, nt, p, k, trace=None):
    """Returns the table {(byte, value): PED}, survivors [(sym, ped)], dp_used, relaxed fills
    and the number of chosen DPs. A dict `trace` receives the lists of every level: 'kb' and
    'dp' {level: [(sym, ped)]} and 'exp' [(sym, ped)], symbols by level."""
    if trace is None:
        trace = {}
    trace["kb"], trace["dp"] = {}, {}
    big_m = 1 << p
    m = 2 * p
    levels = 2 * nt

    def level_children(parents, level):
        out = []
        for rank, (sym, ped) in enumerate(parents):
            for se, (cped, c) in enumerate(se_children(fx, big_m, level, sym, ped)):
                out.append(((cped, rank, se), sym + [c], cped))
        out.sort(key=lambda x: x[0])
        return out

    def bits_of(sym, upto):
        for level in range(1, upto + 1):
            for t, v in enumerate(gray_bits(sym[level - 1], p)):
                yield bit_byte(nt, m, level, t), v

    kb = [(s, pd) for _, s, pd in level_children([([], 0)], 1)[:k]]
    trace["kb"][1] = list(kb)
    chosen = []  # [sym, ped] in DP id order
    for level in range(2, levels):
        parents = kb
        ch = level_children(parents, level)
        kb = [(s, pd) for _, s, pd in ch[:k]]
        dps = []
        if len(ch) > k:
            last_parent = ch[k - 1][0][1]
            taken = set()
            for key, s, pd in ch[:k]:
                taken.add((key[1], key[2]))
            for rank in range(len(parents)):
                if rank == last_parent:
                    continue
                nxt = [x for x in ch if x[0][1] == rank and (rank, x[0][2]) not in taken]
                if nxt:
                    dps.append(min(nxt, key=lambda x: x[0]))
            dps.sort(key=lambda x: x[0])
        trace["kb"][level] = list(kb)
        trace["dp"][level] = [(s, pd) for _, s, pd in dps]
        for dp in chosen:
            cped, c = se_children(fx, big_m, level, dp[0], dp[1])[0]
            dp[0] = dp[0] + [c]
            dp[1] = cped
        seen = set()
        for s, _ in kb:
            seen.update(bits_of(s, level))
        for s, _ in chosen:
            seen.update(bits_of(s, level))
        for _, s, pd in dps:
            bs = set(bits_of(s, level))
            if not bs <= seen:
                seen |= bs
                chosen.append([s, pd])
    table = {}
    for s, pd in kb:
        cped, c = se_children(fx, big_m, levels, s, pd)[0]
        for key in bits_of(s + [c], levels - 1):
            if key not in table or cped < table[key]:
                table[key] = cped
    ch = level_children(kb, levels)
    expanded = ch[:2 * k - 1]
    for _, s, pd in expanded:
        for t, v in enumerate(gray_bits(s[levels - 1], p)):
            table.setdefault((bit_byte(nt, m, levels, t), v), pd)
    surv = [(s, pd) for _, s, pd in expanded[:k]]
    trace["kb"][levels] = list(surv)
    trace["exp"] = [(s, pd) for _, s, pd in expanded]
    for dp in chosen:
        cped, c = se_children(fx, big_m, levels, dp[0], dp[1])[0]
        dp[0] = dp[0] + [c]
        dp[1] = cped
    order = sorted(range(len(chosen)), key=lambda n: (chosen[n][1], n))
    dp_used = 0
    fills = 0
    for n in order:
        s, pd = chosen[n]
        f = 0
        for key in bits_of(s, levels):
            if key not in table:
                table[key] = pd
                f += 1
        fills += f
        dp_used += 1 if f else 0
    return table, surv, dp_used, fills, len(chosen)


# ------------------------------------------------------------------------------------------
# Stimulus.
# ------------------------------------------------------------------------------------------
def q510(v):
    return int(max(-32768, min(32767, round(v * 1024.0))))


def random_vector(rng, nt, p, snr_db):
    """R and z codes of one received vector through a random channel (natural units)."""
    nr = int(rng.integers(nt, NT_MAX + 1))
    big_m = 1 << p
    h = (rng.standard_normal((nr, nt)) + 1j * rng.standard_normal((nr, nt))) / math.sqrt(2)
    s = rng.choice(np.arange(-(big_m - 1), big_m, 2), size=(nt, 2))
    x = (s[:, 0] + 1j * s[:, 1]) / math.sqrt(ES[p])
    sigma2 = 10.0 ** (-snr_db / 10.0)
    noise = (rng.standard_normal(nr) + 1j * rng.standard_normal(nr)) * math.sqrt(sigma2 / 2)
    y = h @ x + noise
    q, rm = np.linalg.qr(h)
    ph = np.exp(-1j * np.angle(np.diag(rm)))
    rm = ph[:, None] * rm
    q = q * np.conj(ph)[None, :]
    zc = np.conj(q).T @ y
    rn = rm / math.sqrt(ES[p])
    r = [0] * (NT_MAX * NT_MAX * 2)
    z = [0] * (NT_MAX * 2)
    for i in range(nt):
        for j in range(i, nt):
            r[(i * NT_MAX + j) * 2] = q510(rn[i, j].real)
            r[(i * NT_MAX + j) * 2 + 1] = 0 if i == j else q510(rn[i, j].imag)
        z[2 * i] = q510(zc[i].real)
        z[2 * i + 1] = q510(zc[i].imag)
    return r, z


def special_vector(rng, nt, p, kind):
    r, z = random_vector(rng, nt, p, 20.0)
    i = int(rng.integers(0, nt))
    if kind == "zero_diag":
        r[(i * NT_MAX + i) * 2] = 0
    elif kind == "tiny_diag":
        r[(i * NT_MAX + i) * 2] = int(rng.integers(1, 4))
    elif kind == "neg_diag":
        r[(i * NT_MAX + i) * 2] = -int(rng.integers(1, 3000))
    elif kind == "zero_all":
        r = [0] * len(r)
        z = [0] * len(z)
    elif kind == "zero_z":
        z = [0] * len(z)
    elif kind == "big":
        r = [int(rng.integers(-32768, 32768)) for _ in r]
        z = [int(rng.integers(-32768, 32768)) for _ in z]
    # junk outside the used part must be ignored
    for a in range(NT_MAX):
        for b in range(NT_MAX):
            if b < a or a >= nt or b >= nt:
                r[(a * NT_MAX + b) * 2] = int(rng.integers(-32768, 32768))
                r[(a * NT_MAX + b) * 2 + 1] = int(rng.integers(-32768, 32768))
        if a >= nt:
            z[2 * a] = int(rng.integers(-32768, 32768))
            z[2 * a + 1] = int(rng.integers(-32768, 32768))
    for a in range(nt):
        r[(a * NT_MAX + a) * 2 + 1] = int(rng.integers(-32768, 32768))
    return r, z


def n_paths(nt, big_m, k):
    n = min(k, big_m)
    for _ in range(2, 2 * nt):
        n = min(k, n * big_m)
    return n


def dp_bound(nt, p, k):
    big_m = 1 << p
    n = [0] * (2 * nt + 1)
    n[1] = min(k, big_m)
    for lv in range(2, 2 * nt + 1):
        n[lv] = min(k, n[lv - 1] * big_m)
    acc = 0
    w = 0
    for lv in range(2, 2 * nt):
        f = (n[lv - 1] - 1) if n[lv - 1] * big_m > k else 0
        acc += min(f, k - 1)
        w = max(w, min(acc, lv * p - (math.ceil(math.log2(n[lv])) if n[lv] > 1 else 0)))
    return w


# ------------------------------------------------------------------------------------------
# Checks.
# ------------------------------------------------------------------------------------------
class Checker:
    def __init__(self, model):
        self.model = model
        self.fails = 0
        self.count = 0
        self.by_check = {}
        self.n_levels = 0  # vectors whose per-level lists were compared in (c)
        self.n_level_dp = 0  # DP_l paths among them

    def fail(self, what, ctx):
        self.fails += 1
        part = ctx.split(" ")[0]
        self.by_check[part] = self.by_check.get(part, 0) + 1
        if self.fails <= 20:
            print("FAIL: %s [%s]" % (what, ctx))

    def survivors(self, surv, nt):
        out = []
        for e in range(K_LIMIT):
            w = surv[e * 9:(e + 1) * 9]
            if w[0] == 0:
                if any(w):
                    return None
                continue
            out.append((w[:2 * nt], w[8], w[2 * nt:8]))
        return out

    def exhaustive(self, nt, modu, k, r, z, full, ctx):
        """Check (a)."""
        self.count += 1
        p = modu + 1
        m = 2 * p
        fx = Fx(nt, r, z)
        rc, p0, p1, fl, surv, cnt = self.model.raw(nt, modu, k, r, z)
        if rc != 0:
            self.fail("raw rc=%d" % rc, ctx)
            return
        sym, ped = brute_peds(fx, 1 << p, nt)
        t0, t1 = brute_table(sym, ped, nt, p)
        sorted_ped = np.sort(ped)
        e_count = min(2 * k - 1, len(ped))
        last_bytes = {bit_byte(nt, m, 2 * nt, t) for t in range(p)}
        for b in range(nt * m):
            last_level = b in last_bytes
            for v, (tab, mp, flag) in enumerate(((t0, p0, 1), (t1, p1, 2))):
                have = bool(fl[b] & flag)
                if full or not last_level:
                    if not have or mp[b] != tab[b]:
                        self.fail("bit %d value %d: model %s/%d exact %d" %
                                  (b, v, have, mp[b], tab[b]), ctx)
                else:
                    if have and mp[b] != tab[b]:
                        self.fail("bit %d value %d: model %d exact %d" % (b, v, mp[b], tab[b]),
                                  ctx)
                    if not have and tab[b] < sorted_ped[e_count - 1]:
                        self.fail("bit %d value %d absent, exact %d within 2K-1 (%d)" %
                                  (b, v, tab[b], sorted_ped[e_count - 1]), ctx)
        sv = self.survivors(surv, nt)
        if sv is None:
            self.fail("survivor format", ctx)
            return
        want = [int(x) for x in sorted_ped[:min(k, len(ped))]]
        if [s[1] for s in sv] != want:
            self.fail("survivor PEDs %s != %s" % ([s[1] for s in sv], want), ctx)
        for s, pd, _ in sv:
            if path_ped(fx, s) != pd:
                self.fail("survivor PED not its symbols' PED", ctx)
        if cnt != [0, 0]:
            self.fail("counters %s in an exhaustive search" % cnt, ctx)

    def structural(self, nt, modu, k, r, z, rng, ctx):
        """Check (b)."""
        self.count += 1
        p = modu + 1
        m = 2 * p
        big_m = 1 << p
        fx = Fx(nt, r, z)
        scale = int(rng.integers(0, 65536))
        clip = int(rng.integers(1, 128))
        rc, p0, p1, fl, surv, cnt = self.model.raw(nt, modu, k, r, z)
        rc2, llr, surv2, cnt2 = self.model.detect(nt, modu, k, scale, clip, 0, r, z)
        rc3, llr_i, surv3, cnt3 = self.model.detect(nt, modu, k, scale, clip, 1, r, z)
        rc4, llr_again, _, _ = self.model.detect(nt, modu, k, scale, clip, 0, r, z)
        if (rc, rc2, rc3, rc4) != (0, 0, 0, 0):
            self.fail("rc %s" % [rc, rc2, rc3, rc4], ctx)
            return
        if surv2 != surv or surv3 != surv or cnt2 != cnt or cnt3 != cnt or llr_again != llr:
            self.fail("raw and detect disagree or not deterministic", ctx)
        sv = self.survivors(surv, nt)
        if sv is None:
            self.fail("survivor entry partly zero", ctx)
            return
        n = n_paths(nt, big_m, k)
        e_count = min(2 * k - 1, n * big_m)
        if len(sv) != min(k, e_count):
            self.fail("survivor count %d, expected %d" % (len(sv), min(k, e_count)), ctx)
        for s, pd, tail in sv:
            if any(tail) or any((x % 2 == 0) or abs(x) > big_m - 1 for x in s):
                self.fail("survivor symbols %s" % s, ctx)
            if not 0 <= pd <= PED_MAX or path_ped(fx, s) != pd:
                self.fail("survivor PED %d, recomputed %d" % (pd, path_ped(fx, s)), ctx)
        if [x[1] for x in sv] != sorted(x[1] for x in sv):
            self.fail("survivors not sorted by PED", ctx)
        if len(set(tuple(x[0]) for x in sv)) != len(sv):
            self.fail("survivors not distinct", ctx)
        best_sym, best_ped = sv[0][0], sv[0][1]
        flips = 0
        for level in range(1, 2 * nt + 1):
            for t, v in enumerate(gray_bits(best_sym[level - 1], p)):
                b = bit_byte(nt, m, level, t)
                own, other = (p0, p1) if v == 0 else (p1, p0)
                if not fl[b] & (1 << v) or own[b] != best_ped:
                    self.fail("bit %d: best path's value %d entry %d/%d, best PED %d" %
                              (b, v, fl[b], own[b], best_ped), ctx)
                other_have = bool(fl[b] & (1 << (1 - v)))
                if other_have and other[b] < best_ped:
                    flips += 1  # only a relaxed-rule DP fill can be below the best path
                want = llr_of(p0[b], p1[b], fl[b], scale, clip, False)
                if llr[b] != want or llr_i[b] != -want:
                    self.fail("bit %d: LLR %d/%d, formula %d" % (b, llr[b], llr_i[b], want),
                              ctx)
                if abs(llr[b]) > clip:
                    self.fail("bit %d: |LLR| %d > clip %d" % (b, llr[b], clip), ctx)
                sgn = 1 if v == 0 else -1
                agrees = llr[b] * sgn >= 0
                if not agrees and not (other_have and other[b] < best_ped):
                    self.fail("bit %d: LLR sign %d against the hard decision" % (b, llr[b]), ctx)
        if flips and cnt[1] == 0:
            self.fail("entry below the best PED without a relaxed fill", ctx)
        if any(llr[b] != 0 for b in range(nt * m, LLR_MAX)):
            self.fail("LLR bytes beyond NT*m not zero", ctx)
        if not (0 <= cnt[0] <= cnt[1] <= nt * m) or cnt[0] > dp_bound(nt, p, k):
            self.fail("counters %s (bound %d)" % (cnt, dp_bound(nt, p, k)), ctx)
        return cnt

    def independent(self, nt, modu, k, r, z, rng, ctx):
        """Check (c)."""
        self.count += 1
        p = modu + 1
        m = 2 * p
        fx = Fx(nt, r, z)
        trace = {}
        table, surv_ref, dp_used, fills, n_chosen = reference(fx, nt, p, k, trace)
        scale = int(rng.integers(0, 65536))
        clip = int(rng.integers(1, 128))
        inv = int(rng.integers(0, 2))
        rc, llr, surv, cnt = self.model.detect(nt, modu, k, scale, clip, inv, r, z)
        if rc != 0:
            self.fail("rc %d" % rc, ctx)
            return
        for b in range(nt * m):
            f = (1 if (b, 0) in table else 0) | (2 if (b, 1) in table else 0)
            want = llr_of(table.get((b, 0), 0), table.get((b, 1), 0), f, scale, clip, inv)
            if llr[b] != want:
                self.fail("bit %d: LLR %d, independent %d" % (b, llr[b], want), ctx)
        sv = self.survivors(surv, nt)
        if sv is None or [(s, pd) for s, pd, _ in sv] != surv_ref:
            self.fail("survivors differ from the independent implementation", ctx)
        if cnt != [dp_used, fills]:
            self.fail("counters %s, independent %s" % (cnt, [dp_used, fills]), ctx)
        # The lists of every level (vtm_model_detect_levels), symbols padded to 2 NT_MAX levels.
        rc, lv = self.model.levels(nt, modu, k, r, z)
        if rc != 0:
            self.fail("levels rc %d" % rc, ctx)
            return dp_used, n_chosen

        def pad(paths):
            return [(list(s) + [0] * (2 * NT_MAX - len(s)), pd) for s, pd in paths]
        for level in range(1, 2 * NT_MAX + 1):
            want_kb = pad(trace["kb"].get(level, []))
            want_dp = pad(trace["dp"].get(level, []))
            if lv["kb"][level - 1] != want_kb:
                self.fail("level %d: K-Best list differs from the independent one" % level, ctx)
            if lv["dp"][level - 1] != want_dp:
                self.fail("level %d: DP list differs from the independent one" % level, ctx)
        if lv["exp"] != pad(trace["exp"]):
            self.fail("last-level expansion differs from the independent one", ctx)
        if not lv["unused_zero"]:
            self.fail("levels: words beyond a list's length not zero", ctx)
        self.n_levels += 1
        self.n_level_dp += sum(len(x) for x in trace["dp"].values())
        return dp_used, n_chosen


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--lib", required=True)
    ap.add_argument("--seed", type=int, default=20261218)
    ap.add_argument("--random", type=int, default=600, help="vectors of check (b)")
    ap.add_argument("--independent", type=int, default=1200, help="vectors of check (c)")
    args = ap.parse_args()
    try:
        model = Model(args.lib)
    except OSError as err:
        print("cannot load %s: %s" % (args.lib, err))
        print("TEST FAILED")
        return 1
    rng = np.random.default_rng(args.seed)
    chk = Checker(model)

    # Gray mapping of the checker against the 38.211 formulas.
    for p in range(1, 5):
        for x in range(-(1 << p) + 1, 1 << p, 2):
            if gray_value(gray_bits(x, p)) != x:
                chk.fail("gray mapping of %d (p=%d)" % (x, p), "setup")

    # Illegal arguments.
    r0, z0 = [0] * 32, [0] * 8
    for args_bad in ((0, 0, 1), (5, 0, 1), (1, 4, 1), (1, -1, 1), (1, 0, 0), (1, 0, 17)):
        if model.detect(*args_bad, 256, 10, 0, r0, z0)[0] != -1:
            chk.fail("illegal sizes %s accepted" % (args_bad,), "args")
    for sc, cl in ((-1, 10), (65536, 10), (256, 0), (256, 128)):
        if model.detect(1, 0, 1, sc, cl, 0, r0, z0)[0] != -1:
            chk.fail("illegal scale/clip %d/%d accepted" % (sc, cl), "args")
    if model.detect(1, 0, 1, 256, 10, 0, [40000] + [0] * 31, z0)[0] != -1:
        chk.fail("R code out of range accepted", "args")

    # (a) exhaustive and upper-exhaustive sizes.
    n_a = 0
    full_sizes = [(1, 0, k) for k in range(3, 17)] + [(1, 1, k) for k in range(9, 17)] + \
        [(2, 0, 16)]
    upper_sizes = [(1, 0, 2), (1, 1, 4), (1, 1, 8), (1, 2, 8), (1, 2, 12), (1, 2, 16),
                   (1, 3, 16), (2, 0, 8), (2, 0, 12)]
    for full, sizes in ((True, full_sizes), (False, upper_sizes)):
        for nt, modu, k in sizes:
            for rep in range(6):
                snr = float(rng.choice([0.0, 10.0, 20.0, 35.0]))
                if rep < 4:
                    r, z = random_vector(rng, nt, modu + 1, snr)
                else:
                    kind = ["zero_diag", "tiny_diag", "zero_z", "big", "neg_diag"][rep % 5]
                    r, z = special_vector(rng, nt, modu + 1, kind)
                chk.exhaustive(nt, modu, k, r, z, full, "a nt=%d mod=%d k=%d rep=%d" %
                               (nt, modu, k, rep))
                n_a += 1

    # (b) random structural checks.
    kinds = ["zero_diag", "tiny_diag", "neg_diag", "zero_all", "zero_z", "big"]
    dp_seen = 0
    relaxed_seen = 0
    for n in range(args.random):
        nt = 1 + n % 4
        modu = (n // 4) % 4
        k = int(rng.integers(1, 17))
        if n % 10 == 9:
            kind = kinds[(n // 10) % len(kinds)]
            r, z = special_vector(rng, nt, modu + 1, kind)
        else:
            kind = "snr"
            r, z = random_vector(rng, nt, modu + 1, float(rng.choice([0, 5, 10, 20, 30, 40])))
        cnt = chk.structural(nt, modu, k, r, z, rng, "b n=%d nt=%d mod=%d k=%d %s" %
                             (n, nt, modu, k, kind))
        if cnt:
            dp_seen += cnt[0] > 0
            relaxed_seen += cnt[1] > 0

    # (c) independent implementation; every third vector 3 or 4 layers at low SNR, where chosen
    # DPs that fill nothing in the relaxed step occur (about 1 in 100 such vectors).
    unused_seen = 0
    for n in range(args.independent):
        nt = 1 + n % 4
        modu = (n // 4) % 4
        k = int(rng.integers(1, 17))
        snr_set = [0, 5, 10, 20, 30]
        if n % 3 == 2:
            nt, modu, k = 3 + n % 2, 1 + (n // 3) % 3, int(rng.integers(4, 17))
            snr_set = [0, 5, 10]
        if n % 8 == 7:
            r, z = special_vector(rng, nt, modu + 1, kinds[(n // 8) % len(kinds)])
        else:
            r, z = random_vector(rng, nt, modu + 1, float(rng.choice(snr_set)))
        got = chk.independent(nt, modu, k, r, z, rng, "c n=%d nt=%d mod=%d k=%d" %
                              (n, nt, modu, k))
        if got and got[1] > got[0]:
            unused_seen += 1

    # The random set must exercise the DP unit and the relaxed rule, else (b) proves little.
    if dp_seen < 10 or relaxed_seen < 10 or unused_seen < 3:
        chk.fail("only %d vectors used DPs, %d relaxed fills, %d with a chosen DP unused" %
                 (dp_seen, relaxed_seen, unused_seen), "coverage")
    if chk.n_levels != args.independent or chk.n_level_dp == 0:
        chk.fail("per-level lists compared for %d of %d vectors, %d DP_l paths" %
                 (chk.n_levels, args.independent, chk.n_level_dp), "coverage")
    print("checked %d vectors: %d exhaustive (a), %d random (b, %d with DPs used), "
          "%d independent (c, %d with a chosen DP unused; per-level lists of %d, %d DP_l paths)" %
          (chk.count, n_a, args.random, dp_seen, args.independent, unused_seen, chk.n_levels,
           chk.n_level_dp))
    if chk.fails:
        print("%d failure(s); by check: %s" %
              (chk.fails, ", ".join("%s %d" % kv for kv in sorted(chk.by_check.items()))))
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
