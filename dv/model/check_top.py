import argparse
import os
import sys

import numpy as np

import fuj_model as fm
import fuj_model_cfr as fc

MAX_SHOWN = 10
COUNT_SLACK_EARLY = 5  # an event this many cycles before the read is surely counted
COUNT_SLACK_CLEAR = 3  # an event this many cycles after the clear is surely counted
PIPE_SLACK = 6  # combiner position is taken as beat b + L - 2, give or take this many beats
CFR_WINDOW = fm.CFR_WINDOW
LAT_LIMIT = 80
LOST_SLACK = 6  # a reset loses the beats of the pipeline and the two-entry output buffer, plus margin
PEND_AFTER = 12  # cycles after the end of a FLIP_PEND window that count as just after it


class LogError(Exception):
    pass


# ---------------------------------------------------------------------------
# LOG PARSING
# ---------------------------------------------------------------------------


def read_lines(path, required=True):
    if not os.path.exists(path):
        if required:
            raise LogError(f"missing {os.path.basename(path)}")
        return None
    with open(path) as f:
        return [(i + 1, ln.split()) for i, ln in enumerate(f) if ln.strip()]


def parse_apb(path):
    ops = []
    for lineno, tok in read_lines(path):
        try:
            if tok[0] == "W" and len(tok) == 6:
                ops.append(dict(op="W", t=int(tok[1]), addr=int(tok[2], 16), data=int(tok[3], 16),
                                strb=int(tok[4], 16), err=int(tok[5])))
            elif tok[0] == "R" and len(tok) == 5:
                ops.append(dict(op="R", t=int(tok[1]), addr=int(tok[2], 16), data=int(tok[3], 16),
                                err=int(tok[4])))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise LogError(f"apb.log line {lineno} not understood: {' '.join(tok)}")
    for a, b in zip(ops, ops[1:]):
        if b["t"] <= a["t"]:
            raise LogError(f"apb.log cycles not increasing at cycle {b['t']}")
    return ops


def parse_in(path):
    cyc, val, dat = [], [], []
    for lineno, tok in read_lines(path):
        try:
            if len(tok) != 3 or tok[1] not in ("0", "1"):
                raise ValueError
            cyc.append(int(tok[0]))
            val.append(tok[1] == "1")
            dat.append(int(tok[2], 16))
        except ValueError:
            raise LogError(f"{os.path.basename(path)} line {lineno} not understood")
    cyc = np.array(cyc, dtype=np.int64)
    if np.any(np.diff(cyc) <= 0):
        raise LogError(f"{os.path.basename(path)} cycles not increasing")
    dat = np.array(dat, dtype=np.uint64)
    val = np.array(val, dtype=bool)
    if np.any(dat[~val] != 0):
        raise LogError(f"{os.path.basename(path)} logs data on an invalid beat")
    return cyc, val, dat


def parse_out(path):
    cyc, dat = [], []
    for lineno, tok in read_lines(path):
        try:
            if len(tok) != 2:
                raise ValueError
            cyc.append(int(tok[0]))
            dat.append(int(tok[1], 16))
        except ValueError:
            raise LogError(f"{os.path.basename(path)} line {lineno} not understood")
    return np.array(cyc, dtype=np.int64), np.array(dat, dtype=np.uint64)


def parse_rst(path):
    lines = read_lines(path, required=False)
    dp, obs = [], []
    if lines is None:
        return None, None
    for lineno, tok in lines:
        if len(tok) != 2 or tok[0] not in ("DP", "OBS"):
            raise LogError(f"rst.log line {lineno} not understood")
        (dp if tok[0] == "DP" else obs).append(int(tok[1]))
    return sorted(dp), sorted(obs)


# ---------------------------------------------------------------------------
# REPLAY
# ---------------------------------------------------------------------------


def split_epochs(cyc, resets):
    """Index ranges of each datapath-reset epoch; a line in the reset cycle belongs to the old epoch."""
    edges = [0] + [int(np.searchsorted(cyc, r, side="right")) for r in resets] + [cyc.size]
    return [(edges[i], edges[i + 1]) for i in range(len(edges) - 1)]


