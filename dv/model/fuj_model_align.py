from fractions import Fraction

import numpy as np

from fuj_model import rnd, sat

N_REF = 1024
WARM = 8  # sub-band samples the regeneration discards, a[0] is sample 8
LAG_MIN = -32
LAG_MAX = 32
N_LAGS = LAG_MAX - LAG_MIN + 1
FARROW_STEPS = 8
FARROW_TAPS = 4
FARROW_FRAC = 14


# ---------------------------------------------------------------------------
# COARSE SEARCH AND FRACTIONAL ESTIMATE
# ---------------------------------------------------------------------------


def _samples(arr, what):
    arr = np.asarray(arr, dtype=np.int64)
    if arr.ndim != 2 or arr.shape[1] != 2:
        raise ValueError(f"{what} must have shape (N, 2)")
    if arr.size and (arr.min() < -32768 or arr.max() > 32767):
        raise OverflowError(f"{what} outside 16-bit signed range")
    return arr


def _address(o, n_pre, j):
    """Capture address of o[j]; raise when it lies outside the stored capture."""
    addr = n_pre + np.asarray(j, dtype=np.int64)
    if addr.min() < 0 or addr.max() >= o.shape[0]:
        raise IndexError("alignment reads outside the captured observation")
    return addr


def fractional_k(pw_lo, pw_peak, pw_hi):
    """k in -4..4: 4 B / A rounded half away from zero, by comparisons only."""
    A = 2 * pw_peak - pw_lo - pw_hi
    B = pw_hi - pw_lo
    if A == 0:
        return 0
    up = sum(1 for i in range(1, 5) if 8 * B >= (2 * i - 1) * A)
    down = sum(1 for i in range(1, 5) if -8 * B >= (2 * i - 1) * A)
    return up - down


