#!/usr/bin/env python3
import argparse
import json
import math
import sys

import numpy as np

N = 12
UPDATE, SOLVE_FAIL, NORM_FAIL = 0, 10, 11
LATENCY_LIMIT = 2500
REL_LIMIT = 2.0 ** -12  # norm-wise, for solutions of norm 0.5 or more
NORM_MIN = 0.5
LSB_LIMIT = 1.0  # any component against the exact value, in Q2.14 steps
OP3_TOL = 2e-3
# delta itself, before the Q2.14 output step; this is what BU-3 is about
DELTA_LIMIT = 2.0 ** -12


def tri(i, j):
    return i * 12 - i * (i - 1) // 2 + (j - i)


def expected(c):
    r = np.zeros((N, N), complex)
    for i in range(N):
        for j in range(i, N):
            re, im = c["acc"][tri(i, j)]
            r[i, j] = complex(re, im)
            r[j, i] = complex(re, -im)
    p = np.array([complex(*c["acc"][78 + i]) for i in range(N)])
    lam = c["lambda"] / 2.0 ** 20
    mu = c["mu"] / 2.0 ** 15
    c_old = np.array([complex(a, b) for a, b in c["c_old"]]) / 2.0 ** 14
    a = r + lam * np.real(np.trace(r)) / N * np.eye(N)
    delta = np.linalg.solve(a, p)
    return c_old - mu * delta, delta


def signed(v, bits):
    return v - ((v >> (bits - 1)) & 1) * (1 << bits)


def delta_from(line):
    """delta inside the solver: mantissas m 2^(e-31), scaled by the
    exponent difference of p and R."""
    doff = int(line[0])
    out = []
    for h in line[1:13]:
        w = int(h, 16)
        re = signed(w & 0xffffffff, 32)
        im = signed((w >> 32) & 0xffffffff, 32)
        e = signed((w >> 64) & 0x3ff, 10)
        out.append(complex(re, im) * 2.0 ** (e + doff - 31))
    return np.array(out)


def round_q214(v):
    def one(x):
        q = math.floor(abs(x) * 16384 + 0.5) * (1 if x >= 0 else -1)
        return max(-32768, min(32767, q))
    return np.array([one(x.real) for x in v]), np.array([one(x.imag) for x in v])


def words_to_c(words):
    out = []
    for w in words:
        re = w & 0xffff
        im = (w >> 16) & 0xffff
        re -= (re & 0x8000) << 1
        im -= (im & 0x8000) << 1
        out.append(complex(re, im))
    return np.array(out) / 16384.0


