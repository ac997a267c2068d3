#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fuj_model as fm  # noqa: E402

N_CHAIN = 2
FLUSH = 128  # zero beats ahead of the replayed reference
REF_WORDS = 4096
SUB = REF_WORDS // 2
PRE = 40
# A beat on the capture's inputs in cycle t reached the capture tap in t - 1,
# one register earlier in the chain.
TAP_LAG = 1
POST = 2048 + 40
OBS_MAX = 4096
WARM = 8
CORR_FIRST = WARM + 2 * fm.RTAPS - 1  # correlation replay, past the region filter's transient
FULL_WINDOW = (fm.NTAPS - 4 + 3) // 4  # first extractor output whose taps all lie in the input
XT_ADV = 14  # advance count of the chain extractor's first L output
OUT_UPDATE = 0
OUT_STREAM_GAP = 3
MASK32 = 0xFFFFFFFF


def signed16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def pack_terms(terms):
    """[(I, Q)] * 3 -> integer {y3, y2, y1}, each {Q, I}."""
    word = 0
    for k, (i, q) in enumerate(terms):
        word |= ((int(q) & 0xFFFF) << 16 | (int(i) & 0xFFFF)) << (32 * k)
    return word


class Trace:
    def __init__(self, path):
        self.freq = None
        self.xtap = {}
        self.rtap = {}
        self.events = []
        adv, valid, stall, beat = [], [], [], []
        self.obs_cycles, self.obs_data = [], []
        self.resets = []
        self.complete = False
        with open(path) as f:
            for line in f:
                w = line.split()
                if not w:
                    continue
                tag = w[0]
                if tag == "C":
                    t, c = int(w[1]), int(w[2])
                    if c == 0:
                        assert t == len(adv), f"trace cycle {t} out of order"
                        adv.append([0] * N_CHAIN)
                        valid.append([0] * N_CHAIN)
                        stall.append([0] * N_CHAIN)
                        beat.append([0] * N_CHAIN)
                    adv[t][c] = int(w[3])
                    valid[t][c] = int(w[4])
                    stall[t][c] = int(w[5])
                    beat[t][c] = int(w[6], 16)
                elif tag == "O":
                    self.obs_cycles.append(int(w[1]))
                    self.obs_data.append(int(w[2], 16))
                elif tag == "P":
                    v = [int(x) for x in w[1:]]
                    self.freq = [[v[2 * c], v[2 * c + 1]] for c in range(N_CHAIN)]
                elif tag == "T":
                    self.xtap[(int(w[1]), int(w[2]))] = [int(x) for x in w[3:]]
                elif tag == "H":
                    self.rtap[(int(w[1]), int(w[2]))] = [int(x) for x in w[3:]]
                elif tag == "END":
                    self.complete = True
                else:
                    if tag == "Z":
                        self.resets.append(int(w[1]))
                    self.events.append(w)
        self.adv = np.array(adv, dtype=np.int64)
        self.valid = np.array(valid, dtype=np.int64)
        self.stall = np.array(stall, dtype=np.int64)
        self.beat = np.array(beat, dtype=np.uint64)
        self.obs_cycles = np.array(self.obs_cycles, dtype=np.int64)
        self.n_cycles = len(adv)
        # beat index of the beat entering in each cycle, counted from the last reset
        self.beat_index = np.zeros((self.n_cycles, N_CHAIN), dtype=np.int64)
        reset_mask = np.zeros(self.n_cycles, dtype=bool)
        reset_mask[[r for r in self.resets if r < self.n_cycles]] = True
        self.reset_mask = reset_mask
        for c in range(N_CHAIN):
            cnt = 0
            for t in range(self.n_cycles):
                if reset_mask[t]:
                    cnt = 0
                self.beat_index[t, c] = cnt
                if self.adv[t, c]:
                    cnt += 1

    def last_reset_before(self, t):
        r = [x for x in self.resets if x < t]
        return r[-1] if r else -1

    def chain_beats(self, c, t_from, t_to):
        """Entered beats of chain c in cycles [t_from, t_to), as uint64."""
        sel = self.adv[t_from:t_to, c] == 1
        return self.beat[t_from:t_to, c][sel]


