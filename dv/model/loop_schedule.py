import argparse
import copy
import json
import os
import sys
import time

import numpy as np

import aclr as aclr_meas
import closed_loop as cl
import fuj_model as fm

TARGET_DB = 15.0               # improvement over bypass at the 16th update
MAX_LOSS_DB = 1.0              # largest loss from the 16th to the 64th update
UPDATES = 16
STABILITY = 64
DRIFT_AT = 32
SCHEDULES = {
    "rotation": "L3:4,U3:4,L5:4,U5:4",
    "third": "L3:4,U3:4,L3:4,U3:4|L3:4,U3:4,L5:4,U5:4",
    "third8": "L3:8,U3:8|L3:4,U3:4,L5:4,U5:4",
    "pair": "L3:4,U3:4",
}


# SCHEDULE
def parse_schedule(text):
    """'head|tail': visits of the first slots, then visits repeated for good.
    A visit is NAME:SLOTS. Without '|' the whole list repeats."""
    text = SCHEDULES.get(text, text)
    head, _, tail = text.partition("|")
    tail = tail or head

    def visits(part):
        out = []
        for item in part.split(","):
            name, _, slots = item.partition(":")
            out.append((fm.SB_NAMES.index(name), int(slots or 4)))
        return out

    return visits(head) if "|" in text else [], visits(tail)


def slot_plan(schedule, slots, confirm_last=True):
    """(sub-band, may commit) of every slot. A visit ends with a slot that
    checks its pending update and commits none."""
    head, tail = parse_schedule(schedule)
    plan = []
    visits = list(head)
    while len(plan) < slots:
        if not visits:
            visits = list(tail)
        sb, length = visits.pop(0)
        plan += [(sb, j < length - 1 or not confirm_last) for j in range(length)]
    return plan[:slots]


# GAIN MODELS
class Gain:
    """Loop gain of one sub-band as an operator M on coefficient steps: a fit
    delta asks for the step s = -mu M^-1 delta, and a step s is expected to
    move the fit by M s."""

    def __init__(self, kind, orders=fm.NORD):
        self.kind = kind
        self.orders = orders
        self.P = np.eye(fm.NORD, dtype=np.complex128)
        if kind.startswith("proj"):
            self.P = self.P[:, :orders].copy()
        self.g = 1.0 + 0j
        self.M = None
        self.measured = 0

    def full(self):
        if self.kind.startswith("proj"):
            if self.kind in ("proj-oracle", "proj-cal") and self.M is not None:
                return self.M
            return np.kron(self.P, np.eye(fm.NMEM))
        if self.kind == "scalar":
            return self.g * np.eye(fm.NCOEF)
        if self.kind == "order":
            return np.kron(self.P, np.eye(fm.NMEM))
        if self.kind == "oracle" and self.M is not None:
            return self.M
        return np.eye(fm.NCOEF, dtype=np.complex128)

    def step(self, delta, mu):
        M = self.full()
        return -mu * np.linalg.lstsq(M, delta, rcond=1e-9)[0]

    def step_projected(self, A, p, mu):
        """Step of the adapted terms that minimizes the residual predicted by
        e + phi M s, where the columns of M lie in the span of all twelve
        regressors: s = -mu (M^H A M)^-1 M^H p."""
        M = self.full()
        s = -mu * np.linalg.solve(M.conj().T @ A @ M, M.conj().T @ p)
        out = np.zeros(fm.NCOEF, dtype=np.complex128)
        out[:s.size] = s
        return out

    def learn_projected(self, s, change, quality):
        """P from one step of the adapted terms: the change of the full fit
        over tap m of order k is sum over j of P[k, j] s[j, m]."""
        n = self.orders
        S = s[:n * fm.NMEM].reshape(n, fm.NMEM)
        D = change.reshape(fm.NORD, fm.NMEM)
        SS = S @ S.conj().T
        w = np.linalg.eigvalsh(SS)
        if w[-1] < 2.0 ** -24 or w[0] < quality * w[-1]:
            return False
        self.P = D @ S.conj().T @ np.linalg.inv(SS)
        self.measured += 1
        return True

    def learn(self, s, change, quality):
        """Gain seen along step s, where change is the change of the fit."""
        den = float(np.real(np.vdot(s, s)))
        if den < 2.0 ** -24:
            return False
        if self.kind == "scalar":
            num = np.vdot(s, change)
            if abs(num) ** 2 < quality * den * float(np.real(np.vdot(change, change))):
                return False
            g = num / den
            if not cl.GAIN_MIN2 <= abs(g) ** 2 <= cl.GAIN_MAX2:
                return False
            if self.measured and (g * np.conj(self.g)).real <= 0:
                return False
            self.g = g
        elif self.kind == "order":
            S = s.reshape(fm.NORD, fm.NMEM)
            D = change.reshape(fm.NORD, fm.NMEM)
            SS = S @ S.conj().T
            w = np.linalg.eigvalsh(SS)
            if w[0] < quality * w[-1]:
                # the step does not span the three orders
                return False
            self.P = D @ S.conj().T @ np.linalg.inv(SS)
        else:
            return False
        self.measured += 1
        return True