def pend_windows(rf, c):
    """Cycle spans (kind, first, last) in which FLIP_PEND is high only because of the CFR."""
    st = rf.chains[c]
    spans = []
    for f in st["flips"]:
        if f["applied"] and f["sbs"]:
            lo = rf.beat_cycle(c, f["b0"] + fm.flip_pend_last_beat(0))
            hi = rf.beat_cycle(c, f["b0"] + fm.flip_pend_last_beat(rf.cfg["cfr_en"]))
            if lo is not None and hi is not None and hi > lo:
                spans.append(("swap", lo + 1, hi))
    for h in st["holds"]:
        if h["end"] != float("inf"):
            spans.append(("reconfig", h["start"], h["end"]))
    return sorted(set(spans), key=lambda x: x[1])


def replay_registers(cfg, ops, ins, resets, report, sink=None):
    """Run apb.log through the register model; returns per chain, per epoch the forward timelines."""
    n = cfg["n_chain"]
    rf = fm.RegisterFile(cfg)
    epoch_ranges = [split_epochs(ins[c][0], resets) for c in range(n)]
    timelines = [[None] * (len(resets) + 1) for _ in range(n)]
    counter_reads = []

    def start_epoch(e):
        rf.reset()
        rf.beat_cycles = [ins[c][0][slice(*epoch_ranges[c][e])] for c in range(n)]

    def finish_epoch(e, until):
        rf.advance(until)
        for c in range(n):
            st = rf.chains[c]
            timelines[c][e] = dict(holds=st["holds"], commit_log=st["commit_log"], regimes=st["regimes"], coef_tl=st["coef_tl"], windows=st["windows"],
                                   cfr_regimes=st["cfr_regimes"], cfr_windows=st["cfr_windows"],
                                   events=st["events"], pend_windows=pend_windows(rf, c),
                                   commits=len([x for x in st["events"] if x[1] == "commit"]),
                                   flips=len([x for x in st["events"] if x[1] == "flip"]))

    epoch = 0
    start_epoch(0)
    for op in ops:
        t = op["t"]
        while epoch < len(resets) and resets[epoch] < t:
            finish_epoch(epoch, resets[epoch])
            epoch += 1
            start_epoch(epoch)
        late_clear = False
        if op["op"] == "W" and fm.rule_coef_write_at_clear_cycle() == "write_cleared":
            r = rf.decode(op["addr"])[2]
            late_clear = r is not None and r["kind"] == "COEF"
        rf.advance(t - 1 if late_clear else t)
        if op["op"] == "W":
            exp, why = rf.write(t, op["addr"], op["data"], op["strb"])
            rf.advance(t)
            report.access(op, exp, why)
            if sink is not None:
                sink.append((op, dict(err=exp, value=0, mask=0)))
        else:
            exp = rf.read(t, op["addr"])
            report.access(op, exp["err"], exp["reason"])
            if sink is not None:
                sink.append((op, exp))
            if exp["err"] == 0 and op["err"] == 0:
                if "counter" in exp:
                    c = (op["addr"] >> 12) - 1
                    st = rf.chains[c]
                    counter_reads.append(dict(op=op, chain=c, epoch=epoch, off=exp["counter"],
                                              clear=st["counter_clear"][exp["counter"]]))
                    if fm.rule_counter_read_clears():
                        st["counter_clear"][exp["counter"]] = t
                else:
                    report.read_data(op, exp)
    while epoch < len(resets):
        finish_epoch(epoch, resets[epoch])
        epoch += 1
        start_epoch(epoch)
    finish_epoch(epoch, float("inf"))
    return timelines, epoch_ranges, counter_reads


# ---------------------------------------------------------------------------
# REPORT
# ---------------------------------------------------------------------------


class Report:
    def __init__(self):
        self.beats = 0
        self.excluded = 0
        self.mismatch = []
        self.n_mismatch = 0
        self.err_mismatch = []
        self.read_mismatch = []
        self.unchecked = 0
        self.accesses = 0
        self.errors_expected = 0
        self.problems = []
        self.per_chain = {}
        self.latency = set()

    def access(self, op, exp, why):
        self.accesses += 1
        if exp is None:
            self.unchecked += 1
            return
        self.errors_expected += exp
        if exp != op["err"]:
            self.err_mismatch.append(f"{op['op']} cycle {op['t']} addr {op['addr']:04x}: pslverr "
                                     f"{op['err']}, expected {exp} ({why})")

    def read_data(self, op, exp):
        mask = exp["mask"]
        if mask == 0:
            self.unchecked += 1
            return
        if (op["data"] ^ exp["value"]) & mask:
            self.read_mismatch.append(f"R cycle {op['t']} addr {op['addr']:04x} ({exp['reason']}): "
                                      f"read {op['data']:08x}, expected {exp['value']:08x} mask {mask:08x}")

    def counter(self, op, lo, hi, name):
        op["bounds"] = (lo, hi)
        if not lo <= op["data"] <= hi:
            self.read_mismatch.append(f"R cycle {op['t']} addr {op['addr']:04x} ({name}): "
                                      f"read {op['data']}, expected {lo} to {hi}")