def extract(xI, xQ, phase, taps_half, upper):
    """Extracted sub-band terms of sample sequence x, decimation grid at sample 0."""
    s, c = fm.nco_sincos(phase)
    taps = fm.sym_taps(taps_half)
    n_out = xI.size // 4
    out = []
    for bI, bQ in fm.basis(xI, xQ):
        vU, vL = fm.mix(bI, bQ, s, c)
        v = vU if upper else vL
        out.append((fm.decimate(v[0], taps, n_out), fm.decimate(v[1], taps, n_out)))
    return out


def region_filter(y, rtap, n_zero):
    """Symmetric region FIR on one component; the first n_zero inputs are preceded by zeros."""
    if len(rtap) != fm.RTAPS:
        raise ValueError(f"{len(rtap)} region taps in the trace, {fm.RTAPS} expected")
    h = np.concatenate([np.array(rtap, dtype=np.int64), np.array(rtap[::-1], dtype=np.int64)])
    yp = np.concatenate([np.zeros(h.size, dtype=np.int64), y])
    acc = np.zeros(y.size, dtype=np.int64)
    for i in range(h.size):
        acc += h[i] * yp[h.size - i:h.size - i + y.size]
    return fm.sat(fm.rnd(acc, 15), 16)


class Checker:
    def __init__(self, tr):
        self.tr = tr
        self.errors = 0
        self.notes = []
        self.capture_cycles = []
        self.feed_cycles = []
        self.phases = []
        self.compared_y = 0
        self.compared_chain = 0
        self.compared_fwd = 0
        self.compared_feed = 0
        self.outcomes = {}
        self.pre_counts = {}
        self.windows = {}
        self.half_counts = {}

    def error(self, msg):
        self.errors += 1
        if self.errors <= 30:
            print("ERROR", msg)

    # CAPTURE PREDICTION
    def predict_capture(self, t_s, c, D, t_stop):
        """Outcome, done cycle and capture data of a capture started in cycle t_s."""
        tr = self.tr
        obs_after = tr.obs_cycles[tr.obs_cycles > t_s]
        t_b = None
        refs = 0
        t = t_s
        while t < min(t_stop, tr.n_cycles):
            gap = (not tr.adv[t, c]) or (not tr.valid[t, c]) or tr.stall[t, c]
            if gap:
                return dict(outcome=OUT_STREAM_GAP, done=t + 2)
            if t_b is None:
                # samples stored in cycles before the beat's tap cycle
                n_tap = int(np.count_nonzero(obs_after < t - TAP_LAG))
                if tr.beat_index[t, c] % 2 == 0 and n_tap >= PRE:
                    t_b = t
                    refs = 1
            else:
                refs += 1
            if refs == REF_WORDS:
                break
            t += 1
        if refs < REF_WORDS:
            return dict(outcome=None, done=None)
        t_tap = t_b - TAP_LAG
        n_tap = int(np.count_nonzero(obs_after < t_tap))
        n_obs = min(PRE + D + POST, OBS_MAX)
        if obs_after.size < n_obs:
            return dict(outcome=None, done=None)
        t_o = int(obs_after[n_obs - 1])
        t_last = t_b + REF_WORDS - 1
        done = max(t_o + 1, t_last + 2) + 1
        # The half bit is clear when a sample is stored in the tap cycle of the
        # first reference beat.
        half = 0 if np.any(obs_after == t_tap) else 1
        return dict(outcome=OUT_UPDATE, done=done, t_b=t_b, n_tap=n_tap, n_obs=n_obs, half=half,
                    obs_first=int(np.searchsorted(tr.obs_cycles, t_s, side="right")))

    # REFERENCE MODEL OF ONE CAPTURE
    def model_capture(self, cap, c, sb):
        tr = self.tr
        pair = sb // 2
        upper = sb % 2 == 1
        F = tr.freq[c][pair]
        t_b = cap["t_b"]
        b_s = int(tr.beat_index[t_b, c])
        r0 = tr.last_reset_before(t_b) + 1
        beats = tr.chain_beats(c, r0, t_b + REF_WORDS)
        assert beats.size == b_s + REF_WORDS
        xI, xQ = fm.unpack_beats(beats)
        m_s = b_s // 2
        theta = (2 * b_s * F) & MASK32
        cap["theta"] = theta

        # chain's own extracted terms around the capture, from its whole history
        m_a = max(0, m_s - 16)
        n_a = 4 * m_a
        n_b = 2 * b_s + 2 * REF_WORDS
        ph = fm.nco_phase(np.arange(n_a, n_b), 0, F)
        yc = extract(xI[n_a:n_b], xQ[n_a:n_b], ph, tr.xtap[(c, sb)], upper)
        first_exact = 0 if m_a == 0 else FULL_WINDOW  # outputs with their whole window in the slice
        chain_y = {}
        for q in range(first_exact, yc[0][0].size):
            chain_y[m_a + q] = [(t[0][q], t[1][q]) for t in yc]

        # replayed reference with the zero flush, phase preloaded at the start beat
        cI, cQ = xI[2 * b_s:], xQ[2 * b_s:]
        zeros = np.zeros(2 * FLUSH, dtype=np.int64)
        tail = np.zeros(64, dtype=np.int64)
        rI = np.concatenate([zeros, cI, tail])
        rQ = np.concatenate([zeros, cQ, tail])
        k = np.arange(rI.size, dtype=np.int64) - 2 * FLUSH
        ph_r = ((theta + (k & MASK32) * F) & MASK32).astype(np.int64)
        yr = extract(rI, rQ, ph_r, tr.xtap[(c, sb)], upper)
        q0 = FLUSH // 2
        regen_y = {}
        for j in range(SUB):
            regen_y[j] = [(t[0][q0 + j], t[1][q0 + j]) for t in yr]

        # LE-4 in the model: regenerated terms equal the chain's after the filter fill
        for j in range(FULL_WINDOW, SUB):
            if regen_y[j] != chain_y.get(m_s + j):
                self.error(f"model: regenerated term {j} differs from the chain's sample {m_s + j}")
                break

        # region-filtered regressors from the zero-flushed stream
        rtap = tr.rtap[(c, pair)]
        yf = []
        for t in yr:
            yf.append((region_filter(t[0], rtap, q0), region_filter(t[1], rtap, q0)))
        phi = {}
        for j in range(WARM, SUB):
            phi[j] = pack_terms([(t[0][q0 + j], t[1][q0 + j]) for t in yf])
        cap.update(m_s=m_s, b_s=b_s, chain_y=chain_y, regen_y=regen_y, phi=phi)
        return cap

    def run(self):
        tr = self.tr
        ev = tr.events
        i = 0
        held = None  # capture held for a replay
        fwd_log = []
        while i < len(ev):
            w = ev[i]
            tag = w[0]
            if tag in ("K", "Z"):
                held = None
                i += 1
                continue
            if tag != "S":
                if tag in ("R",):
                    i = self.replay(i, held)
                    continue
                if tag in ("A", "D", "F"):
                    self.error(f"{tag} event at {w[1]} outside a phase")
                i += 1
                continue

            # capture phase
            t_s, c, sb, D = int(w[1]), int(w[2]), int(w[3]), int(w[4])
            held = None
            j = i + 1
            stop = None
            done_ev = None
            fwd_log = []
            while j < len(ev):
                tag2 = ev[j][0]
                if tag2 == "X":
                    fwd_log.append(ev[j])
                elif tag2 == "D" and done_ev is None:
                    done_ev = ev[j]
                elif tag2 in ("K", "Z") and done_ev is None:
                    stop = int(ev[j][1])
                    break
                elif tag2 in ("S", "R"):
                    break
                j += 1
            t_stop = stop if stop is not None else tr.n_cycles
            cap = self.predict_capture(t_s, c, D, t_stop)
            if cap["outcome"] is None or (stop is not None and cap["done"] > stop):
                if done_ev is not None:
                    self.error(f"capture at {t_s}: done at {done_ev[1]} although it was cleared")
                self.outcomes["aborted"] = self.outcomes.get("aborted", 0) + 1
                i = j
                continue
            if done_ev is None:
                self.error(f"capture at {t_s}: no done, expected at {cap['done']}")
                i = j
                continue
            t_d, outcome = int(done_ev[1]), int(done_ev[2])
            name = "update" if cap["outcome"] == OUT_UPDATE else "stream_gap"
            self.outcomes[name] = self.outcomes.get(name, 0) + 1
            if outcome != cap["outcome"] or t_d != cap["done"]:
                self.error(f"capture at {t_s}: outcome {outcome} at {t_d}, "
                           f"expected {cap['outcome']} at {cap['done']}")
            elif outcome == OUT_UPDATE:
                self.capture_cycles.append(t_d - t_s)
                self.model_capture(cap, c, sb)
                cap.update(chain=c, sb=sb, D=D, t_s=t_s)
                theta = int(done_ev[3], 16)
                if theta != cap["theta"]:
                    self.error(f"capture at {t_s}: latched phase {theta:08x}, "
                               f"expected {cap['theta']:08x}")
                self.phases.append(cap["theta"])
                if int(done_ev[4]) != cap["half"]:
                    self.error(f"capture at {t_s}: half bit {done_ev[4]}, expected {cap['half']}")
                self.half_counts[cap["half"]] = self.half_counts.get(cap["half"], 0) + 1
                self.pre_counts[cap["n_tap"]] = self.pre_counts.get(cap["n_tap"], 0) + 1
                self.check_fwd(cap, fwd_log)
                held = cap
            i = j
        return self.errors

    def check_fwd(self, cap, fwd_log):
        """Chain 0's own extractor outputs against the model and the replay."""
        if cap["chain"] != 0:
            return
        upper = cap["sb"] % 2
        for w in fwd_log:
            advcnt, up, y = int(w[2]), int(w[3]), int(w[4], 16)
            if advcnt < XT_ADV:
                continue
            m, odd = divmod(advcnt - XT_ADV, 2)
            if odd != up:
                self.error(f"forward path output at {w[1]}: upper flag {up}, expected {odd}")
                continue
            if up != upper or m not in cap["chain_y"]:
                continue
            if y != pack_terms(cap["chain_y"][m]):
                self.error(f"forward path sample {m} at {w[1]} differs from the model")
            self.compared_fwd += 1

    def replay(self, i, cap):
        tr = self.tr
        ev = tr.events
        t_r = int(ev[i][1])
        delay = int(ev[i][2])
        warm, length = int(ev[i][3]), int(ev[i][4])
        end = warm + length
        j = i + 1
        feed = []
        ys = []
        done_ev = None
        stop = None
        while j < len(ev):
            tag = ev[j][0]
            if tag == "A":
                feed.append(ev[j])
            elif tag == "Y":
                ys.append(ev[j])
            elif tag == "F" and done_ev is None:
                done_ev = ev[j]
            elif tag in ("K", "Z"):
                stop = int(ev[j][1])
                break
            elif tag in ("S", "R"):
                break
            j += 1
        if cap is None:
            if done_ev is None or int(done_ev[1]) != t_r + 1 or int(done_ev[2]) != OUT_STREAM_GAP:
                self.error(f"replay at {t_r} without a capture: expected STREAM_GAP at {t_r + 1}")
            if feed:
                self.error(f"replay at {t_r} without a capture fed {len(feed)} samples")
            self.outcomes["refused"] = self.outcomes.get("refused", 0) + 1
            return j

        # regenerated terms, in index order
        seen = 0
        for w in ys:
            if w[2] != "1":
                continue
            idx, y = int(w[3]), int(w[4], 16)
            if idx != seen:
                self.error(f"replay at {t_r}: term index {idx}, expected {seen}")
                break
            if y != pack_terms(cap["regen_y"][idx]):
                self.error(f"replay at {t_r}: regenerated term {idx} differs from the model")
            else:
                self.compared_y += 1
            if idx >= WARM and cap["chain"] == 0 and y == pack_terms(cap["chain_y"][cap["m_s"] + idx]):
                self.compared_chain += 1
            seen += 1

        # accumulator feed
        obs_first = cap["obs_first"]
        if warm < WARM or end > SUB:
            self.error(f"replay at {t_r}: samples {warm} to {end - 1} asked, outside {WARM} to {SUB - 1}")
            return j
        for n, w in enumerate(feed):
            jj = warm + n
            if jj >= end:
                self.error(f"replay at {t_r}: more than {length} samples fed")
                break
            phi, err, last = int(w[2], 16), int(w[3], 16), int(w[4])
            addr = PRE + delay + jj
            exp_err = tr.obs_data[obs_first + addr] if addr < cap["n_obs"] else None
            if phi != cap["phi"][jj] or err != exp_err or last != (jj == end - 1):
                self.error(f"replay at {t_r}: sample {jj} phi {phi:024x} e {err:08x} last {last}, "
                           f"expected {cap['phi'][jj]:024x} {exp_err} {int(jj == end - 1)}")
            else:
                self.compared_feed += 1
        if stop is not None and done_ev is None:
            self.outcomes["feed aborted"] = self.outcomes.get("feed aborted", 0) + 1
            return j
        if len(feed) != length:
            self.error(f"replay at {t_r}: {len(feed)} samples fed, expected {length}")
        if done_ev is None:
            self.error(f"replay at {t_r}: no done")
            return j
        if int(done_ev[2]) != OUT_UPDATE or (feed and int(done_ev[1]) != int(feed[-1][1]) + 1):
            self.error(f"replay at {t_r}: done {done_ev[1:]} after the last sample at "
                       f"{feed[-1][1] if feed else None}")
        self.feed_cycles.append(int(done_ev[1]) - t_r)
        self.outcomes["feed"] = self.outcomes.get("feed", 0) + 1
        self.windows[(warm, length)] = self.windows.get((warm, length), 0) + 1
        return j