def toeplitz_fill(columns, taps):
    """12 x 4 gain of the b1 taps from the columns of the probed taps, with
    every 4 x 4 block taken as Toeplitz (entry r, c depends on r - c only)."""
    M = np.zeros((fm.NCOEF, fm.NMEM), dtype=np.complex128)
    for k in range(fm.NORD):
        diagonals = {}
        for j, tap in enumerate(taps):
            for r in range(fm.NMEM):
                diagonals.setdefault(r - tap, []).append(columns[k * fm.NMEM + r, j])
        for r in range(fm.NMEM):
            for c in range(fm.NMEM):
                values = diagonals.get(r - c)
                M[k * fm.NMEM + r, c] = np.mean(values) if values else 0
    return M


# LOOP
class Controller:
    def __init__(self, a):
        self.a = a
        self.loop = cl.Loop(a)
        self.gain = [Gain(a.gain, a.orders) for _ in range(fm.NSB)]
        self.kstep = [0] * fm.NSB
        self.pending = [None] * fm.NSB   # (previous set, residual, energy, mu, gain operator, fit)
        self.cal = [None] * fm.NSB
        self.outcomes = []
        self.lam = a.lambda_reg * 2.0 ** -20

    def observe(self, index, sb):
        terms, e = self.loop.capture(index, sb)
        acc = fm.correlate(terms, e, fm.PAIR_OF_SB[sb])
        R, p = fm.acc_to_system(acc)
        A = R + self.lam * np.real(np.trace(R)) / fm.NCOEF * np.eye(fm.NCOEF)
        self.system = (A, p)
        return np.linalg.solve(A, p), acc[fm.ACC_RES][0], acc[fm.ACC_ENERGY][0]

    def oracle_gain(self, index, sb, fit, h=0.02):
        """12 x 12 gain at the active set on this slot's capture, by finite
        differences. Reference only: it takes 12 more captures."""
        loop = self.loop
        kept = loop.coef[sb]
        c0 = fm.coef_value(*kept)
        G = np.zeros((fm.NCOEF, fm.NCOEF), dtype=np.complex128)
        for i in range(fm.NCOEF):
            loop.set_coef(sb, c0 + h * np.eye(fm.NCOEF)[i])
            step = fm.coef_value(*loop.coef[sb]) - c0
            if step[i].real != 0:
                # a saturated coefficient leaves its column at zero
                G[:, i] = (self.observe(index, sb)[0] - fit) / step[i].real
        loop.coef[sb] = kept
        return G

    def mu_of(self, sb):
        shift = self.kstep[sb]
        if self.gain[sb].kind in ("scalar", "order", "proj") and self.gain[sb].measured == 0:
            shift = max(shift, self.a.probe_shift)
        return (self.a.mu >> shift) / 32768.0

    def probe(self, index, sb, fit):
        """Calibration of M for proj-cal: the b1 taps are stepped by
        PROBE_SIZE one at a time, and each capture's fit is differenced with
        the one before. Returns True while the slot is a probe slot."""
        a, loop = self.a, self.loop
        n = a.orders * fm.NMEM
        state = self.cal[sb]
        if state is None:
            state = self.cal[sb] = {"fits": [], "sets": []}
        taps = a.probe_taps if a.orders == 1 else list(range(n))
        if len(state["fits"]) > len(taps):
            return False
        state["fits"].append(fit)
        state["sets"].append(fm.coef_value(*loop.coef[sb])[:n])
        k = len(state["fits"])
        if k <= len(taps):
            c = np.zeros(fm.NCOEF, dtype=np.complex128)
            c[taps[k - 1]] = a.probe_size
            loop.set_coef(sb, c)
            self.outcomes.append((index, fm.SB_NAMES[sb], "PROBE"))
            return True
        D = np.diff(np.array(state["fits"]), axis=0).T
        S = np.diff(np.array(state["sets"]), axis=0).T
        columns = D @ np.linalg.pinv(S[taps, :])
        if len(taps) == n:
            self.gain[sb].M = columns
        else:
            self.gain[sb].M = toeplitz_fill(columns, taps)
        self.gain[sb].measured += 1
        return False

    def calibrate(self, order, repeats):
        """M of every sub-band measured before the counted slots, as software
        would write it: the probe sequence of proj-cal repeated, with M the
        least-squares fit of every difference of successive fits. The slots
        run at negative indices, so their captures fall before slot 0."""
        a, loop = self.a, self.loop
        n = a.orders * fm.NMEM
        index = -repeats * (n + 1) * len(order)
        for sb in order:
            fits, sets = [], []
            for _ in range(repeats):
                for k in range(n + 1):
                    c = np.zeros(fm.NCOEF, dtype=np.complex128)
                    if k:
                        c[k - 1] = a.probe_size
                    loop.set_coef(sb, c)
                    fits.append(self.observe(index, sb)[0])
                    sets.append(fm.coef_value(*loop.coef[sb])[:n])
                    index += 1
            D = np.diff(np.array(fits), axis=0).T
            S = np.diff(np.array(sets), axis=0).T
            self.gain[sb].M = D @ np.linalg.pinv(S)
            self.gain[sb].measured += 1
            self.cal[sb] = {"fits": [None] * (n + 1), "sets": []}
            loop.set_coef(sb, np.zeros(fm.NCOEF))

    def slot(self, index, sb, may_update):
        a, loop = self.a, self.loop
        fit, res, energy = self.observe(index, sb)
        outcome = None
        if self.gain[sb].kind == "proj-cal" and self.probe(index, sb, fit):
            return
        if self.pending[sb] is not None:
            previous, r_old, e_old, mu_used, M_used, fit_old = self.pending[sb]
            self.pending[sb] = None
            s = fm.coef_value(*loop.coef[sb]) - fm.coef_value(*previous)
            if a.gain_once and self.gain[sb].measured:
                pass
            elif self.gain[sb].kind == "proj":
                self.gain[sb].learn_projected(s, fit - fit_old, a.gain_quality)
            elif self.gain[sb].kind == "proj-cal" and a.broyden:
                # secant correction of M along the checked step
                n = a.orders * fm.NMEM
                g = self.gain[sb]
                step = s[:n]
                g.M = g.M + a.broyden * np.outer((fit - fit_old) - g.M @ step, step.conj()) \
                    / float(np.real(np.vdot(step, step)))
            elif not self.gain[sb].kind.startswith("proj"):
                self.gain[sb].learn(s, fit + (M_used @ s) / mu_used, a.gain_quality)
            if res * e_old * 65536 > (65536 + a.rb_margin) * r_old * energy:
                loop.coef[sb] = previous
                self.kstep[sb] = min(self.kstep[sb] + 1, a.step_max)
                self.outcomes.append((index, fm.SB_NAMES[sb], "ROLLBACK"))
                return
            if res * e_old < r_old * energy:
                self.kstep[sb] = max(self.kstep[sb] - 1, 0)
            outcome = "CONFIRM"
        if not may_update:
            self.outcomes.append((index, fm.SB_NAMES[sb], outcome or "HOLD"))
            return
        A, p = self.system
        if self.gain[sb].kind == "oracle":
            self.gain[sb].M = self.oracle_gain(index, sb, fit)
        if self.gain[sb].kind == "proj-oracle" and not (a.gain_once and self.gain[sb].M is not None):
            M = self.oracle_gain(index, sb, fit)[:, :a.orders * fm.NMEM]
            if a.oracle_struct:
                # the same 3 x N gain on every memory tap, from the block diagonals
                P = np.array([[np.trace(M[k * fm.NMEM:(k + 1) * fm.NMEM, j * fm.NMEM:(j + 1) * fm.NMEM])
                               / fm.NMEM for j in range(a.orders)] for k in range(fm.NORD)])
                M = np.kron(P, np.eye(fm.NMEM))
                if a.trace:
                    print(f"{fm.SB_NAMES[sb]} P " + " ".join(f"{abs(v):.3f}/{np.degrees(np.angle(v)):+.0f}"
                                                            for v in P.ravel()))
            self.gain[sb].M = M
        mu = self.mu_of(sb)
        c_old = fm.coef_value(*loop.coef[sb])
        if self.gain[sb].kind.startswith("proj"):
            c_new = c_old + self.gain[sb].step_projected(A, p, mu)
        else:
            c_new = c_old + self.gain[sb].step(fit, mu)
        mI, mQ, E = fm.coef_shift(c_new)
        if fm.norm_exceeded(mI, mQ, a.norm_bound, E):
            self.kstep[sb] = min(self.kstep[sb] + 1, a.step_max)
            self.outcomes.append((index, fm.SB_NAMES[sb], "NORM_FAIL"))
            return
        self.pending[sb] = (loop.coef[sb], res, energy, mu, self.gain[sb].full(), fit)
        loop.coef[sb] = (np.asarray(mI, dtype=np.int64), np.asarray(mQ, dtype=np.int64), int(E))
        self.outcomes.append((index, fm.SB_NAMES[sb], "UPDATE"))

    def drift(self, db):
        scale = 10 ** (db / 20)
        self.loop.pa.drive *= scale
        self.loop.pa.out /= scale

    def bypass(self):
        loop = self.loop
        return cl.pa_aclr(loop.pa, loop.chain_output(0, aclr_meas.MEASURE_SAMPLES, bypass=True))


