#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from fuj_model_align import N_REF as N_ALIGN, WARM, align_search  # noqa: E402

FULL = 32767
N_REF = 1039  # replay samples of one pass
PRE_MIN = 40
POST = 2088
OBS_DEPTH = 4096
FINE = 8  # eighths of a sample
# cycles from a replay request to its first sample, a little above the
# capture's own (128 flush beats, 8 discarded warm-up samples, the extractor and
# the region filter)
REPLAY_LATENCY = 170
TRIES = 20  # captures drawn before a directed case gives up

# al_live_i falls, counted from the done cycle of the search
DROP_NONE = 0
DROP_BEFORE_DONE = 1  # in the cycle before, placed by the search before
DROP_AT_DONE = 2
DROP_DONE_ONLY = 3  # low in the done cycle alone
DROP_AFTER_DONE = 4


def band_noise(rng, length, band):
    spec = np.fft.fft(rng.standard_normal(length) + 1j * rng.standard_normal(length))
    freq = np.fft.fftfreq(length)
    spec[np.abs(freq) > band] = 0
    sig = np.fft.ifft(spec)
    return sig / np.sqrt(np.mean(np.abs(sig) ** 2))


def quantize(sig, rms):
    v = np.round(sig * rms)
    out = np.stack([v.real, v.imag], axis=1)
    return np.clip(out, -FULL - 1, FULL).astype(np.int64)


class Sequence:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.ops = []
        self.arrays = {}

    def search(self, chain, sb, d0, q, bank_zero, ref, obs, n_pre, latency=REPLAY_LATENCY,
               gap_pct=0, abort_at=0, reconfig_at=0, budget=False, half=0, ended_at=0,
               live_drop=DROP_NONE, note=""):
        # abort_at ends the search with slot_clear at that cycle, or with a
        # reset when it is negative. ended_at lowers al_live_i from that cycle
        # on. reconfig_at -1 reconfigures the pair in the done cycle.
        sid = len([op for op in self.ops if op["op"] == "search"])
        self.arrays[f"ref{sid}"] = ref
        self.arrays[f"obs{sid}"] = obs
        self.ops.append({"op": "search", "id": sid, "chain": chain, "sb": sb, "d0": d0, "q": q,
                         "bank_zero": int(bank_zero), "n_pre": n_pre, "latency": latency,
                         "gap_pct": gap_pct, "abort_at": abort_at,
                         "reconfig_at": reconfig_at, "budget": budget, "half": half,
                         "ended_at": ended_at, "live_drop": live_drop,
                         "note": note})

    def reconfig(self, chain, pair):
        self.ops.append({"op": "reconfig", "chain": chain, "pair": pair})

    def reset(self):
        self.ops.append({"op": "reset"})

    def capture(self, d0, delay8, rms=6000.0, gain=0.7, snr_db=30.0, correlated=True,
                n_pre=None):
        """Reference stream and observation capture with o[j] = g a(j - delay8 / 8)."""
        rng = self.rng
        if n_pre is None:
            n_pre = int(rng.integers(PRE_MIN, PRE_MIN + 2))
        n_obs = min(n_pre + d0 + POST, OBS_DEPTH)
        offset = FINE * n_pre + max(delay8, 0) + 64
        length = 1 << int(np.ceil(np.log2(FINE * (n_obs + N_REF) + offset + 64)))
        band = 0.7 / (2 * FINE)
        fine = band_noise(rng, length, band)
        y = np.zeros((N_REF, 3, 2), dtype=np.int64)
        for term in range(3):
            src = fine if term < 2 else band_noise(rng, length, band)
            scale = 1.0 if term == 0 else 0.8
            y[:, term, :] = quantize(src[offset + FINE * np.arange(N_REF)] * scale, rms)
        if not correlated:
            fine = band_noise(rng, length, band)
        j = np.arange(n_obs) - n_pre
        sig = gain * fine[offset + FINE * j - delay8]
        noise = rng.standard_normal(n_obs) + 1j * rng.standard_normal(n_obs)
        sig = sig + noise * gain * 10 ** (-snr_db / 20) / np.sqrt(2)
        obs = quantize(sig, rms)
        return y, obs, n_pre

    def sparse_capture(self, d0, taps, n_pre=40):
        """Reference with one nonzero sample at m = 500, observation of chosen samples."""
        n_obs = min(n_pre + d0 + POST, OBS_DEPTH)
        y = np.zeros((N_REF, 3, 2), dtype=np.int64)
        y[500, 0, :] = (1000, 0)
        y[500, 1, :] = (1000, 0)
        obs = self.rng.integers(-40, 41, size=(n_obs, 2)).astype(np.int64)
        for lag, value in taps:
            obs[n_pre + 500 + d0 + lag, :] = value
        return y, obs, n_pre

    def full_scale(self, d0, lag, n_pre=41):
        """Random full-scale signs, observation an exact copy at an integer lag."""
        rng = self.rng
        n_obs = min(n_pre + d0 + POST, OBS_DEPTH)
        pick = np.array([-FULL - 1, FULL], dtype=np.int64)
        base = n_pre + d0 + lag + 64
        total = base + n_obs + N_REF + 64
        src = pick[rng.integers(0, 2, size=(total, 2))]
        y = np.zeros((N_REF, 3, 2), dtype=np.int64)
        for term in range(3):
            y[:, term, :] = src[base:base + N_REF]
        j = np.arange(n_obs) - n_pre
        obs = src[base + j - (d0 + lag)]
        return y, obs, n_pre

    def write(self, text_path, data_path):
        with open(text_path, "w", encoding="ascii") as f:
            for op in self.ops:
                if op["op"] == "reconfig":
                    f.write(f"RECONFIG {op['chain']} {op['pair']}\n")
                elif op["op"] == "reset":
                    f.write("RESET\n")
                else:
                    ref = self.arrays[f"ref{op['id']}"]
                    obs = self.arrays[f"obs{op['id']}"]
                    f.write(f"SEARCH {op['id']} {op['chain']} {op['sb']} {op['d0']} {op['q']} "
                            f"{op['bank_zero']} {op['n_pre']} {obs.shape[0]} {op['latency']} "
                            f"{op['gap_pct']} {op['abort_at']} {op['reconfig_at']} {op['half']} "
                            f"{op['ended_at']} {op['live_drop']}\n")
                    for row in ref.reshape(N_REF, 6):
                        f.write(" ".join(str(int(v)) for v in row) + "\n")
                    for row in obs:
                        f.write(f"{int(row[0])} {int(row[1])}\n")
            f.write("END\n")
        np.savez_compressed(data_path, ops=json.dumps(self.ops), **self.arrays)