def main():
    path = sys.argv[1]
    tr = Trace(path)
    ck = Checker(tr)
    ck.run()
    print(f"{path}: outcomes {ck.outcomes}")
    print(f"  observation samples stored before the tap cycle of the reference start {ck.pre_counts}")
    print(f"  replay windows (first sample, length) {ck.windows}")
    print(f"  half bits of the reference start {ck.half_counts}")
    print(f"  latched phases {[f'{p:08x}' for p in ck.phases]}")
    if ck.capture_cycles:
        print(f"  capture cycles, start to done: min {min(ck.capture_cycles)} "
              f"max {max(ck.capture_cycles)}")
    if (CORR_FIRST, SUB - CORR_FIRST) not in ck.windows:
        ck.error(f"no replay of the correlation window, samples {CORR_FIRST} to {SUB - 1}")
    if ck.feed_cycles:
        print(f"  feed cycles, start to done: min {min(ck.feed_cycles)} max {max(ck.feed_cycles)}")
    print(f"  regenerated terms compared {ck.compared_y}, equal to chain 0's own {ck.compared_chain}, "
          f"forward-path outputs compared {ck.compared_fwd}, fed samples compared {ck.compared_feed}")
    if not tr.complete:
        ck.error("the trace has no end marker, so the simulation stopped early")
    if ck.outcomes.get("feed", 0) == 0 or ck.compared_feed == 0:
        ck.error("no complete replay was checked")
    if len(ck.half_counts) < 2:
        ck.error("the captures did not reach both values of the half bit")
    if ck.errors:
        print(f"FAIL: {ck.errors} errors")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