def fixed_point(ctl, order, rounds):
    """Newton on the loop's own fit: each round takes every sub-band in order
    to the set where its fit of one capture (slot 0) is zero, with the exact
    12 x 12 gain by finite differences. This is where any loop that drives
    the fit to zero ends, whatever its gain model and schedule."""
    loop = ctl.loop
    bypass = ctl.bypass()
    rows = []
    for rnd in range(rounds):
        for sb in order:
            fit = ctl.observe(0, sb)[0]
            G = ctl.oracle_gain(0, sb, fit)
            loop.set_coef(sb, fm.coef_value(*loop.coef[sb]) - np.linalg.lstsq(G, fit, rcond=1e-9)[0])
        gain = aclr_meas.improvement(bypass, loop.measure())
        norms = [float(np.sum(np.abs(fm.coef_value(*loop.coef[sb])) ** 2)) for sb in order]
        rows.append((rnd + 1, gain, norms))
        print(f"round {rnd + 1}: " + ", ".join(f"{r} {gain[r]:.2f}" for r in aclr_meas.REGIONS)
              + "; squared norms " + ", ".join(f"{v:.2f}" for v in norms), flush=True)
    return rows


def error_newton(ctl, order, rounds, orders=fm.NORD):
    """Gauss-Newton on the loop's own region-filtered error of slot 0, with a
    Jacobian by finite differences of the error stream (24 captures per
    sub-band and round). The block cannot measure this Jacobian, because two
    captures never hold the same signal. Prints the improvement after every
    round and the size of each sub-band's fit at the end, against the fit
    at zero."""
    loop = ctl.loop
    bypass = ctl.bypass()
    fit0 = {sb: ctl.observe(0, sb)[0] for sb in order}
    h = 0.01

    def error(v):
        for j, sb in enumerate(order):
            loop.set_coef(sb, v[24 * j:24 * j + 12] + 1j * v[24 * j + 12:24 * j + 24])
        parts = []
        for sb in order:
            e = loop.capture(0, sb)[1]
            parts += [e[0].astype(np.float64), e[1].astype(np.float64)]
        return np.concatenate(parts) / 32768.0

    v = np.zeros(24 * len(order))
    # real and imaginary parts of the coefficients of the first `orders` basis terms
    free = [24 * j + part * 12 + i for j in range(len(order)) for part in (0, 1)
            for i in range(orders * fm.NMEM)]
    rows = []
    for rnd in range(rounds):
        r0 = error(v)
        J = np.zeros((r0.size, v.size))
        for i in free:
            J[:, i] = (error(v + h * np.eye(v.size)[i]) - r0) / h
        v = v + np.linalg.lstsq(J, -r0, rcond=1e-6)[0]
        error(v)
        gain = aclr_meas.improvement(bypass, loop.measure())
        rows.append((rnd + 1, gain))
        print(f"round {rnd + 1}: " + ", ".join(f"{r} {gain[r]:.2f}" for r in aclr_meas.REGIONS), flush=True)
    for sb in order:
        fit, res, energy = ctl.observe(0, sb)
        c = fm.coef_value(*loop.coef[sb])
        print(f"{fm.SB_NAMES[sb]}: squared norm of the set {np.sum(np.abs(c) ** 2):.3f}, fit at the "
              f"set over fit at zero {np.linalg.norm(fit) / np.linalg.norm(fit0[sb]):.3f}", flush=True)
    return rows


