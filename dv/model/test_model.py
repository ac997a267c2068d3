import math
import sys

import numpy as np

import fuj_model as fm

FS = 921.6e6


def firwin_taps(cutoff, gain, frac_bits):
    from scipy.signal import firwin
    h = firwin(16, cutoff) * gain
    return [int(v) for v in np.round(h[:8] * (1 << frac_bits))]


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
    return [[(0, list(ci), list(cq))] for ci, cq in sets]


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
                while 4 * m + 3 - 15 < N:
                    ai = aq = 0
                    for i in range(16):
                        n = 4 * m + 3 - i
                        if 0 <= n < N:
                            ai += h[i] * v[n][0]
                            aq += h[i] * v[n][1]
                    y[k].append((ref_sat(ref_rnd(ai, 15), 16), ref_sat(ref_rnd(aq, 15), 16)))
                    m += 1
            ci, cq = coefs[sb]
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
                z.append((0, 0) if bypass else (ref_sat(ref_rnd(pi, 14), 16), ref_sat(ref_rnd(pq, 14), 16)))
            ws = []
            for n in range(N):
                ai = aq = 0
                for i in range(16):
                    j = n + 16 - i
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
    # symmetric filter: H(w) = e^(-j 7.5 w) A(w) with A real
    return float(np.sum(h * np.cos(w * (np.arange(16) - 7.5))))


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
                  rng.integers(-32768, 32768, (4, 8)), rng.integers(-32768, 32768, (4, 8)),
                  rng.integers(-32768, 32768, (4, 2, 12))))
    # moderate: realistic values
    f3, f5, xt, it = realistic_settings(rng)
    mod = rng.integers(-12000, 12000, size=(N, 2))
    cases.append((mod, [f3, f5], np.array(xt), np.array(it), rng.integers(-8192, 8192, (4, 2, 12))))
    for x, freq, xt, it, cf in cases:
        for fifth in (0, 1):
            for bypass in (0, 1):
                coefs = [(list(map(int, cf[sb][0])), list(map(int, cf[sb][1]))) for sb in range(4)]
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
    for n, a, b in ((2, 16, 16), (16, 16, 16), (24, 16, 16), (2, 17, 16), (5, 17, 16)):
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
    # accumulator to system round trip
    acc = [(0, 0)] * 92
    acc = list(acc)
    acc[fm.acc_index(0, 1)] = (5, -3)
    R2, _ = fm.acc_to_system(acc)
    assert R2[1, 0] == np.conj(R2[0, 1]) and R2[0, 1] == complex(5, -3) * 2 ** -30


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
    assert rf.write(9, base + 0x430, 1, 0xF)[0] == 1    # index 12
    assert rf.write(10, base + 0x058, 0x8001, 0xF)[0] == 1
    assert rf.write(11, base + 0x058, 0x8000, 0xF)[0] == 0
    assert rf.write(12, base + 0x06C, 0, 0xF)[0] == 1
    assert rf.write(13, base + 0x06C, 0x100, 0x2)[0] == 0  # lane 1 only leaves [3:0] = 4
    assert rf.read(14, base + 0x06C)["value"] == 4
    assert rf.write(20, base + 0x00C, 1, 0x1)[0] == 0      # swap L3 at t = 20
    rf.advance(22)
    assert rf.write(22, base + 0x480, 1, 0xF)[0] == 1      # any flip pending
    assert rf.write(24, 0x2000 + 0x440, 1, 0xF)[0] == 0    # other chain unaffected
    # request at 20: b0 = first even beat entered after 20 (beat 12 at cycle 22), pending through beat 27
    rf.advance(37)
    assert rf.flip_pend(0, 37)
    assert rf.write(37, base + 0x480, 1, 0xF)[0] == 1
    rf.advance(38)
    assert not rf.flip_pend(0, 38)
    assert rf.write(38, base + 0x400, 7, 0xF)[0] == 0      # bank 0 now inactive
    assert rf.write(39, base + 0x440, 7, 0xF)[0] == 1      # bank 1 now active
    assert rf.chains[0]["coef_tl"][0][-1][0] == 6
    st = rf.read(50, base + 0x008)
    assert st["value"] & st["mask"] == (1 << 8) and st["mask"] & (1 << 8)


# ---------------------------------------------------------------------------
# CHECKER PLUMBING ON SYNTHETIC LOGS
# The logs below come from this model itself, so this exercises only the
# parsing, epoch split, replay and comparison of check_top, not the RTL.
# ---------------------------------------------------------------------------


def emulate_run(out_dir, test, n, fifth, seed, reset_at=None):
    import os
    import check_top as ct
    import gen_case as gc
    gc.main(["--seed", str(seed), "--test", test, "--chains", str(n), "--fifth", str(fifth), "--out", out_dir])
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
    cfg = dict(n_chain=n, frame_slots=32, cfr_en=0, fifth_en=fifth, farrow_en=fifth)
    sink = []
    timelines, ranges, counter_reads = ct.replay_registers(cfg, ops, ins, resets, ct.Report(), sink)
    for op, exp in sink:
        op["err"] = exp["err"] if exp["err"] is not None else 0
        if op["op"] == "R":
            op["data"] = exp["value"] & exp["mask"] if not op["err"] else 0
    lat = fm.forward_latency(0)
    outs = []
    for c in range(n):
        oc, od = [], []
        for e, (lo, hi) in enumerate(ranges[c]):
            cyc, val, dat = (a[lo:hi] for a in ins[c])
            if cyc.size == 0:
                continue
            tl = timelines[c][e]
            exp, _ = fm.forward_beats(dat, tl["regimes"], tl["coef_tl"], fifth)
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


def run_checker(out_dir, n, fifth):
    import contextlib
    import io
    import check_top as ct
    buf = io.StringIO()
    with contextlib.redirect_stdout(buf):
        rc = ct.main([out_dir, "--chains", str(n), "--fifth", str(fifth)])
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


TESTS = [
    test_qwave_table,
    test_zero_coefficients_pass_through,
    test_tone_extractor_gain,
    test_unit_coefficient_correction,
    test_against_scalar_reference,
    test_overflow_guards,
    test_correlation,
    test_solver,
    test_register_rules,
    test_checker_plumbing,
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