# ---------------------------------------------------------------------------
# FORWARD PATH
# ---------------------------------------------------------------------------


def excluded_mask(n_beats, windows, half=fm.FWD_WINDOW):
    ex = np.zeros(n_beats, dtype=bool)
    for b0 in windows:
        ex[max(0, b0 - half):max(0, min(n_beats, b0 + half))] = True
    return ex


def longest_run(flags):
    best = run = 0
    for f in flags:
        run = run + 1 if f else 0
        best = max(best, run)
    return best


def expected_beats(cfg, dat, tl, cfr_stats):
    """Model output per beat. With the CFR, each CFR regime runs over the whole
    input and supplies the beats from its start to the next regime."""
    if not cfg["cfr_en"]:
        return fm.forward_beats(dat, tl["regimes"], tl["coef_tl"], cfg["fifth_en"])
    exp, flag = fc.forward_beats_cfr(dat, tl["cfr_regimes"], tl["regimes"], tl["coef_tl"], cfg["fifth_en"])

    # peaks of each active stage inside each regime
    xI, xQ = fm.unpack_beats(dat)
    n_beats = dat.size
    starts = [b0 for b0, _ in tl["cfr_regimes"]] + [n_beats]
    for (b0, st), b1 in zip(tl["cfr_regimes"], starts[1:]):
        lo, hi = min(b0, n_beats), min(b1, n_beats)
        if hi <= lo:
            continue
        vI, vQ = xI, xQ
        for t in range(2):
            if (st["ctrl"] >> t) & 1:
                continue
            p = fc.cfr_peaks(vI, vQ, st["thresh"][t])
            beats = np.zeros(n_beats, dtype=bool)
            beats[p // 2] = True
            cfr_stats["peaks"][t] += int(np.count_nonzero(beats[lo:hi]))
            inside = p[(p >= 2 * lo) & (p < 2 * hi)]
            cfr_stats["close"][t] += int(np.count_nonzero(np.diff(inside) < fc.PULSE_TAPS))
            cfr_stats["run"][t] = max(cfr_stats["run"][t], longest_run(beats[lo:hi]))
            vI, vQ = fc.cfr_stage(vI, vQ, st["thresh"][t], st["pulse_I"][t], st["pulse_Q"][t], 0)
        if st["ctrl"] & 3 == 3:
            continue
        seg = slice(2 * lo, 2 * hi)
        mag_in = np.hypot(xI[seg].astype(np.float64), xQ[seg].astype(np.float64))
        mag_out = np.hypot(vI[seg].astype(np.float64), vQ[seg].astype(np.float64))
        cfr_stats["in_peak"] = max(cfr_stats["in_peak"], float(mag_in.max()))
        cfr_stats["out_peak"] = max(cfr_stats["out_peak"], float(mag_out.max()))
    return exp, flag


def check_chain_epoch(cfg, c, e, ins, outs, tl, args, report, sat_info, cfr_stats=None):
    cyc, val, dat = ins
    ocyc, odat = outs
    n_beats = cyc.size
    if n_beats == 0:
        if ocyc.size:
            report.problems.append(f"chain {c} epoch {e}: {ocyc.size} outputs without any input")
        return
    if cfr_stats is None:
        cfr_stats = dict(peaks=[0, 0], run=[0, 0], close=[0, 0], in_peak=0.0, out_peak=0.0)
    exp, flag = expected_beats(cfg, dat, tl, cfr_stats)
    ex = excluded_mask(n_beats, tl["windows"])
    if cfg["cfr_en"]:
        ex |= excluded_mask(n_beats, tl["cfr_windows"], CFR_WINDOW)
    vidx = np.nonzero(val)[0]
    n_out = ocyc.size
    if n_out > vidx.size:
        report.problems.append(f"chain {c} epoch {e}: {n_out} outputs for {vidx.size} valid inputs")
        n_out = vidx.size
    short = vidx.size - n_out
    max_lost = args.max_lost if args.max_lost is not None else fm.forward_latency(cfg["cfr_en"]) + LOST_SLACK
    if short > max_lost:
        report.problems.append(f"chain {c} epoch {e}: {short} valid beats never left (limit {max_lost})")
    beats = vidx[:n_out]
    lat = fm.forward_latency(cfg["cfr_en"])
    early = np.nonzero(ocyc[:n_out] < cyc[beats] + lat)[0]
    if early.size:
        k = early[0]
        report.problems.append(f"chain {c} epoch {e}: beat {beats[k]} entered in cycle {cyc[beats[k]]} "
                               f"left in cycle {ocyc[k]}, before the latency {lat}")
    if getattr(args, "exact_latency", False) and n_out:
        seen = ocyc[:n_out] - cyc[beats]
        report.latency.update(int(v) for v in np.unique(seen))
        off = np.nonzero(seen != lat)[0]
        if off.size:
            k = off[0]
            report.problems.append(f"chain {c} epoch {e}: {off.size} beats left after other than {lat} cycles, "
                                   f"first beat {beats[k]} after {seen[k]}")
    cmp = ~ex[beats]
    if cfg["cfr_en"]:
        active = np.zeros(n_beats, dtype=bool)
        starts = [b0 for b0, _ in tl["cfr_regimes"]] + [n_beats]
        for (b0, st), b1 in zip(tl["cfr_regimes"], starts[1:]):
            active[min(b0, n_beats):min(b1, n_beats)] = st["ctrl"] & 3 != 3
        cmp_active = cmp & active[beats]
    if cfg["cfr_en"] and cmp_active.any():
        oI, oQ = fm.unpack_beats(odat[:n_out][cmp_active])
        seen = float(np.hypot(oI.astype(np.float64), oQ.astype(np.float64)).max())
        cfr_stats["seen_peak"] = max(cfr_stats.get("seen_peak", 0.0), seen)
    bad = np.nonzero(cmp & (odat[:n_out] != exp[beats]))[0]
    report.beats += int(cmp.sum())
    report.excluded += int((~cmp).sum())
    report.per_chain[c] = report.per_chain.get(c, 0) + int(cmp.sum())
    report.n_mismatch += bad.size
    for k in bad[:MAX_SHOWN]:
        b = beats[k]
        report.mismatch.append(f"chain {c} epoch {e} beat {b} (in cycle {cyc[b]}, out cycle {ocyc[k]}): "
                               f"expected {int(exp[b]):016x} seen {int(odat[k]):016x}")
    sat_info[(c, e)] = dict(cyc=cyc, val=val, flag=flag, ex=ex)


def count_bounds(events_certain, events_possible, clear, t):
    """Bounds on a counter read at t that was cleared at clear (None: epoch start)."""
    lo_from = -np.inf if clear is None else clear + COUNT_SLACK_CLEAR
    hi_from = -np.inf if clear is None else clear - 2
    lo = int(np.count_nonzero((events_certain[0] > lo_from) & (events_certain[1] <= t - COUNT_SLACK_EARLY)))
    hi = int(np.count_nonzero((events_possible[1] > hi_from) & (events_possible[0] <= t)))
    return lo, hi


def check_counters(cfg, counter_reads, ins, epoch_ranges, sat_info, report):
    lat = fm.forward_latency(cfg["cfr_en"])
    for rd in counter_reads:
        c, e, off, op = rd["chain"], rd["epoch"], rd["off"], rd["op"]
        cyc_all, val_all, _ = ins[c]
        lo_i, hi_i = epoch_ranges[c][e]
        cyc = cyc_all[lo_i:hi_i].astype(np.float64)
        val = val_all[lo_i:hi_i]
        if off == 0x020:
            idle = cyc[~val]
            lo, hi = count_bounds((idle, idle), (idle, idle), rd["clear"], op["t"])
            report.counter(op, lo, hi, "IDLE_CNT")
        elif off == 0x028:
            info = sat_info.get((c, e))
            if info is None:
                report.unchecked += 1
                continue
            b = np.arange(cyc.size)

            def at(idx):
                out = np.full(idx.size, np.inf)
                ok = (idx >= 0) & (idx < cyc.size)
                out[ok] = cyc[idx[ok]]
                return out

            first = at(b + lat - 2 - PIPE_SLACK)
            last = at(b + lat - 2 + PIPE_SLACK)
            sure = info["val"] & info["flag"] & ~info["ex"]
            maybe = info["val"] & (info["flag"] | info["ex"])
            lo, hi = count_bounds((first[sure], last[sure]), (first[maybe], last[maybe]), rd["clear"], op["t"])
            report.counter(op, lo, hi, "SAT_CNT")
        else:
            report.unchecked += 1


def pend_window_cover(ops, timelines, resets, n_chain):
    """COEF writes and STATUS reads inside each kind of window and just after its end."""
    cover = {(kind, where, what): 0 for kind in ("swap", "reconfig") for where in ("inside", "after")
             for what in ("COEF write", "STATUS read")}
    edges = {(kind, where): 0 for kind in ("swap", "reconfig") for where in ("last", "next")}
    for op in ops:
        c = (op["addr"] >> 12) - 1
        off = op["addr"] & 0xFFF
        if not 0 <= c < n_chain:
            continue
        if op["op"] == "W" and 0x400 <= off < 0x600:
            what = "COEF write"
        elif op["op"] == "R" and off == 0x008:
            what = "STATUS read"
        else:
            continue
        e = int(np.searchsorted(np.array(resets, dtype=np.int64), op["t"], side="left"))
        tl = timelines[c][e]
        if tl is None:
            continue
        for kind, lo, hi in tl["pend_windows"]:
            if what == "COEF write" and op["t"] in (hi, hi + 1):
                edges[(kind, "last" if op["t"] == hi else "next")] += 1
            if lo <= op["t"] <= hi:
                cover[(kind, "inside", what)] += 1
            elif hi < op["t"] <= hi + PEND_AFTER:
                cover[(kind, "after", what)] += 1
    return cover, edges


AIMED_KINDS = ("COEF write in the application cycle of a reconfiguration",
               "COEF write before the application, after the access that made the reconfiguration",
               "COEF write in the last cycle held by a reconfiguration",
               "COEF write in the first cycle after a reconfiguration hold",
               "swap cancelled by a reconfiguration at its boundary",
               "commit that waited for the previous set")


def aimed_cover(ops, timelines, resets, n_chain):
    """Accesses that the aimed scripts must place on exact cycles, counted from the model's timeline."""
    hits = {k: 0 for k in AIMED_KINDS}
    for c in range(n_chain):
        for tl in timelines[c]:
            if tl is None:
                continue
            for entry in tl["commit_log"]:
                if entry["cancelled"]:
                    hits[AIMED_KINDS[4]] += 1
                if entry["waited"]:
                    hits[AIMED_KINDS[5]] += 1
    for op in ops:
        c = (op["addr"] >> 12) - 1
        off = op["addr"] & 0xFFF
        if op["op"] != "W" or not 0 <= c < n_chain or not 0x400 <= off < 0x600:
            continue
        e = int(np.searchsorted(np.array(resets, dtype=np.int64), op["t"], side="left"))
        tl = timelines[c][e]
        if tl is None:
            continue
        spans = {(h["request"], h.get("app"), h["end"]) for h in tl["holds"] if "request" in h}
        for req, app, end in spans:
            if app is None:
                continue
            if op["t"] == app and app > req:
                hits[AIMED_KINDS[0]] += 1
            elif req < op["t"] < app:
                hits[AIMED_KINDS[1]] += 1
            if end != float("inf") and op["t"] == end:
                hits[AIMED_KINDS[2]] += 1
            if end != float("inf") and op["t"] == end + 1:
                hits[AIMED_KINDS[3]] += 1
    return hits


# ---------------------------------------------------------------------------
# MAIN
# ---------------------------------------------------------------------------


def main(argv=None):
    ap = argparse.ArgumentParser(description="compare a top-level run with the reference model")
    ap.add_argument("dir")
    ap.add_argument("--chains", type=int, required=True)
    ap.add_argument("--fifth", type=int, choices=(0, 1), required=True)
    ap.add_argument("--cfr", type=int, choices=(0, 1), default=0)
    ap.add_argument("--farrow", type=int, choices=(0, 1), default=None,
                    help="FARROW_EN of the build (default: same as --fifth)")
    ap.add_argument("--frame-slots", type=int, default=32)
    ap.add_argument("--max-lost", type=int, default=None,
                    help="valid beats that may be missing at the end of an epoch (default: L + 6)")
    ap.add_argument("--exact-latency", action="store_true",
                    help="the output was always ready, so every valid beat must leave exactly L cycles later")
    ap.add_argument("--cfr-min-peaks", type=int, default=0,
                    help="peaks that the model must find in each active CFR stage over the run")
    ap.add_argument("--cfr-close", type=int, default=0,
                    help="pairs of stage 1 peaks closer than one pulse that the model must find")
    ap.add_argument("--cfr-peak-run", type=int, default=0,
                    help="consecutive beats with a peak that stage 1 must see at least once")
    ap.add_argument("--cfr-reduces", action="store_true",
                    help="the model's CFR output peak and the measured output peak must lie below the "
                         "input peak (a run with zero coefficients)")
    ap.add_argument("--require-pend-windows", action="store_true",
                    help="COEF writes and STATUS reads must fall where only the CFR holds FLIP_PEND, after a "
                         "swap and after a reconfiguration, and just after each end")
    ap.add_argument("--require-aimed", default="",
                    help="comma-separated indexes into AIMED_KINDS that the run must hit at least once")
    ap.add_argument("--verbose", action="store_true", help="list the applied commits and flips")
    args = ap.parse_args(argv)
    cfg = dict(n_chain=args.chains, frame_slots=args.frame_slots, cfr_en=args.cfr, fifth_en=args.fifth,
               farrow_en=args.fifth if args.farrow is None else args.farrow)
    report = Report()
    try:
        ops = parse_apb(os.path.join(args.dir, "apb.log"))
        ins = [parse_in(os.path.join(args.dir, f"in{c}.log")) for c in range(args.chains)]
        outs = [parse_out(os.path.join(args.dir, f"out{c}.log")) for c in range(args.chains)]
        dp, obs = parse_rst(os.path.join(args.dir, "rst.log"))
        rst_note = "rst.log absent, no resets assumed" if dp is None else \
            f"{len(dp)} datapath and {len(obs)} observation resets"
        dp = dp or []
        timelines, epoch_ranges, counter_reads = replay_registers(cfg, ops, ins, dp, report)
        sat_info = {}
        cfr_stats = dict(peaks=[0, 0], run=[0, 0], close=[0, 0], in_peak=0.0, out_peak=0.0)
        for c in range(args.chains):
            ocyc, odat = outs[c]
            oranges = split_epochs(ocyc, dp)
            for e, (lo, hi) in enumerate(epoch_ranges[c]):
                o_lo, o_hi = oranges[e]
                check_chain_epoch(cfg, c, e, tuple(a[lo:hi] for a in ins[c]),
                                  (ocyc[o_lo:o_hi], odat[o_lo:o_hi]), timelines[c][e], args, report, sat_info,
                                  cfr_stats)
        check_counters(cfg, counter_reads, ins, epoch_ranges, sat_info, report)
    except (LogError, OverflowError, ValueError) as exc:
        print(f"check_top FAIL: cannot check {args.dir}: {exc}")
        return 2

    for c in range(args.chains):
        if report.per_chain.get(c, 0) == 0:
            report.problems.append(f"chain {c}: no beat compared")
    lat = fm.forward_latency(cfg["cfr_en"])
    if args.exact_latency:
        if not report.latency:
            report.problems.append("no beat had its latency measured")
        elif len(report.latency) > 1 or max(report.latency) > LAT_LIMIT:
            report.problems.append(f"measured latencies {sorted(report.latency)} are not one value "
                                   f"of at most {LAT_LIMIT} cycles")
        print(f"check_top latency: every valid beat left after {sorted(report.latency)} cycles, "
              f"L = {lat}, limit {LAT_LIMIT}")
    if cfg["cfr_en"]:
        print(f"check_top CFR: model peaks per stage {cfr_stats['peaks']}, pairs closer than one pulse "
              f"{cfr_stats['close']}, longest run of beats with a peak "
              f"{cfr_stats['run']}, input peak {cfr_stats['in_peak']:.0f}, CFR output peak "
              f"{cfr_stats['out_peak']:.0f} (model), chain output peak {cfr_stats.get('seen_peak', 0.0):.0f} "
              f"(measured, correction included)")
        for t in range(2):
            if cfr_stats["peaks"][t] < args.cfr_min_peaks:
                report.problems.append(f"CFR stage {t + 1}: {cfr_stats['peaks'][t]} peaks in the model, "
                                       f"the test needs {args.cfr_min_peaks}")
        if args.cfr_reduces:
            for what, peak in (("model CFR output", cfr_stats["out_peak"]),
                               ("measured chain output", cfr_stats.get("seen_peak", 0.0))):
                red = 20 * np.log10(cfr_stats["in_peak"] / peak) if peak > 0 else 0.0
                print(f"check_top CFR: {what} peak {red:.2f} dB below the input peak")
                if not (peak > 0 and red > 0):
                    report.problems.append(f"CFR: {what} peak is not below the input peak")
        if cfr_stats["close"][0] < args.cfr_close:
            report.problems.append(f"CFR stage 1: {cfr_stats['close'][0]} peak pairs closer than one pulse, "
                                   f"the test needs {args.cfr_close}")
        if cfr_stats["run"][0] < args.cfr_peak_run:
            report.problems.append(f"CFR stage 1: longest run of beats with a peak {cfr_stats['run'][0]}, "
                                   f"the test needs {args.cfr_peak_run}")
    elif args.cfr_min_peaks or args.cfr_peak_run or args.cfr_close or args.cfr_reduces:
        report.problems.append("CFR checks asked for in a build with CFR_EN = 0")
    if args.require_pend_windows:
        if not cfg["cfr_en"]:
            report.problems.append("FLIP_PEND windows of the CFR asked for in a build with CFR_EN = 0")
        cover, edges = pend_window_cover(ops, timelines, dp, args.chains)
        print("check_top FLIP_PEND windows: " + ", ".join(f"{kind} {where} {n} {what}s"
                                                          for (kind, where, what), n in cover.items()))
        print("check_top FLIP_PEND COEF writes in the last cycle held and the cycle after: " +
              ", ".join(f"{kind} {where} {n}" for (kind, where), n in edges.items()))
        for (kind, where, what), n in cover.items():
            if n == 0:
                report.problems.append(f"no {what} {where} a FLIP_PEND window after a {kind}")
    if args.require_aimed:
        hits = aimed_cover(ops, timelines, dp, args.chains)
        print("check_top aimed accesses: " + ", ".join(f"{k} {v}" for k, v in hits.items()))
        for i in args.require_aimed.split(","):
            kind = AIMED_KINDS[int(i)]
            if hits[kind] == 0:
                report.problems.append(f"no {kind}")
    commits = sum(tl["commits"] for ch in timelines for tl in ch if tl)
    flips = sum(tl["flips"] for ch in timelines for tl in ch if tl)
    ok = not (report.n_mismatch or report.err_mismatch or report.read_mismatch or report.problems)
    print(f"check_top {'PASS' if ok else 'FAIL'}: beats compared {report.beats}, mismatches {report.n_mismatch}, "
          f"pslverr mismatches {len(report.err_mismatch)}, read mismatches {len(report.read_mismatch)}, "
          f"excluded beats {report.excluded}, accesses {report.accesses} "
          f"(pslverr expected {report.errors_expected}, unchecked {report.unchecked}), "
          f"commits {commits}, flips {flips}, {rst_note}")
    if args.verbose:
        for c in range(args.chains):
            for e, tl in enumerate(timelines[c]):
                for cyc, kind, b0, what, changed in tl["events"]:
                    if kind == "commit":
                        detail = f"reconfigured pairs {list(what)}, forward settings {'changed' if changed else 'kept'}"
                    else:
                        detail = f"sub-bands {list(what)}"
                    print(f"  chain {c} epoch {e}: {kind} at beat {b0} (cycle {cyc}), {detail}")
    for line in report.problems[:MAX_SHOWN]:
        print("  problem:", line)
    for line in report.mismatch[:MAX_SHOWN]:
        print("  mismatch:", line)
    for line in report.err_mismatch[:MAX_SHOWN]:
        print("  pslverr:", line)
    for line in report.read_mismatch[:MAX_SHOWN]:
        print("  read:", line)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