def run(ctl, plan, first, last, on_slot):
    for index in range(first, last):
        sb, may_update = plan[index]
        ctl.slot(index, sb, may_update)
        on_slot(index + 1)


def trace_line(ctl, index):
    o = ctl.outcomes[-1]
    return f"slot {o[0]:2d} {o[1]} {o[2]:9s} step " + " ".join(str(k) for k in ctl.kstep)


# STUDY
# Every case runs 64 slots from the adopted settings (NCO3 85 MHz, NCO5
# 190 MHz, ORx on the region centres) and forks at slot 32 into a run with
# the PA held and one driven 1 dB harder.
STUDY = [
    ("rotation, scalar gain, MU 0.25", ["--schedule", "rotation", "--mu", "0x2000"]),
    ("rotation, scalar gain, MU 0.5", ["--schedule", "rotation", "--mu", "0x4000"]),
    ("third-order first, scalar gain, MU 0.5", ["--schedule", "third", "--mu", "0x4000"]),
    ("third-order first, scalar gain, MU 0.75", ["--schedule", "third", "--mu", "0x6000"]),
    ("third-order first, scalar gain, MU 1", ["--schedule", "third", "--mu", "0x7fff"]),
    ("third-order first, no probe step, MU 0.5",
     ["--schedule", "third", "--mu", "0x4000", "--probe-shift", "0"]),
    ("third-order first, gain from the first check only",
     ["--schedule", "third", "--mu", "0x4000", "--gain-once"]),
    ("third-order first, no gain correction", ["--schedule", "third", "--mu", "0x4000", "--gain", "unit"]),
    ("third-order first, 3 x 3 gain across basis orders",
     ["--schedule", "third", "--mu", "0x4000", "--gain", "order"]),
    ("third-order first, last slot of a visit commits",
     ["--schedule", "third", "--mu", "0x4000", "--carry"]),
    ("L3 8 slots, U3 8 slots, scalar gain, MU 0.5", ["--schedule", "third8", "--mu", "0x4000"]),
    ("fifth-order pair disabled, scalar gain, MU 0.5", ["--schedule", "pair", "--mu", "0x4000"]),
    ("third-order first, LAMBDA 2^-10", ["--schedule", "third", "--mu", "0x4000", "--lambda-reg", "1024"]),
    ("third-order first, LAMBDA 2^-3", ["--schedule", "third", "--mu", "0x4000", "--lambda-reg", "131072"]),
    ("third-order first, region filter pass 48 MHz",
     ["--schedule", "third", "--mu", "0x4000", "--r3-pass", "48e6"]),
]