def measure(y, obs, n_pre, d0, q, sb):
    """Model search in both builds, used only to place the directed cases."""
    a = y[:N_ALIGN, sb >> 1, :]
    return [align_search(a, obs, n_pre - WARM, d0, q, farrow_en) for farrow_en in (0, 1)]


def stored_capture(seq, d0, q, sb, avoid=None, rms=6000.0, low_energy=False):
    """A capture that stores the same integer delay in both builds, with a fraction.

    avoid is an integer delay the capture must not store, and low_energy asks
    for a reference energy below 2^16.
    """
    rng = seq.rng
    for _ in range(TRIES):
        lag = int(rng.integers(-25, 26))
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + int(rng.integers(1, 4)), rms=rms)
        plain, fine = measure(y, obs, n_pre, d0, q, sb)
        if not (plain["quality"] and fine["quality"] and plain["di"] == fine["di"] and fine["f"]):
            continue
        if fine["di"] == avoid or (low_energy and fine["ea"] >> 16):
            continue
        return y, obs, n_pre, fine["di"]
    raise RuntimeError("no capture stores a delay")


def residual_capture(seq, d0, q, sb):
    """An uncorrelated capture whose quality test fails in both builds."""
    for _ in range(TRIES):
        y, obs, n_pre = seq.capture(d0, 0, correlated=False)
        if not any(r["quality"] for r in measure(y, obs, n_pre, d0, q, sb)):
            return y, obs, n_pre
    raise RuntimeError("no uncorrelated capture fails the quality test")


