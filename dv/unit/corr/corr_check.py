#!/usr/bin/env python3
"""Check the correlation accumulator results against exact sums from the specification."""

import argparse
import json
import sys

import numpy as np

NCOEF = 12
NACC = 92
ACC_P0 = 78
ACC_RES = 90
ACC_ENERGY = 91
ACC_MASK = (1 << 48) - 1
MODE_RUN = 0
MODE_RESTART = 2
# correlation line of the slot budget, six cycles a sample over the 1,945
# samples past the region filter's transient
BUDGET_SAMPLES = 1945
CYCLE_BUDGET = 6 * BUDGET_SAMPLES


def signed16(v):
    return v - 0x10000 if v & 0x8000 else v


def split_cplx(word):
    return signed16(word & 0xFFFF), signed16((word >> 16) & 0xFFFF)


def read_cases(path):
    cases = []
    with open(path) as f:
        tokens = f.read().split()
    pos = 1
    for _ in range(int(tokens[0])):
        case_id, pair, n = int(tokens[pos]), int(tokens[pos + 1]), int(tokens[pos + 2])
        pos += 6
        y = np.zeros((n, 3, 2), dtype=np.int64)
        e = np.zeros((n, 2), dtype=np.int64)
        for m in range(n):
            phi = int(tokens[pos + 1], 16)
            err = int(tokens[pos + 2], 16)
            pos += 3
            for k in range(3):
                y[m, k] = split_cplx(phi >> (32 * k))
            e[m] = split_cplx(err)
        cases.append({"id": case_id, "pair": pair, "y": y, "e": e})
    return cases


def index_of(i, j):
    return i * NCOEF - i * (i - 1) // 2 + (j - i)


def expected_sums(y, e, pair):
    """Accumulator table of the specification, as exact integers."""
    n = y.shape[0]
    real = [0] * NACC
    imag = [0] * NACC
    if n < 4:
        return real, imag
    rows = np.arange(3, n)
    # phi_i[m] = y_k[m - d] with i = (k - 1) 4 + d
    phi = np.stack([y[rows - d, k] for k in range(3) for d in range(4)], axis=1)
    pi, pq = phi[:, :, 0], phi[:, :, 1]
    ei, eq = e[rows, 0], e[rows, 1]
    ai, aq = y[rows, pair, 0], y[rows, pair, 1]

    # conj(u) v = (uI vI + uQ vQ) + j (uI vQ - uQ vI)
    def conj_mul_sum(ui, uq, vi, vq):
        return int(np.sum(ui * vi + uq * vq)), int(np.sum(ui * vq - uq * vi))

    for i in range(NCOEF):
        for j in range(i, NCOEF):
            k = index_of(i, j)
            real[k], imag[k] = conj_mul_sum(pi[:, i], pq[:, i], pi[:, j], pq[:, j])
        real[ACC_P0 + i], imag[ACC_P0 + i] = conj_mul_sum(pi[:, i], pq[:, i], ei, eq)
    real[ACC_RES], imag[ACC_RES] = conj_mul_sum(ei, eq, ei, eq)
    real[ACC_ENERGY], imag[ACC_ENERGY] = conj_mul_sum(ai, aq, ai, aq)
    return real, imag


def pack(real, imag):
    return [((im & ACC_MASK) << 48) | (re & ACC_MASK) for re, im in zip(real, imag)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--meta", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    cases = read_cases(args.cases)
    with open(args.meta) as f:
        meta = json.load(f)
    res = {}
    aborts = {}
    dumps = {}
    end = None
    with open(args.results) as f:
        for line in f:
            t = line.split()
            if not t:
                continue
            if t[0] == "RES":
                res[int(t[1])] = [int(v) for v in t[2:6]]
            elif t[0] == "ABORT":
                aborts[int(t[1])] = int(t[2])
            elif t[0] == "DUMP":
                dumps[int(t[1])] = [int(v, 16) for v in t[2:]]
            elif t[0] == "END":
                end = int(t[1])
            elif t[0] != "RESET":
                print(f"FAIL unparsed result line: {line.strip()}")
                return 1

    fails = 0
    zero = [0] * NACC

    def fail(msg):
        nonlocal fails
        fails += 1
        if fails <= 20:
            print(f"FAIL {msg}")

    if end != len(cases):
        fail(f"testbench ended after {end} of {len(cases)} cases")
    if dumps.get(-1) != zero:
        fail("accumulators not zero after reset")

    measured = None
    for c, m in zip(cases, meta):
        cid = c["id"]
        label = f"case {cid} ({m['note']})"
        dump = dumps.get(cid)
        if m["mode"] == MODE_RUN:
            if cid not in res or dump is None or len(dump) != NACC:
                fail(f"{label}: no result")
                continue
            done_at, ndone, outcome, ntaken = res[cid]
            if ndone != 1:
                fail(f"{label}: {ndone} done pulses")
            if outcome != 0:
                fail(f"{label}: outcome {outcome}")
            if ntaken != len(c["y"]):
                fail(f"{label}: {ntaken} samples taken of {len(c['y'])}")
            want = pack(*expected_sums(c["y"], c["e"], c["pair"]))
            bad = [k for k in range(NACC) if dump[k] != want[k]]
            for k in bad[:4]:
                fail(f"{label}: entry {k} is {dump[k]:024x}, expected {want[k]:024x}")
            if len(bad) > 4:
                fail(f"{label}: {len(bad)} entries differ")
            if m["measure"]:
                measured = (len(c["y"]), done_at)
        else:
            if cid not in aborts:
                fail(f"{label}: no abort record")
                continue
            if aborts[cid] != 0:
                fail(f"{label}: done after the abort")
            if m["mode"] != MODE_RESTART and dump != zero:
                fail(f"{label}: accumulators not zero after the abort")

    if measured is None:
        fail("no measured case")
    else:
        n, cycles = measured
        print(f"corr_acc: {cycles} cycles from start to done for {n} samples without gaps")
        if n == BUDGET_SAMPLES and cycles > CYCLE_BUDGET:
            fail(f"{cycles} cycles exceed the correlation budget of {CYCLE_BUDGET}")

    print(f"corr_acc: {len(cases)} cases, {fails} failures")
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main())
