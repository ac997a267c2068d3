import numpy as np

# FORMATS AND CONSTANTS
SW = 16
NSB = 4
SB_L3, SB_U3, SB_L5, SB_U5 = 0, 1, 2, 3
SB_NAMES = ("L3", "U3", "L5", "U5")
PAIR_OF_SB = (0, 0, 1, 1)
NORD = 3
NMEM = 4
NCOEF = NORD * NMEM
NTAPS = 32
XTAPS = 16
RTAPS = 48
DECIM = 4
LAT_CORE = 44
LAT_CFR = 36
FWD_WINDOW = 42  # beats left unspecified on either side of a forward-path commit
CFR_WINDOW = 58  # the same for a commit that changes a CFR setting
FLIP_PEND_BEATS = 16  # FLIP_PEND holds through the entry of b0 + 16 behind the CFR
COEF_EXP_MAX = 15
CFR_TAPS = 29
COEF_EXP_WORD = 12
ACC_W = 48
NR = 78
ACC_P0 = 78
ACC_RES = 90
ACC_ENERGY = 91
NACC = 92
ID_VALUE = 0x46554A44
MASK32 = 0xFFFFFFFF

# OUTCOMES
OUT_UPDATE = 0
OUT_SOLVE_FAIL = 10
OUT_NORM_FAIL = 11

# LIMIT OF EXACT INT64 WORK
INT64_SAFE_BITS = 62


# TAP TABLES IN THE CHAIN WINDOW
XTAP_BASE = 0x100
ITAP_BASE = 0x200
TAP_SB_STRIDE = 64
RTAP_BASE = 0x600
RTAP_PAIR_STRIDE = 192


def xtap_offset(sb, i):
    return XTAP_BASE + TAP_SB_STRIDE * sb + 4 * i


def itap_offset(sb, i):
    return ITAP_BASE + TAP_SB_STRIDE * sb + 4 * i


def rtap_offset(pair, i):
    return RTAP_BASE + RTAP_PAIR_STRIDE * pair + 4 * i


def forward_latency(cfr_en):
    return LAT_CORE + (LAT_CFR if cfr_en else 0)


def flip_pend_last_beat(cfr_en):
    """Last beat after b0 whose entry cycle still has FLIP_PEND high for a flip applied at b0."""
    return FLIP_PEND_BEATS + (LAT_CFR if cfr_en else 0)


def reconfig_pend_last_beat(cfr_en):
    """Last beat after b0 held by a reconfiguration applied at b0, or None when it raises nothing."""
    return LAT_CFR if cfr_en else None


# ---------------------------------------------------------------------------
# INTEGER OPERATORS
# ---------------------------------------------------------------------------