def build(seed):
    seq = Sequence(seed)
    rng = seq.rng

    # LAGS AT EVERY PASS BOUNDARY
    # Lanes 0 and 15 of each pass, with a fractional part, on chain 0 L3.
    for lag in (-31, -17, -16, -1, 0, 15, 16, 31):
        frac = int(rng.integers(-7, 8))
        d0 = int(rng.integers(0, 200))
        seq.reset()
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + frac)
        seq.search(0, 0, d0, 3, True, y, obs, n_pre, budget=True,
                   note=f"lag {lag} and {frac}/8")

    # PEAKS AT THE SEARCH EDGES
    for lag, frac in ((-32, 0), (-32, 3), (32, 0), (32, -3), (-31, -3), (31, 3)):
        d0 = int(rng.integers(40, 300))
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + frac)
        seq.search(0, 1, d0, 3, True, y, obs, n_pre, gap_pct=10, note=f"edge lag {lag}")

    # NOMINAL DELAY LIMITS
    for d0 in (0, 1950):
        for lag in (-32, -5, 32):
            y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + int(rng.integers(-3, 4)))
            seq.search(1, 0, d0, 2, True, y, obs, n_pre, budget=(lag == -5),
                       note=f"nominal delay {d0}, lag {lag}")

    # STORED DELAY, DECORRELATED RESIDUAL AND A NONZERO BANK
    seq.reset()
    d0 = 120
    y, obs, n_pre = seq.capture(d0, 0, correlated=False)
    seq.search(0, 2, d0, 4, True, y, obs, n_pre, gap_pct=20, note="no stored delay, residual")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 7) + 2)
    seq.search(0, 2, d0, 4, True, y, obs, n_pre, note="first measurement")
    y, obs, n_pre = seq.capture(d0, 0, correlated=False)
    seq.search(0, 2, d0, 4, False, y, obs, n_pre, gap_pct=30, note="converged residual keeps")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 - 9) - 3)
    seq.search(0, 2, d0, 4, False, y, obs, n_pre, note="nonzero bank keeps the stored delay")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 - 9) - 3)
    seq.search(0, 2, d0, 4, True, y, obs, n_pre, note="zero bank measures again")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 32))
    seq.search(0, 2, d0, 4, True, y, obs, n_pre, note="edge peak keeps the stored delay")

    # RECONFIGURATION CLEARS
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 3) + 1)
    seq.search(1, 3, d0, 4, True, y, obs, n_pre, note="chain 1 U5 stored")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 4) - 1)
    seq.search(1, 1, d0, 4, True, y, obs, n_pre, note="chain 1 U3 stored")
    seq.reconfig(1, 1)
    y, obs, n_pre = seq.capture(d0, 0, correlated=False)
    seq.search(1, 3, d0, 4, False, y, obs, n_pre, note="residual after the reconfiguration")
    seq.reconfig(0, 1)
    y, obs, n_pre = seq.capture(d0, FINE * (d0 - 20) + 5)
    seq.search(0, 2, d0, 4, False, y, obs, n_pre, note="nonzero bank, delay cleared")

    # A reconfiguration of the pair during the search clears the stored delays,
    # and the search, measured on the old settings, stores nothing.
    for reconfig_at in (2000, 11000):
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + 2) + 3)
        seq.search(0, 3, d0, 4, True, y, obs, n_pre, reconfig_at=reconfig_at,
                   note=f"own pair reconfigured at cycle {reconfig_at}")

    # SLOT ENDED BY THE SCHEDULER
    # A search whose slot has ended stores nothing, whatever outcome ended it.
    for ended_at in (900, 6000, 11000):
        y, obs, n_pre, _ = stored_capture(seq, d0, 4, 3)
        seq.search(0, 3, d0, 4, True, y, obs, n_pre, ended_at=ended_at,
                   note=f"slot ended at cycle {ended_at}")
    y, obs, n_pre, _ = stored_capture(seq, d0, 4, 3)
    seq.search(0, 3, d0, 4, True, y, obs, n_pre, note="search after the ended slots")

    # STORE AT THE END OF THE DONE CYCLE
    # Every case starts from a stored delay other than the one it measures, so
    # a store in the wrong cycle changes the table. The searches run at the
    # same replay timing, which places the drop before the done cycle.
    seq.reset()
    d0 = int(rng.integers(100, 1800))
    chain, sb = 1, 2
    y, obs, n_pre, held = stored_capture(seq, d0, 4, sb)
    seq.search(chain, sb, d0, 4, True, y, obs, n_pre, note="stored before the done-cycle cases")
    for drop, where in ((DROP_BEFORE_DONE, "in the cycle before the done cycle"),
                        (DROP_AT_DONE, "in the done cycle"),
                        (DROP_DONE_ONLY, "in the done cycle alone"),
                        (DROP_AFTER_DONE, "in the cycle after the done cycle")):
        y, obs, n_pre, measured = stored_capture(seq, d0, 4, sb, avoid=held)
        seq.search(chain, sb, d0, 4, True, y, obs, n_pre, live_drop=drop,
                   note=f"slot ended {where}")
    held = measured

    # A reconfiguration of the pair in the done cycle clears both delays of
    # the pair and the search stores nothing, with the slot still live and
    # with the slot ended in the same cycle as the scheduler does it.
    for drop in (DROP_NONE, DROP_AT_DONE):
        y, obs, n_pre, _ = stored_capture(seq, d0, 4, sb + 1)
        seq.search(chain, sb + 1, d0, 4, True, y, obs, n_pre, note="other sub-band of the pair")
        y, obs, n_pre, held = stored_capture(seq, d0, 4, sb, avoid=held)
        seq.search(chain, sb, d0, 4, True, y, obs, n_pre, note="stored before the reconfiguration")
        y, obs, n_pre, _ = stored_capture(seq, d0, 4, sb, avoid=held)
        ended = " and slot ended" if drop else ""
        seq.search(chain, sb, d0, 4, True, y, obs, n_pre, reconfig_at=-1, live_drop=drop,
                   note=f"pair reconfigured{ended} in the done cycle")
    y, obs, n_pre, _ = stored_capture(seq, d0, 4, sb)
    seq.search(chain, sb, d0, 4, True, y, obs, n_pre, note="search after the done-cycle cases")

    # The alignment applies no energy test of its own, so a reference
    # energy with bits 47:16 all zero still stores.
    y, obs, n_pre, _ = stored_capture(seq, d0, 4, 1, rms=6.0, low_energy=True)
    seq.search(1, 1, d0, 4, True, y, obs, n_pre, note="reference energy below 2^16")

    # ABORTS
    for abort_at in (3, 900, 5000, 11190):
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + 11) + 4)
        seq.search(0, 0, d0, 3, True, y, obs, n_pre, abort_at=abort_at,
                   note=f"slot clear at cycle {abort_at}")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 11) + 4)
    seq.search(0, 0, d0, 3, True, y, obs, n_pre, note="search after the aborts")
    for reset_at in (4000, 11100):
        y, obs, n_pre = seq.capture(d0, FINE * (d0 - 6) + 1)
        seq.search(0, 1, d0, 3, True, y, obs, n_pre, abort_at=-reset_at,
                   note=f"reset at cycle {reset_at}")
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + 6) - 1)
        seq.search(0, 1, d0, 3, False, y, obs, n_pre, gap_pct=5,
                   note="start in the first cycle after the reset")

    # TIES AND FULL SCALE
    seq.reset()
    y, obs, n_pre = seq.sparse_capture(200, [(-3, (3000, 4000)), (5, (5000, 0))])
    seq.search(0, 0, 200, 3, True, y, obs, n_pre, gap_pct=15, note="tie, the lower lag wins")
    y, obs, n_pre = seq.sparse_capture(200, [(9, (0, -5000)), (10, (-4000, 3000)),
                                             (11, (0, 4000))])
    seq.search(0, 1, 200, 3, True, y, obs, n_pre, note="tie at the peak")
    y, obs, n_pre = seq.sparse_capture(200, [(-20, (4000, 0)), (-19, (3000, 0)),
                                             (-21, (3000, 0))])
    seq.search(0, 2, 200, 3, True, y, obs, n_pre, note="equal neighbours, k = 0")
    # Neighbours put 8 B exactly on (2i - 1) A, which rounds away from zero,
    # and one pair inside the k = 3 interval. Peaks sit next to pass edges.
    rounding = [((14, 20), (4, 6)), ((4, 38), (4, 14)), ((18, 40), (0, 2)), ((20, 44), (2, 6)),
                ((27, 9), (9, 3))]
    for index, (right, left) in enumerate(rounding):
        for sign in (1, -1):
            lag = (-17, 15, -1, 16, -16)[index] * sign
            hi, lo = (right, left) if sign > 0 else (left, right)
            peak = (5000, 0) if index < 4 else (3000, 0)
            taps = [(lag, peak), (lag + 1, (hi[0] * 100, hi[1] * 100)),
                    (lag - 1, (lo[0] * 100, lo[1] * 100))]
            y, obs, n_pre = seq.sparse_capture(300, taps)
            seq.search(0, 0, 300, 3, True, y, obs, n_pre, note=f"rounding case {index} at {lag}")
    y, obs, n_pre = seq.full_scale(500, 13)
    seq.search(1, 0, 500, 0, True, y, obs, n_pre, note="full-scale copy")
    y, obs, n_pre = seq.full_scale(500, 13)
    obs[:] = -FULL - 1
    y[:] = -FULL - 1
    seq.search(1, 1, 500, 0, True, y, obs, n_pre, note="full-scale constant, all lags tie")

    # EVERY EIGHTH
    for frac in range(-7, 8):
        d0 = int(rng.integers(0, 1951))
        lag = int(rng.integers(-30, 31))
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + frac, snr_db=60.0)
        seq.search(int(rng.integers(0, 2)), int(rng.integers(0, 4)), d0, 2, True, y, obs, n_pre,
                   latency=int(rng.integers(2, 300)), gap_pct=int(rng.integers(0, 30)),
                   note=f"lag {lag} and {frac}/8")

    # RANDOM
    for _ in range(10):
        d0 = int(rng.integers(0, 1951))
        lag = int(rng.integers(-34, 35))
        chain = int(rng.integers(0, 2))
        sb = int(rng.integers(0, 4))
        corr = bool(rng.random() < 0.8)
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag) + int(rng.integers(-7, 8)),
                                    correlated=corr, snr_db=float(rng.uniform(5, 40)))
        seq.search(chain, sb, d0, int(rng.integers(0, 8)), bool(rng.random() < 0.5), y, obs,
                   n_pre, latency=int(rng.integers(2, 300)), gap_pct=int(rng.integers(0, 50)),
                   half=int(rng.integers(0, 2)), note="random")

    # HALF BIT OF THE STORED DELAY
    # A delay measured with one half bit is used 4 eighths away in a slot with
    # the other, including a carry into the integer part in both directions.
    seq.reset()
    q = 4
    d0 = int(rng.integers(100, 1800))
    for chain, sb, half, frac in ((0, 0, 0, 2), (0, 1, 1, -2), (1, 2, 0, -3), (1, 3, 1, 3)):
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + int(rng.integers(-20, 21))) + frac,
                                    snr_db=60.0)
        seq.search(chain, sb, d0, q, True, y, obs, n_pre, half=half,
                   note=f"stored with half bit {half}")
        y, obs, n_pre = residual_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, False, y, obs, n_pre, half=1 - half,
                   note=f"stored with half bit {half}, used with {1 - half}")
        y, obs, n_pre = residual_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, True, y, obs, n_pre, half=1 - half, gap_pct=10,
                   note=f"stored with half bit {half}, zero bank, used with {1 - half}")
        y, obs, n_pre = residual_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, False, y, obs, n_pre, half=half,
                   note=f"stored with half bit {half}, used with the same")

    # A stored delay at the lower window edge moves below it with the half bit,
    # and still counts, because the window applies to the stored delay.
    seq.reset()
    y, obs, n_pre, di = stored_capture(seq, 600, q, 1)
    seq.search(0, 1, 600, q, True, y, obs, n_pre, half=0, note="stored at nominal delay 600")
    y, obs, n_pre = residual_capture(seq, di + 33, q, 1)
    seq.search(0, 1, di + 33, q, False, y, obs, n_pre, half=1,
               note="stored at d0 -33, used with the other half bit")

    # EDGE PEAK ON A LOADED BANK
    # A stored delay on a loaded bank is used whatever the search found, so a
    # correlated peak at lag -32 or +32 does not fail the slot.
    seq.reset()
    d0 = int(rng.integers(100, 1800))
    y, obs, n_pre, di = stored_capture(seq, d0, q, 2)
    seq.search(1, 2, d0, q, True, y, obs, n_pre, half=1, note="chain 1 L5 stored")
    for lag in (32, -32):
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + lag))
        seq.search(1, 2, d0, q, False, y, obs, n_pre, half=int(lag > 0),
                   note=f"edge lag {lag}, loaded bank keeps the stored delay")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 32))
    seq.search(1, 2, d0, q, True, y, obs, n_pre, note="edge lag 32, zero bank fails")

    # STORED DELAY AGAINST THE WINDOW OF A NEW NOMINAL DELAY
    # The delay is stored at one nominal delay and the next slot of the same
    # sub-band runs at another, so the stored delay sits at d0 + offset. Only
    # offsets -33 to +32 count as stored. Each offset is tried with a
    # residual on a loaded bank, a residual on a zero bank and a correlated
    # capture on a loaded bank.
    seq.reset()
    q = 4
    for chain, sb, offset in ((0, 1, -34), (0, 2, -33), (1, 0, 32), (1, 3, 33)):
        d0 = int(rng.integers(200, 1700))
        y, obs, n_pre, di = stored_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, True, y, obs, n_pre, note=f"stored at nominal delay {d0}")
        d0 = di - offset
        y, obs, n_pre = residual_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, False, y, obs, n_pre, gap_pct=10,
                   note=f"stored at d0 {offset:+d}, residual, loaded bank")
        y, obs, n_pre = residual_capture(seq, d0, q, sb)
        seq.search(chain, sb, d0, q, True, y, obs, n_pre,
                   note=f"stored at d0 {offset:+d}, residual, zero bank")
        y, obs, n_pre = seq.capture(d0, FINE * (d0 + int(rng.integers(-30, 31))) + 2)
        seq.search(chain, sb, d0, q, False, y, obs, n_pre,
                   note=f"stored at d0 {offset:+d}, correlated, loaded bank")

    # A stored delay near the top of the range, then a small nominal delay
    seq.reset()
    y, obs, n_pre, di = stored_capture(seq, 1900, q, 0)
    seq.search(1, 0, 1900, q, True, y, obs, n_pre, note="stored at nominal delay 1900")
    y, obs, n_pre = residual_capture(seq, 100, q, 0)
    seq.search(1, 0, 100, q, False, y, obs, n_pre, note=f"stored {di} at nominal delay 100")

    # A negative stored delay at both lower edges
    for offset in (-33, -34):
        seq.reset()
        for _ in range(TRIES):
            y, obs, n_pre = seq.capture(0, FINE * -30 + int(rng.integers(1, 4)))
            plain, fine = measure(y, obs, n_pre, 0, q, 2)
            if plain["quality"] and fine["quality"] and plain["di"] == fine["di"] < 0:
                break
        else:
            raise RuntimeError("no capture stores a negative delay")
        seq.search(0, 2, 0, q, True, y, obs, n_pre, note=f"stored {fine['di']} at nominal delay 0")
        d0 = fine["di"] - offset
        y, obs, n_pre = residual_capture(seq, d0, q, 2)
        seq.search(0, 2, d0, q, False, y, obs, n_pre,
                   note=f"negative stored delay at d0 {offset:+d}, residual, loaded bank")

    # LOADED BANK WITHOUT A STORED DELAY
    # A failed quality test uses d0 with no fraction and stores nothing.
    seq.reset()
    d0 = int(rng.integers(0, 1951))
    y, obs, n_pre = residual_capture(seq, d0, q, 3)
    seq.search(1, 3, d0, q, False, y, obs, n_pre, gap_pct=20, note="loaded bank after a reset")
    y, obs, n_pre, di = stored_capture(seq, d0, q, 1)
    seq.search(1, 1, d0, q, True, y, obs, n_pre, note="chain 1 U3 stored")
    seq.reconfig(1, 0)
    y, obs, n_pre = residual_capture(seq, d0, q, 1)
    seq.search(1, 1, d0, q, False, y, obs, n_pre, note="loaded bank after a reconfiguration")

    # NO CORRELATION
    # An all-zero reference or observation gives Pw = 0 at every lag, which
    # never passes the quality test.
    seq.reset()
    d0 = int(rng.integers(0, 1951))
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 5))
    y[:] = 0
    seq.search(0, 0, d0, 0, True, y, obs, n_pre, note="zero reference, zero bank")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 5))
    y[:] = 0
    seq.search(0, 0, d0, 31, False, y, obs, n_pre, note="zero reference, loaded bank")
    y, obs, n_pre, di = stored_capture(seq, d0, q, 2)
    seq.search(0, 2, d0, q, True, y, obs, n_pre, note="chain 0 L5 stored")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 5))
    y[:] = 0
    seq.search(0, 2, d0, 31, True, y, obs, n_pre, note="zero reference, stored delay")
    y, obs, n_pre = seq.capture(d0, FINE * (d0 + 5))
    obs[:] = 0
    seq.search(0, 1, d0, 31, False, y, obs, n_pre, note="zero observation, loaded bank")
    return seq


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--data", required=True)
    args = parser.parse_args()
    build(args.seed).write(args.out, args.data)


if __name__ == "__main__":
    main()
