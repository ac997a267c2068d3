import argparse
import os
import sys

import numpy as np

import aclr as aclr_meas
import closed_loop
import fuj_model as fm
import fuj_model_adapt as fa
import fuj_model_align as fal
import pa_model

TARGET_DB = 15.0
STABLE_LOSS_DB = 1.0
OP3_TOL_DB = 1.5
REGIONS = ("L3", "U3", "L5", "U5")
OUTCOME_CODE = {"UPDATE": 0, "ALIGN_FAIL": 9}
KEPT = 2040             # regenerated samples j = 8 .. 2047 that the regeneration keeps
# The correlation leaves out the region filter's transient on the kept samples,
# so it starts at j = 8 + 95 and runs over 1,945 samples.
RF_SKIP = 2 * fm.RTAPS - 1
REF_SEARCH_BEATS = 3000


def read_pa(path):
    """Recorded PA beats: (beat index, output (I, Q), input (I, Q))."""
    beats, out, inp = [], [], []
    with open(path) as f:
        for line in f:
            w = line.split()
            if len(w) != 3:
                raise ValueError(f"{path}: bad line {line.strip()}")
            beats.append(int(w[0]))
            out.append(int(w[1], 16))
            inp.append(int(w[2], 16))
    beats = np.array(beats, dtype=np.int64)
    if beats.size == 0 or np.any(np.diff(beats) != 1):
        raise ValueError(f"{path}: beats missing or not consecutive")
    return beats, fm.unpack_beats(np.array(out, dtype=np.uint64)), \
        fm.unpack_beats(np.array(inp, dtype=np.uint64))


def check_pa_model(pa, path):
    """The bench's PA model against pa_model.py on the recorded beats.

    The first beats lack the memory history, so the comparison starts at
    sample 4. Rounding in another order can move a result by one LSB.
    """
    _, (yI, yQ), (xI, xQ) = read_pa(path)
    pI, pQ = pa.q15((xI + 1j * xQ) / 32768.0)
    worst = int(max(np.abs(pI - yI)[4:].max(), np.abs(pQ - yQ)[4:].max()))
    return worst


def aclr_of(path):
    _, (yI, yQ), _ = read_pa(path)
    return aclr_meas.aclr((yI + 1j * yQ) / 32768.0)


def read_slots(path):
    slots = []
    with open(path) as f:
        for line in f:
            w = line.split()
            d = {w[i]: int(w[i + 1]) for i in range(0, len(w) - 1, 2)}
            slots.append(d)
    return slots


# ---------------------------------------------------------------------------
# RUN RECORDS
# ---------------------------------------------------------------------------


class Run:
    """Setup, event log and recorded streams of one bench run."""

    def __init__(self, d):
        self.d = d
        self.regs = {}
        self.orx_cfg = {}
        with open(os.path.join(d, "setup.txt")) as f:
            for line in f:
                w = line.split()
                if w and w[0] == "w":
                    self.regs[int(w[1], 16)] = int(w[2], 16)
                elif w and w[0] == "orx":
                    self.orx_cfg[w[1]] = float(w[2])
        self.apb, self.retunes, self.tuned, self.banks, self.status, self.figures = [], [], [], {}, {}, {}
        self.delay = {}
        self.first_cycle = []
        with open(os.path.join(d, "events.txt")) as f:
            for line in f:
                w = line.split()
                if not w:
                    continue
                if w[0] == "apb":
                    self.apb.append((w[1], int(w[2]), int(w[3], 16), int(w[4], 16), int(w[5])))
                elif w[0] == "retune":
                    self.retunes.append({"cyc": int(w[1]), "chain": int(w[3]), "beat": int(w[5]),
                                         "tune": int(w[7], 16), "settle": int(w[9]),
                                         "fine": int(w[11])})
                elif w[0] == "tuned":
                    self.tuned.append({"n_a": int(w[3]), "offset": int(w[5])})
                elif w[0] == "bank":
                    self.banks[(w[1], int(w[3]), int(w[4]))] = [int(v, 16) for v in w[5:]]
                elif w[0] == "status":
                    self.status[w[1]] = int(w[3], 16)
                elif w[0] == "subband":
                    self.delay[(w[1], int(w[3]))] = int(w[5], 16)
                elif w[0] == "figure":
                    self.figures.setdefault(w[1], []).append([float(v) for v in w[2:]])
                elif w[0] == "first_cycle":
                    self.first_cycle.append(w[1:])
        self.slots = read_slots(os.path.join(d, "slots.txt"))

    def chain_reg(self, offset, chain=0):
        return self.regs.get(fa.chain_addr(chain, offset), 0)

    def load_streams(self):
        beats = {}
        with open(os.path.join(self.d, "input.txt")) as f:
            for line in f:
                w = line.split()
                beats[int(w[1])] = (int(w[0]), int(w[2], 16))
        self.beats = beats
        rows = []
        with open(os.path.join(self.d, "orx.txt")) as f:
            for line in f:
                w = line.split()
                rows.append((int(w[0]), int(w[1]), int(w[2]), int(w[3]), int(w[4], 16), int(w[5], 16)))
        self.orx = np.array(rows, dtype=np.int64).reshape(-1, 6)

    def commit_beat(self):
        """b0 of the setup commit, the one that set the NCO words."""
        commit = [c for k, c, addr, _, _ in self.apb if k == "W" and addr == fa.chain_addr(0, fa.R_COMMIT)]
        t = commit[0]
        after = sorted(b for b, (cyc, _) in self.beats.items() if cyc > t and b % 2 == 0)
        if not after:
            raise ValueError("no beat recorded after the setup commit")
        b0 = after[0]
        if b0 - 1 not in self.beats and b0 - 2 not in self.beats:
            raise ValueError("beats around the setup commit are not recorded")
        return b0


def signed16(v):
    return v - 0x10000 if v & 0x8000 else v


def coef_words(words):
    ci = np.array([signed16(w & 0xFFFF) for w in words[:12]], dtype=np.int64)
    cq = np.array([signed16((w >> 16) & 0xFFFF) for w in words[:12]], dtype=np.int64)
    shift = 0 if len(words) < 13 or words[12] == 0xFFFFFFFF else words[12] & 0xF
    return ci, cq, shift