# Projected steps: only the b1 taps adapt, and the step minimizes the
# residual that e + phi M s predicts, with M (12 x 4) exact, measured by the
# block in probe slots, or measured before slot 0.
PROBE4 = ["--gain", "proj-cal", "--orders", "1", "--probe-size", "0.125"]
STUDY_PROJECTED = [
    ("exact M once, L3 and U3 only, MU 1 (reference)",
     ["--schedule", "pair", "--gain", "proj-oracle", "--gain-once", "--orders", "1", "--mu", "0x7fff"]),
    ("exact M once, third-order first, MU 1 (reference)",
     ["--schedule", "third", "--gain", "proj-oracle", "--gain-once", "--orders", "1", "--mu", "0x7fff"]),
    ("exact M every update, third-order first, MU 1 (reference)",
     ["--schedule", "third", "--gain", "proj-oracle", "--orders", "1", "--mu", "0x7fff"]),
    ("exact M, same 3 x 1 gain on every tap, MU 1 (reference)",
     ["--schedule", "third", "--gain", "proj-oracle", "--orders", "1", "--mu", "0x7fff",
      "--oracle-struct", "--no-drift"]),
    ("M from 4 probe slots, L3 8, U3 8, MU 0.375",
     ["--schedule", "L3:8,U3:8|L3:4,U3:4", "--mu", "0x3000"] + PROBE4),
    ("M from 4 probe slots, L3 8, U3 8, MU 0.25",
     ["--schedule", "L3:8,U3:8|L3:4,U3:4", "--mu", "0x2000"] + PROBE4),
    ("M from 4 probe slots, LAMBDA 2^-3, MU 0.375",
     ["--schedule", "L3:8,U3:8|L3:4,U3:4", "--mu", "0x3000", "--lambda-reg", "131072"] + PROBE4),
    ("M from 4 probe slots, L3 8, U3 8, MU 1",
     ["--schedule", "L3:8,U3:8|L3:4,U3:4", "--mu", "0x7fff"] + PROBE4),
    ("M from 4 probe slots, secant correction, MU 1",
     ["--schedule", "L3:8,U3:8|L3:4,U3:4", "--mu", "0x7fff", "--broyden", "1"] + PROBE4),
    ("M from 2 probe slots as Toeplitz, L3 4, U3 4, MU 1",
     ["--schedule", "pair", "--mu", "0x7fff", "--probe-taps", "0,3"] + PROBE4),
    ("M from the fit changes of the steps, MU 0.5",
     ["--schedule", "third", "--gain", "proj", "--orders", "1", "--mu", "0x4000"]),
    ("M measured before slot 0, L3 and U3 only, MU 1",
     ["--schedule", "pair", "--mu", "0x7fff", "--precal", "1", "--subbands", "L3,U3"] + PROBE4),
]