def align_search(a, o, n_pre, d0, q, farrow_en):
    """Search of one slot.

    a: alignment reference (1024, 2); o: observation by capture address
    (N, 2), so that o[j] of the search is row n_pre + j. Returns pw (65 ints,
    lags -32..32), lag, ea, eo, quality, k, di and f.
    """
    a = _samples(a, "reference")
    o = _samples(o, "observation")
    if a.shape[0] != N_REF:
        raise ValueError("reference must hold 1024 samples")
    aI, aQ = a[:, 0], a[:, 1]
    m = np.arange(N_REF, dtype=np.int64)
    lags = np.arange(LAG_MIN, LAG_MAX + 1, dtype=np.int64)
    addr = _address(o, n_pre, m[None, :] + WARM + d0 + lags[:, None])
    oI, oQ = o[addr, 0], o[addr, 1]

    # Each sum is below 2^42, so int64 holds X exactly
    XI = (aI * oI + aQ * oQ).sum(axis=1)
    XQ = (aI * oQ - aQ * oI).sum(axis=1)
    pw = [int(x) * int(x) + int(y) * int(y) for x, y in zip(XI, XQ)]

    best = 0
    for i in range(1, N_LAGS):
        if pw[i] > pw[best]:
            best = i
    lag = LAG_MIN + best

    ea = int((aI * aI + aQ * aQ).sum())
    op = addr[best]
    eo = int((o[op, 0] * o[op, 0] + o[op, 1] * o[op, 1]).sum())
    # A search with no correlation at all never passes
    quality = pw[best] > 0 and pw[best] * (1 << q) >= ea * eo

    # The eighths are measured in every build; farrow_en only decides how a
    # slot uses them (used_delay).
    if LAG_MIN < lag < LAG_MAX:
        k = fractional_k(pw[best - 1], pw[best], pw[best + 1])
    else:
        k = 0
    di = d0 + lag + (k // 8)
    f = k % 8
    return {"pw": pw, "lag": lag, "ea": ea, "eo": eo, "quality": bool(quality),
            "k": k, "di": di, "f": f, "d0": d0}


# ---------------------------------------------------------------------------
# REFERENCE START
# ---------------------------------------------------------------------------


N_PRE = 40  # observation samples stored before the reference starts
FRONT_LATENCY = 9  # cycles from the clk_obs edge that accepts a sample to its front output


def reference_start(store_39, tap_cycle, first_beat):
    """(b_ref, h) of a capture from the cycles at the ports.

    store_39 is the cycle in which the sample at address 39 is stored, the
    output cycle of the front. tap_cycle(b) gives the cycle in which beat b
    reaches the capture tap, or None when the beat was not recorded. The
    reference starts at the first even beat from first_beat on whose tap
    cycle comes after store_39, and h is 1 when that cycle is the one before
    the store of address 40 (store_39 + 2).
    """
    b = first_beat + first_beat % 2
    while True:
        t = tap_cycle(b)
        if t is None:
            return None, None
        if t > store_39:
            break
        b += 2
    if t == store_39 + 1:
        return b, 1
    if t == store_39 + 2:
        return b, 0
    raise ValueError(f"beat {b} reaches the capture tap in cycle {t}, after the store of address "
                     f"40 in cycle {store_39 + 2}, so the grid phase h is not defined")


# ---------------------------------------------------------------------------
# OUTCOME AND STORED DELAY
# ---------------------------------------------------------------------------


def grid_phase(retune_beat):
    """h of a slot: 1 when the owner's beat at the retune is even, else 0."""
    return 1 if retune_beat % 2 == 0 else 0


def used_delay(di, f, farrow_en=True):
    """Delay di + f / 8 as a slot uses it. Without the Farrow stage it is
    rounded to the nearest sub-band sample, halves up."""
    if farrow_en:
        return di, f
    return (8 * di + f + 4) // 8, 0


def parity_corrected(di, f, hs, h, farrow_en=True):
    """Stored delay di + f / 8, measured in a slot with grid phase hs, as a
    slot with grid phase h uses it: E = 8 di + f + 4 (hs - h)."""
    e = 8 * di + f + 4 * (hs - h)
    return used_delay(e // 8, e % 8, farrow_en)


def align_outcome(result, stored_valid, stored_di, stored_f, bank_zero, hs=0, h=0,
                  farrow_en=True):
    """(outcome, di, f, store) after a search.

    di and f are the delay the slot uses, None when the slot ends with
    ALIGN_FAIL. store is True when the measured delay replaces the stored one.
    hs is the grid phase of the slot that stored the delay and h that of this
    slot; a stored delay is used with the parity correction.
    """
    edge = result["lag"] in (LAG_MIN, LAG_MAX)
    # A stored delay outside the slot's capture window is not used
    d0 = result["d0"]
    if stored_valid and not (d0 + LAG_MIN - 1 <= stored_di <= d0 + LAG_MAX):
        stored_valid = False

    # R4-9: a stored delay with a nonzero bank is used whatever the peak is,
    # so the edge rule applies to a measurement only
    if stored_valid and not bank_zero:
        return ("UPDATE",) + parity_corrected(stored_di, stored_f, hs, h, farrow_en) + (False,)
    if result["quality"]:
        if edge:
            return "ALIGN_FAIL", None, None, False
        return ("UPDATE",) + used_delay(result["di"], result["f"], farrow_en) + (True,)
    if stored_valid:
        return ("UPDATE",) + parity_corrected(stored_di, stored_f, hs, h, farrow_en) + (False,)
    if not bank_zero:
        return "UPDATE", d0, 0, False
    return "ALIGN_FAIL", None, None, False


# ---------------------------------------------------------------------------
# FARROW STAGE
# ---------------------------------------------------------------------------


def _lagrange(i, u):
    if i == 0:
        return -u * (u - 1) * (u - 2) / 6
    if i == 1:
        return (u + 1) * (u - 1) * (u - 2) / 2
    if i == 2:
        return -(u + 1) * u * (u - 2) / 2
    return (u + 1) * u * (u - 1) / 6


def _round_half_away(x):
    """Exact for a Fraction."""
    mag = (abs(x) * 2 + 1) // 2
    return int(mag) if x >= 0 else -int(mag)


def farrow_table():
    """H[f][i] = round(2^14 L_i(f / 8)), half away from zero, 8 x 4 ints."""
    return [[_round_half_away(Fraction(1 << FARROW_FRAC) * _lagrange(i, Fraction(f, FARROW_STEPS)))
             for i in range(FARROW_TAPS)] for f in range(FARROW_STEPS)]


FARROW_H = farrow_table()


def farrow(o, n_pre, di, f, n):
    """e[j] for j = 0..n-1 as an int64 array (n, 2)."""
    o = _samples(o, "observation")
    if not 0 <= f < FARROW_STEPS:
        raise ValueError("f must be in 0..7")
    h = np.asarray(FARROW_H[f], dtype=np.int64)
    j = np.arange(n, dtype=np.int64)
    addr = _address(o, n_pre, j[:, None] + di - 1 + np.arange(FARROW_TAPS)[None, :])
    e = np.empty((n, 2), dtype=np.int64)
    for c in range(2):
        e[:, c] = sat(rnd((o[addr, c] * h[None, :]).sum(axis=1), FARROW_FRAC), 16)
    return e