# ---------------------------------------------------------------------------
# REGENERATION, OBSERVATION FRONT AND CORRELATION FROM THE RECORDS
# ---------------------------------------------------------------------------


def region_filter(rtap, vI, vQ):
    return closed_loop.region_filter(rtap, vI, vQ)


def regenerate(run, b_ref, sb, n0, terms=3):
    """Extracted terms of a reference that starts at beat b_ref, before the region filter.

    128 zero beats flush the history and the NCO is preloaded with the phase
    of the reference start. Element j is sub-band sample j of the reference.
    """
    pair = fm.PAIR_OF_SB[sb]
    F = run.chain_reg(fa.R_NCO3 if pair == 0 else fa.R_NCO5)
    xtap = fm.sym_taps([signed16(run.chain_reg(fm.xtap_offset(sb, i))) for i in range(fm.XTAPS)])
    words = []
    for b in range(b_ref, b_ref + 4096):
        if b not in run.beats:
            return None
        words.append(run.beats[b][1])
    xI, xQ = fm.unpack_beats(np.array(words, dtype=np.uint64))
    flush = 256
    xI = np.concatenate([np.zeros(flush, dtype=np.int64), xI])
    xQ = np.concatenate([np.zeros(flush, dtype=np.int64), xQ])
    theta_ref = int(fm.nco_phase(2 * b_ref, n0, F))
    i = np.arange(xI.size, dtype=np.int64) - flush
    phase = ((theta_ref + (i & fm.MASK32) * F) & fm.MASK32).astype(np.int64)
    s, c = fm.nco_sincos(phase)
    n_out = xI.size // 4
    out = []
    for bI, bQ in fm.basis(xI, xQ)[:terms]:
        vU, vL = fm.mix(bI, bQ, s, c)
        v = vU if fa.UPPER[sb] else vL
        out.append((fm.decimate(v[0], xtap, n_out)[flush // 4:], fm.decimate(v[1], xtap, n_out)[flush // 4:]))
    return out


def region_terms(run, raw, sb, discard):
    """Region-filtered terms, the filter run from the flush on, after the discarded samples."""
    pair = fm.PAIR_OF_SB[sb]
    rtap = [signed16(run.chain_reg(fm.rtap_offset(pair, i))) for i in range(fm.RTAPS)]
    out = []
    for yI, yQ in raw:
        fI, fQ = region_filter(rtap, yI, yQ)
        out.append((fI[discard:], fQ[discard:]))
    return out


def error_stream(run, retune, sb, n0):
    """Normalized, region-filtered ORx samples popped after the retune."""
    pair = fm.PAIR_OF_SB[sb]
    F = run.chain_reg(fa.R_NCO3 if pair == 0 else fa.R_NCO5)
    theta = int(fm.nco_phase(2 * retune["beat"], n0, F)) >> 20
    ng = run.chain_reg(fa.R_NORM_GAIN + 4 * sb)
    g = closed_loop.effective_gain((signed16(ng & 0xFFFF), signed16(ng >> 16)), theta, fa.UPPER[sb])
    rtap = [signed16(run.chain_reg(fm.rtap_offset(pair, i))) for i in range(fm.RTAPS)]
    rows = run.orx[run.orx[:, 0] > retune["cyc"]]
    xI = fm.to_signed(rows[:, 4] & 0xFFFF, 16)
    xQ = fm.to_signed(rows[:, 4] >> 16, 16)
    eI, eQ = region_filter(rtap, *closed_loop.normalize(xI, xQ, g))
    return rows, eI, eQ, theta


def delay_fields(word):
    """(valid, di, f) of a DELAY register."""
    di = word & 0xFFF
    di = di - 0x1000 if di & 0x800 else di
    return bool(word >> 15 & 1), di, (word >> 12) & 7


def delay_word(valid, di, f):
    return (int(valid) << 15) | ((f & 7) << 12) | (di & 0xFFF)


def energy_start(run, retune, sb, n0, energy):
    """Even beat whose reference gives REF_ENERGY, searched for a failure message only.

    The regeneration keeps sub-band samples 8 to 2047 with the region
    filter run from the flush on, and the energy sums the alignment term
    over the correlated samples with a full lag history (j = 106 to 2047).
    """
    pair = fm.PAIR_OF_SB[sb]
    first = retune["beat"] + retune["beat"] % 2
    for b_ref in range(first, first + REF_SEARCH_BEATS, 2):
        raw = regenerate(run, b_ref, sb, n0, terms=pair + 1)
        if raw is None:
            return None
        aI, aQ = region_terms(run, raw[pair:pair + 1], sb, fal.WARM)[0]
        aI, aQ = aI[RF_SKIP + 3:KEPT], aQ[RF_SKIP + 3:KEPT]
        if int((aI * aI + aQ * aQ).sum()) == energy:
            return b_ref
    return None


def capture_rows(run, retune, tune_index, sb):
    """ORx samples accepted after the retune, and the row of the first settled one with
    the expected tag, whose front output starts the capture.

    Only a settled sample starts the capture: one accepted on the clk_obs edge settle + 1
    after the tuning edge, which starts cycle t0 + 2, or later. The record logs an accepted
    sample with the cycle before the edge.
    """
    rows = run.orx[run.orx[:, 0] > retune["cyc"]]
    tag = (sb << 3) | 0
    settled = retune["cyc"] + 2 * retune["settle"] + 3
    tagged = np.nonzero((rows[:, 5] == tag) & (rows[:, 2] == tune_index) & (rows[:, 0] >= settled))[0]
    return rows, (int(tagged[0]) if tagged.size else None)


def reference_start(run, retune, tune_index, sb, cfr):
    """(b_ref, h) where the capture rule puts the reference start, or a reason string.

    Address 0 holds the output after the first settled tagged one, so address 39 is the
    front output of row first + 40. Its store cycle is the accepting edge's cycle, the
    logged cycle + 1, plus the front latency. A beat reaches the tap when it enters with
    CFR_EN = 0 and when beat b + 36 enters with CFR_EN = 1.
    """
    rows, first = capture_rows(run, retune, tune_index, sb)
    if first is None:
        return "no ORx sample with the expected tag was recorded"
    if first + 41 >= rows.shape[0]:
        return "the record ends before address 40 of the capture"
    store_39 = int(rows[first + 40, 0]) + 1 + fal.FRONT_LATENCY
    shift = fm.LAT_CFR if cfr else 0

    def tap_cycle(b):
        entry = run.beats.get(b + shift)
        return None if entry is None else entry[0]

    try:
        b_ref, h = fal.reference_start(store_39, tap_cycle, retune["beat"] - shift)
    except ValueError as err:
        return str(err)
    if b_ref is None:
        return "a beat around the reference start was not recorded"
    return b_ref, h


def capture_stream(run, retune, tune_index, sb, n0):
    """Observation front outputs by capture address, address 0 after the first tagged one."""
    _, eI, eQ, theta = error_stream(run, retune, sb, n0)
    _, first = capture_rows(run, retune, tune_index, sb)
    if first is None:
        return None, theta
    r0 = first + 1
    return np.stack([eI[r0:], eQ[r0:]], axis=1), theta


def check_slot_record(run, slot, retune, tune_index, before_tag, after_tag, a, grid=None,
                      expect=None):
    """One recorded slot against the alignment, correlation and solver models.

    grid keeps, per sub-band, the grid phase h of the slot that stored the delay, and
    counts in "flipped" the slots that used a stored delay of the other phase. expect,
    when given, takes the model's outcome code, DELAY word, residual power and reference
    energy of the slot's sub-band.
    """
    fails = []
    name = f"slot {slot['slot']}"
    sb = slot["subband"]
    pair = fm.PAIR_OF_SB[sb]
    n0 = 2 * run.commit_beat()
    d0 = run.chain_reg(fa.R_NOM_DELAY)
    q = run.chain_reg(fa.R_ALIGN_Q)
    print(f"{name}: sub-band {fm.SB_NAMES[sb]}, outcome {slot['outcome']}, retune at beat "
          f"{retune['beat']}, NCO origin n0 = {n0}, NOM_DELAY {d0}, ALIGN_Q {q}")

    start = reference_start(run, retune, tune_index, sb, a.cfr)
    if isinstance(start, str):
        return [f"{name}: no reference start, {start}"]
    b_ref, h = start
    print(f"  reference start at beat {b_ref}, {b_ref - retune['beat']} beats after the retune, "
          f"grid phase h {h}")
    if h != fal.grid_phase(retune["beat"]):
        fails.append(f"{name}: the reference start gives h = {h}, the retune beat {retune['beat']} "
                     f"gives {fal.grid_phase(retune['beat'])}")
    o, theta = capture_stream(run, retune, tune_index, sb, n0)
    if o is None:
        return [f"{name}: no ORx sample with the expected tag was recorded"]

    # stored state before the slot
    sel_before = (run.status[before_tag] >> (8 + sb)) & 1
    sel_after = (run.status[after_tag] >> (8 + sb)) & 1
    active = run.banks[(before_tag, sb, sel_before)]
    bank_zero = all(w == 0 for w in active[:12])
    st_valid, st_di, st_f = delay_fields(run.delay[(before_tag, sb)])

    # alignment and error
    raw = regenerate(run, b_ref, sb, n0, terms=3)
    if raw is None:
        return fails + [f"{name}: the 4,096 reference beats from beat {b_ref} were not recorded"]
    terms = [(t[0][:KEPT], t[1][:KEPT]) for t in region_terms(run, raw, sb, fal.WARM)]
    ref = np.stack(terms[pair], axis=1)[:fal.N_REF]
    n_pre = fal.N_PRE
    try:
        res = fal.align_search(ref, o, n_pre, d0, q, a.farrow)
    except IndexError:
        return fails + [f"{name}: the search reads past the recorded capture"]
    hs = grid.get(sb, h) if grid is not None else h
    outcome, di, f, store = fal.align_outcome(res, st_valid, st_di, st_f, bank_zero, hs, h)
    e = None
    if outcome == "UPDATE":
        e = fal.farrow(o, n_pre, di, f, fal.WARM + KEPT)[fal.WARM + RF_SKIP:]

    got = run.delay[(after_tag, sb)]
    if grid is not None:
        if store:
            grid[sb] = h
        elif outcome == "UPDATE" and st_valid and hs != h:
            grid["flipped"] = grid.get("flipped", 0) + 1
            print(f"  stored delay of grid phase {hs} used in a slot of phase {h}")
    rho = res["pw"][res["lag"] - fal.LAG_MIN] / max(res["ea"] * res["eo"], 1)
    print(f"  alignment at n_pre {n_pre}: peak at lag {res['lag']}, k {res['k']}, measured delay "
          f"{res['di']} + {res['f']}/8, normalized peak {rho:.3f} against 2^-{q} = {2.0 ** -q:.3f}, "
          f"quality {'passes' if res['quality'] else 'fails'}, theta index {theta}")
    print(f"  stored delay before: valid {int(st_valid)}, {st_di} + {st_f}/8; active bank "
          f"{'all zero' if bank_zero else 'not zero'}; model outcome {outcome}, delay used "
          f"{di} + {f}/8, {'stored' if store else 'not stored'}")

    # slot outcome and DELAY register
    if OUTCOME_CODE[outcome] != slot["outcome"]:
        fails.append(f"{name}: the alignment model gives {outcome}, the slot ended with outcome "
                     f"{slot['outcome']}")
    want = delay_word(True, di, f) if store else run.delay[(before_tag, sb)]
    if expect is not None:
        expect[sb] = {"outcome": OUTCOME_CODE[outcome], "delay": want}
    print(f"  DELAY[{sb}] after the slot {got:04x}, model {want:04x}")
    if got != want:
        fails.append(f"{name}: DELAY[{sb}] is {got:04x} after the slot, the model gives {want:04x}")
    if outcome != "UPDATE":
        return fails

    # correlation, solve and the written bank
    corr_terms = [(t[0][RF_SKIP:], t[1][RF_SKIP:]) for t in terms]
    acc = fm.correlate(corr_terms, (e[:, 0], e[:, 1]), pair)
    if expect is not None:
        expect[sb].update(res=int(acc[fm.ACC_RES][0]), energy=int(acc[fm.ACC_ENERGY][0]))
    res_model, energy_model = int(acc[fm.ACC_RES][0]), int(acc[fm.ACC_ENERGY][0])
    print(f"  RES_POWER[{sb}] {slot['res']:#014x}, model {res_model:#014x}; REF_ENERGY[{sb}] "
          f"{slot['energy']:#014x}, model {energy_model:#014x}")
    if res_model != slot["res"]:
        fails.append(f"{name}: RES_POWER[{sb}] is {slot['res']:#x}, the model gives {res_model:#x}")
    if energy_model != slot["energy"]:
        fails.append(f"{name}: REF_ENERGY[{sb}] is {slot['energy']:#x} (low word "
                     f"{slot['energy'] & 0xFFFFFFFF:#010x}), the model gives {energy_model:#x} "
                     f"(low word {energy_model & 0xFFFFFFFF:#010x})")
        b_seen = energy_start(run, retune, sb, n0, slot["energy"])
        if b_seen is not None:
            side = "before" if b_seen < b_ref else "after"
            fails.append(f"{name}: REF_ENERGY[{sb}] is that of a reference from beat {b_seen}, "
                         f"{abs(b_ref - b_seen)} beats {side} the specified start at beat {b_ref}")
    oI, oQ, oE = coef_words(active)
    wI, wQ, wE = coef_words(run.banks[(after_tag, sb, 1 - sel_before)])
    R, p = fm.acc_to_system(acc)
    ref_solve = fm.solve_update(R, p, oI, oQ, run.chain_reg(fa.R_LAMBDA), run.chain_reg(fa.R_MU),
                                run.chain_reg(fa.R_NORM_BOUND), c_old_exp=oE)
    if ref_solve["outcome"] != fm.OUT_UPDATE:
        return fails + [f"{name}: the reference solve ends with outcome {ref_solve['outcome']}"]
    c_rtl = (wI + 1j * wQ) * 2.0 ** -(14 + wE)
    c_ref = ref_solve["c_new_real"]
    step = run.chain_reg(fa.R_MU) * 2.0 ** -15 * ref_solve["delta"]
    err = np.linalg.norm(c_rtl - c_ref) / max(np.linalg.norm(c_ref), np.linalg.norm(step))
    cond = np.linalg.cond(R)
    print(f"  bank {1 - sel_before} written, select {sel_before} -> {sel_after}, shift {wE}; "
          f"norm of c_new {np.linalg.norm(c_ref):.4f}, condition number of R {cond:.3g}, "
          f"relative error 2^{np.log2(max(err, 1e-30)):.2f}")
    if sel_after == sel_before:
        fails.append(f"{name}: the select did not flip after an UPDATE")
    if not err <= 2.0 ** -12:
        fails.append(f"{name}: c_new differs from the reference solve by 2^{np.log2(err):.2f}, "
                     f"limit 2^-12")
    return fails


def predistort_shift(y_terms, ci, cq, shift):
    """z[m] of one sub-band with fixed mantissas and shift."""
    M = y_terms[0][0].size
    PI = np.zeros(M, dtype=np.int64)
    PQ = np.zeros(M, dtype=np.int64)
    for k in range(fm.NORD):
        yI, yQ = y_terms[k]
        for dl in range(fm.NMEM):
            i = k * fm.NMEM + dl
            lI, lQ = fm.lag(yI, dl), fm.lag(yQ, dl)
            PI += ci[i] * lI - cq[i] * lQ
            PQ += ci[i] * lQ + cq[i] * lI
    return fm.sat(fm.rnd(PI, 14 + shift), 16), fm.sat(fm.rnd(PQ, 14 + shift), 16)


def check_forward(run, tag, name):
    """Recorded chain output against the forward path with the banks read at tag."""
    beats, _, (oI, oQ) = read_pa(os.path.join(run.d, name))
    # The model starts on an even beat, the chain's sub-band grid, and runs
    # past the last output by the NTAPS samples of look-ahead that the
    # interpolated correction needs.
    first = int(beats[0]) - 256
    first -= first % 2
    last = int(beats[-1]) + fm.NTAPS // 2 + 2
    if any(b not in run.beats for b in range(first, last + 1)):
        return [f"{name}: chain input around the recorded output is not in the record"]
    words = np.array([run.beats[b][1] for b in range(first, last + 1)], dtype=np.uint64)
    xI, xQ = fm.unpack_beats(words)
    n0 = 2 * run.commit_beat()
    s = fm.default_fwd_settings()
    s["freq"] = [run.chain_reg(fa.R_NCO3), run.chain_reg(fa.R_NCO5)]
    s["xtap"] = [[signed16(run.chain_reg(fm.xtap_offset(b, i))) for i in range(fm.XTAPS)] for b in range(4)]
    s["itap"] = [[signed16(run.chain_reg(fm.itap_offset(b, i))) for i in range(fm.XTAPS)] for b in range(4)]
    s.update(b=0, n0=[(n0 - 2 * first) & fm.MASK32] * 2)
    _, _, _, inner = fm.forward(xI, xQ, regimes=[s], return_internals=True)
    N = xI.size
    r_list = []
    shifts = []
    for pair in range(2):
        w = {}
        for sb in (2 * pair, 2 * pair + 1):
            sel = (run.status[tag] >> (8 + sb)) & 1
            ci, cq, shift = coef_words(run.banks[(tag, sb, sel)])
            shifts.append(shift)
            zI, zQ = predistort_shift(inner["y"][sb], ci, cq, shift)
            taps = fm.sym_taps(s["itap"][sb])
            w[sb] = (fm.interpolate(zI, taps, N), fm.interpolate(zQ, taps, N))
        sn, cs = inner["sc"][pair]
        r_list.append(fm.upshift(w[2 * pair], w[2 * pair + 1], sn, cs))
    yI, yQ, _ = fm.combine(xI, xQ, r_list)
    k = 2 * (int(beats[0]) - first)
    eI = yI[k:k + oI.size]
    eQ = yQ[k:k + oQ.size]
    bad = int(np.count_nonzero((eI != oI) | (eQ != oQ)))
    worst = int(max(np.abs(eI - oI).max(), np.abs(eQ - oQ).max()))
    print(f"  chain output after the update, {oI.size} samples, shifts {shifts}: {bad} differ from "
          f"the forward model, largest difference {worst} LSB")
    if bad:
        return [f"{name}: {bad} chain output samples differ from the forward model with the written banks"]
    return []


def check_slot(d, a, count=None, grid=None, expect=None):
    run = Run(d)
    grid = {} if grid is None else grid
    run.load_streams()
    own = [s for s in run.slots if s["own"] and s["valid"]]
    fails = []
    if not own:
        return ["no slot of the adapting chain was recorded"]
    tags = ["before"] + [f"after{i}" for i in range(len(own))]
    offset = fa.mixer_offset(fm.forward_latency(a.cfr))
    wrong = [t for t in run.tuned if t["offset"] != offset]
    if wrong:
        fails.append(f"{len(wrong)} tunings put the ORx mixer origin other than {offset} samples "
                     f"before the retune beat")
    for i, slot in enumerate(own[:count]):
        if slot["outcome"] not in OUTCOME_CODE.values():
            fails.append(f"slot {slot['slot']} ended with outcome {slot['outcome']}, not UPDATE")
            continue
        retune = [r for r in run.retunes if r["chain"] == 0 and r["cyc"] < slot["cycle"] - 2000][-1]
        tune_index = run.retunes.index(retune) + 1
        fails += check_slot_record(run, slot, retune, tune_index, tags[i], tags[i + 1], a, grid, expect)
    if os.path.exists(os.path.join(d, "pa_after0.txt")):
        fails += check_forward(run, "after0", "pa_after0.txt")
    return fails


def check_slot_parity(d, a):
    """Slots of one sub-band whose retune beats differ in parity, so that a stored delay is
    used on the other grid phase and RES_POWER holds the 4/8 correction."""
    grid = {}
    fails = check_slot(d, a, grid=grid)
    print(f"parity: {grid.get('flipped', 0)} slots used a stored delay of the other grid phase")
    if not grid.get("flipped"):
        fails.append("no slot used a stored delay of the other grid phase")
    return fails


def check_op3(d, a):
    run = Run(d)
    if "op3" not in run.figures:
        return ["no OP-3 figure in the event log"]
    r0, r1 = run.figures["op3"][0]
    mu = run.chain_reg(fa.R_MU) / 32768.0
    fall = 10 * np.log10(r1 / r0)
    want = 20 * np.log10(1 - mu)
    print(f"OP-3: residual over reference energy {r0:.4e} -> {r1:.4e}, {fall:.2f} dB, "
          f"(1 - mu)^2 is {want:.2f} dB, tolerance {OP3_TOL_DB} dB")
    if abs(fall - want) > OP3_TOL_DB:
        return [f"OP-3: one update changed the residual by {fall:.2f} dB, expected {want:.2f} dB"]
    return []


def check_op2(d, a):
    run = Run(d)
    fails = []
    ratios = [r[1] for r in run.figures.get("op2", [])]
    F = run.chain_reg(fa.R_NCO3)
    mine = [r for r in run.retunes if r["chain"] == 0]
    angles = [((2 * (r["beat"] - mine[0]["beat"]) * F) % 2 ** 32) / 2 ** 32 * 360 for r in mine]
    print("OP-2: NCO phase at each retune relative to the first, degrees: "
          + ", ".join(f"{v:.1f}" for v in angles))
    print("OP-2: residual over reference energy: " + ", ".join(f"{v:.4e}" for v in ratios))
    if len(ratios) < 4:
        fails.append(f"OP-2: {len(ratios)} updates recorded, 4 wanted")
    if any(b >= r for r, b in zip(ratios, ratios[1:])):
        fails.append("OP-2: the residual did not fall at every update")
    if len(set(round(v, 1) for v in angles[:len(ratios)])) < 2:
        fails.append("OP-2: the updates did not fall at different NCO phases")
    return fails


def check_gap(d, a):
    run = Run(d)
    own = [s for s in run.slots if s["own"] and s["valid"]]
    if not own or own[0]["outcome"] != 3:
        return ["the slot with the injected gap did not end with STREAM_GAP"]
    print(f"slot {own[0]['slot']} ended with STREAM_GAP")
    return []


def check_delay(d, a):
    fails = check_slot(d, a, count=1)
    run = Run(d)
    nom = run.chain_reg(fa.R_NOM_DELAY)
    with open(os.path.join(d, "orx_lpf.txt")) as f:
        orx_taps = sum(1 for line in f if line.strip() and not line.startswith("#"))
    loop = fa.loop_delay(int(run.orx_cfg["delay"]), orx_taps, int(run.orx_cfg["fine"]))
    if not nom - 31 <= loop <= nom + 31:
        print(f"BU-4: the bench's loop delay of about {loop} lies outside the search window at "
              f"NOM_DELAY {nom}, so only the alignment model's outcome is checked")
        return fails
    for tag in ("after0", "after1"):
        valid, di, f = delay_fields(run.delay[(tag, 0)])
        print(f"BU-4: DELAY[L3] {tag}: valid {int(valid)}, {di} + {f}/8, NOM_DELAY {nom}, "
              f"loop delay about {loop}")
        if not valid or not nom - 33 <= di <= nom + 32:
            fails.append(f"BU-4: no usable delay stored {tag} at NOM_DELAY {nom}")
    if run.delay[("after1", 0)] != run.delay[("after0", 0)]:
        fails.append("BU-4: the second slot changed the stored delay of a sub-band with coefficients")
    r0, r1 = run.figures["bu4"][0]
    print(f"BU-4: residual over reference energy {r0:.4e} -> {r1:.4e} "
          f"({10 * np.log10(r1 / r0):.2f} dB)")
    if not r1 < r0:
        fails.append(f"BU-4: the update at NOM_DELAY {nom} did not lower the residual")
    return fails


def check_reset(d, a):
    run = Run(d)
    if not run.first_cycle:
        return ["no access in the first cycle after the reset was made"]
    for w in run.first_cycle:
        print(f"first access after the {w[0]} reset: setup in cycle {w[1]}, read {w[2]}, "
              f"pslverr {w[3]}, {w[4]} wait states")
    return []


def check_pa_records(d, a, names):
    fails = []
    pa = pa_model.read_file(a.pa_file)
    for name in names:
        worst = check_pa_model(pa, os.path.join(d, name))
        print(f"PA model against pa_model.py on {name}: largest difference {worst} LSB")
        if worst > 1:
            fails.append(f"PA model differs from pa_model.py by {worst} LSB in {name}")
    return fails


def check_loop(d, a):
    fails = check_pa_records(d, a, ("pa_bypass.txt", "pa_dpd.txt"))
    bypass = aclr_of(os.path.join(d, "pa_bypass.txt"))
    final = aclr_of(os.path.join(d, "pa_dpd.txt"))
    gain = aclr_meas.improvement(bypass, final)
    print(aclr_meas.format_table([("bypass", bypass), ("after the updates", final),
                                  ("improvement", gain)]))
    for r in a.regions.split(","):
        if gain[r] < TARGET_DB:
            fails.append(f"{r} improves by {gain[r]:.2f} dB, target {TARGET_DB} dB")
    return fails


def check_stable(d, a):
    """ACLR from the first recorded update count to the last, against the first.

    The 15 dB target is not checked here, only what the loop keeps.
    """
    points = []
    for name in os.listdir(d):
        if name.startswith("pa_u") and name.endswith(".txt"):
            points.append((int(name[4:-4]), name))
    points.sort()
    if not points:
        return ["no PA output recorded before the last update"]
    points.append((None, "pa_dpd.txt"))
    fails = check_pa_records(d, a, ["pa_bypass.txt"] + [name for _, name in points])
    bypass = aclr_of(os.path.join(d, "pa_bypass.txt"))
    points = [(count, os.path.join(d, name)) for count, name in points]
    rows = []
    for count, path in points:
        rows.append((count, aclr_meas.improvement(bypass, aclr_of(path))))
    first_count, first = rows[0]
    regions = a.regions.split(",")
    print("improvement over bypass, dB, by update count (last: after every update)")
    print("updates " + " ".join(f"{r:>7s}" for r in regions))
    for count, gain in rows:
        label = "last" if count is None else str(count)
        print(f"{label:>7s} " + " ".join(f"{gain[r]:7.2f}" for r in regions))
    for count, gain in rows[1:]:
        label = "the last update" if count is None else f"update {count}"
        for r in regions:
            loss = first[r] - gain[r]
            if loss > STABLE_LOSS_DB:
                fails.append(f"{r} at {label} is {loss:.2f} dB below its figure at update "
                             f"{first_count}, limit {STABLE_LOSS_DB} dB")
    return fails


OUTCOME_NAME = ("UPDATE", "IDLE", "ORX_LOST", "STREAM_GAP", "RECONFIG", "LOW_SIGNAL", "ORX_TIMEOUT",
                "ORX_TAG", "ORX_CLIP", "ALIGN_FAIL", "SOLVE_FAIL", "NORM_FAIL", "OVERRUN", "ROLLBACK",
                "code 14", "code 15")
R47_INSIDE = (3, 20)    # beats from the stalled beat to b_last + 4, early and late start
R47_LATE = (-24, -3)


def events(d, key):
    rows = []
    with open(os.path.join(d, "events.txt")) as f:
        for line in f:
            w = line.split()
            if w and w[0] == key:
                rows.append(w[1:])
    return rows


def own_outcomes(run):
    return [s["outcome"] for s in run.slots if s["own"] and s["valid"]]


def check_r21(d, a, want):
    run = Run(d)
    fig = run.figures.get("r21")
    if not fig:
        return ["R2-1: no figure in the event log, the sequence did not finish"]
    outcome, sel, changed = (int(v) for v in fig[0][:3])
    print(f"R2-1: check slot ended {OUTCOME_NAME[outcome]}, BANK_SEL after it {sel}, "
          f"{changed} of 13 words of the inactive bank changed")
    fails = []
    if len(fig[0]) > 3:
        first, check, length = (int(v) for v in fig[0][3:6])
        # The guard point lies 8 cycles before the end, and the retune in the second or third cycle.
        index = (length - 8 - 1.5) - check
        print(f"R2-1: first solver write {first} cycles after the retune in the update slot and "
              f"{check} in the first check slot; slot length {length} puts the guard point near "
              f"write {index:.1f} of 0 to 12")
        if not 1 <= index <= 11:
            fails.append(f"R2-1: the guard point falls at write {index:.1f}, outside the writes")
    if OUTCOME_NAME[outcome] != want:
        fails.append(f"R2-1: the check slot ended {OUTCOME_NAME[outcome]}, expected {want}")
    return fails


def check_r21_norm(d, a):
    return check_r21(d, a, "NORM_FAIL")


def check_r21_overrun(d, a):
    return check_r21(d, a, "OVERRUN")


def check_r25(d, a):
    run = Run(d)
    fig = run.figures.get("r25")
    if not fig:
        return ["R2-5: no figure in the event log, the sequence did not finish"]
    outcome, sel_update, sel_soft, sel_clip = (int(v) for v in fig[0])
    print(f"R2-5: BANK_SEL after the update {sel_update}, after the software swap {sel_soft}, "
          f"after the clipped slot {sel_clip}; the clipped slot ended {OUTCOME_NAME[outcome]}")
    fails = []
    if OUTCOME_NAME[outcome] != "ORX_CLIP":
        fails.append(f"R2-5: the clipped slot ended {OUTCOME_NAME[outcome]}, expected ORX_CLIP")
    if sel_clip != sel_soft or sel_soft == sel_update:
        fails.append("R2-5: the software set is not active after the clipped slot")
    return fails


def first_tagged(run, retune, tag):
    """Cycle of the first settled ORx sample with the tag that the port accepted after the
    retune (see capture_stream)."""
    settled = retune["cyc"] + 2 * retune["settle"] + 3
    rows = run.orx[(run.orx[:, 0] >= settled) & (run.orx[:, 5] == tag)]
    return int(rows[0, 0]) if rows.size else None


def check_r47(d, a):
    """The stall is judged by the beat that m_axis presented in the stalled cycle against
    b_last + 4 of the stalled slot. The capture rule gives where the first slot's reference
    started after its first tagged ORx sample, and the stalled slot starts its reference
    the same number of cycles after its own first tagged sample.

    In the stalled slot the ORx already carries the expected tag at the retune, so a sample
    accepted before the retune can be the first tagged output of the front after the capture
    starts. The reference can then start up to the front's latency earlier. That latency is
    at most the first slot's lead less the 80 cycles of the 40-sample pre-roll, plus the CFR
    latency when the tap follows the CFR, so the stall must be inside, or after, the watch
    for both reference starts."""
    run = Run(d)
    run.load_streams()
    inject = events(d, "inject")
    stalls = events(d, "stall")
    own = [s for s in run.slots if s["own"] and s["valid"]]
    if not inject or not stalls or len(own) < 2:
        return ["R4-7: the stall was not injected or seen, or fewer than two slots were recorded"]
    first = own[0]
    if first["outcome"] != 0:
        return [f"R4-7: the first slot ended {OUTCOME_NAME[first['outcome']]}, so no reference start"]
    sb = first["subband"]
    tag = (sb << 3) | 0
    retune_at = int(inject[0][4])
    retune0 = [r for r in run.retunes if r["chain"] == 0 and r["cyc"] < first["cycle"] - 2000][-1]
    retune1 = [r for r in run.retunes if r["cyc"] == retune_at]
    if not retune1 or retune1[0]["chain"] != 0:
        return ["R4-7: the stalled slot's retune is not in the event log"]
    retune1 = retune1[0]
    start = reference_start(run, retune0, run.retunes.index(retune0) + 1, sb, a.cfr)
    if isinstance(start, str):
        return [f"R4-7: no reference start in the first slot, {start}"]
    b_ref0 = start[0]
    t0, t1 = first_tagged(run, retune0, tag), first_tagged(run, retune1, tag)
    if t0 is None or t1 is None or b_ref0 not in run.beats:
        return ["R4-7: no tagged ORx sample after a retune, or the reference start was not recorded"]
    lead = run.beats[b_ref0][0] - t0
    entry = {cyc: b for b, (cyc, _) in run.beats.items()}
    after = [entry[c] for c in range(t1 + lead, t1 + lead + 8) if c in entry]
    if not after:
        return ["R4-7: the beats of the stalled slot's reference start were not recorded"]
    b_ref1 = after[0] + after[0] % 2
    early = lead + (fm.LAT_CFR if a.cfr else 0) - 80
    early += early % 2
    end_beat = b_ref1 + 4095 + 4
    stall_cyc, presented = int(stalls[0][0]), int(stalls[0][2])
    margin = end_beat - presented
    late = a.r47_side == "late"
    print(f"R4-7: first tagged ORx sample {t0 - retune0['cyc']} cycles after the first retune and "
          f"{t1 - retune_at} after the second; the first reference started at beat {b_ref0}, "
          f"{lead} cycles after its tagged sample, {b_ref0 - retune0['beat']} beats after its "
          f"retune beat")
    print(f"R4-7: the stalled slot's reference starts at beat {b_ref1}, "
          f"{b_ref1 - retune1['beat']} beats after its retune beat, so the watch ends when beat "
          f"{end_beat} is presented, or {early} beats earlier; the stall in cycle {stall_cyc} "
          f"held beat {presented}, {margin} beats before the later end and {margin - early} "
          f"before the earlier, {len(stalls)} stalled cycles")
    fails = []
    if len(stalls) != 1:
        fails.append(f"R4-7: {len(stalls)} stalled output cycles, the case places one")
    window = R47_LATE if late else R47_INSIDE
    if early < 0 or not (window[0] <= margin - early and margin <= window[1]):
        fails.append(f"R4-7: the stall holds beat {presented}, {margin - early} to {margin} beats "
                     f"before b_last + 4, outside {window[0]} to {window[1]}")
    outcome = own[1]["outcome"]
    if late:
        print(f"R4-7: the slot stalled after the watch ended {OUTCOME_NAME[outcome]}, "
              f"expected any outcome but STREAM_GAP")
        if outcome == 3:
            fails.append("R4-7: a stall after the watch ended the slot with STREAM_GAP")
    else:
        print(f"R4-7: the stalled slot ended {OUTCOME_NAME[outcome]}, expected STREAM_GAP")
        if outcome != 3:
            fails.append(f"R4-7: the stalled slot ended {OUTCOME_NAME[outcome]}, expected STREAM_GAP")
    return fails


def check_r411(d, a):
    run = Run(d)
    outcomes = own_outcomes(run)
    if not events(d, "clk_obs_stop") or not outcomes:
        return ["R4-11: clk_obs was not stopped or no slot was recorded"]
    print(f"R4-11: the slot with clk_obs stopped ended {OUTCOME_NAME[outcomes[0]]}, expected ORX_TIMEOUT")
    if OUTCOME_NAME[outcomes[0]] != "ORX_TIMEOUT":
        return [f"R4-11: the slot ended {OUTCOME_NAME[outcomes[0]]}, expected ORX_TIMEOUT"]
    return []


def check_r23(d, a):
    run = Run(d)
    fig = run.figures.get("r23", [])
    if len(fig) < 4 or not events(d, "pa_alt"):
        return [f"R2-3: {len(fig)} slots recorded, 4 wanted, or the PA did not change"]
    fails = []
    delays = [int(v[2]) for v in fig]
    for i, (slot, outcome, delay) in enumerate(fig):
        valid, di, f = delay_fields(int(delay))
        print(f"R2-3: slot {int(slot)} {'after' if i >= 2 else 'before'} the PA change ended "
              f"{OUTCOME_NAME[int(outcome)]}, DELAY valid {int(valid)}, {di} + {f}/8")
    if any(v != delays[0] for v in delays):
        fails.append("R2-3: the stored delay changed")
    if not delay_fields(delays[0])[0]:
        fails.append("R2-3: no delay was stored")
    return fails


# chain-window offsets of the hardware-set registers
R_LAST_OUTCOME = 0x02C
R_FAIL_CNT = 0x030
R_RES_POWER = 0x0A0
R_UPDATE_CNT = 0x0C0
R_REF_ENERGY = 0x0D0
R_DELAY = 0x0F0
OUT_STREAM_GAP = 3


def read_sweeps(d):
    sweeps, fails = {}, []
    for w in events(d, "sweep"):
        if len(w) != 5:
            fails.append(f"sweep line not understood: {' '.join(w)}")
            continue
        sweeps.setdefault(w[0], {})[int(w[2], 16)] = (int(w[3], 16), int(w[4]))
    return sweeps, fails


def hw_words(expect, sbs, last_sb, last_outcome):
    """Hardware-set words after UPDATE slots of sbs, the last one of last_sb."""
    want = {R_LAST_OUTCOME: (1 << 8) | (last_sb << 4) | last_outcome, R_FAIL_CNT: 0}
    for sb in sbs:
        e = expect[sb]
        want[R_RES_POWER + 8 * sb] = e["res"] & 0xFFFFFFFF
        want[R_RES_POWER + 8 * sb + 4] = e["res"] >> 32
        want[R_REF_ENERGY + 8 * sb] = e["energy"] & 0xFFFFFFFF
        want[R_REF_ENERGY + 8 * sb + 4] = e["energy"] >> 32
        want[R_DELAY + 4 * sb] = e["delay"]
        want[R_UPDATE_CNT + 4 * sb] = 1
    return want


def check_regs_hw(d, a):
    """Sweeps of the chain window after two UPDATE slots and after a STREAM_GAP slot."""
    expect = {}
    fails = check_slot(d, a, count=2, expect=expect)
    sweeps, bad = read_sweeps(d)
    fails += bad
    if any(t not in sweeps for t in ("updated", "gap")):
        return fails + ["a register sweep is missing from the event log"]
    if any(sb not in expect or "res" not in expect[sb] for sb in (0, 1)):
        return fails + ["the model gives no UPDATE for L3 and U3, so no register value is expected"]

    # after the U3 update
    want = hw_words(expect, (0, 1), 1, expect[1]["outcome"])
    for off, value in sorted(want.items()):
        got, err = sweeps["updated"].get(off, (None, 1))
        print(f"  sweep after the updates: {off:03x} reads {got if got is None else f'{got:08x}'}, "
              f"model {value:08x}")
        if err or got != value:
            fails.append(f"sweep after the updates: word {off:03x} reads {got}, pslverr {err}, "
                         f"the model gives {value:08x}")
    for sb in (0, 1):
        for base in (R_RES_POWER + 8 * sb, R_REF_ENERGY + 8 * sb):
            if want[base] == 0 and want[base + 4] == 0:
                fails.append(f"word {base:03x} is zero in the model, so the sweep shows no set bit")
        if want[R_DELAY + 4 * sb] == 0:
            fails.append(f"DELAY[{sb}] is zero in the model, so the sweep shows no set bit")

    # STREAM_GAP stores nothing and is recorded with the next sub-band of the rotation
    gap_want = dict(want)
    gap_want[R_LAST_OUTCOME] = (1 << 8) | (2 << 4) | OUT_STREAM_GAP
    for off in range(R_RES_POWER, 0x100, 4):
        gap_want.setdefault(off, sweeps["updated"].get(off, (None, 1))[0])
    for off, value in sorted(gap_want.items()):
        got, err = sweeps["gap"].get(off, (None, 1))
        if err or got != value:
            fails.append(f"sweep after the STREAM_GAP slot: word {off:03x} reads {got}, pslverr {err}, "
                         f"expected {value}")
    print(f"  LAST_OUTCOME after the STREAM_GAP slot {sweeps['gap'].get(R_LAST_OUTCOME, (0, 0))[0]:08x}, "
          f"expected {gap_want[R_LAST_OUTCOME]:08x}")
    return fails


def check_op4(d, a):
    run = Run(d)
    fig = run.figures.get("op4", [])
    if not fig:
        return ["OP-4: no slot recorded"]
    print("OP-4: outcome and residual over reference energy per slot: "
          + ", ".join(f"{OUTCOME_NAME[int(v[1])]} {v[2]:.3e}" for v in fig))
    return []


def main(argv=None):
    here = os.path.dirname(os.path.abspath(__file__))
    ap = argparse.ArgumentParser(description="Checks of the closed-loop top-level tests")
    ap.add_argument("test")
    ap.add_argument("dir")
    ap.add_argument("--pa-file", default=os.path.join(here, "..", "tests", "cases", "pa_model.txt"))
    ap.add_argument("--regions", default="L3,U3,L5,U5", help="linearized sub-bands")
    ap.add_argument("--cfr", type=int, default=0, help="CFR_EN of the build under test")
    ap.add_argument("--farrow", type=int, default=1, help="FARROW_EN of the build under test")
    ap.add_argument("--r47-side", choices=("inside", "late"), default="inside",
                    help="R4-7 stall inside the stream watch or just after it")
    a = ap.parse_args(argv)
    checks = {"loop": check_loop, "loop3": check_loop, "stable": check_stable, "slot": check_slot, "op3": check_op3,
              "op2": check_op2, "idle": check_gap, "stall": check_gap, "delay": check_delay,
              "reset_obs": check_reset, "reset_dp": check_reset, "r21_norm": check_r21_norm,
              "r21_overrun": check_r21_overrun, "r25": check_r25, "r47": check_r47,
              "r411": check_r411, "r23": check_r23, "op4": check_op4,
              "slot_parity": check_slot_parity, "regs_hw": check_regs_hw, "ref_start": check_slot}
    if a.test not in checks:
        print(f"FAIL no check for test {a.test}")
        return 1
    fails = checks[a.test](a.dir, a)
    for f in fails:
        print("FAIL " + f)
    if fails:
        return 1
    print(f"PASS {a.test}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