def rnd(v, s):
    """floor((v + 2^(s-1)) / 2^s), for Python ints and int64 arrays."""
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    return np.clip(v, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def satu(v, w):
    return np.clip(v, 0, (1 << (w - 1)) - 1)


def sat_flag(v, w):
    return (v < -(1 << (w - 1))) | (v > (1 << (w - 1)) - 1)


def to_signed(v, w):
    v = np.asarray(v, dtype=np.int64) & ((1 << w) - 1)
    return np.where(v >= (1 << (w - 1)), v - (1 << w), v)


def to_signed_int(v, w):
    v &= (1 << w) - 1
    return v - (1 << w) if v >= (1 << (w - 1)) else v


def check_width(a, w, what="value"):
    """Raise when an operand does not fit w signed bits."""
    a = np.asarray(a)
    if a.size and (a.min() < -(1 << (w - 1)) or a.max() > (1 << (w - 1)) - 1):
        raise OverflowError(f"{what} outside {w}-bit signed range")


def check_sum_bound(n_terms, wa, wb, what="sum"):
    """Static guard: n_terms products of wa- and wb-bit signed operands fit int64."""
    bound = n_terms * (1 << (wa - 1)) * (1 << (wb - 1))
    if bound >= (1 << INT64_SAFE_BITS):
        raise OverflowError(f"{what} can exceed int64")
    return bound


# ---------------------------------------------------------------------------
# BEAT PACKING
# ---------------------------------------------------------------------------


def unpack_beats(tdata):
    """uint64 beats to (xI, xQ) int64 sample arrays, sample 0 first."""
    d = np.asarray(tdata, dtype=np.uint64)
    parts = [to_signed(((d >> np.uint64(sh)) & np.uint64(0xFFFF)).astype(np.int64), 16)
             for sh in (0, 16, 32, 48)]
    n = d.size
    xI = np.empty(2 * n, dtype=np.int64)
    xQ = np.empty(2 * n, dtype=np.int64)
    xI[0::2], xQ[0::2], xI[1::2], xQ[1::2] = parts
    return xI, xQ


def pack_beats(yI, yQ):
    m = lambda v: (np.asarray(v, dtype=np.int64) & 0xFFFF).astype(np.uint64)
    return (m(yI[0::2]) | (m(yQ[0::2]) << np.uint64(16))
            | (m(yI[1::2]) << np.uint64(32)) | (m(yQ[1::2]) << np.uint64(48)))


# ---------------------------------------------------------------------------
# BASIS GENERATOR
# ---------------------------------------------------------------------------


def basis(xI, xQ):
    """b1, b2, b3 as a list of (I, Q) int64 arrays."""
    check_width(xI, 16, "xI")
    check_width(xQ, 16, "xQ")
    check_sum_bound(2, 16, 16, "abs(x)^2")
    u = satu(rnd(xI * xI + xQ * xQ, 16), 16)
    u2 = satu(rnd(u * u, 12), 16)
    b1 = (sat(rnd(u * xI, 12), 16), sat(rnd(u * xQ, 12), 16))
    b2 = (sat(rnd(u2 * xI, 12), 16), sat(rnd(u2 * xQ, 12), 16))
    b3 = (sat(rnd(u2 * b1[0], 12), 16), sat(rnd(u2 * b1[1], 12), 16))
    return [b1, b2, b3]


# ---------------------------------------------------------------------------
# NCO
# ---------------------------------------------------------------------------


def qwave_table():
    """T[a] = round(32767 sin(2 pi (a + 0.5) / 4096)), half away from zero."""
    a = np.arange(1024, dtype=np.float64)
    v = 32767.0 * np.sin(2.0 * np.pi * (a + 0.5) / 4096.0)
    return (np.sign(v) * np.floor(np.abs(v) + 0.5)).astype(np.int64)


QWAVE = qwave_table()


def nco_phase(n, n0, freq):
    """phi[n] = (n - n0) F mod 2^32; uint64 products wrap mod 2^64, which keeps mod 2^32."""
    d = (np.asarray(n, dtype=np.int64) - np.asarray(n0, dtype=np.int64)) & MASK32
    f = np.asarray(freq, dtype=np.int64) & MASK32
    return ((d.astype(np.uint64) * f.astype(np.uint64)) & np.uint64(MASK32)).astype(np.int64)


def nco_sincos(phase):
    """(s, c) Q1.15 from a 32-bit phase through the quarter-wave table."""
    k = np.asarray(phase, dtype=np.int64) >> 20
    q = k >> 10
    a = k & 1023
    ta = QWAVE[a]
    tb = QWAVE[1023 - a]
    s = np.select([q == 0, q == 1, q == 2], [ta, tb, -ta], -tb)
    c = np.select([q == 0, q == 1, q == 2], [tb, -ta, -tb], ta)
    return s, c


# ---------------------------------------------------------------------------
# SUB-BAND EXTRACTOR
# ---------------------------------------------------------------------------


def mix(bI, bQ, s, c):
    """Returns (vU, vL), each (I, Q): vU = b e^(-j phi), vL = b e^(+j phi)."""
    check_sum_bound(2, 16, 16, "mixer")
    vU = (sat(rnd(bI * c + bQ * s, 15), 16), sat(rnd(bQ * c - bI * s, 15), 16))
    vL = (sat(rnd(bI * c - bQ * s, 15), 16), sat(rnd(bQ * c + bI * s, 15), 16))
    return vU, vL


def sym_taps(half):
    """Programmed values h[0..K-1] to the 2K taps of a symmetric filter, h[i] = h[2K-1-i]."""
    half = np.asarray(half, dtype=np.int64)
    return np.concatenate([half, half[..., ::-1]], axis=-1)


def decimate(v, taps, n_out):
    """y[m] = sat(rnd(sum h[i] v[4m+3-i], 15), 16); taps is (NTAPS,) or (n_out, NTAPS)."""
    check_width(v, 16, "decimator input")
    check_width(taps, 16, "decimator taps")
    check_sum_bound(NTAPS, 16, 16, "decimator")
    need = 4 * n_out + 4
    vp = np.zeros(need + NTAPS, dtype=np.int64)
    nv = min(v.size, need)
    vp[NTAPS - 1:NTAPS - 1 + nv] = v[:nv]
    idx = (4 * np.arange(n_out)[:, None] + 3 - np.arange(NTAPS)[None, :]) + NTAPS - 1
    acc = (np.asarray(taps, dtype=np.int64) * vp[idx]).sum(axis=1)
    return sat(rnd(acc, 15), 16)


# ---------------------------------------------------------------------------
# SUB-BAND PREDISTORTER
# ---------------------------------------------------------------------------


def lag(y, d):
    if d == 0:
        return y
    return np.concatenate([np.zeros(d, dtype=np.int64), y[:-d]])


def rnd_var(v, s):
    """rnd with a per-element shift s >= 1."""
    s = np.asarray(s, dtype=np.int64)
    return (v + np.left_shift(np.int64(1), s - 1)) >> s


def predistort(y_terms, CI, CQ, E=None):
    """z[m] from the three extracted terms, per-sample mantissas (M, 12) and shifts (M,)."""
    check_width(CI, 16, "coefficient I")
    check_width(CQ, 16, "coefficient Q")
    check_sum_bound(2 * NCOEF, 16, 16, "predistorter")
    M = y_terms[0][0].size
    if E is None:
        E = np.zeros(M, dtype=np.int64)
    E = np.asarray(E, dtype=np.int64)
    if E.size and (E.min() < 0 or E.max() > COEF_EXP_MAX):
        raise ValueError("coefficient shift outside 0..15")
    PI = np.zeros(M, dtype=np.int64)
    PQ = np.zeros(M, dtype=np.int64)
    for k in range(NORD):
        yI, yQ = y_terms[k]
        check_width(yI, 16, "extracted term")
        check_width(yQ, 16, "extracted term")
        for d in range(NMEM):
            i = k * NMEM + d
            lI, lQ = lag(yI, d), lag(yQ, d)
            PI += CI[:, i] * lI - CQ[:, i] * lQ
            PQ += CI[:, i] * lQ + CQ[:, i] * lI
    return sat(rnd_var(PI, 14 + E), 16), sat(rnd_var(PQ, 14 + E), 16)


# ---------------------------------------------------------------------------
# INTERPOLATOR AND COMBINER
# ---------------------------------------------------------------------------


def interpolate(z, taps, n_out):
    """w[n] = sat(rnd(sum g[i] zu[n+NTAPS-i], 14), 16), zu[4m+4] = z[m]; taps (NTAPS,) or (n_out, NTAPS)."""
    check_width(z, 16, "interpolator input")
    check_width(taps, 16, "interpolator taps")
    check_sum_bound(NTAPS, 16, 16, "interpolator")
    zu = np.zeros(n_out + NTAPS + 1, dtype=np.int64)
    pos = 4 * np.arange(z.size) + 4
    keep = pos < zu.size
    zu[pos[keep]] = z[keep]
    idx = np.arange(n_out)[:, None] + NTAPS - np.arange(NTAPS)[None, :]
    acc = (np.asarray(taps, dtype=np.int64) * zu[idx]).sum(axis=1)
    return sat(rnd(acc, 14), 16)


def upshift(wL, wU, s, c):
    """r = wU e^(+j phi) + wL e^(-j phi) with A = wU + wL and B = wU - wL."""
    check_sum_bound(2, 17, 16, "up-shift")
    AI, AQ = wU[0] + wL[0], wU[1] + wL[1]
    BI, BQ = wU[0] - wL[0], wU[1] - wL[1]
    return AI * c - BQ * s, AQ * c + BI * s


def combine(xI, xQ, r_list):
    """Saturating sum; returns (yI, yQ, per-sample saturation flag)."""
    check_sum_bound(1 + 2 * len(r_list), 17, 16, "combiner")
    accI = xI << 15
    accQ = xQ << 15
    for rI, rQ in r_list:
        accI = accI + rI
        accQ = accQ + rQ
    vI = rnd(accI, 15)
    vQ = rnd(accQ, 15)
    return sat(vI, 16), sat(vQ, 16), sat_flag(vI, 16) | sat_flag(vQ, 16)


# ---------------------------------------------------------------------------
# REGION FILTER
# ---------------------------------------------------------------------------


def region_fir(half, e):
    """y[m] = sat(rnd(sum over i = 0..2K-1 of h[i] e[m-i], 15), 16), zero history before m = 0."""
    h = sym_taps(half)
    e = np.asarray(e, dtype=np.int64)
    check_width(e, 16, "region filter input")
    check_width(h, 16, "region filter taps")
    check_sum_bound(h.size, 16, 16, "region filter")
    acc = np.convolve(e, h)[:e.size]
    return sat(rnd(acc, 15), 16)


# ---------------------------------------------------------------------------
# FORWARD PATH OF ONE CHAIN
# ---------------------------------------------------------------------------


def default_cfr_settings():
    """CFR_CTRL resets to both stages bypassed."""
    return {"ctrl": 0x3, "thresh": [0, 0],
            "pulse_I": [[0] * CFR_TAPS for _ in range(2)],
            "pulse_Q": [[0] * CFR_TAPS for _ in range(2)]}


def default_fwd_settings():
    return {
        "bypass": 0,
        "freq": [0, 0],
        "xtap": [[0] * XTAPS for _ in range(NSB)],
        "itap": [[0] * XTAPS for _ in range(NSB)],
    }


def forward(xI, xQ, regimes=None, coef_timeline=None, fifth_en=1, return_internals=False):
    """Chain output for a whole sample sequence starting at beat 0 after reset.

    regimes: list of dicts sorted by 'b' (first beat of the regime), each with
    the forward settings ('bypass', 'freq', 'xtap', 'itap') and 'n0' (per pair,
    first sample of the current NCO phase run). Beat b uses the last regime
    with 'b' <= b; filter outputs and coefficients of sub-band sample m use the
    regime of beat 2m and sample n that of beat n // 2.
    coef_timeline: per sub-band a list of (m_start, CI[12], CQ[12]) or
    (m_start, CI[12], CQ[12], E) sorted by m_start; sub-band sample m uses the
    last entry with m_start <= m. E is 0 when left out.
    """
    xI = np.asarray(xI, dtype=np.int64)
    xQ = np.asarray(xQ, dtype=np.int64)
    N = xI.size
    if regimes is None:
        regimes = [dict(default_fwd_settings(), b=0, n0=[0, 0])]
    if coef_timeline is None:
        coef_timeline = [[(0, [0] * NCOEF, [0] * NCOEF)] for _ in range(NSB)]
    b_start = np.array([r["b"] for r in regimes], dtype=np.int64)
    if b_start[0] != 0 or np.any(np.diff(b_start) < 0):
        raise ValueError("regimes must start at beat 0 and be sorted")
    M = (N + NTAPS) // DECIM + 2

    n = np.arange(N, dtype=np.int64)
    reg_n = np.searchsorted(b_start, n // 2, side="right") - 1
    m = np.arange(M, dtype=np.int64)
    reg_m = np.searchsorted(b_start, 2 * m, side="right") - 1

    xt = np.array([[sym_taps(r["xtap"][sb]) for sb in range(NSB)] for r in regimes])
    it = np.array([[sym_taps(r["itap"][sb]) for sb in range(NSB)] for r in regimes])
    bypass_m = np.array([r["bypass"] for r in regimes], dtype=bool)[reg_m]

    b_terms = basis(xI, xQ)
    n_pairs = 2 if fifth_en else 1
    r_list = []
    internals = {"b": b_terms, "y": {}, "z": {}, "w": {}, "sc": {}}
    for pair in range(n_pairs):
        freq = np.array([r["freq"][pair] for r in regimes], dtype=np.int64)[reg_n]
        n0 = np.array([r["n0"][pair] for r in regimes], dtype=np.int64)[reg_n]
        s, c = nco_sincos(nco_phase(n, n0, freq))
        internals["sc"][pair] = (s, c)
        sb_L, sb_U = 2 * pair, 2 * pair + 1
        y = {sb_L: [], sb_U: []}
        for bI, bQ in b_terms:
            vU, vL = mix(bI, bQ, s, c)
            for sb, v in ((sb_L, vL), (sb_U, vU)):
                taps = xt[reg_m, sb]
                y[sb].append((decimate(v[0], taps, M), decimate(v[1], taps, M)))
        w = {}
        for sb in (sb_L, sb_U):
            starts = np.array([e[0] for e in coef_timeline[sb]], dtype=np.int64)
            sets_I = np.array([e[1] for e in coef_timeline[sb]], dtype=np.int64)
            sets_Q = np.array([e[2] for e in coef_timeline[sb]], dtype=np.int64)
            sets_E = np.array([e[3] if len(e) > 3 else 0 for e in coef_timeline[sb]], dtype=np.int64)
            ci = np.searchsorted(starts, m, side="right") - 1
            if np.any(ci < 0):
                raise ValueError("coefficient timeline must start at sub-band sample 0")
            zI, zQ = predistort(y[sb], sets_I[ci], sets_Q[ci], sets_E[ci])
            zI = np.where(bypass_m, 0, zI)
            zQ = np.where(bypass_m, 0, zQ)
            taps = it[reg_n, sb]
            w[sb] = (interpolate(zI, taps, N), interpolate(zQ, taps, N))
            internals["y"][sb] = y[sb]
            internals["z"][sb] = (zI, zQ)
            internals["w"][sb] = w[sb]
        r_list.append(upshift(w[sb_L], w[sb_U], s, c))
    yI, yQ, flag = combine(xI, xQ, r_list)
    if return_internals:
        return yI, yQ, flag, internals
    return yI, yQ, flag


def forward_beats(tdata, regimes=None, coef_timeline=None, fifth_en=1):
    """Beat-level wrapper: returns (output beats uint64, per-beat saturation flag)."""
    xI, xQ = unpack_beats(tdata)
    yI, yQ, flag = forward(xI, xQ, regimes, coef_timeline, fifth_en)
    return pack_beats(yI, yQ), flag[0::2] | flag[1::2]


# ---------------------------------------------------------------------------
# CORRELATION ACCUMULATOR
# ---------------------------------------------------------------------------


def acc_index(i, j):
    """Accumulator index of R_ij, i <= j."""
    return i * NCOEF - i * (i - 1) // 2 + (j - i)


def wrap48(v):
    """Two's complement wrap of an exact sum to the 48-bit accumulator."""
    v = int(v) & ((1 << ACC_W) - 1)
    return v - (1 << ACC_W) if v >= (1 << (ACC_W - 1)) else v


def correlate(y_terms, e, pair):
    """92 accumulators as (real, imag) Python-int pairs.

    y_terms: the three region-filtered extracted terms of the sub-band, each
    (I, Q) arrays of equal length; e: the error stream (I, Q). phi_i[m] =
    y_{k}[m - d] with i = 4 (k - 1) + d; the sums run over m = 3 .. end.
    """
    yI = [np.asarray(t[0], dtype=np.int64) for t in y_terms]
    yQ = [np.asarray(t[1], dtype=np.int64) for t in y_terms]
    eI = np.asarray(e[0], dtype=np.int64)
    eQ = np.asarray(e[1], dtype=np.int64)
    L = eI.size
    for a in yI + yQ + [eI, eQ]:
        check_width(a, 16, "correlator input")
        if a.size != L:
            raise ValueError("streams differ in length")
    check_sum_bound(2 * max(L, 1), 16, 16, "correlation sum")
    m = np.arange(NMEM - 1, L)
    phiI = np.stack([yI[k][m - d] for k in range(NORD) for d in range(NMEM)])
    phiQ = np.stack([yQ[k][m - d] for k in range(NORD) for d in range(NMEM)])
    acc = [None] * NACC
    for i in range(NCOEF):
        for j in range(i, NCOEF):
            re = int((phiI[i] * phiI[j] + phiQ[i] * phiQ[j]).sum())
            im = int((phiI[i] * phiQ[j] - phiQ[i] * phiI[j]).sum())
            acc[acc_index(i, j)] = (wrap48(re), wrap48(im))
    eIm, eQm = eI[m], eQ[m]
    for i in range(NCOEF):
        re = int((phiI[i] * eIm + phiQ[i] * eQm).sum())
        im = int((phiI[i] * eQm - phiQ[i] * eIm).sum())
        acc[ACC_P0 + i] = (wrap48(re), wrap48(im))
    acc[ACC_RES] = (wrap48(int((eIm * eIm + eQm * eQm).sum())), 0)
    a = 0 if pair == 0 else NMEM
    acc[ACC_ENERGY] = (wrap48(int((phiI[a] * phiI[a] + phiQ[a] * phiQ[a]).sum())), 0)
    return acc


def acc_word(entry):
    """acc_rd_data {imaginary, real}, 48 bits each."""
    re, im = entry
    return ((im & ((1 << ACC_W) - 1)) << ACC_W) | (re & ((1 << ACC_W) - 1))


def acc_to_system(acc):
    """Hermitian R (12 x 12) and p (12) as complex128, LSB 2^-30."""
    R = np.zeros((NCOEF, NCOEF), dtype=np.complex128)
    for i in range(NCOEF):
        for j in range(i, NCOEF):
            re, im = acc[acc_index(i, j)]
            R[i, j] = complex(re, im)
            R[j, i] = complex(re, -im)
    p = np.array([complex(*acc[ACC_P0 + i]) for i in range(NCOEF)])
    return R * 2.0 ** -30, p * 2.0 ** -30


# ---------------------------------------------------------------------------
# SOLVER
# ---------------------------------------------------------------------------


def round_half_away(v):
    return np.sign(v) * np.floor(np.abs(v) + 0.5)


def coef_shift(c):
    """Mantissas and shift of a coefficient set (complex, 12).

    E is the largest value in 0..15 for which every real component rounds,
    half away from zero, into 16 bits at 2^(14 + E); at E = 0 the mantissas
    saturate.
    """
    parts = np.concatenate([np.real(c), np.imag(c)])
    E = 0
    for e in range(COEF_EXP_MAX, -1, -1):
        r = round_half_away(parts * 2.0 ** (14 + e))
        if np.all((r >= -32768) & (r <= 32767)):
            E = e
            break
    m = sat(round_half_away(parts * 2.0 ** (14 + E)).astype(np.int64), 16)
    return m[:NCOEF], m[NCOEF:], E


def coef_value(mI, mQ, E):
    """Complex coefficients C 2^-(14 + E) from mantissas and shift."""
    return (np.asarray(mI, dtype=np.float64) + 1j * np.asarray(mQ, dtype=np.float64)) * 2.0 ** -(14 + E)


def solve_update(R, p, c_old_I, c_old_Q, lambda_reg, mu_reg, norm_bound, c_old_exp=0):
    """Double-precision regularized solve and damped update.

    R, p: complex system (any common scale); lambda_reg: LAMBDA (LSB 2^-20);
    mu_reg: MU (Q1.15); c_old: active bank mantissas with shift c_old_exp;
    norm_bound: NORM_BOUND (LSB 2^-24). Returns a dict with outcome, mant
    (I, Q ints), exp, delta and c_new_real. c_new holds the same set in Q2.14
    (E = 0) for callers that keep Q2.14 coefficients.
    """
    R = np.asarray(R, dtype=np.complex128)
    p = np.asarray(p, dtype=np.complex128)
    lam = lambda_reg * 2.0 ** -20
    mu = mu_reg * 2.0 ** -15
    A = R + lam * np.real(np.trace(R)) / NCOEF * np.eye(NCOEF)
    c_old = coef_value(c_old_I, c_old_Q, c_old_exp)
    result = {"outcome": OUT_SOLVE_FAIL, "delta": None, "c_new_real": None, "c_new": None,
              "mant": None, "exp": None}
    L = cholesky_or_none(A)
    if L is None:
        return result
    t = np.linalg.solve(L, p)
    delta = np.linalg.solve(L.conj().T, t)
    c_new = c_old - mu * delta
    mI, mQ, E = coef_shift(c_new)
    cI = sat(round_half_away(c_new.real * 2.0 ** 14).astype(np.int64), 16)
    cQ = sat(round_half_away(c_new.imag * 2.0 ** 14).astype(np.int64), 16)
    result.update(delta=delta, c_new_real=c_new, c_new=(cI, cQ), mant=(mI, mQ), exp=E)
    result["outcome"] = OUT_NORM_FAIL if norm_exceeded(mI, mQ, norm_bound, E) else OUT_UPDATE
    return result


def acc_range_fault(acc):
    """SOLVE_FAIL cases visible on the accumulators alone: all-zero R, or an R or p
    component (real or imaginary part) of magnitude 2^44 or more."""
    r_all = [acc[i] for i in range(NR)]
    if all(re == 0 and im == 0 for re, im in r_all):
        return True
    limit = 1 << 44
    return any(abs(v) >= limit for i in range(ACC_RES) for v in acc[i])


def cholesky_or_none(A):
    """Complex Cholesky with an explicit pivot test; None for a pivot that is not positive."""
    n = A.shape[0]
    L = np.zeros_like(A)
    for j in range(n):
        pivot = A[j, j].real - np.sum(np.abs(L[j, :j]) ** 2)
        if not pivot > 0.0:
            return None
        L[j, j] = np.sqrt(pivot)
        for i in range(j + 1, n):
            L[i, j] = (A[i, j] - np.sum(L[i, :j] * np.conj(L[j, :j]))) / L[j, j]
    return L


def norm_exceeded(mI, mQ, norm_bound, exp=0):
    """Sum of squared mantissas against NORM_BOUND 2^(4 + 2E), exact."""
    total = sum(int(a) * int(a) + int(b) * int(b) for a, b in zip(mI, mQ))
    return total > (int(norm_bound) << (4 + 2 * exp))


def relative_error(c_test, c_ref):
    c_test = np.asarray(c_test, dtype=np.complex128)
    c_ref = np.asarray(c_ref, dtype=np.complex128)
    return np.linalg.norm(c_test - c_ref) / np.linalg.norm(c_ref)


def make_system(rng, cond, scale=2.0 ** 20):
    """Hermitian positive-definite R with the given condition number and a p."""
    X = rng.standard_normal((NCOEF, NCOEF)) + 1j * rng.standard_normal((NCOEF, NCOEF))
    Q, _ = np.linalg.qr(X)
    ev = np.logspace(0.0, -np.log10(cond), NCOEF)
    R = (Q * ev) @ Q.conj().T * scale
    R = 0.5 * (R + R.conj().T)
    delta = (rng.standard_normal(NCOEF) + 1j * rng.standard_normal(NCOEF)) * 0.2
    return R, R @ delta, delta


# ---------------------------------------------------------------------------
# REGISTER MAP
# ---------------------------------------------------------------------------

# Access kinds
RW, RO, WO, W1C, RC = "RW", "RO", "W", "W1C", "RC"


def reg(name, kind, mask=MASK32, reset=0, lo=None, hi=None, shadow=False, fifth=False,
        cfr=False, fwd=False, **extra):
    d = dict(name=name, kind=kind, mask=mask, reset=reset, lo=lo, hi=hi, shadow=shadow,
             fifth=fifth, cfr=cfr, fwd=fwd)
    d.update(extra)
    return d


def global_regs(cfg):
    fs = cfg["frame_slots"]
    build = (cfg["n_chain"] & 0xF) | ((fs & 0x3F) << 4) | (cfg["cfr_en"] << 16) \
        | (cfg["fifth_en"] << 17) | (cfg["farrow_en"] << 18)
    regs = {
        0x000: reg("ID", RO, reset=ID_VALUE),
        0x004: reg("BUILD", RO, reset=build),
        0x008: reg("MODE", RW, mask=0x1, shadow=True),
        0x00C: reg("FRAME_LEN", RW, mask=0x3F, reset=fs, lo=1, hi=fs, shadow=True),
        0x010: reg("SLOT_LEN", RW, mask=0xFFFF, reset=40960, lo=16384, hi=65535, shadow=True),
        0x014: reg("FRAME_COMMIT", WO, mask=0x1),
        0x018: reg("SCHED_STATUS", RO),
        0x01C: reg("QUAR_STATUS", RO),
        0x020: reg("IRQ_SUMMARY", RO),
    }
    for i in range(fs):
        regs[0x100 + 4 * i] = reg(f"FRAME_TABLE[{i}]", RW, mask=0xF, shadow=True)
    return regs


def chain_regs(cfg):
    regs = {
        0x000: reg("CTRL", RW, mask=rule_ctrl_mask(cfg["fifth_en"])),
        0x004: reg("COMMIT", WO, mask=0x1),
        0x008: reg("STATUS", RO),
        0x00C: reg("SWAP", WO, mask=0xF),
        0x010: reg("IRQ_STATUS", W1C, mask=0xF),
        0x014: reg("IRQ_ENABLE", RW, mask=0xF),
        0x018: reg("QUAR_RELEASE", WO, mask=0x1),
        0x020: reg("IDLE_CNT", RC),
        0x024: reg("STALL_CNT", RC),
        0x028: reg("SAT_CNT", RC),
        0x02C: reg("LAST_OUTCOME", RO),
        0x030: reg("FAIL_CNT", RO),
        0x040: reg("FWD_CTRL", RW, mask=0x1, shadow=True, fwd=True),
        0x044: reg("NCO3_FREQ", RW, shadow=True, fwd=True),
        0x048: reg("NCO5_FREQ", RW, shadow=True, fwd=True, fifth=True),
        0x04C: reg("ORX_SETTLE", RW, mask=0xFFFF, lo=0, hi=2800, shadow=True),
        0x050: reg("NOM_DELAY", RW, mask=0x7FF, lo=0, hi=1950, shadow=True),
        0x054: reg("LAMBDA", RW, mask=0xFFFF, shadow=True),
        0x058: reg("MU", RW, mask=0xFFFF, reset=0x4000, lo=0, hi=0x8000, shadow=True),
        0x05C: reg("NORM_BOUND", RW, shadow=True),
        0x060: reg("RB_MARGIN", RW, mask=0xFFFF, shadow=True),
        0x064: reg("ALIGN_Q", RW, mask=0x1F, shadow=True),
        0x068: reg("CLIP_LIMIT", RW, mask=0x1FFF, shadow=True),
        0x06C: reg("FAIL_LIMIT", RW, mask=0xF, reset=4, lo=1, hi=15, shadow=True),
        0x070: reg("MIN_ENERGY", RW, shadow=True),
        0x074: reg("CLIP_LEVEL", RW, mask=0xFFFF, reset=0x7FFF, shadow=True),
        0x800: reg("CFR_CTRL", RW, mask=0x3, reset=0x3, shadow=True, cfr=True, fwd=True),
    }
    for sb in range(NSB):
        f = sb >= 2
        regs[0x080 + 4 * sb] = reg(f"ORX_TUNE[{sb}]", RW, mask=0xFFFF, shadow=True, fifth=f)
        regs[0x090 + 4 * sb] = reg(f"NORM_GAIN[{sb}]", RW, shadow=True, fifth=f)
        regs[0x0A0 + 8 * sb] = reg(f"RES_POWER[{sb}].lo", RO, fifth=f)
        regs[0x0A4 + 8 * sb] = reg(f"RES_POWER[{sb}].hi", RO, fifth=f)
        regs[0x0C0 + 4 * sb] = reg(f"UPDATE_CNT[{sb}]", RO, fifth=f)
        regs[0x0D0 + 8 * sb] = reg(f"REF_ENERGY[{sb}].lo", RO, fifth=f)
        regs[0x0D4 + 8 * sb] = reg(f"REF_ENERGY[{sb}].hi", RO, fifth=f)
        regs[0x0F0 + 4 * sb] = reg(f"DELAY[{sb}]", RO, fifth=f)
        for i in range(XTAPS):
            regs[xtap_offset(sb, i)] = reg(f"XTAP[{sb}][{i}]", RW, mask=0xFFFF, shadow=True,
                                           fifth=f, fwd=True, tap=("xtap", sb, i))
            regs[itap_offset(sb, i)] = reg(f"ITAP[{sb}][{i}]", RW, mask=0xFFFF, shadow=True,
                                           fifth=f, fwd=True, tap=("itap", sb, i))
        for k in range(2):
            for i in range(NCOEF):
                regs[0x400 + 128 * sb + 64 * k + 4 * i] = reg(f"COEF[{sb}][{k}][{i}]", "COEF",
                                                              fifth=f, coef=(sb, k, i))
            regs[0x430 + 128 * sb + 64 * k] = reg(f"COEF_EXP[{sb}][{k}]", "COEF", mask=0xF, fifth=f,
                                                 coef=(sb, k, COEF_EXP_WORD))
    for pair in range(2):
        for i in range(RTAPS):
            regs[rtap_offset(pair, i)] = reg(f"RTAP[{pair}][{i}]", RW, mask=0xFFFF,
                                             shadow=True, fifth=pair == 1)
    for t in range(2):
        regs[0x804 + 4 * t] = reg(f"CFR_THRESH[{t}]", RW, mask=0xFFFF, lo=0, hi=32767, shadow=True, cfr=True,
                                  fwd=True)
        for i in range(29):
            regs[0x900 + 256 * t + 4 * i] = reg(f"CFR_PULSE[{t}][{i}]", RW, shadow=True, cfr=True, fwd=True)
    return regs


def strobe_mask(strb):
    m = 0
    for lane in range(4):
        if (strb >> lane) & 1:
            m |= 0xFF << (8 * lane)
    return m


# ---------------------------------------------------------------------------
# RULES WHERE THE SPECIFICATION IS SILENT
# Each returns the assumption used by the checker; change it here.
# ---------------------------------------------------------------------------


def rule_unaligned_address(addr):
    """paddr[1:0] != 0: assumed to decode like the word address (low bits ignored)."""
    return addr & ~0x3


def rule_range_value(old, wdata, strb, mask):
    """Range checks apply to the field value after merging the strobed lanes into the old value."""
    sm = strobe_mask(strb)
    return ((old & ~sm) | (wdata & sm)) & mask


def rule_read_of_write_only():
    """Reading a W register: assumed to complete without pslverr and return zero."""
    return 0, 0


def rule_counter_write_clears(strb):
    """RC counters: any write clears, whatever pstrb."""
    return True


def rule_counter_read_clears():
    """RC counters: a read does not clear (only writes are stated to clear)."""
    return False


def rule_ctrl_mask(fifth_en):
    """CTRL.SB_EN[3:2] (bits 7:6) read as zero and ignore writes when FIFTH_EN = 0."""
    return 0xF1 if fifth_en else 0x31


def rule_swap_absent_subband(sb, fifth_en):
    """False for a sub-band that is not built: a SWAP naming L5 or U5 when FIFTH_EN = 0 ends with pslverr."""
    return sb < 2 or bool(fifth_en)


def rule_select_after_reconfig(sel):
    """A reconfiguration clears both banks but leaves the bank select as it was."""
    return sel


def rule_cancelled_flip_pend_end(apply_cycle, end_cycle):
    """A flip cancelled by a reconfiguration: FLIP_PEND assumed low from the cycle after the application."""
    return apply_cycle


def rule_coef_write_at_clear_cycle():
    """A COEF write in the application cycle of a reconfiguration finds FLIP_PEND high, which rose in the
    cycle after the access that made the pending commit a reconfiguration, and ends with pslverr."""
    return "write_refused"


def rule_commit_wait_beats(cfr_en):
    """With the CFR a COMMIT stays pending until the previous set has reached the core at the entry of its
    b0 + 36. It is then applied at the first even beat entered in a cycle after that entry."""
    return LAT_CFR if cfr_en else None


def rule_swap_without_lane0_checks_pending():
    """SWAP with pstrb[0] clear is still refused while a flip is pending."""
    return True


READ_SETTLE = 3  # read data may be sampled up to this many cycles before completion


# ---------------------------------------------------------------------------
# REGISTER FILE REPLAY
# ---------------------------------------------------------------------------


def signed16(v):
    return to_signed_int(v, 16)


def coef_split(words):
    """Bank words to (I, Q, E): twelve mantissa words, then the shift word."""
    m = words[:NCOEF]
    e = words[COEF_EXP_WORD] & 0xF if len(words) > COEF_EXP_WORD else 0
    return [signed16(w & 0xFFFF) for w in m], [signed16(w >> 16) for w in m], e


def bank_words():
    return [0] * (NCOEF + 1)


def delay_word(di, f, valid):
    """DELAY[S]: [11:0] di in two's complement, [14:12] f, [15] valid."""
    return (int(di) & 0xFFF) | ((int(f) & 0x7) << 12) | (int(bool(valid)) << 15)


def delay_fields(word):
    return to_signed_int(word & 0xFFF, 12), (word >> 12) & 0x7, (word >> 15) & 1


def new_chain_state(cfg, chain_regs_table):
    st = {
        "val": {off: r["reset"] for off, r in chain_regs_table.items()
                if r["kind"] == RW},
        "banks": [[bank_words() for _ in range(2)] for _ in range(NSB)],
        "sel": [0] * NSB,
        "active": dict(default_fwd_settings(), cfr=default_cfr_settings()),
        "n0": [0, 0],
        "commit_req": None,
        "flips": [],
        "regimes": [dict(default_fwd_settings(), b=0, n0=[0, 0])],
        "coef_tl": [[(0, [0] * NCOEF, [0] * NCOEF, 0)] for _ in range(NSB)],
        "windows": [],
        "cfr_windows": [],
        "cfr_regimes": [(0, default_cfr_settings())],
        "events": [],
        "clears": [],
        "holds": [],
        "last_b0": None,
        "last_b0_before": None,
        "commit_log": [],
        "adapt_written": False,
        "counter_clear": {0x020: None, 0x024: None, 0x028: None},
    }
    return st


class RegisterFile:
    """Replays APB accesses against the register rules in cycle order.

    beat_cycles[c] gives, for the current epoch of chain c, the cycle in which
    each beat was entered; it decides when commits and flips are applied.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.greg = global_regs(cfg)
        self.creg = chain_regs(cfg)
        self.beat_cycles = [np.zeros(0, dtype=np.int64) for _ in range(cfg["n_chain"])]
        self.reset()

    def reset(self):
        self.gval = {off: r["reset"] for off, r in self.greg.items() if r["kind"] == RW}
        self.frame_committed = False
        self.chains = [new_chain_state(self.cfg, self.creg) for _ in range(self.cfg["n_chain"])]

    # BOUNDARY RULE

    def boundary_after(self, c, t):
        """First even beat entered in a cycle after t, or None."""
        cyc = self.beat_cycles[c]
        b = int(np.searchsorted(cyc, t, side="right"))
        b += b & 1
        return b if b < cyc.size else None

    def beat_cycle(self, c, b):
        cyc = self.beat_cycles[c]
        return int(cyc[b]) if b is not None and b < cyc.size else None

    # EVENT APPLICATION

    def advance(self, t):
        """Apply every commit and flip of every chain whose application cycle is <= t."""
        for c, st in enumerate(self.chains):
            while True:
                ev = self.next_event(c)
                if ev is None or ev[0] > t:
                    break
                if ev[1] == "commit":
                    self.apply_commit(c, ev[2])
                else:
                    self.apply_flip(c, ev[2])

    def next_event(self, c):
        st = self.chains[c]
        best = None
        if st["commit_req"] is not None:
            b0 = self.commit_boundary(c)
            if b0 is not None:
                best = (self.beat_cycle(c, b0), 0, "commit", b0)
        for f in st["flips"]:
            if f["applied"]:
                continue
            if f["b0"] is None:
                f["b0"] = self.boundary_after(c, f["t"])
            if f["b0"] is None:
                continue
            key = (self.beat_cycle(c, f["b0"]), 1, "flip", f)
            if best is None or key[:2] < best[:2]:
                best = key
        if best is None:
            return None
        return best[0], best[2], best[3]

    def commit_boundary(self, c):
        """Application beat of the pending commit, which waits for the previous set with the CFR."""
        st = self.chains[c]
        after = st["commit_req"]
        wait = rule_commit_wait_beats(self.cfg["cfr_en"])
        if wait is not None and st["last_b0"] is not None:
            reach = self.beat_cycle(c, st["last_b0"] + wait)
            if reach is None:
                return None
            after = max(after, reach)
        return self.boundary_after(c, after)

    def reconfigured_pairs(self, new, old):
        pairs = []
        for pair in range(2):
            sbs = (2 * pair, 2 * pair + 1)
            if (new["freq"][pair] != old["freq"][pair]
                    or any(new["xtap"][sb] != old["xtap"][sb] for sb in sbs)
                    or any(new["itap"][sb] != old["itap"][sb] for sb in sbs)):
                pairs.append(pair)
        return pairs

    def open_holds(self, c, t):
        """FLIP_PEND of a pair rises in the cycle after the access that makes the pending commit a
        reconfiguration of it, and stays high until the clear."""
        st = self.chains[c]
        if st["commit_req"] is None:
            return
        for pair in self.reconfigured_pairs(self.settings_from_shadow(c), st["active"]):
            for sb in (2 * pair, 2 * pair + 1):
                if any(h["sb"] == sb and h["pending"] for h in st["holds"]):
                    continue
                old = [list(w) for w in st["banks"][sb]]
                for h in st["holds"]:
                    if h["sb"] == sb and h["start"] <= t + 1 <= h["end"]:
                        old = [[w if (k, i) in h["written"] else h["old"][k][i] for i, w in enumerate(words)]
                               for k, words in enumerate(old)]
                st["holds"].append(dict(sb=sb, start=t + 1, end=float("inf"), old=old, written=set(),
                                        pending=True, request=t))

    def settings_from_shadow(self, c):
        v = self.chains[c]["val"]
        s = default_fwd_settings()
        s["bypass"] = v[0x040] & 1
        s["freq"] = [v[0x044], v[0x048] if self.cfg["fifth_en"] else 0]
        for sb in range(NSB):
            for i in range(XTAPS):
                if sb >= 2 and not self.cfg["fifth_en"]:
                    continue
                s["xtap"][sb][i] = signed16(v[xtap_offset(sb, i)])
                s["itap"][sb][i] = signed16(v[itap_offset(sb, i)])
        s["cfr"] = self.cfr_from_shadow(c)
        return s

    def cfr_from_shadow(self, c):
        """CFR settings as a dict of plain values; the reset state bypasses both stages."""
        v = self.chains[c]["val"]
        pulses = [[v[0x900 + 256 * t + 4 * i] for i in range(CFR_TAPS)] for t in range(2)]
        return {"ctrl": v[0x800] & 0x3,
                "thresh": [v[0x804], v[0x808]],
                "pulse_I": [[signed16(w & 0xFFFF) for w in p] for p in pulses],
                "pulse_Q": [[signed16(w >> 16) for w in p] for p in pulses]}

    def apply_commit(self, c, b0):
        st = self.chains[c]
        cyc = self.beat_cycle(c, b0)
        st["commit_req"] = None
        st["last_b0_before"] = st["last_b0"]
        st["last_b0"] = b0
        new = self.settings_from_shadow(c)
        old = st["active"]
        # a pending commit that was a reconfiguration of a pair in any cycle stays one
        closed = {PAIR_OF_SB[h["sb"]] for h in st["holds"] if h["pending"]}
        reconf = sorted(set(self.reconfigured_pairs(new, old)) | closed)
        changed = new != old
        if new.get("cfr") != old.get("cfr", default_cfr_settings()):
            st["cfr_windows"].append(b0)
            st["cfr_regimes"].append((b0, new["cfr"]))
        n0 = list(st["n0"])
        for pair in range(2):
            if new["freq"][pair] != old["freq"][pair]:
                n0[pair] = 2 * b0
        st["n0"] = n0
        st["active"] = new
        st["events"].append((cyc, "commit", b0, tuple(reconf), changed))
        if changed or reconf:
            st["windows"].append(b0)
        if changed:
            regime = dict(new, b=b0, n0=n0)
            if st["regimes"][-1]["b"] == b0:
                st["regimes"][-1] = regime
            else:
                st["regimes"].append(regime)
        # With the CFR the banks are cleared at the entry of b0 + 36, so reads see the old words until then.
        # Without it the clear is seen from the cycle after the application.
        hold = reconfig_pend_last_beat(self.cfg["cfr_en"])
        end = cyc if hold is None else self.beat_cycle(c, b0 + hold)
        end = float("inf") if end is None else end
        for h in st["holds"]:
            if h["pending"]:
                h["pending"] = False
                h["app"] = cyc
                h["end"] = end
        if hold is None:
            # without the CFR the clear also ends the window of an earlier flip of the pair
            for f in st["flips"]:
                if f["applied"]:
                    for sb in f["end"]:
                        if PAIR_OF_SB[sb] in reconf and f["end"][sb] > cyc:
                            f["end"][sb] = cyc
        req = st.pop("req_first", None)
        st["commit_log"].append(dict(req=req, b0=b0, prev=st["last_b0_before"], cycle=cyc, reconf=tuple(reconf),
                                     waited=req is not None and self.boundary_after(c, req) != b0,
                                     cancelled=[sb for f in st["flips"] if not f["applied"] and f["b0"] == b0
                                                for sb in f["sbs"] if PAIR_OF_SB[sb] in reconf]))
        for pair in reconf:
            for sb in (2 * pair, 2 * pair + 1):
                st["banks"][sb] = [bank_words() for _ in range(2)]
                st["sel"][sb] = rule_select_after_reconfig(st["sel"][sb])
                self.set_coef(c, sb, b0 // 2, [0] * NCOEF, [0] * NCOEF, 0)
                st["clears"].append(cyc)
                for f in st["flips"]:
                    if not f["applied"] and f["b0"] == b0 and sb in f["sbs"]:
                        f["sbs"] = [x for x in f["sbs"] if x != sb]

    def apply_flip(self, c, f):
        st = self.chains[c]
        f["applied"] = True
        f["apply_cycle"] = self.beat_cycle(c, f["b0"])
        end = self.beat_cycle(c, f["b0"] + flip_pend_last_beat(self.cfg["cfr_en"]))
        end = float("inf") if end is None else end
        for sb in f["sbs_req"]:
            if sb in f["sbs"]:
                f["end"][sb] = end
            else:
                f["end"][sb] = rule_cancelled_flip_pend_end(f["apply_cycle"], end)
        for sb in f["sbs"]:
            st["sel"][sb] ^= 1
            ci, cq, e = coef_split(st["banks"][sb][st["sel"][sb]])
            self.set_coef(c, sb, f["b0"] // 2, ci, cq, e)
        st["events"].append((f["apply_cycle"], "flip", f["b0"], tuple(f["sbs"]), True))

    def set_coef(self, c, sb, m0, ci, cq, e=0):
        tl = self.chains[c]["coef_tl"][sb]
        if tl[-1][0] == m0:
            tl[-1] = (m0, ci, cq, e)
        else:
            tl.append((m0, ci, cq, e))

    # FLIP_PEND

    def flip_pend(self, c, t, sb=None, holds=True):
        """FLIP_PEND at cycle t: high from request + 1 through the entry cycle of the last beat held."""
        if holds and any(h["start"] <= t <= h["end"] for h in self.chains[c]["holds"]
                         if sb is None or h["sb"] == sb):
            return True
        for f in self.chains[c]["flips"]:
            for s in f["sbs_req"]:
                if sb is not None and s != sb:
                    continue
                if f["t"] < t and (not f["applied"] or t <= f["end"][s]):
                    return True
        return False

    def flip_edges(self, c, sb):
        """Cycles in which FLIP_PEND or BANK_SEL of the sub-band may change."""
        edges = []
        for f in self.chains[c]["flips"]:
            if sb not in f["sbs_req"]:
                continue
            edges.append(f["t"] + 1)
            if f["applied"]:
                edges += [f["apply_cycle"], f["end"][sb] + 1]
            else:
                b0 = f["b0"] if f["b0"] is not None else self.boundary_after(c, f["t"])
                ac = self.beat_cycle(c, b0)
                edges.append(float("inf") if ac is None else ac)
        return edges

    def hold_edges(self, c, sb):
        return [e for h in self.chains[c]["holds"] if h["sb"] == sb for e in (h["start"], h["end"] + 1)]

    def bank_sel_uncertain(self, c, t, sb):
        """BANK_SEL is left unchecked from the request through the end of FLIP_PEND."""
        if self.flip_pend(c, t, sb, holds=False):
            return True
        return any(t - READ_SETTLE <= e <= t + 1 for e in self.flip_edges(c, sb))

    # DECODE

    def decode(self, addr):
        addr = rule_unaligned_address(addr) & 0xFFFF
        win = addr >> 12
        off = addr & 0xFFF
        if win == 0:
            r = self.greg.get(off)
            return (None, off, r, "unmapped") if r is None else (None, off, r, None)
        c = win - 1
        if c >= self.cfg["n_chain"]:
            return c, off, None, "chain >= N_CHAIN"
        r = self.creg.get(off)
        if r is None:
            return c, off, None, "unmapped"
        if r["fifth"] and not self.cfg["fifth_en"]:
            return c, off, r, "fifth-order register, FIFTH_EN = 0"
        if r["cfr"] and not self.cfg["cfr_en"]:
            return c, off, r, "CFR register, CFR_EN = 0"
        return c, off, r, None

    # WRITE

    def write(self, t, addr, data, strb):
        """Returns (expected pslverr or None when unknown, reason)."""
        c, off, r, why = self.decode(addr)
        if why:
            return 1, why
        kind = r["kind"]
        if kind == RO:
            return 1, "read-only"
        if c is None:
            return self.write_global(t, off, r, data, strb)
        st = self.chains[c]
        if kind == "COEF":
            sb, k, i = r["coef"]
            if strb != 0xF:
                return 1, "COEF partial strobe"
            if st["adapt_written"]:
                return None, "ADAPT_ACTIVE unknown"
            if self.flip_pend(c, t):
                return 1, "COEF while FLIP_PEND"
            if k == st["sel"][sb]:
                return 1, "COEF to active bank"
            st["banks"][sb][k][i] = data & r["mask"]
            for h in st["holds"]:
                if h["sb"] == sb and t < h["start"]:
                    h["written"].add((k, i))
            return 0, "COEF accepted"
        if off == 0x00C:
            if st["adapt_written"]:
                return None, "ADAPT_ACTIVE unknown"
            if self.flip_pend(c, t) and (strb & 1 or rule_swap_without_lane0_checks_pending()):
                return 1, "SWAP while FLIP_PEND"
            if strb & 1 and any((data >> sb) & 1 and not rule_swap_absent_subband(sb, self.cfg["fifth_en"])
                                for sb in range(NSB)):
                return 1, "SWAP names an absent sub-band"
            if strb & 1:
                sbs = [sb for sb in range(NSB) if (data >> sb) & 1]
                if sbs:
                    st["flips"].append({"t": t, "sbs": list(sbs), "sbs_req": list(sbs), "b0": None,
                                        "applied": False, "apply_cycle": None, "end": {}})
            return 0, "SWAP accepted"
        if off == 0x004:
            if strb & 1 and data & 1:
                if st["commit_req"] is None:
                    st["commit_req"] = t
                    st["req_first"] = t
                self.open_holds(c, t)
            return 0, "COMMIT"
        if kind == WO or kind == W1C:
            return 0, r["name"]
        if kind == RC:
            if rule_counter_write_clears(strb):
                st["counter_clear"][off] = t
            return 0, r["name"]
        old = st["val"][off]
        new = rule_range_value(old, data, strb, r["mask"])
        if r["lo"] is not None and not (r["lo"] <= new <= r["hi"]):
            return 1, f"{r['name']} out of range"
        if off == 0x000 and new & 1:
            st["adapt_written"] = True
        st["val"][off] = new
        if r["fwd"]:
            self.open_holds(c, t)
        return 0, r["name"]

    def write_global(self, t, off, r, data, strb):
        if r["kind"] == WO:
            if strb & 1 and data & 1:
                self.frame_committed = True
            return 0, r["name"]
        old = self.gval[off]
        new = rule_range_value(old, data, strb, r["mask"])
        if r["lo"] is not None and not (r["lo"] <= new <= r["hi"]):
            return 1, f"{r['name']} out of range"
        self.gval[off] = new
        return 0, r["name"]

    # READ

    def read(self, t, addr):
        """Returns dict(err, value, mask, range, reason); err None when unknown."""
        c, off, r, why = self.decode(addr)
        if why:
            return dict(err=1, value=0, mask=0, reason=why)
        kind = r["kind"]
        out = dict(err=0, value=0, mask=MASK32, reason=r["name"])
        if kind in (WO,):
            out["err"], out["value"] = rule_read_of_write_only()
            return out
        if c is None:
            if kind == RW:
                out["value"] = self.gval[off]
            elif off in (0x000, 0x004):
                out["value"] = r["reset"]
            elif off == 0x018:
                out["mask"] = 0 if self.frame_committed or self.any_adapt() else 0x000F0001
            elif off in (0x01C, 0x020):
                out["mask"] = 0 if self.any_adapt() else MASK32
            return out
        st = self.chains[c]
        if kind == RW:
            out["value"] = st["val"][off]
            return out
        if kind == "COEF":
            sb, k, i = r["coef"]
            out["value"] = st["banks"][sb][k][i]
            for h in st["holds"]:
                if h["sb"] == sb and h["start"] <= t <= h["end"] and (k, i) not in h["written"]:
                    out["value"] = h["old"][k][i]
            if st["adapt_written"] or self.near_clear(c, t):
                out["mask"] = 0
            return out
        if off == 0x008:
            return self.read_status(c, t, out)
        if kind == RC:
            out["mask"] = 0
            out["counter"] = off
            return out
        if kind == W1C or kind == RO:
            out["mask"] = 0 if st["adapt_written"] else MASK32
            return out
        return out

    def any_adapt(self):
        return any(st["adapt_written"] for st in self.chains)

    def near_clear(self, c, t):
        st = self.chains[c]
        edges = list(st["clears"]) + [h["end"] + 1 for h in st["holds"]]
        if st["commit_req"] is not None:
            b0 = self.commit_boundary(c)
            edges.append(self.beat_cycle(c, b0) if b0 is not None else float("inf"))
        return any(t - READ_SETTLE <= e <= t + 1 for e in edges)

    def read_status(self, c, t, out):
        st = self.chains[c]
        value = 0
        mask = MASK32
        edges = [e[0] for e in st["events"] if e[1] == "commit"]
        if st["commit_req"] is not None:
            value |= 1
            edges.append(st["commit_req"] + 1)
            b0 = self.commit_boundary(c)
            edges.append(float("inf") if b0 is None else self.beat_cycle(c, b0))
        if any(t - READ_SETTLE <= e <= t + 1 for e in edges):
            mask &= ~0x1
        if st["adapt_written"]:
            mask &= ~0x2
        for sb in range(NSB):
            if any(t - READ_SETTLE <= e <= t + 1 for e in self.flip_edges(c, sb) + self.hold_edges(c, sb)):
                mask &= ~(1 << (4 + sb))
            value |= int(self.flip_pend(c, t, sb)) << (4 + sb)
            if self.bank_sel_uncertain(c, t, sb):
                mask &= ~(1 << (8 + sb))
            value |= st["sel"][sb] << (8 + sb)
        out["value"] = value
        out["mask"] = mask
        return out