def main():
    parser = argparse.ArgumentParser(description="Check the solver testbench results.")
    parser.add_argument("--meta", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()
    with open(args.meta, encoding="ascii") as f:
        cases = json.load(f)
    res = {}
    latency = None
    mismatch = None
    with open(args.results, encoding="ascii") as f:
        for line in f:
            t = line.split()
            if not t:
                continue
            if t[0] == "RES":
                res[int(t[1])] = {"outcome": int(t[2]), "cycles": int(t[3]), "writes": int(t[4]),
                                  "double": int(t[5]), "owner": int(t[6]), "stray": int(t[7]),
                                  "words": [int(x, 16) if x != "xxxxxxxx" else 0 for x in t[8:20]]}
            elif t[0] == "DELTA":
                res[int(t[1])]["delta"] = delta_from(t[2:])
            elif t[0] == "ABORT":
                res[int(t[1])] = {"abort": True, "writes": int(t[3]), "stray": int(t[5])}
            elif t[0] == "LATENCY":
                latency = int(t[1])
                mismatch = int(t[3])
            else:
                print(f"FAIL unparsed result line: {line.strip()}")
                return 1
    fails = []
    worst_rel = (0.0, None)
    worst_lsb = (0.0, None)
    worst_delta = (0.0, None)
    by_cond = {}
    counted = 0
    kinds = {}
    cycles = set()
    for n, c in enumerate(cases):
        name = c["name"]
        kinds[c["kind"]] = kinds.get(c["kind"], 0) + 1
        if n not in res:
            fails.append(f"{name}: no result")
            continue
        r = res[n]
        if c["kind"] == "abort":
            if not r.get("abort") or r["writes"] != 0:
                fails.append(f"{name}: writes after slot_clear")
            continue
        cycles.add(r["cycles"])
        if r["double"] or r["owner"]:
            fails.append(f"{name}: {r['double']} repeated writes, {r['owner']} to the wrong owner")
        if r["outcome"] != c["expect"]:
            fails.append(f"{name}: outcome {r['outcome']}, expected {c['expect']}")
            continue
        if r["outcome"] != UPDATE:
            if r["writes"] != 0:
                fails.append(f"{name}: {r['writes']} writes with outcome {r['outcome']}")
            continue
        if r["writes"] != N:
            fails.append(f"{name}: {r['writes']} writes with UPDATE")
            continue
        exact, delta = expected(c)
        dnorm = np.linalg.norm(delta)
        drel = 0.0
        if dnorm > 0:
            drel = np.linalg.norm(r["delta"] - delta) / dnorm
            if drel > worst_delta[0]:
                worst_delta = (drel, name)
            if drel > DELTA_LIMIT:
                fails.append(f"{name}: delta relative error 2^{math.log2(drel):.2f}")
        got = words_to_c(r["words"])
        want_re, want_im = round_q214(exact)
        saturated = np.any(np.abs(want_re) >= 32767) or np.any(np.abs(want_im) >= 32767)
        if saturated:
            ok = np.all(np.abs(got.real * 16384 - want_re) <= 1) and np.all(np.abs(got.imag * 16384 - want_im) <= 1)
            if not ok:
                fails.append(f"{name}: saturated values differ")
            continue
        lsb = max(np.max(np.abs(got.real - exact.real)), np.max(np.abs(got.imag - exact.imag))) * 16384
        if lsb > worst_lsb[0]:
            worst_lsb = (lsb, name)
        if lsb > LSB_LIMIT:
            fails.append(f"{name}: component error {lsb:.3f} Q2.14 steps")
        norm = np.linalg.norm(exact)
        if c["kind"] == "bu3":
            print(f"BU-3 {name}: p at 2^-{c['p_shift']} of R, delta error "
                  f"2^{math.log2(max(drel, 2.0 ** -60)):.2f}, c_new norm {norm:.3f}")
        if "cond" in c:
            decade = min(int(math.log10(c["cond"]) + 1e-9), 3)
            w = by_cond.setdefault(decade, [0, 0.0, 0.0])
            w[0] += 1
            w[1] = max(w[1], drel)
            if norm >= NORM_MIN:
                w[2] = max(w[2], np.linalg.norm(got - exact) / norm)
        if norm >= NORM_MIN:
            counted += 1
            rel = np.linalg.norm(got - exact) / norm
            if rel > worst_rel[0]:
                worst_rel = (rel, name)
            if rel > REL_LIMIT:
                fails.append(f"{name}: relative error 2^{math.log2(rel):.2f} (cond {c.get('cond', '-')})")
        if c["kind"] == "op3":
            pr = np.array(c["phi_re"], float)
            pi = np.array(c["phi_im"], float)
            phi = (pr + 1j * pi) / 32768
            e = (np.array(c["e_re"], float) + 1j * np.array(c["e_im"], float)) / 32768
            mu = c["mu"] / 2.0 ** 15
            before = np.sum(np.abs(e) ** 2)
            after = np.sum(np.abs(e + phi @ got) ** 2)
            wrong = np.sum(np.abs(e - phi @ got) ** 2)
            ratio = after / before
            print(f"OP-3 mu {mu:.2f}: residual ratio {ratio:.5f}, (1-mu)^2 {(1 - mu) ** 2:.5f}, "
                  f"opposite sign would give {wrong / before:.3f}")
            if abs(ratio - (1 - mu) ** 2) > OP3_TOL:
                fails.append(f"{name}: residual ratio {ratio:.5f} against (1-mu)^2 {(1 - mu) ** 2:.5f}")
    if latency is None or mismatch is None:
        fails.append("no latency line in the results")
    else:
        if mismatch != 0 or len(cycles) != 1:
            fails.append(f"latency differs between cases: {sorted(cycles)}")
        if latency >= LATENCY_LIMIT:
            fails.append(f"latency {latency} cycles, limit {LATENCY_LIMIT}")
    print(f"cases: {len(cases)} ({', '.join(f'{k} {v}' for k, v in sorted(kinds.items()))})")
    print(f"latency: {sorted(cycles)} cycles from start to done")
    if worst_rel[1]:
        print(f"worst norm-wise relative error: 2^{math.log2(worst_rel[0]):.2f} ({worst_rel[1]}), "
              f"over {counted} solutions of norm >= {NORM_MIN}, limit 2^-12")
    for decade in sorted(by_cond):
        cnt, dw, cw = by_cond[decade]
        print(f"random, condition 10^{decade} to 10^{decade + 1}: {cnt} cases, worst delta error "
              f"2^{math.log2(max(dw, 2.0 ** -60)):.2f}, worst c_new error 2^{math.log2(max(cw, 2.0 ** -60)):.2f}")
    if worst_delta[1]:
        print(f"worst norm-wise relative error of delta before the update: "
              f"2^{math.log2(worst_delta[0]):.2f} ({worst_delta[1]})")
    print(f"worst component error: {worst_lsb[0]:.3f} Q2.14 steps ({worst_lsb[1]})")
    for f in fails:
        print(f"FAIL {f}")
    print("PASS" if not fails else f"{len(fails)} failures")
    return 0 if not fails else 1


if __name__ == "__main__":
    sys.exit(main())
