import json
import math
import os
import sys

import numpy as np
from scipy.signal import firwin

import fuj_model as fm
import fuj_model_align as fa
import fuj_model_cfr as fc

FS = 921.6e6

# FILTER LENGTHS AND LATENCY OF THE SPECIFICATION
SPEC_TAPS = 32          # extractor and interpolator
SPEC_RTAPS = 96         # region filter
SPEC_LATENCY = {0: 44, 1: 80}


def firwin_taps(cutoff, gain, frac_bits):
    from scipy.signal import firwin
    h = firwin(SPEC_TAPS, cutoff) * gain
    return [int(v) for v in np.round(h[:SPEC_TAPS // 2] * (1 << frac_bits))]


def freq_word(hz):
    return int(round(hz / FS * 2 ** 32)) & fm.MASK32


def settings(freq3, freq5, xtap, itap, bypass=0):
    s = fm.default_fwd_settings()
    s["freq"] = [freq3, freq5]
    s["xtap"] = [list(t) for t in xtap]
    s["itap"] = [list(t) for t in itap]
    s["bypass"] = bypass
    return [dict(s, b=0, n0=[0, 0])]


def coef_tl(sets):
    return [[(0,) + tuple(list(v) for v in st[:2]) + tuple(st[2:])] for st in sets]


def half_away(v):
    return int(math.copysign(math.floor(abs(v) + 0.5), v))


# ---------------------------------------------------------------------------
# SCALAR PYTHON-INT REFERENCE OF THE FORWARD PATH
# ---------------------------------------------------------------------------


def ref_rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def ref_sat(v, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, v))


def ref_forward(x, freq, xtap, itap, coefs, fifth_en, bypass=0):
    """Sample loop over Python ints; sin/cos from the full-circle formula."""
    N = len(x)
    b = [[], [], []]
    for xi, xq in x:
        u = min(max(ref_rnd(xi * xi + xq * xq, 16), 0), 32767)
        u2 = min(max(ref_rnd(u * u, 12), 0), 32767)
        b1 = (ref_sat(ref_rnd(u * xi, 12), 16), ref_sat(ref_rnd(u * xq, 12), 16))
        b[0].append(b1)
        b[1].append((ref_sat(ref_rnd(u2 * xi, 12), 16), ref_sat(ref_rnd(u2 * xq, 12), 16)))
        b[2].append((ref_sat(ref_rnd(u2 * b1[0], 12), 16), ref_sat(ref_rnd(u2 * b1[1], 12), 16)))
    out = []
    corr = [[0, 0] for _ in range(N)]
    for pair in range(2 if fifth_en else 1):
        sc = []
        for n in range(N):
            k = ((n * freq[pair]) % 2 ** 32) >> 20
            ang = 2 * math.pi * (k + 0.5) / 4096
            sc.append((half_away(32767 * math.sin(ang)), half_away(32767 * math.cos(ang))))
        w = {}
        for sb in (2 * pair, 2 * pair + 1):
            upper = sb & 1
            h = list(xtap[sb]) + list(xtap[sb])[::-1]
            g = list(itap[sb]) + list(itap[sb])[::-1]
            y = [[], [], []]
            for k in range(3):
                v = []
                for n in range(N):
                    bi, bq = b[k][n]
                    s, c = sc[n]
                    if upper:
                        v.append((ref_sat(ref_rnd(bi * c + bq * s, 15), 16),
                                  ref_sat(ref_rnd(bq * c - bi * s, 15), 16)))
                    else:
                        v.append((ref_sat(ref_rnd(bi * c - bq * s, 15), 16),
                                  ref_sat(ref_rnd(bq * c + bi * s, 15), 16)))
                m = 0
                while 4 * m + 3 - (len(h) - 1) < N:
                    ai = aq = 0
                    for i in range(len(h)):
                        n = 4 * m + 3 - i
                        if 0 <= n < N:
                            ai += h[i] * v[n][0]
                            aq += h[i] * v[n][1]
                    y[k].append((ref_sat(ref_rnd(ai, 15), 16), ref_sat(ref_rnd(aq, 15), 16)))
                    m += 1
            ci, cq = coefs[sb][:2]
            E = coefs[sb][2] if len(coefs[sb]) > 2 else 0
            z = []
            for m in range(len(y[0])):
                pi = pq = 0
                for k in range(3):
                    for d in range(4):
                        if m - d < 0:
                            continue
                        yi, yq = y[k][m - d]
                        i = 4 * k + d
                        pi += ci[i] * yi - cq[i] * yq
                        pq += ci[i] * yq + cq[i] * yi
                z.append((0, 0) if bypass else (ref_sat(ref_rnd(pi, 14 + E), 16),
                                                ref_sat(ref_rnd(pq, 14 + E), 16)))
            ws = []
            for n in range(N):
                ai = aq = 0
                for i in range(len(g)):
                    j = n + len(g) - i
                    if j >= 4 and (j - 4) % 4 == 0 and (j - 4) // 4 < len(z):
                        ai += g[i] * z[(j - 4) // 4][0]
                        aq += g[i] * z[(j - 4) // 4][1]
                ws.append((ref_sat(ref_rnd(ai, 14), 16), ref_sat(ref_rnd(aq, 14), 16)))
            w[upper] = ws
        for n in range(N):
            s, c = sc[n]
            AI = w[1][n][0] + w[0][n][0]
            AQ = w[1][n][1] + w[0][n][1]
            BI = w[1][n][0] - w[0][n][0]
            BQ = w[1][n][1] - w[0][n][1]
            corr[n][0] += AI * c - BQ * s
            corr[n][1] += AQ * c + BI * s
    for n in range(N):
        vi = ref_rnd((x[n][0] << 15) + corr[n][0], 15)
        vq = ref_rnd((x[n][1] << 15) + corr[n][1], 15)
        out.append((ref_sat(vi, 16), ref_sat(vq, 16), vi != ref_sat(vi, 16) or vq != ref_sat(vq, 16)))
    return out


# ---------------------------------------------------------------------------
# CHECKS
# ---------------------------------------------------------------------------


def test_qwave_table():
    k = np.arange(4096)
    phase = k << 20
    s, c = fm.nco_sincos(phase)
    ang = 2 * np.pi * (k + 0.5) / 4096
    s_ref = np.array([half_away(32767 * math.sin(a)) for a in ang])
    c_ref = np.array([half_away(32767 * math.cos(a)) for a in ang])
    assert np.array_equal(s, s_ref), "sine table"
    assert np.array_equal(c, c_ref), "cosine table"
    assert np.max(np.abs(s - 32767 * np.sin(ang))) <= 0.5
    assert np.max(np.abs(c - 32767 * np.cos(ang))) <= 0.5
    # phase index is the truncated top 12 bits
    s2, c2 = fm.nco_sincos(np.array([(5 << 20) | 0xFFFFF]))
    assert s2[0] == s[5] and c2[0] == c[5]


def realistic_settings(rng, fifth_en=1):
    xt = [firwin_taps(0.11 + 0.01 * sb, 1.0, 15) for sb in range(4)]
    it = [firwin_taps(0.11 + 0.01 * sb, 4.0, 14) for sb in range(4)]
    return freq_word(150e6), freq_word(250e6), xt, it


def test_zero_coefficients_pass_through():
    rng = np.random.default_rng(2)
    f3, f5, xt, it = realistic_settings(rng)
    N = 4096
    xI = rng.integers(-20000, 20000, N)
    xQ = rng.integers(-20000, 20000, N)
    for fifth in (0, 1):
        yI, yQ, flag = fm.forward(xI, xQ, settings(f3, f5, xt, it), None, fifth)
        assert np.array_equal(yI, xI) and np.array_equal(yQ, xQ), "zero coefficients change x"
        assert not flag.any()


def tone(N, hz, amp):
    n = np.arange(N)
    ph = 2 * np.pi * hz / FS * n
    return (np.round(amp * 32767 * np.cos(ph)).astype(np.int64),
            np.round(amp * 32767 * np.sin(ph)).astype(np.int64))


def amp_response(taps_half, frac_bits, hz):
    h = np.array(list(taps_half) + list(taps_half)[::-1], dtype=np.float64) / (1 << frac_bits)
    w = 2 * np.pi * hz / FS
    # symmetric filter: H(w) = e^(-j (K - 1) w / 2) A(w) with A real
    return float(np.sum(h * np.cos(w * (np.arange(h.size) - (h.size - 1) / 2))))


def test_tone_extractor_gain():
    rng = np.random.default_rng(3)
    f3, f5, xt, it = realistic_settings(rng)
    N = 8192
    amp = 0.4
    xI, xQ = tone(N, f3 / 2 ** 32 * FS, amp)
    _, _, _, internals = fm.forward(xI, xQ, settings(f3, f5, xt, it), None, 1, return_internals=True)
    b1 = internals["b"][0]
    b1_amp = np.mean(np.hypot(b1[0][100:-100], b1[1][100:-100]))
    assert abs(b1_amp / 32767 - 4 * amp ** 3) < 0.01
    yU = internals["y"][fm.SB_U3][0]
    yL = internals["y"][fm.SB_L3][0]
    mU = np.hypot(yU[0][20:-20], yU[1][20:-20])
    mL = np.hypot(yL[0][20:-20], yL[1][20:-20])
    expect = b1_amp * amp_response(xt[fm.SB_U3], 15, 0.0)
    assert abs(np.mean(mU) / expect - 1) < 0.01, (np.mean(mU), expect)
    assert np.std(mU) / expect < 0.01
    assert np.mean(mL) < 0.1 * expect, "tone at U3 leaks into L3"


def test_unit_coefficient_correction():
    rng = np.random.default_rng(4)
    f3, f5, xt, it = realistic_settings(rng)
    N = 8192
    amp = 0.45
    for sb, offset in ((fm.SB_U3, 10e6), (fm.SB_U3, -12e6), (fm.SB_L3, 8e6), (fm.SB_L3, -10e6)):
        centre = f3 / 2 ** 32 * FS * (1 if sb == fm.SB_U3 else -1)
        xI, xQ = tone(N, centre + offset, amp)
        sets = [([0] * 12, [0] * 12) for _ in range(4)]
        sets[sb] = ([1 << 14] + [0] * 11, [0] * 12)
        yI, yQ, flag, internals = fm.forward(xI, xQ, settings(f3, f5, xt, it), coef_tl(sets), 1,
                                             return_internals=True)
        assert not flag.any()
        corr = (yI - xI) + 1j * (yQ - xQ)
        b1 = internals["b"][0][0] + 1j * internals["b"][0][1]
        gain = amp_response(xt[sb], 15, offset) * amp_response(it[sb], 14, offset) / 4
        ref = b1 * gain
        sl = slice(200, N - 200)
        err = np.sqrt(np.mean(np.abs(corr[sl] - ref[sl]) ** 2)) / np.sqrt(np.mean(np.abs(ref[sl]) ** 2))
        assert err < 0.03, (fm.SB_NAMES[sb], offset, err)
    # fifth-order pair through b2 and coefficient index 4
    sb = fm.SB_U5
    xI, xQ = tone(N, f5 / 2 ** 32 * FS + 5e6, amp)
    sets = [([0] * 12, [0] * 12) for _ in range(4)]
    sets[sb] = ([0] * 4 + [1 << 14] + [0] * 7, [0] * 12)
    yI, yQ, flag, internals = fm.forward(xI, xQ, settings(f3, f5, xt, it), coef_tl(sets), 1,
                                         return_internals=True)
    corr = (yI - xI) + 1j * (yQ - xQ)
    b2 = internals["b"][1][0] + 1j * internals["b"][1][1]
    ref = b2 * amp_response(xt[sb], 15, 5e6) * amp_response(it[sb], 14, 5e6) / 4
    sl = slice(200, N - 200)
    err = np.sqrt(np.mean(np.abs(corr[sl] - ref[sl]) ** 2)) / np.sqrt(np.mean(np.abs(ref[sl]) ** 2))
    assert err < 0.03, ("U5", err)
    # a one-sample misplacement would show as a large error
    shifted = np.roll(ref, 1)
    err_shift = np.sqrt(np.mean(np.abs(corr[sl] - shifted[sl]) ** 2)) / np.sqrt(np.mean(np.abs(ref[sl]) ** 2))
    assert err_shift > 0.5


def test_against_scalar_reference():
    rng = np.random.default_rng(5)
    N = 240
    cases = []
    # extreme: full-scale corners, full-range taps and coefficients
    ext = rng.choice([-32768, 32767, -32767, 0, 16384], size=(N, 2))
    cases.append((ext, [int(v) for v in rng.integers(0, 2 ** 32, 2)],
                  rng.integers(-32768, 32768, (4, SPEC_TAPS // 2)),
                  rng.integers(-32768, 32768, (4, SPEC_TAPS // 2)),
                  rng.integers(-32768, 32768, (4, 2, 12))))
    # moderate: realistic values
    f3, f5, xt, it = realistic_settings(rng)
    mod = rng.integers(-12000, 12000, size=(N, 2))
    cases.append((mod, [f3, f5], np.array(xt), np.array(it), rng.integers(-8192, 8192, (4, 2, 12))))
    # coefficient shifts: one sub-band at each end of the range
    cases.append((mod, [f3, f5], np.array(xt), np.array(it), rng.integers(-32768, 32768, (4, 2, 12)),
                  [0, 15, 3, 9]))
    for x, freq, xt, it, cf, *shift in cases:
        exps = shift[0] if shift else [0] * 4
        for fifth in (0, 1):
            for bypass in (0, 1):
                coefs = [(list(map(int, cf[sb][0])), list(map(int, cf[sb][1])), exps[sb]) for sb in range(4)]
                ref = ref_forward([(int(a), int(b)) for a, b in x], freq, xt.tolist(), it.tolist(),
                                  coefs, fifth, bypass)
                regimes = settings(freq[0], freq[1], xt.tolist(), it.tolist(), bypass)
                yI, yQ, flag = fm.forward(x[:, 0], x[:, 1], regimes, coef_tl(coefs), fifth)
                assert [int(v) for v in yI] == [r[0] for r in ref], "I differs from scalar reference"
                assert [int(v) for v in yQ] == [r[1] for r in ref], "Q differs from scalar reference"
                assert [bool(v) for v in flag] == [r[2] for r in ref], "saturation flags differ"
    # saturation really happens in the extreme case
    assert any(r[2] for r in ref_forward([(int(a), int(b)) for a, b in cases[0][0]], cases[0][1],
                                         cases[0][2].tolist(), cases[0][3].tolist(),
                                         [(list(map(int, cases[0][4][sb][0])), list(map(int, cases[0][4][sb][1])))
                                          for sb in range(4)], 1))


def float_rnd_sat(acc, s):
    """rnd and sat of an exact sum held in a double, written with floor."""
    return np.clip(np.floor(acc / 2.0 ** s + 0.5), -32768, 32767).astype(np.int64)


def test_spec_constants():
    assert fm.NTAPS == SPEC_TAPS and fm.XTAPS == SPEC_TAPS // 2 and fm.RTAPS == SPEC_RTAPS // 2
    for cfr, lat in SPEC_LATENCY.items():
        assert fm.forward_latency(cfr) == lat
    assert fm.forward_latency(1) - fm.forward_latency(0) == fm.LAT_CFR == 36
    # settings-change windows: correction b0 - 42 .. b0 + 41, CFR b0 - 58 .. b0 + 57,
    # FLIP_PEND through b0 + 16 (b0 + 52 with the CFR), reconfiguration through b0 (b0 + 36)
    assert fm.FWD_WINDOW == 42 and fm.CFR_WINDOW == 58
    assert fm.flip_pend_last_beat(0) == 16 and fm.flip_pend_last_beat(1) == 52
    assert fm.reconfig_pend_last_beat(0) is None and fm.reconfig_pend_last_beat(1) == 36
    regs = fm.chain_regs(dict(n_chain=8, frame_slots=32, cfr_en=1, fifth_en=1, farrow_en=1))
    names = {r["name"]: off for off, r in regs.items()}
    for sb in range(4):
        for i in range(SPEC_TAPS // 2):
            assert names[f"XTAP[{sb}][{i}]"] == 0x100 + 64 * sb + 4 * i
            assert names[f"ITAP[{sb}][{i}]"] == 0x200 + 64 * sb + 4 * i
        assert f"XTAP[{sb}][{SPEC_TAPS // 2}]" not in names
    for pair in range(2):
        for i in range(SPEC_RTAPS // 2):
            assert names[f"RTAP[{pair}][{i}]"] == 0x600 + 192 * pair + 4 * i
    assert max(names[f"RTAP[1][{SPEC_RTAPS // 2 - 1}]"], names["ITAP[3][15]"]) < 0x800
    assert names["ITAP[3][15]"] < min(names["COEF[0][0][0]"], names["RTAP[0][0]"])
    # a tap write reaches the settings of its own sub-band only
    rf = fm.RegisterFile(dict(n_chain=1, frame_slots=32, cfr_en=0, fifth_en=1, farrow_en=1))
    assert rf.write(5, 0x1000 + 0x100 + 64 * 2 + 4 * 15, 0xFFFE, 0xF)[0] == 0
    assert rf.write(6, 0x1000 + 0x200 + 64 * 1 + 4 * 9, 0x1234, 0xF)[0] == 0
    st = rf.settings_from_shadow(0)
    assert st["xtap"][2][15] == -2 and st["itap"][1][9] == 0x1234
    assert sum(map(abs, sum(st["xtap"], []))) == 2 and sum(map(abs, sum(st["itap"], []))) == 0x1234


def test_symmetric_expansion():
    half = list(range(1, SPEC_TAPS // 2 + 1))
    h = fm.sym_taps(half)
    assert h.size == SPEC_TAPS
    assert all(h[i] == h[SPEC_TAPS - 1 - i] for i in range(SPEC_TAPS))
    assert list(h[:SPEC_TAPS // 2]) == half
    rows = fm.sym_taps(np.array([half, [-v for v in half]]))
    assert rows.shape == (2, SPEC_TAPS) and rows[1, SPEC_TAPS - 1] == -1 and rows[1, 0] == -1


def test_decimator_double_precision():
    """The integer decimator against a direct double-precision convolution,
    which is exact here because every sum stays below 2^53."""
    rng = np.random.default_rng(40)
    for trial in range(6):
        n_in = 1200
        full = trial % 2 == 1
        v = rng.choice([-32768, 32767, 0, 1, -1], n_in) if full else rng.integers(-32768, 32768, n_in)
        half = rng.integers(-32768, 32768, SPEC_TAPS // 2)
        h = np.concatenate([half, half[::-1]]).astype(np.float64)
        conv = np.convolve(v.astype(np.float64), h)
        m = np.arange(n_in // 4 - 1)
        want = float_rnd_sat(conv[4 * m + 3], 15)
        got = fm.decimate(v, fm.sym_taps(half), m.size)
        assert np.array_equal(got, want), trial
        if full:
            assert np.any(np.abs(got) == 32768) or np.any(got == 32767)
    # a single nonzero tap picks one input sample: y[m] = v[4m + 3 - i]
    v = rng.integers(-30000, 30000, 400)
    for i in (0, 5, 15):
        half = np.zeros(SPEC_TAPS // 2, dtype=np.int64)
        half[i] = 32767
        got = fm.decimate(v, fm.sym_taps(half), 90)
        m = np.arange(12, 90)
        pair = v[4 * m + 3 - i] + v[4 * m + 3 - (SPEC_TAPS - 1 - i)]
        assert np.array_equal(got[12:], np.clip(np.floor((pair * 32767) / 2 ** 15 + 0.5), -32768, 32767))


def test_interpolator_double_precision():
    rng = np.random.default_rng(41)
    for trial in range(6):
        n_sub = 300
        z = rng.integers(-32768, 32768, n_sub)
        half = rng.integers(-32768, 32768, SPEC_TAPS // 2) if trial % 2 else \
            np.round(firwin(SPEC_TAPS, 0.12)[:SPEC_TAPS // 2] * 2 ** 16).astype(np.int64)
        g = np.concatenate([half, half[::-1]]).astype(np.float64)
        n_out = 4 * n_sub - SPEC_TAPS
        zu = np.zeros(4 * n_sub + 8)
        zu[4 * np.arange(n_sub) + 4] = z
        conv = np.convolve(zu, g)
        # w[n] = sum g[i] zu[n + 32 - i] is the convolution at n + 32
        want = float_rnd_sat(conv[np.arange(n_out) + SPEC_TAPS], 14)
        got = fm.interpolate(z, fm.sym_taps(half), n_out)
        assert np.array_equal(got, want), trial
    # one sub-band sample reaches outputs 4m + 4 - 32 .. 4m + 3 with taps in order
    half = np.arange(1, SPEC_TAPS // 2 + 1) * 100
    z = np.zeros(20, dtype=np.int64)
    z[10] = 1 << 14
    got = fm.interpolate(z, fm.sym_taps(half), 80)
    nz = np.nonzero(got)[0]
    assert nz[0] == 4 * 10 + 4 - SPEC_TAPS and nz[-1] == 4 * 10 + 4 - 1
    assert list(got[nz]) == list(fm.sym_taps(half)[::-1])


def test_region_filter_double_precision():
    rng = np.random.default_rng(42)
    for trial in range(4):
        e = rng.integers(-32768, 32768, 700)
        half = rng.integers(-32768, 32768, SPEC_RTAPS // 2) if trial % 2 else \
            np.round(firwin(SPEC_RTAPS, 0.4)[:SPEC_RTAPS // 2] * 2 ** 15).astype(np.int64)
        h = np.concatenate([half, half[::-1]]).astype(np.float64)
        want = float_rnd_sat(np.convolve(e.astype(np.float64), h)[:e.size], 15)
        assert np.array_equal(fm.region_fir(half, e), want), trial
    # tap i of 0..47 and its mirror 95 - i
    e = np.zeros(200, dtype=np.int64)
    e[10] = 32767
    half = np.zeros(SPEC_RTAPS // 2, dtype=np.int64)
    half[7] = 1 << 14
    y = fm.region_fir(half, e)
    assert list(np.nonzero(y)[0]) == [10 + 7, 10 + SPEC_RTAPS - 1 - 7]


def test_overflow_guards():
    for fn, args in ((fm.check_width, (np.array([32768]), 16)),
                     (fm.check_width, (np.array([-32769]), 16)),
                     (fm.check_sum_bound, (1 << 40, 16, 16))):
        try:
            fn(*args)
        except OverflowError:
            continue
        raise AssertionError("guard did not fire")
    # every static bound used by the forward path fits
    for n, a, b in ((2, 16, 16), (SPEC_TAPS, 16, 16), (SPEC_RTAPS, 16, 16), (2, 17, 16), (5, 17, 16)):
        assert fm.check_sum_bound(n, a, b) < 2 ** 62
    # NCO phase product stays exact for long runs and large words
    n = np.array([2 ** 40 + 3, 5, 2 ** 33])
    f = np.array([0xFFFFFFFF, 0x80000001, 0x12345678])
    ph = fm.nco_phase(n, np.zeros(3, dtype=np.int64), f)
    assert [int(v) for v in ph] == [(int(a) * int(b)) % 2 ** 32 for a, b in zip(n, f)]
    # correlation sums wrap at 48 bits and stay exact
    assert fm.wrap48(2 ** 47) == -(2 ** 47)
    assert fm.wrap48(-(2 ** 47) - 1) == 2 ** 47 - 1
    try:
        fm.forward(np.array([40000, 0]), np.array([0, 0]))
    except OverflowError:
        pass
    else:
        raise AssertionError("17-bit input accepted")


def test_correlation():
    rng = np.random.default_rng(6)
    L = 300
    y = [(rng.integers(-32768, 32768, L), rng.integers(-32768, 32768, L)) for _ in range(3)]
    e = (rng.integers(-32768, 32768, L), rng.integers(-32768, 32768, L))
    for pair in (0, 1):
        acc = fm.correlate(y, e, pair)
        phi = [[complex(int(y[k][0][m - d]), int(y[k][1][m - d])) for m in range(3, L)]
               for k in range(3) for d in range(4)]
        ee = [complex(int(e[0][m]), int(e[1][m])) for m in range(3, L)]

        def csum(a, b):
            re = sum(int(x.real) * int(z.real) + int(x.imag) * int(z.imag) for x, z in zip(a, b))
            im = sum(int(x.real) * int(z.imag) - int(x.imag) * int(z.real) for x, z in zip(a, b))
            return re, im

        for i in range(12):
            for j in range(i, 12):
                idx = i * 12 - i * (i - 1) // 2 + (j - i)
                assert acc[idx] == csum(phi[i], phi[j])
            assert acc[78 + i] == csum(phi[i], ee)
        assert acc[90] == (sum(int(v.real) ** 2 + int(v.imag) ** 2 for v in ee), 0)
        a = phi[0] if pair == 0 else phi[4]
        assert acc[91] == (sum(int(v.real) ** 2 + int(v.imag) ** 2 for v in a), 0)
        assert len({fm.acc_index(i, j) for i in range(12) for j in range(i, 12)}) == 78
    word = fm.acc_word((-1, 1))
    assert word == (1 << 48) | ((1 << 48) - 1)


def test_solver():
    rng = np.random.default_rng(7)
    for cond in (1.0, 1e2, 1e4):
        R, p, delta = fm.make_system(rng, cond)
        res = fm.solve_update(R, p, [0] * 12, [0] * 12, 0, 0x8000, 0xFFFFFFFF)
        assert res["outcome"] == fm.OUT_UPDATE
        cI, cQ = res["c_new"]
        c = (cI + 1j * cQ) / 2 ** 14
        assert fm.relative_error(res["c_new_real"], -delta) < 1e-9
        assert fm.relative_error(c, -delta) < 2 ** -12
    # damped update from a non-zero c_old with regularization
    R, p, delta = fm.make_system(rng, 10.0)
    c_old = (rng.integers(-4000, 4000, 12), rng.integers(-4000, 4000, 12))
    lam = 0x100
    res = fm.solve_update(R, p, c_old[0], c_old[1], lam, 0x4000, 0xFFFFFFFF)
    A = R + lam * 2 ** -20 * np.real(np.trace(R)) / 12 * np.eye(12)
    expect = (c_old[0] + 1j * c_old[1]) / 2 ** 14 - 0.5 * np.linalg.solve(A, p)
    assert fm.relative_error(res["c_new_real"], expect) < 1e-9
    # faults
    assert fm.solve_update(np.zeros((12, 12)), np.zeros(12), [0] * 12, [0] * 12, 0, 0x4000, 0)["outcome"] \
        == fm.OUT_SOLVE_FAIL
    R, p, delta = fm.make_system(rng, 10.0)
    assert fm.solve_update(R, p, [0] * 12, [0] * 12, 0, 0x8000, 0)["outcome"] == fm.OUT_NORM_FAIL
    # exact norm threshold: one coefficient of 1.0 is 2^28 against bound 2^24
    assert not fm.norm_exceeded([1 << 14] + [0] * 11, [0] * 12, 1 << 24)
    assert fm.norm_exceeded([(1 << 14) + 1] + [0] * 11, [0] * 12, 1 << 24)
    # a mantissa of 2^14 at E = 3 is 0.125, so the bound scales by 2^-6
    assert not fm.norm_exceeded([1 << 14] + [0] * 11, [0] * 12, 1 << 18, exp=3)
    assert fm.norm_exceeded([1 << 14] + [0] * 11, [0] * 12, (1 << 18) - 1, exp=3)
    # accumulator to system round trip
    acc = [(0, 0)] * 92
    acc = list(acc)
    acc[fm.acc_index(0, 1)] = (5, -3)
    R2, _ = fm.acc_to_system(acc)
    assert R2[1, 0] == np.conj(R2[0, 1]) and R2[0, 1] == complex(5, -3) * 2 ** -30


def test_coef_shift():
    # the largest shift that keeps every rounded component in 16 bits
    assert fm.coef_shift(np.full(12, 1.0 + 0j))[2] == 0
    mI, mQ, E = fm.coef_shift(np.array([0.75] + [0.0] * 11, dtype=complex))
    assert E == 1 and mI[0] == 24576
    mI, mQ, E = fm.coef_shift(np.array([0.0] * 11 + [-1j * 2 ** -14], dtype=complex))
    assert E == 15 and mQ[11] == -32768
    mI, mQ, E = fm.coef_shift(np.array([0.0] * 11 + [1j * 2 ** -14], dtype=complex))
    assert E == 14 and mQ[11] == 16384
    # 0.5 - 2^-17 rounds to 32768 at E = 2, so E = 1
    mI, _, E = fm.coef_shift(np.array([0.5 - 2 ** -17] + [0.0] * 11, dtype=complex))
    assert E == 1 and mI[0] == 16384
    mI, _, E = fm.coef_shift(np.array([0.5 - 2 ** -16] + [0.0] * 11, dtype=complex))
    assert E == 2 and mI[0] == 32767
    # E = 0 saturates
    mI, mQ, E = fm.coef_shift(np.array([3.0, -2.5j] + [0.0] * 10, dtype=complex))
    assert E == 0 and mI[0] == 32767 and mQ[1] == -32768
    assert fm.coef_shift(np.zeros(12, dtype=complex))[2] == 15
    # relative precision is kept for small sets
    rng = np.random.default_rng(8)
    for scale in (1.5, 2 ** -4, 2 ** -9, 2 ** -13):
        c = (rng.standard_normal(12) + 1j * rng.standard_normal(12)) * scale / 3
        mI, mQ, E = fm.coef_shift(c)
        got = fm.coef_value(mI, mQ, E)
        big = max(np.max(np.abs(c.real)), np.max(np.abs(c.imag)))
        err = max(np.max(np.abs((got - c).real)), np.max(np.abs((got - c).imag)))
        assert err <= 2.0 ** -(15 + E) * 1.0001
        if big < 2 ** -1 and E < 15:
            assert max(np.max(np.abs(mI)), np.max(np.abs(mQ))) >= 16384
    # solve_update from a shifted c_old: the update uses C 2^-(14 + E)
    R, p, delta = fm.make_system(rng, 100.0)
    p = p * 2 ** -8
    c_old = (rng.integers(-32768, 32768, 12), rng.integers(-32768, 32768, 12))
    res = fm.solve_update(R, p, c_old[0], c_old[1], 0, 0x8000, 0xFFFFFFFF, c_old_exp=7)
    want = fm.coef_value(c_old[0], c_old[1], 7) - np.linalg.solve(R, p)
    assert fm.relative_error(res["c_new_real"], want) < 1e-9
    mI, mQ = res["mant"]
    assert fm.relative_error(fm.coef_value(mI, mQ, res["exp"]), want) < 2 ** -13
    assert res["exp"] == fm.coef_shift(want)[2]
    # the norm test runs on the written mantissas and shift
    bound = (sum(int(a) ** 2 + int(b) ** 2 for a, b in zip(mI, mQ)) >> (4 + 2 * res["exp"]))
    assert fm.solve_update(R, p, c_old[0], c_old[1], 0, 0x8000, bound + 1, 7)["outcome"] == fm.OUT_UPDATE
    assert fm.solve_update(R, p, c_old[0], c_old[1], 0, 0x8000, bound - 1, 7)["outcome"] == fm.OUT_NORM_FAIL
    # accumulator range faults
    acc = [(0, 0)] * 92
    assert fm.acc_range_fault(acc)
    acc = list(acc)
    acc[0] = (1 << 43, 0)
    assert not fm.acc_range_fault(acc)
    acc[80] = (0, -(1 << 44))
    assert fm.acc_range_fault(acc)


def solver_results(cases, corrupt=None):
    """Result lines of an ideal solver: the double-precision c_new through the
    shift rule. corrupt(name, words) may change the words of one case."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "solver"))
    import solver_check as sc
    lines = []
    for n, c in enumerate(cases):
        if c["kind"] == "abort":
            lines.append(f"ABORT {n} writes 0 stray 0")
            continue
        words = ["00000000"] * 13
        writes = 0
        if c["expect"] == sc.UPDATE:
            exact, _ = sc.expected(c)
            mI, mQ, E = fm.coef_shift(exact)
            w = [((int(b) & 0xFFFF) << 16) | (int(a) & 0xFFFF) for a, b in zip(mI, mQ)] + [E]
            if corrupt:
                w = corrupt(c["name"], w)
            words = [f"{v:08x}" for v in w]
            writes = 13
        lines.append(f"RES {n} {c['expect']} 2100 {writes} 0 0 0 " + " ".join(words))
    lines.append("LATENCY 2100 MISMATCH 0 STRAY 0")
    return "\n".join(lines) + "\n"


def test_solver_checker_plumbing():
    import subprocess
    import tempfile
    here = os.path.dirname(os.path.abspath(__file__))
    sdir = os.path.join(here, "..", "unit", "solver")
    with tempfile.TemporaryDirectory() as d:
        cases_txt, meta, results = (os.path.join(d, f) for f in ("cases.txt", "cases.json", "results.txt"))
        subprocess.run([sys.executable, os.path.join(sdir, "solver_gen.py"), "--seed", "3", "--random", "40",
                        "--out", cases_txt, "--meta", meta], check=True)
        with open(meta) as f:
            cases = json.load(f)
        with open(cases_txt) as f:
            head = f.read().split("\n")
        assert int(head[0]) == len(cases) and len(head[2].split()) == 13

        def check(corrupt=None):
            with open(results, "w") as f:
                f.write(solver_results(cases, corrupt))
            run = subprocess.run([sys.executable, os.path.join(sdir, "solver_check.py"), "--meta", meta,
                                  "--results", results], capture_output=True, text=True)
            return run.returncode, run.stdout

        rc, out = check()
        assert rc == 0 and "worst error of c_new over max" in out, out
        # one mantissa off by 2^-11 of the set, a wrong shift, a norm above the bound
        def far(name, w):
            if name == "rand5":
                w[3] = (w[3] & 0xFFFF0000) | ((w[3] + 40) & 0xFFFF)
            return w
        rc, out = check(far)
        assert rc == 1 and "rand5: relative error" in out, out
        rc, out = check(lambda name, w: w[:12] + [w[12] - 1] if name == "rand7" and w[12] > 0 else w)
        assert rc == 1 and "rand7: shift" in out, out
        rc, out = check(lambda name, w: [v ^ 0x40004000 for v in w[:12]] + [w[12]]
                        if name == "norm_edge_equal" else w)
        assert rc == 1 and "norm_edge_equal" in out, out
        # a result line in the old 12-word format is not parsed
        with open(results, "w") as f:
            f.write("RES 0 0 2100 12 0 0 0 " + " ".join(["00000000"] * 12) + "\n")
        run = subprocess.run([sys.executable, os.path.join(sdir, "solver_check.py"), "--meta", meta,
                              "--results", results], capture_output=True, text=True)
        assert run.returncode == 1 and "unparsed" in run.stdout


def test_register_rules():
    cfg = dict(n_chain=2, frame_slots=32, cfr_en=0, fifth_en=1, farrow_en=1)
    rf = fm.RegisterFile(cfg)
    rf.beat_cycles = [np.arange(10, 1000, dtype=np.int64), np.arange(10, 1000, dtype=np.int64)]
    base = 0x1000
    assert rf.read(1, 0x0000)["value"] == fm.ID_VALUE
    assert rf.read(1, 0x0004)["value"] == 2 | (32 << 4) | (1 << 17) | (1 << 18)
    assert rf.write(2, 0x3000, 0, 0xF)[0] == 1          # chain 2 with N_CHAIN = 2
    assert rf.write(3, base + 0x034, 0, 0xF)[0] == 1    # hole
    assert rf.write(4, base + 0x008, 0, 0xF)[0] == 1    # RO
    assert rf.write(5, base + 0x800, 0, 0xF)[0] == 1    # CFR_EN = 0
    assert rf.write(6, base + 0x400, 1, 0xF)[0] == 1    # bank 0 active
    assert rf.write(7, base + 0x440, 1, 0x7)[0] == 1    # partial strobe
    assert rf.write(8, base + 0x440, 1, 0xF)[0] == 0
    assert rf.write(9, base + 0x430, 1, 0xF)[0] == 1    # shift word of the active bank
    assert rf.write(9, base + 0x470, 0xFFFFFFF9, 0xF)[0] == 0
    assert rf.read(9, base + 0x470)["value"] == 0x9
    assert rf.write(9, base + 0x470, 3, 0x1)[0] == 1    # shift word takes only pstrb = 0xF
    assert rf.write(9, base + 0x474, 3, 0xF)[0] == 1    # hole after the shift word
    assert rf.write(10, base + 0x058, 0x8001, 0xF)[0] == 1
    assert rf.write(11, base + 0x058, 0x8000, 0xF)[0] == 0
    assert rf.write(12, base + 0x06C, 0, 0xF)[0] == 1
    assert rf.write(13, base + 0x06C, 0x100, 0x2)[0] == 0  # lane 1 only leaves [3:0] = 4
    assert rf.read(14, base + 0x06C)["value"] == 4
    assert rf.write(20, base + 0x00C, 1, 0x1)[0] == 0      # swap L3 at t = 20
    rf.advance(22)
    assert rf.write(22, base + 0x480, 1, 0xF)[0] == 1      # any flip pending
    assert rf.write(24, 0x2000 + 0x440, 1, 0xF)[0] == 0    # other chain unaffected
    # request at 20: b0 = first even beat entered after 20 (beat 12 at cycle 22), pending through beat 28
    rf.advance(38)
    assert rf.flip_pend(0, 38)
    assert rf.write(38, base + 0x480, 1, 0xF)[0] == 1
    rf.advance(39)
    assert not rf.flip_pend(0, 39)
    assert rf.write(39, base + 0x400, 7, 0xF)[0] == 0      # bank 0 now inactive
    assert rf.write(40, base + 0x440, 7, 0xF)[0] == 1      # bank 1 now active
    assert rf.chains[0]["coef_tl"][0][-1][0] == 6
    assert rf.chains[0]["coef_tl"][0][-1][3] == 0x9     # the swapped-in bank brings its shift
    st = rf.read(50, base + 0x008)
    assert st["value"] & st["mask"] == (1 << 8) and st["mask"] & (1 << 8)
    # DELAY image
    assert fm.delay_word(-3, 5, 1) == 0xDFFD and fm.delay_fields(0xDFFD) == (-3, 5, 1)
    assert fm.delay_fields(fm.delay_word(1980, 0, 1)) == (1980, 0, 1)
    # CFR registers with CFR_EN = 1
    rf = fm.RegisterFile(dict(cfg, cfr_en=1))
    rf.beat_cycles = [np.arange(10, 1000, dtype=np.int64)] * 2
    assert rf.read(1, base + 0x800)["value"] == 0x3
    assert rf.read(1, base + 0x804)["value"] == 0
    assert rf.write(2, base + 0x804, 32768, 0xF)[0] == 1
    assert rf.write(3, base + 0x808, 32767, 0xF)[0] == 0
    assert rf.write(4, base + 0x804, 0x8000, 0x2)[0] == 1  # merged value 0x8000 is out of range
    assert rf.write(5, base + 0x800, 0xFFFFFFFE, 0xF)[0] == 0
    assert rf.read(6, base + 0x800)["value"] == 0x2
    assert rf.write(7, base + 0x900 + 256 + 4 * 28, 0x8001_7FFF, 0xF)[0] == 0
    assert rf.read(8, base + 0x900 + 256 + 4 * 28)["value"] == 0x8001_7FFF
    assert rf.write(9, base + 0x900 + 4 * 29, 1, 0xF)[0] == 1  # tap 29 is a hole
    rf.write(10, base + 0x004, 1, 0xF)
    rf.advance(40)
    st = rf.chains[0]
    assert st["cfr_regimes"][-1][0] == 2 and st["cfr_windows"] == [2]
    cs = st["cfr_regimes"][-1][1]
    assert cs["ctrl"] == 2 and cs["thresh"] == [0, 32767] and cs["pulse_I"][1][28] == 32767
    assert cs["pulse_Q"][1][28] == -32767
    assert rf.chains[1]["cfr_regimes"] == [(0, fm.default_cfr_settings())]



def test_flip_pend_cfr():
    base = 0x1000
    for cfr in (0, 1):
        rf = fm.RegisterFile(dict(n_chain=1, frame_slots=32, cfr_en=cfr, fifth_en=1, farrow_en=1))
        rf.beat_cycles = [np.arange(10, 1000, dtype=np.int64)]
        assert rf.write(8, base + 0x440, 0x11, 0xF)[0] == 0   # L3 bank 1, word 0
        # swap at 20 applies at beat 12 (cycle 22) and holds through beat 28 or 64
        assert rf.write(20, base + 0x00C, 1, 0x1)[0] == 0
        last = 38 if not cfr else 74
        rf.advance(last)
        assert rf.flip_pend(0, last) and rf.write(last, base + 0x400, 1, 0xF)[0] == 1
        rf.advance(last + 1)
        assert not rf.flip_pend(0, last + 1) and rf.write(last + 1, base + 0x400, 0x22, 0xF)[0] == 0
        # reconfiguration of the pair of L3 at 100 applies at beat 92 (cycle 102); FLIP_PEND of the pair is
        # high from cycle 101, so the write in the application cycle is refused in both builds
        assert rf.write(90, base + 0x044, 0x1234, 0xF)[0] == 0
        assert rf.write(100, base + 0x004, 1, 0x1)[0] == 0
        rf.advance(101)
        assert rf.flip_pend(0, 101, 0) and rf.flip_pend(0, 101, 1) and not rf.flip_pend(0, 101, 2)
        rf.advance(102)
        assert rf.write(102, base + 0x404, 0x33, 0xF)[0] == 1
        rf.advance(103)
        assert rf.write(103, base + 0x408, 0x44, 0xF)[0] == cfr
        st = rf.read(120, base + 0x008)
        assert (st["value"] >> 4) & 0xF == (0x3 if cfr else 0) and (st["mask"] >> 4) & 0xF == 0xF
        assert rf.read(120, base + 0x400)["value"] == (0x22 if cfr else 0)  # not cleared before beat 128
        assert rf.read(120, base + 0x404)["value"] == 0
        assert rf.read(120, base + 0x440)["value"] == (0x11 if cfr else 0)
        rf.advance(138)
        assert rf.flip_pend(0, 138, 1) == bool(cfr) and not rf.flip_pend(0, 138, 2)
        rf.advance(139)
        assert not rf.flip_pend(0, 139) and rf.write(139, base + 0x40C, 0x55, 0xF)[0] == 0
        assert rf.read(150, base + 0x400)["value"] == 0 and rf.read(150, base + 0x404)["value"] == 0
        assert rf.read(150, base + 0x408)["value"] == (0 if cfr else 0x44)
        # a swap and a reconfiguration at one boundary: the swap is cancelled
        assert rf.write(200, base + 0x00C, 1, 0x1)[0] == 0
        assert rf.write(201, base + 0x044, 0x5678, 0xF)[0] == 0
        assert rf.write(201, base + 0x004, 1, 0x1)[0] == 0
        rf.advance(202)
        assert rf.chains[0]["sel"][0] == 1
        assert rf.flip_pend(0, 238) == bool(cfr) and not rf.flip_pend(0, 239)
        # a second commit waits with the CFR until the first set has reached the core at beat b0 + 36
        for t, addr, data in ((300, 0x044, 0x9ABC), (310, 0x004, 1), (314, fm.xtap_offset(fm.SB_L5, 0), 0x0123), (316, 0x004, 1)):
            rf.advance(t)
            assert rf.write(t, base + addr, data, 0xF)[0] == 0
        rf.advance(330)
        st = rf.read(330, base + 0x008)
        assert st["mask"] & 1 and (st["value"] & 1) == cfr
        rf.advance(400)
        log = rf.chains[0]["commit_log"]
        assert [x["b0"] for x in log[-2:]] == ([302, 340] if cfr else [302, 308])
        assert log[-1]["waited"] == bool(cfr) and rf.chains[0]["n0"][0] == 604
        st = rf.read(360, base + 0x008)
        assert st["mask"] & 1 and (st["value"] & 1) == 0
    # stall cycles before the last beat held are covered
    rf = fm.RegisterFile(dict(n_chain=1, frame_slots=32, cfr_en=1, fifth_en=1, farrow_en=1))
    cyc = np.arange(10, 1000, dtype=np.int64)
    cyc[60:] += 100
    rf.beat_cycles = [cyc]
    assert rf.write(20, base + 0x00C, 2, 0x1)[0] == 0
    rf.advance(174)
    assert rf.flip_pend(0, 173) and rf.flip_pend(0, 174, 1) and not rf.flip_pend(0, 174, 0)
    rf.advance(175)
    assert not rf.flip_pend(0, 175)


# ---------------------------------------------------------------------------
# ALIGNMENT AND FARROW STAGE
# ---------------------------------------------------------------------------


def bandlimited(rng, n, over, amp, width=0.6):
    """Complex noise at over times the rate, low-passed to width of the band at the base rate."""
    from scipy.signal import firwin, lfilter
    h = firwin(255, width / over)
    w = rng.standard_normal(n * over + 600) + 1j * rng.standard_normal(n * over + 600)
    v = lfilter(h, 1.0, w)[600:]
    return v / np.max(np.abs(v)) * amp


def to_rows(v):
    return np.stack([np.round(v.real), np.round(v.imag)], axis=1).astype(np.int64)


def align_case(rng, d0, lag, eighths, noise=0.0, n_pre=40):
    """a and o for a loop delay of d0 + lag + eighths / 8 sub-band samples."""
    over = 8
    n_obs = n_pre + d0 + 2088
    s = bandlimited(rng, n_obs + 200, over, 12000.0)
    base = 8 * 100
    a = to_rows(s[base + over * np.arange(1024)])
    shift = over * (d0 + lag) + eighths
    j = np.arange(-n_pre, n_obs - n_pre)
    o = s[base + over * j - shift]
    o = o + noise * (rng.standard_normal(o.size) + 1j * rng.standard_normal(o.size))
    return a, to_rows(o)


def test_align_known_delay():
    rng = np.random.default_rng(21)
    for d0, lag, eighths in ((0, 0, 0), (100, 7, 0), (1950, -12, 0), (25, -31, 0), (300, 31, 0),
                             (60, 3, 2), (60, -5, -3), (10, 0, 4), (10, 1, -1)):
        a, o = align_case(rng, d0, lag, eighths, noise=50.0)
        r = fa.align_search(a, o, 40 - fa.WARM, d0, 2, 1)
        got = 8 * r["lag"] + r["k"]
        assert abs(got - (8 * lag + eighths)) <= 1, (d0, lag, eighths, r["lag"], r["k"])
        assert r["quality"], (d0, lag, eighths)
        if abs(eighths) < 4:
            assert r["lag"] == lag, (d0, lag, eighths, r["lag"])
        assert r["di"] * 8 + r["f"] == (d0 + r["lag"]) * 8 + r["k"]
        assert 0 <= r["f"] < 8 and -4 <= r["k"] <= 4
        # without the Farrow stage the same eighths are measured and the delay is rounded
        r0 = fa.align_search(a, o, 40 - fa.WARM, d0, 2, 0)
        assert (r0["k"], r0["di"], r0["f"], r0["pw"]) == (r["k"], r["di"], r["f"], r["pw"])
        di0, f0 = fa.used_delay(r0["di"], r0["f"], False)
        assert f0 == 0 and abs(8 * di0 - (8 * (d0 + lag) + eighths)) <= 5, (d0, lag, eighths, di0)
    # an observation that does not hold the reference fails the quality test
    a, _ = align_case(rng, 100, 0, 0)
    _, o = align_case(rng, 100, 0, 0)
    r = fa.align_search(a, o, 40 - fa.WARM, 100, 3, 1)
    assert not r["quality"]
    # the pre-roll of 41 moves the capture address, not the lag
    a, o = align_case(rng, 80, 4, 0, n_pre=41)
    assert fa.align_search(a, o, 41 - fa.WARM, 80, 2, 1)["lag"] == 4


def test_align_exact_sums():
    rng = np.random.default_rng(22)
    a = rng.integers(-32768, 32768, (1024, 2))
    o = rng.integers(-32768, 32768, (40 + 5 + 2088, 2))
    r = fa.align_search(a, o, 40 - fa.WARM, 5, 31, 1)
    for li in (0, 1, 31, 32, 33, 64):
        lag = li - 32
        xr = xi = 0
        for m in range(1024):
            aI, aQ = int(a[m, 0]), int(a[m, 1])
            oI, oQ = (int(v) for v in o[40 + m + 5 + lag])
            xr += aI * oI + aQ * oQ
            xi += aI * oQ - aQ * oI
        assert r["pw"][li] == xr * xr + xi * xi
    assert r["ea"] == sum(int(v) ** 2 for v in a.ravel())
    peak = r["lag"]
    assert r["eo"] == sum(int(v) ** 2 for v in o[40 + 5 + peak:40 + 5 + peak + 1024].ravel())
    assert r["pw"][peak + 32] == max(r["pw"])
    assert r["quality"] == (r["pw"][peak + 32] << 31 >= r["ea"] * r["eo"])


def impulse_case(d0, hits, n_pre=40):
    """One-sample reference; o holds the given values at lags, so Pw(l) = abs(a0 o)^2."""
    a = np.zeros((1024, 2), dtype=np.int64)
    a[0] = (1000, 0)
    o = np.zeros((n_pre + d0 + 2088, 2), dtype=np.int64)
    for lag, (vi, vq) in hits.items():
        o[n_pre + d0 + lag] = (vi, vq)
    return a, o


def test_align_tie_and_edges():
    # equal Pw at lags -3 and 5 from different phases: the lower lag wins
    a, o = impulse_case(200, {5: (300, 400), -3: (0, 500), 9: (499, 0)})
    r = fa.align_search(a, o, 40 - fa.WARM, 200, 0, 1)
    assert r["pw"][5 + 32] == r["pw"][-3 + 32] == 500000 ** 2
    assert r["lag"] == -3 and r["di"] == 197 and r["k"] == 0
    # a lone peak: Pw = Ea Eo exactly, so q = 0 passes
    for lag, outcome in ((-32, "ALIGN_FAIL"), (32, "ALIGN_FAIL"), (-31, "UPDATE"), (31, "UPDATE")):
        a, o = impulse_case(0, {lag: (-700, 100)})
        r = fa.align_search(a, o, 40 - fa.WARM, 0, 0, 1)
        assert r["lag"] == lag and r["quality"] and r["k"] == 0
        assert fa.align_outcome(r, False, 0, 0, True)[0] == outcome
    # neighbours at the search edge give no fractional part
    a, o = impulse_case(50, {32: (900, 0), 31: (800, 0)})
    r = fa.align_search(a, o, 40 - fa.WARM, 50, 0, 1)
    assert r["lag"] == 32 and r["k"] == 0 and r["f"] == 0
    # a right neighbour of 3/4 of the peak pulls k up, rounding half away from zero
    a, o = impulse_case(50, {0: (1000, 0), 1: (866, 0)})
    r = fa.align_search(a, o, 40 - fa.WARM, 50, 0, 1)
    pw = r["pw"]
    A = 2 * pw[32] - pw[31] - pw[33]
    B = pw[33] - pw[31]
    assert r["k"] == int(math.copysign(math.floor(abs(4 * B / A) + 0.5), B))
    assert fa.fractional_k(0, 4, 1) == 1 and fa.fractional_k(1, 4, 0) == -1
    assert fa.fractional_k(0, 10, 5) == 1        # 4 B / A = 4/3
    assert fa.fractional_k(0, 8, 8) == 4         # clipped at 4
    assert fa.fractional_k(8, 8, 0) == -4
    assert fa.fractional_k(7, 7, 7) == 0         # A = 0
    assert fa.fractional_k(0, 16, 2) == 0        # 4 B / A = 0.2667
    assert fa.fractional_k(0, 9, 2) == 1         # 4 B / A = 0.5 exactly
    assert fa.fractional_k(2, 9, 0) == -1
    # a negative k stores the eighths modulo 8 below the integer part
    a, o = impulse_case(50, {0: (1000, 0), -1: (866, 0)})
    r = fa.align_search(a, o, 40 - fa.WARM, 50, 0, 1)
    assert r["k"] < 0 and r["di"] == 49 and r["f"] == 8 + r["k"]


def test_align_outcome_table():
    good = {"quality": True, "lag": 3, "di": 103, "f": 5, "d0": 100}
    edge = dict(good, lag=-32)
    bad = dict(good, quality=False)
    assert fa.align_outcome(good, False, 0, 0, False) == ("UPDATE", 103, 5, True)
    assert fa.align_outcome(good, True, 90, 2, True) == ("UPDATE", 103, 5, True)
    assert fa.align_outcome(good, True, 90, 2, False) == ("UPDATE", 90, 2, False)
    assert fa.align_outcome(edge, True, 90, 2, True) == ("ALIGN_FAIL", None, None, False)
    assert fa.align_outcome(edge, False, 0, 0, True) == ("ALIGN_FAIL", None, None, False)
    assert fa.align_outcome(bad, True, 90, 2, True) == ("UPDATE", 90, 2, False)
    assert fa.align_outcome(dict(bad, lag=32), True, 90, 2, False) == ("UPDATE", 90, 2, False)
    assert fa.align_outcome(bad, False, 0, 0, True) == ("ALIGN_FAIL", None, None, False)
    # warm start: no stored delay and a loaded bank use the nominal delay
    assert fa.align_outcome(bad, False, 0, 0, False) == ("UPDATE", 100, 0, False)
    # a stored delay outside D0 - 33 .. D0 + 32 counts as none
    assert fa.align_outcome(bad, True, 67, 2, False) == ("UPDATE", 67, 2, False)
    assert fa.align_outcome(bad, True, 66, 2, False) == ("UPDATE", 100, 0, False)
    assert fa.align_outcome(bad, True, 132, 2, True) == ("UPDATE", 132, 2, False)
    assert fa.align_outcome(bad, True, 132, 2, False) == ("UPDATE", 132, 2, False)
    assert fa.align_outcome(bad, True, 133, 2, True) == ("ALIGN_FAIL", None, None, False)
    assert fa.align_outcome(good, True, 1905, 0, False) == ("UPDATE", 103, 5, True)


def test_align_no_correlation():
    a = np.zeros((1024, 2), dtype=np.int64)
    o = np.zeros((4096, 2), dtype=np.int64)
    r = fa.align_search(a, o, 40 - fa.WARM, 0, 0, 1)
    assert not r["quality"]


def test_reference_start():
    # The example of the capture rule: a beat in every cycle, retune in t0 = 1000 with
    # beat b_r, address 39 stored in t0 + 101
    t0, store_39 = 1000, 1101
    for b_r, cfr in ((500, 0), (501, 0), (500, 1), (501, 1)):
        shift = 36 if cfr else 0
        tap = lambda b: t0 + (b + shift - b_r)
        b_ref, h = fa.reference_start(store_39, tap, b_r - shift)
        assert b_ref % 2 == 0 and tap(b_ref) > store_39 and tap(b_ref - 2) <= store_39
        assert h == fa.grid_phase(b_r), (b_r, cfr, h)
    assert fa.reference_start(store_39, lambda b: t0 + b - 500, 500) == (602, 1)
    assert fa.reference_start(store_39, lambda b: t0 + b + 36 - 500, 464) == (566, 1)
    # an unrecorded beat gives no start, and a start after the store of address 40 no h
    assert fa.reference_start(store_39, lambda b: None, 500) == (None, None)
    try:
        fa.reference_start(store_39, lambda b: 2 * b, 0)
    except ValueError:
        pass
    else:
        raise AssertionError("a start after address 40 was accepted")


def test_farrow():
    H = fa.farrow_table()
    assert H[0] == [0, 16384, 0, 0]
    assert len(H) == 8 and all(len(row) == 4 for row in H)
    for f in range(8):
        u = f / 8
        ideal = [-u * (u - 1) * (u - 2) / 6, (u + 1) * (u - 1) * (u - 2) / 2,
                 -(u + 1) * u * (u - 2) / 2, (u + 1) * u * (u - 1) / 6]
        assert H[f] == [half_away(16384 * v) for v in ideal]
        assert abs(sum(H[f]) - 16384) <= 2
    assert H[4] == [-1024, 9216, 9216, -1024]
    rng = np.random.default_rng(23)
    o = rng.integers(-32768, 32768, (2200, 2))
    e = fa.farrow(o, 40, 7, 0, 2040)
    assert np.array_equal(e, o[47:47 + 2040])
    # a ramp is interpolated exactly up to the table's rounding
    ramp = np.stack([np.arange(2200) * 8 - 8000, 6000 - np.arange(2200) * 4], axis=1)
    for f in range(8):
        e = fa.farrow(ramp, 40, -3, f, 2000)
        want = ramp[37:2037] + np.array([8, -4]) * f / 8
        assert np.max(np.abs(e - want)) <= 1, f
    # saturation and the exact tap sum
    big = np.full((100, 2), 32767, dtype=np.int64)
    big[0::4] = -32768
    big[3::4] = -32768
    e = fa.farrow(big, 10, 0, 4, 50)
    raw = sum(H[4][i] * int(big[10 + 0 - 1 + i, 0]) for i in range(4))
    assert e[0, 0] == max(-32768, min(32767, (raw + 8192) >> 14))
    assert e.min() == -32768 and e.max() == 32767
    # a cubic interpolator follows a band-limited signal to within a few LSB per 1/8 step
    s = bandlimited(rng, 700, 8, 12000.0, width=0.25)
    o = to_rows(s[8 * np.arange(600)])
    for f in range(8):
        e = fa.farrow(o, 0, 20, f, 500)
        want = s[8 * (20 + np.arange(500)) + f]
        err = np.abs((e[:, 0] + 1j * e[:, 1]) - want)
        rms = np.sqrt(np.mean(err ** 2)) / np.sqrt(np.mean(np.abs(want) ** 2))
        assert rms < 10 ** (-40 / 20), (f, rms)


# ---------------------------------------------------------------------------
# CFR
# ---------------------------------------------------------------------------


def ref_cfr_stage(vI, vQ, T, hI, hQ):
    """Scalar Python-int stage, straight from the definition, for cross-checking."""
    N = len(vI)
    q = [int(a) * int(a) + int(b) * int(b) for a, b in zip(vI, vQ)]
    qq = lambda n: q[n] if 0 <= n < N else 0
    PI = [0] * N
    PQ = [0] * N
    for n in range(N):
        if not (q[n] > T * T and q[n] > qq(n - 1) and q[n] >= qq(n + 1)):
            continue
        qc = min(q[n], 2 ** 31 - 1)
        e = next(e for e in range(16) if 2 ** 29 <= qc * 4 ** e < 2 ** 31)
        qn = qc * 4 ** e
        r = fc.rsq_entry((qn >> 23) & 0xFF)
        tq = T * r if e == 15 else ref_rnd(T * r, 15 - e)
        gq = min(max(32768 - tq, 0), 32767)
        wI = ref_rnd(gq * int(vI[n]), 15)
        wQ = ref_rnd(gq * int(vQ[n]), 15)
        for k in range(29):
            m = n + k - 14
            if 0 <= m < N:
                PI[m] += wI * hI[k] - wQ * hQ[k]
                PQ[m] += wI * hQ[k] + wQ * hI[k]
    yI = [ref_sat(ref_rnd(2 ** 15 * int(vI[n]) - PI[n], 15), 16) for n in range(N)]
    yQ = [ref_sat(ref_rnd(2 ** 15 * int(vQ[n]) - PQ[n], 15), 16) for n in range(N)]
    return yI, yQ


def unit_pulse():
    hI = [0] * 29
    hI[14] = 32767
    return hI, [0] * 29


def test_cfr_rsq_table():
    from decimal import Decimal, getcontext, ROUND_HALF_UP
    getcontext().prec = 50
    table = fc.rsq_table()
    for i in range(64, 256):
        x = Decimal(2) ** Decimal("18.5") / (Decimal(i) + Decimal("0.5")).sqrt()
        assert table[i] == int(x.quantize(Decimal(1), rounding=ROUND_HALF_UP)), i
        assert 0 < table[i] < 65536
    assert np.all(np.diff(table[64:]) <= 0)


def test_cfr_gain():
    rng = np.random.default_rng(31)
    for _ in range(2000):
        T = int(rng.integers(1, 32768))
        mag = rng.uniform(T * 1.0001 + 1, 46340.0)
        q = int(mag * mag)
        if q <= T * T:
            continue
        ideal = 32768.0 * (1.0 - T / np.sqrt(q))
        gq = fc.gain(q, T)
        assert abs(gq - min(ideal, 32767)) <= 32768 * 2 ** -8 + 1, (T, q, gq, ideal)
    # the clamp at 2^31 - 1 for a full-scale corner sample
    assert fc.gain(2 ** 31, 0) == 32767
    assert fc.gain(2, 1) > 0


def test_cfr_lone_peak():
    hI, hQ = unit_pulse()
    rng = np.random.default_rng(32)
    for _ in range(200):
        N = 64
        vI = rng.integers(-2000, 2000, N)
        vQ = rng.integers(-2000, 2000, N)
        n = int(rng.integers(0, N))
        ang = rng.uniform(0, 2 * np.pi)
        T = int(rng.integers(3000, 28000))
        mag = rng.uniform(T + 50, 32767)
        vI[n] = int(mag * np.cos(ang))
        vQ[n] = int(mag * np.sin(ang))
        yI, yQ = fc.cfr_stage(vI, vQ, T, hI, hQ, 0)
        assert list(fc.cfr_peaks(vI, vQ, T)) == [n]
        out = abs(complex(int(yI[n]), int(yQ[n])))
        assert abs(out - T) <= 0.004 * T + 3, (T, mag, out)
        other = np.arange(N) != n
        assert np.array_equal(yI[other], vI[other]) and np.array_equal(yQ[other], vQ[other])
        bI, bQ = fc.cfr_stage(vI, vQ, T, hI, hQ, 1)
        assert np.array_equal(bI, vI) and np.array_equal(bQ, vQ)
    # below or at the threshold nothing changes
    vI = np.array([0, 5000, 0], dtype=np.int64)
    vQ = np.zeros(3, dtype=np.int64)
    yI, _ = fc.cfr_stage(vI, vQ, 5000, hI, hQ, 0)
    assert np.array_equal(yI, vI)
    yI, _ = fc.cfr_stage(vI, vQ, 4900, hI, hQ, 0)
    assert 4900 <= yI[1] < 5000


def test_cfr_peak_rules():
    rng = np.random.default_rng(33)
    for _ in range(50):
        vI = rng.integers(-32768, 32768, 400)
        vQ = rng.integers(-32768, 32768, 400)
        p = fc.cfr_peaks(vI, vQ, int(rng.integers(0, 20000)))
        assert np.all(np.diff(p) >= 2)
        assert len(set(p // 2)) == len(p)
    # a plateau peaks on its first sample only, and samples before 0 are zero
    vI = np.array([9000, 9000, 100, 7000, 7000, 7000, 0, 0], dtype=np.int64)
    vQ = np.zeros(8, dtype=np.int64)
    assert list(fc.cfr_peaks(vI, vQ, 1000)) == [0, 3]
    # a peak in every beat, on both samples, against the scalar definition
    N = 96
    vI = np.full(N, 1000, dtype=np.int64)
    vI[0:40:2] = 30000
    vI[41::2] = 30000
    vQ = rng.integers(-500, 500, N)
    hI = [int(v) for v in rng.integers(-20000, 20000, 29)]
    hQ = [int(v) for v in rng.integers(-20000, 20000, 29)]
    p = fc.cfr_peaks(vI, vQ, 12000)
    assert len(set(p // 2)) == N // 2 and (p % 2 == 1).any() and (p % 2 == 0).any()
    yI, yQ = fc.cfr_stage(vI, vQ, 12000, hI, hQ, 0)
    rI, rQ = ref_cfr_stage(vI, vQ, 12000, hI, hQ)
    assert list(yI) == rI and list(yQ) == rQ


def test_cfr_against_scalar_reference():
    rng = np.random.default_rng(34)
    for trial in range(6):
        N = 300
        vI = (rng.standard_normal(N) * 9000).clip(-32768, 32767).astype(np.int64)
        vQ = (rng.standard_normal(N) * 9000).clip(-32768, 32767).astype(np.int64)
        if trial == 0:
            vI[100], vQ[100] = -32768, -32768
        ths = [int(v) for v in rng.integers(0, 25000, 2)]
        hs = [([int(v) for v in rng.integers(-32768, 32768, 29)],
               [int(v) for v in rng.integers(-32768, 32768, 29)]) for _ in range(2)]
        ctrl = trial % 4
        yI, yQ = fc.cfr(vI, vQ, ctrl, ths, [h[0] for h in hs], [h[1] for h in hs])
        rI, rQ = list(vI), list(vQ)
        for t in range(2):
            if not (ctrl >> t) & 1:
                rI, rQ = ref_cfr_stage(rI, rQ, ths[t], hs[t][0], hs[t][1])
        assert list(yI) == [int(v) for v in rI] and list(yQ) == [int(v) for v in rQ], trial


def test_cfr_carrier_pulse():
    from scipy.signal import firwin
    # a carrier-shaped pulse, normalized to 1 at its centre, lowers the peak-to-average ratio
    h = firwin(29, 0.4)
    h = h / h[14]
    hI = [int(round(v * 32767)) for v in h]
    hQ = [0] * 29
    rng = np.random.default_rng(35)
    s = bandlimited(rng, 8192, 1, 1.0, width=0.4)
    s = s / np.sqrt(np.mean(np.abs(s) ** 2)) * 4000
    vI = np.round(s.real).clip(-32768, 32767).astype(np.int64)
    vQ = np.round(s.imag).clip(-32768, 32767).astype(np.int64)
    T = 8000
    yI, yQ = fc.cfr(vI, vQ, 0, [T, T], [hI, hI], [hQ, hQ])
    before = np.max(np.abs(vI + 1j * vQ))
    after = np.max(np.abs(yI + 1j * yQ))
    assert before > 1.3 * T and after < before and after < 1.15 * T, (before, after)


# ---------------------------------------------------------------------------
# CHECKER PLUMBING ON SYNTHETIC LOGS
# The logs below come from this model itself, so this exercises only the
# parsing, epoch split, replay and comparison of check_top, not the RTL.
# ---------------------------------------------------------------------------


def emulate_run(out_dir, test, n, fifth, seed, reset_at=None, cfr=0):
    import os
    import check_top as ct
    import gen_case as gc
    gc.main(["--seed", str(seed), "--test", test, "--chains", str(n), "--fifth", str(fifth), "--cfr", str(cfr),
             "--out", out_dir])
    script = open(os.path.join(out_dir, "apb_script.txt")).read().split("\n")
    rng = np.random.default_rng(seed)
    H = 400000
    rst_len = 8
    ins = []
    for c in range(n):
        ready = rng.random(H) < 0.97
        if reset_at is not None:
            ready[reset_at + 1:reset_at + rst_len] = False
        on = np.zeros(H, dtype=bool)
        state = True
        flips = rng.random(H)
        for i in range(H):
            if flips[i] < (0.01 if state else 0.05):
                state = not state
            on[i] = state
        cyc = np.nonzero(ready)[0].astype(np.int64)
        val = on[cyc]
        amp = 12000
        parts = [rng.integers(-amp, amp, cyc.size) & 0xFFFF for _ in range(4)]
        dat = (parts[0] | (parts[1] << 16) | (parts[2] << 32) | (parts[3] << 48)).astype(np.uint64)
        dat[~val] = 0
        ins.append([cyc, val, dat])
    t = 20
    ops = []
    for line in script:
        tok = line.split()
        if not tok:
            continue
        if tok[0] in ("W", "R"):
            t += 2 if tok[0] == "W" else 4
            if reset_at is not None and reset_at < t <= reset_at + rst_len:
                t = reset_at + rst_len + 3
            if tok[0] == "W":
                ops.append(dict(op="W", t=t, addr=int(tok[1], 16), data=int(tok[2], 16), strb=int(tok[3], 16), err=0))
            else:
                ops.append(dict(op="R", t=t, addr=int(tok[1], 16), data=0, err=0))
        elif tok[0] == "WAIT":
            t += int(tok[1])
        elif tok[0] == "SYNC":
            t = max(int(ins[c][0][np.searchsorted(ins[c][0], t, side="right") + 64]) for c in range(n))
    end = t + 300
    for c in range(n):
        keep = ins[c][0] <= end
        ins[c] = [a[keep] for a in ins[c]]
    resets = [] if reset_at is None else [reset_at]
    cfg = dict(n_chain=n, frame_slots=32, cfr_en=cfr, fifth_en=fifth, farrow_en=fifth)
    sink = []
    timelines, ranges, counter_reads = ct.replay_registers(cfg, ops, ins, resets, ct.Report(), sink)
    for op, exp in sink:
        op["err"] = exp["err"] if exp["err"] is not None else 0
        if op["op"] == "R":
            op["data"] = exp["value"] & exp["mask"] if not op["err"] else 0
    lat = fm.forward_latency(cfr)
    outs = []
    for c in range(n):
        oc, od = [], []
        for e, (lo, hi) in enumerate(ranges[c]):
            cyc, val, dat = (a[lo:hi] for a in ins[c])
            if cyc.size == 0:
                continue
            tl = timelines[c][e]
            exp, _ = ct.expected_beats(cfg, dat, tl, dict(peaks=[0, 0], run=[0, 0], close=[0, 0], in_peak=0.0, out_peak=0.0))
            stop = resets[e] if e < len(resets) else end
            for b in np.nonzero(val)[0]:
                if cyc[b] + lat + 2 < stop:
                    oc.append(int(cyc[b]) + lat + (oc and max(0, oc[-1] + 1 - int(cyc[b]) - lat) or 0))
                    od.append(int(exp[b]))
        outs.append((np.array(oc, dtype=np.int64), np.array(od, dtype=np.uint64)))
    rep = ct.Report()
    sat_info = {}

    class A:
        max_lost = 40
    for c in range(n):
        oranges = ct.split_epochs(outs[c][0], resets)
        for e, (lo, hi) in enumerate(ranges[c]):
            ct.check_chain_epoch(cfg, c, e, tuple(a[lo:hi] for a in ins[c]),
                                 tuple(a[slice(*oranges[e])] for a in outs[c]), timelines[c][e], A, rep, sat_info)
    ct.check_counters(cfg, counter_reads, ins, ranges, sat_info, rep)
    for rd in counter_reads:
        if "bounds" in rd["op"]:
            rd["op"]["data"] = rd["op"]["bounds"][0]
    with open(os.path.join(out_dir, "apb.log"), "w") as f:
        for op in ops:
            if op["op"] == "W":
                f.write(f"W {op['t']} {op['addr']:04x} {op['data']:08x} {op['strb']:x} {op['err']}\n")
            else:
                f.write(f"R {op['t']} {op['addr']:04x} {op['data']:08x} {op['err']}\n")
    for c in range(n):
        with open(os.path.join(out_dir, f"in{c}.log"), "w") as f:
            for cy, v, d in zip(*ins[c]):
                f.write(f"{cy} {int(v)} {int(d):016x}\n")
        with open(os.path.join(out_dir, f"out{c}.log"), "w") as f:
            for cy, d in zip(*outs[c]):
                f.write(f"{cy} {int(d):016x}\n")
    with open(os.path.join(out_dir, "rst.log"), "w") as f:
        for r in resets:
            f.write(f"DP {r}\n")
    return ops


def run_checker(out_dir, n, fifth, extra=()):
    import contextlib
    import io
    import check_top as ct
    buf = io.StringIO()
    with contextlib.redirect_stdout(buf):
        rc = ct.main([out_dir, "--chains", str(n), "--fifth", str(fifth)] + list(extra))
    return rc, buf.getvalue()


def mutate_line(path, lineno, fn):
    lines = open(path).read().split("\n")
    lines[lineno] = fn(lines[lineno])
    open(path, "w").write("\n".join(lines))


def test_checker_plumbing():
    import os
    import tempfile
    for test, n, fifth, reset_at in (("fwd_swap", 2, 1, None), ("fwd_reset", 2, 1, 3000),
                                     ("regs_map", 2, 0, None), ("fwd_reconfig", 3, 1, None),
                                     ("fwd_bypass", 2, 1, None)):
        with tempfile.TemporaryDirectory() as d:
            ops = emulate_run(d, test, n, fifth, 11, reset_at)
            rc, text = run_checker(d, n, fifth)
            assert rc == 0, f"{test}: clean synthetic run fails\n{text}"
            assert "mismatches 0" in text
            if test == "fwd_reset":
                assert "1 datapath" in text
            if test in ("fwd_swap", "regs_map"):
                assert sum(op["err"] for op in ops) > 5, "no pslverr case in the script"
            # one output bit flipped
            out = os.path.join(d, "out0.log")
            mutate_line(out, 500, lambda ln: ln[:-1] + ("0" if ln[-1] != "0" else "1"))
            rc, text = run_checker(d, n, fifth)
            assert rc == 1 and "mismatches 1," in text, text
            mutate_line(out, 500, lambda ln: ln[:-1] + ("0" if ln[-1] != "0" else "1"))
            # one pslverr flipped
            apb = os.path.join(d, "apb.log")
            k = next(i for i, op in enumerate(ops) if op["op"] == "W" and (op["addr"] & 0xFFF) >= 0x400)
            mutate_line(apb, k, lambda ln: ln[:-1] + ("0" if ln[-1] == "1" else "1"))
            rc, text = run_checker(d, n, fifth)
            assert rc == 1 and "pslverr mismatches 1" in text, text
            mutate_line(apb, k, lambda ln: ln[:-1] + ("0" if ln[-1] == "1" else "1"))
            # an unparsed line
            with open(apb, "a") as f:
                f.write("garbage\n")
            rc, text = run_checker(d, n, fifth)
            assert rc == 2, text


def test_checker_cfr_plumbing():
    """CFR path of check_top on synthetic logs from this model: the splice at
    CFR commits, the excluded windows and the peak statistics."""
    import tempfile
    import check_top as ct
    with tempfile.TemporaryDirectory() as d:
        emulate_run(d, "cfr_commit", 2, 1, 12, cfr=1)
        base_args = ["--cfr", "1", "--max-lost", "100"]
        rc, text = run_checker(d, 2, 1, base_args + ["--cfr-min-peaks", "20", "--cfr-close", "10",
                                                     "--exact-latency"])
        assert rc == 0 and "mismatches 0" in text and "check_top CFR: model peaks" in text, text
        assert f"check_top latency: every valid beat left after [{SPEC_LATENCY[1]}]" in text, text
        # the same logs checked as a CFR_EN = 0 run disagree
        rc, text = run_checker(d, 2, 1, ["--max-lost", "100"])
        assert rc == 1 and "pslverr mismatches 0," not in text, text
        # a beat far from any commit window, flipped
        out = os.path.join(d, "out1.log")
        mutate_line(out, 3000, lambda ln: ln[:-1] + ("0" if ln[-1] != "0" else "1"))
        rc, text = run_checker(d, 2, 1, base_args)
        assert rc == 1 and "mismatches 1," in text, text
        # more peaks asked for than the stimulus has
        rc, text = run_checker(d, 2, 1, base_args + ["--cfr-min-peaks", "10000000"])
        assert rc == 1 and "the test needs" in text
    # FLIP_PEND held by the CFR: the windows are reached, and the same logs fail as a run without the CFR
    with tempfile.TemporaryDirectory() as d:
        emulate_run(d, "fwd_flip_cfr", 2, 1, 13, cfr=1)
        base_args = ["--cfr", "1", "--max-lost", "100", "--require-pend-windows"]
        rc, text = run_checker(d, 2, 1, base_args)
        assert rc == 0 and "mismatches 0" in text and "FLIP_PEND windows" in text, text
        rc, text = run_checker(d, 2, 1, ["--max-lost", "100", "--require-pend-windows"])
        assert rc == 1 and "pslverr mismatches 0," not in text and "CFR_EN = 0" in text, text
    # the window of a CFR commit is 58 beats either side, of another forward commit 42
    ex = ct.excluded_mask(200, [100], ct.CFR_WINDOW)
    assert ex[42] and ex[157] and not ex[41] and not ex[158]
    ex = ct.excluded_mask(200, [100])
    assert ex[58] and ex[141] and not ex[57] and not ex[142]


def test_checker_aimed():
    """The aimed commit cases on synthetic logs: the cases are counted, a commit that waited is seen, and a
    COEF write in a reconfiguration window that claims success fails the run."""
    import tempfile
    with tempfile.TemporaryDirectory() as d:
        emulate_run(d, "fwd_commit_wait", 2, 1, 15, cfr=1)
        rc, text = run_checker(d, 2, 1, ["--cfr", "1", "--max-lost", "100", "--require-aimed", "5"])
        assert rc == 0 and "commit that waited for the previous set 0" not in text, text
        rc, text = run_checker(d, 2, 1, ["--max-lost", "100", "--require-aimed", "5"])
        assert rc == 1 and "no commit that waited" in text, text
    with tempfile.TemporaryDirectory() as d:
        ops = emulate_run(d, "fwd_reconfig_pend", 2, 1, 16, cfr=1)
        args = ["--cfr", "1", "--max-lost", "100", "--require-aimed", "0,1,2,3"]
        rc, text = run_checker(d, 2, 1, args)
        assert rc == 0 and "mismatches 0" in text, text
        apb = os.path.join(d, "apb.log")
        k = next(i for i, op in enumerate(ops) if op["op"] == "W" and (op["addr"] & 0xFFF) >= 0x400 and op["err"])
        mutate_line(apb, k, lambda ln: ln[:-1] + "0")
        rc, text = run_checker(d, 2, 1, args)
        assert rc == 1 and "pslverr mismatches 1" in text, text


def test_checker_regs_fields():
    """The register sweep taken from the specification's map: a clean synthetic
    run passes, and a wrong read value or pslverr is seen."""
    import tempfile
    for n, fifth, cfr in ((2, 1, 1), (2, 0, 0)):
        with tempfile.TemporaryDirectory() as d:
            ops = emulate_run(d, "regs_fields" if fifth else "regs_fields_minimal", n, fifth, 14, cfr=cfr)
            extra = ["--cfr", str(cfr), "--farrow", str(fifth), "--max-lost", "100"]
            rc, text = run_checker(d, n, fifth, extra)
            assert rc == 0 and "read mismatches 0" in text, text
            assert sum(op["err"] for op in ops) > 100, "too few pslverr cases"
            apb = os.path.join(d, "apb.log")
            k = next(i for i, op in enumerate(ops) if op["op"] == "R" and op["addr"] == 0x1058)
            mutate_line(apb, k, lambda ln: ln.replace(" 00004000 ", " 00004001 "))
            rc, text = run_checker(d, n, fifth, extra)
            assert rc == 1 and "read mismatches 1" in text, text
            k = next(i for i, op in enumerate(ops) if op["op"] == "W" and op["addr"] == 0x1800)
            mutate_line(apb, k, lambda ln: ln[:-1] + ("0" if ln[-1] == "1" else "1"))
            rc, text = run_checker(d, n, fifth, extra)
            assert rc == 1 and "pslverr mismatches 1" in text, text


TESTS = [
    test_spec_constants,
    test_symmetric_expansion,
    test_decimator_double_precision,
    test_interpolator_double_precision,
    test_region_filter_double_precision,
    test_qwave_table,
    test_zero_coefficients_pass_through,
    test_tone_extractor_gain,
    test_unit_coefficient_correction,
    test_against_scalar_reference,
    test_overflow_guards,
    test_correlation,
    test_solver,
    test_coef_shift,
    test_solver_checker_plumbing,
    test_register_rules,
    test_align_known_delay,
    test_align_exact_sums,
    test_align_tie_and_edges,
    test_align_outcome_table,
    test_align_no_correlation,
    test_reference_start,
    test_farrow,
    test_cfr_rsq_table,
    test_cfr_gain,
    test_cfr_lone_peak,
    test_cfr_peak_rules,
    test_cfr_against_scalar_reference,
    test_cfr_carrier_pulse,
    test_checker_plumbing,
    test_checker_cfr_plumbing,
    test_checker_regs_fields,
    test_flip_pend_cfr,
    test_checker_aimed,
]


def main():
    failed = 0
    for t in TESTS:
        try:
            t()
            print(f"PASS {t.__name__}")
        except Exception as exc:  # report every failure, then fail the run
            failed += 1
            print(f"FAIL {t.__name__}: {type(exc).__name__}: {exc}")
    print(f"{len(TESTS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