def study(a, rest):
    """Every study case in its own process, two at a time, as one table."""
    import subprocess
    from concurrent.futures import ThreadPoolExecutor

    here = os.path.abspath(__file__)
    root = a.out or "loop_schedule_study"
    regions = aclr_meas.REGIONS

    def one(item):
        i, (label, extra) = item
        out = os.path.join(root, f"case{i:02d}")
        cmd = [sys.executable, here, "--out", out] + rest + extra
        done = subprocess.run(cmd, capture_output=True, text=True)
        path = os.path.join(out, "results.json")
        if done.returncode not in (0, 1) or not os.path.exists(path):
            return label, None, (done.stdout + done.stderr).strip().splitlines()[-1:]
        with open(path) as f:
            return label, json.load(f), ""

    with ThreadPoolExecutor(max_workers=2) as pool:
        results = list(pool.map(one, enumerate(STUDY_PROJECTED if a.projected else STUDY)))
    print("%-60s" % "case (dB over bypass)" + "".join("%7s" % r for r in regions)
          + "   rise 16 to 64 (L3, U3, L5, U5)   after +1 dB drive: held, at 64 (L3, U3)")
    failed = 0
    for label, r, err in results:
        if r is None:
            print("%-60s  did not run: %s" % (label, err))
            failed += 1
            continue
        d = r.get("drift") or {}
        print("%-60s" % label + "".join("%7.2f" % r["at16"][k] for k in regions) + "   "
              + " ".join("%5.2f" % r["worst_rise"][k] for k in regions) + "   "
              + (" ".join("%5.2f %5.2f" % (d["held"][k], d["after"][k]) for k in ("L3", "U3")) if d else "-"))
    return 1 if failed else 0


def main(argv=None):
    ap = argparse.ArgumentParser(description="Update schedules and loop-gain models of the loop study")
    ap.add_argument("--schedule", default="rotation",
                    help="named schedule (" + ", ".join(SCHEDULES) + ") or 'L3:4,U3:4|...'")
    ap.add_argument("--gain", choices=("unit", "scalar", "order", "oracle", "proj", "proj-oracle", "proj-cal"), default="scalar")
    ap.add_argument("--gain-quality", type=float, default=0.25)
    ap.add_argument("--gain-once", action="store_true",
                    help="the first kept measurement of a sub-band is its gain for good")
    ap.add_argument("--probe-shift", type=int, default=2)
    ap.add_argument("--step-max", type=int, default=3)
    ap.add_argument("--carry", dest="confirm_last", action="store_false",
                    help="the last slot of a visit also commits, checked on the next visit")
    ap.add_argument("--no-drift", dest="drift", action="store_false")
    ap.add_argument("--drift-db", type=float, default=1.0)
    ap.add_argument("--fixed-point", type=int, default=0, metavar="ROUNDS",
                    help="print where a loop that zeroes its fit ends, for --subbands, and stop")
    ap.add_argument("--error-newton", type=int, default=0, metavar="ROUNDS",
                    help="print Gauss-Newton on the loop's own error for --subbands, and stop")
    ap.add_argument("--orders", type=int, default=fm.NORD,
                    help="adapt only the first N basis terms (--error-newton and the proj gains)")
    ap.add_argument("--broyden", type=float, default=0.0,
                    help="proj-cal: each check moves M by this share of the secant correction")
    ap.add_argument("--precal", type=int, default=0, metavar="REPEATS",
                    help="proj-cal: measure M of --subbands before slot 0 from REPEATS probe sequences")
    ap.add_argument("--probe-taps", type=lambda v: [int(t) for t in v.split(",")], default=[0, 1, 2, 3],
                    help="proj-cal with --orders 1: b1 taps probed, the rest filled as Toeplitz")
    ap.add_argument("--probe-size", type=float, default=0.25,
                    help="proj-cal: size of each calibration step of a b1 tap")
    ap.add_argument("--oracle-struct", action="store_true",
                    help="proj-oracle: keep only the same 3 x N gain on every memory tap")
    ap.add_argument("--study", action="store_true", help="run every case of the study as one table")
    ap.add_argument("--projected", action="store_true", help="with --study, the cases of projected steps")
    ap.add_argument("--trace", action="store_true")
    ap.add_argument("--out", default=None)
    a, rest = ap.parse_known_args(argv)
    if a.study:
        return study(a, rest)
    base = cl.parse(rest)
    cl.adopt(base, rest)
    if base.mu is None:
        base.mu = 0x4000
    for k, v in vars(a).items():
        setattr(base, k, v)
    a = base
    fm.NTAPS, fm.XTAPS, fm.RTAPS = a.taps, a.taps // 2, a.rtaps // 2
    started = time.time()
    ctl = Controller(a)
    if a.fixed_point or a.error_newton:
        order = [fm.SB_NAMES.index(n) for n in a.subbands.split(",")]
        if a.fixed_point:
            rows = fixed_point(ctl, order, a.fixed_point)
        else:
            rows = error_newton(ctl, order, a.error_newton, a.orders)
        if a.out:
            os.makedirs(a.out, exist_ok=True)
            with open(os.path.join(a.out, "results.json"), "w") as f:
                json.dump({"fixed_point": rows}, f, indent=1)
        return 0
    if a.precal:
        ctl.calibrate([fm.SB_NAMES.index(n) for n in a.subbands.split(",")], a.precal)
    bypass = ctl.bypass()
    plan = slot_plan(a.schedule, STABILITY, a.confirm_last)
    print(f"schedule {a.schedule}, gain {a.gain}, MU 0x{a.mu:04x}, LAMBDA {a.lambda_reg}, "
          f"start offset {a.start_offset}, ORx seed {a.seed}", flush=True)

    def log(index):
        if a.trace:
            print(trace_line(ctl, index), flush=True)

    run(ctl, plan, 0, UPDATES, log)
    at16 = ctl.loop.measure()
    run(ctl, plan, UPDATES, DRIFT_AT, log)
    before_drift = ctl.loop.measure()
    rise = {r: before_drift[r] - at16[r] for r in aclr_meas.REGIONS}
    branch = copy.deepcopy(ctl) if a.drift else None

    def tracked(index):
        log(index)
        now = ctl.loop.measure()
        for r in aclr_meas.REGIONS:
            rise[r] = max(rise[r], now[r] - at16[r])

    # the worst rise is sampled at slot 16, 32 and after every later slot
    run(ctl, plan, DRIFT_AT, STABILITY, tracked)
    at64 = ctl.loop.measure()
    result = {
        "schedule": a.schedule, "gain": a.gain, "mu": a.mu, "lambda": a.lambda_reg,
        "bypass": bypass, "at16": aclr_meas.improvement(bypass, at16),
        "at64": aclr_meas.improvement(bypass, at64), "worst_rise": rise,
        "outcomes16": [o for o in ctl.outcomes if o[0] < UPDATES],
    }
    if a.drift:
        ctl = branch
        ctl.drift(a.drift_db)
        driven = ctl.bypass()
        held = ctl.loop.measure()
        run(ctl, plan, DRIFT_AT, STABILITY, log)
        result["drift"] = {"held": aclr_meas.improvement(driven, held),
                           "after": aclr_meas.improvement(driven, ctl.loop.measure())}
    regions = aclr_meas.REGIONS
    print("improvement at update 16: " + ", ".join(f"{r} {result['at16'][r]:.2f}" for r in regions))
    print("worst rise from update 16 to 64: " + ", ".join(f"{r} {rise[r]:.2f}" for r in regions))
    print("improvement at update 64: " + ", ".join(f"{r} {result['at64'][r]:.2f}" for r in regions))
    if a.drift:
        d = result["drift"]
        print(f"drive {a.drift_db:+.1f} dB at slot {DRIFT_AT}, improvement over the driven bypass, "
              "held set and at update 64: " + ", ".join(
                  f"{r} {d['held'][r]:.2f} {d['after'][r]:.2f}" for r in regions))
    counts = {}
    for _, name, out in result["outcomes16"]:
        counts.setdefault(name, {}).setdefault(out, 0)
        counts[name][out] += 1
    print("outcomes in the 16: " + "; ".join(
        f"{n} " + ", ".join(f"{o} {c}" for o, c in v.items()) for n, v in counts.items()))
    print(f"{time.time() - started:.1f} s")
    if a.out:
        os.makedirs(a.out, exist_ok=True)
        with open(os.path.join(a.out, "results.json"), "w") as f:
            json.dump(result, f, indent=1)
    linearized = sorted({n for _, n, _ in result["outcomes16"]}, key=regions.index)
    missed = [r for r in linearized if result["at16"][r] < TARGET_DB]
    lost = [r for r in linearized if rise[r] > MAX_LOSS_DB]
    print(("FAIL" if missed else "PASS") + f" improvement of {TARGET_DB} dB at update 16"
          + (": missed in " + ", ".join(missed) if missed else " in " + ", ".join(linearized)))
    print(("FAIL" if lost else "PASS") + f" stability, loss over {MAX_LOSS_DB} dB"
          + (" in " + ", ".join(lost) if lost else " in none"))
    return 1 if missed or lost else 0


if __name__ == "__main__":
    sys.exit(main())
