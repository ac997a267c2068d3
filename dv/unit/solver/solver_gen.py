#!/usr/bin/env python3
import argparse
import json

import numpy as np

N = 12
NR = 78
ACC_BITS = 48
H_IN_MAX = 43  # highest accepted bit of an accumulator entry
MU_ONE = 1 << 15
UPDATE, SOLVE_FAIL, NORM_FAIL = 0, 10, 11
BOUND_MAX = (1 << 32) - 1


def tri(i, j):
    return i * 12 - i * (i - 1) // 2 + (j - i)


def unitary(rng):
    z = rng.normal(size=(N, N)) + 1j * rng.normal(size=(N, N))
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def hermitian(rng, eig):
    u = unitary(rng)
    return u @ np.diag(eig) @ u.conj().T


def quantize_r(r, scale):
    """Integer Hermitian R from the upper triangle, diagonal real."""
    ri = np.zeros((N, N), dtype=object)
    for i in range(N):
        for j in range(i, N):
            v = r[i, j] * scale
            re = int(np.rint(v.real))
            im = 0 if i == j else int(np.rint(v.imag))
            ri[i, j] = complex(re, im)
            ri[j, i] = complex(re, -im)
    return ri


def entries(r_int, p_int):
    acc = [0] * 90
    for i in range(N):
        for j in range(i, N):
            acc[tri(i, j)] = (int(r_int[i, j].real), int(r_int[i, j].imag))
    for i in range(N):
        acc[NR + i] = (int(p_int[i].real), int(p_int[i].imag))
    return acc


def rnd_vec(rng, norm, comp_max):
    v = rng.normal(size=N) + 1j * rng.normal(size=N)
    v *= norm / np.linalg.norm(v)
    v.real = np.clip(v.real, -comp_max, comp_max)
    v.imag = np.clip(v.imag, -comp_max, comp_max)
    return v


def q214(v):
    return [(int(np.rint(x.real * 16384)), int(np.rint(x.imag * 16384))) for x in v]


def system(r_unit, delta, lam, scale_log2):
    """Integer R and p for a wanted delta, R scaled so that its largest
    entry is about 2^scale_log2 and p stays inside the accepted range."""
    reg = lam / (1 << 20) * np.real(np.trace(r_unit)) / N
    p_unit = (r_unit + reg * np.eye(N)) @ delta
    big = max(np.max(np.abs(r_unit.real)), np.max(np.abs(r_unit.imag)),
              np.max(np.abs(p_unit.real)), np.max(np.abs(p_unit.imag)))
    scale = min(2.0 ** scale_log2 / big, 2.0 ** (H_IN_MAX - 0.1) / big)
    r_int = quantize_r(r_unit, scale)
    p_int = [complex(int(np.rint(x.real * scale)), int(np.rint(x.imag * scale))) for x in p_unit]
    return r_int, p_int


def case(name, kind, r_int, p_int, lam, mu, bound, c_old, expect, abort=0, extra=None):
    d = {
        "name": name,
        "kind": kind,
        "acc": entries(r_int, p_int),
        "lambda": int(lam),
        "mu": int(mu),
        "bound": int(bound),
        "c_old": c_old,
        "expect": expect,
        "abort": int(abort),
    }
    if extra:
        d.update(extra)
    return d


def random_cases(rng, count):
    out = []
    for n in range(count):
        if n % 8 == 0:
            cond = 1.0
        elif n % 8 == 1:
            cond = 1e4
        else:
            cond = 10.0 ** rng.uniform(0.0, 4.0)
        eig = np.exp(rng.uniform(np.log(1.0 / cond), 0.0, size=N))
        eig[0], eig[1] = 1.0, 1.0 / cond
        r_unit = hermitian(rng, eig)
        lam = 0 if n % 3 == 0 else int(rng.integers(1, 1 << 16))
        mu = int(rng.integers(MU_ONE // 16, MU_ONE + 1))
        c_old = np.zeros(N, complex) if n % 2 == 0 else rnd_vec(rng, rng.uniform(0.3, 2.0), 1.5)
        c_old_q = q214(c_old)
        c_old = np.array([complex(a, b) for a, b in c_old_q]) / 16384
        c_new = rnd_vec(rng, rng.uniform(0.5, 3.0), 1.8)
        delta = (c_old - c_new) / (mu / MU_ONE)
        r_int, p_int = system(r_unit, delta, lam, rng.uniform(20.0, 42.0))
        out.append(case(f"rand{n}", "random", r_int, p_int, lam, mu, BOUND_MAX, c_old_q, UPDATE,
                        extra={"cond": cond}))
    return out


def bu3_cases(rng):
    """p scaled down against R by 2^-s, from the same system."""
    out = []
    eig = np.exp(rng.uniform(np.log(1e-3), 0.0, size=N))
    eig[0] = 1.0
    r_unit = hermitian(rng, eig)
    c_new = rnd_vec(rng, 1.5, 1.8)
    for zero_old in (False, True):
        c_old = np.zeros(N, complex) if zero_old else rnd_vec(rng, 1.0, 1.5)
        c_old_q = q214(c_old)
        c_old = np.array([complex(a, b) for a, b in c_old_q]) / 16384
        mu = MU_ONE // 2
        delta = (c_old - c_new) / 0.5
        for s in range(0, 21, 2):
            reg = 0.0
            p_unit = (r_unit + reg * np.eye(N)) @ delta
            big = max(np.max(np.abs(r_unit.real)), np.max(np.abs(p_unit.real)),
                      np.max(np.abs(p_unit.imag)))
            scale = 2.0 ** 42 / big
            r_int = quantize_r(r_unit, scale)
            p_int = [complex(int(np.rint(x.real * scale * 2.0 ** -s)),
                             int(np.rint(x.imag * scale * 2.0 ** -s))) for x in p_unit]
            out.append(case(f"bu3_s{s}_{'zero' if zero_old else 'old'}", "bu3", r_int, p_int, 0, mu,
                            BOUND_MAX, c_old_q, UPDATE, extra={"p_shift": s}))
    return out


def op3_cases(rng):
    """Closed loop from c = 0: e = phi^T c_true plus noise, so the update
    -mu delta leaves the residual e + phi^T c_new at (1 - mu) of e."""
    out = []
    samples = 2048
    for n, mu in enumerate((MU_ONE // 4, MU_ONE // 2, 3 * MU_ONE // 4, MU_ONE)):
        base = rng.normal(size=(3, samples + 3)) + 1j * rng.normal(size=(3, samples + 3))
        base[1] += 0.5 * base[0]
        base[2] += 0.3 * base[1]
        base *= 0.06
        phi = np.zeros((samples, N), complex)
        for k in range(3):
            for d in range(4):
                phi[:, 4 * k + d] = base[k, 3 - d:3 - d + samples]
        phi_q = np.rint(phi.real * 32768) + 1j * np.rint(phi.imag * 32768)
        c_true = rnd_vec(rng, 0.8, 1.0)
        noise = 1e-3 * (rng.normal(size=samples) + 1j * rng.normal(size=samples))
        e = phi_q / 32768 @ c_true + noise
        e_q = np.rint(e.real * 32768) + 1j * np.rint(e.imag * 32768)
        r_int = np.zeros((N, N), dtype=object)
        p_int = [0j] * N
        pr = phi_q.real.astype(np.int64)
        pi = phi_q.imag.astype(np.int64)
        er = e_q.real.astype(np.int64)
        ei = e_q.imag.astype(np.int64)
        for i in range(N):
            for j in range(N):
                re = int(np.sum(pr[:, i] * pr[:, j] + pi[:, i] * pi[:, j]))
                im = int(np.sum(pr[:, i] * pi[:, j] - pi[:, i] * pr[:, j]))
                r_int[i, j] = complex(re, im)
            p_int[i] = complex(int(np.sum(pr[:, i] * er + pi[:, i] * ei)),
                               int(np.sum(pr[:, i] * ei - pi[:, i] * er)))
        out.append(case(f"op3_mu{n}", "op3", r_int, p_int, 0, mu, BOUND_MAX, q214(np.zeros(N)), UPDATE,
                        extra={"phi_re": pr.tolist(), "phi_im": pi.tolist(),
                               "e_re": er.tolist(), "e_im": ei.tolist()}))
    return out


def directed_cases(rng):
    out = []
    zero_old = q214(np.zeros(N))
    eig = np.exp(rng.uniform(np.log(1e-2), 0.0, size=N))
    eig[0] = 1.0
    good = hermitian(rng, eig)
    c_new = rnd_vec(rng, 1.2, 1.5)
    delta = -c_new / 0.5
    r_int, p_int = system(good, delta, 0, 40.0)

    # singular and indefinite R
    sing = eig.copy()
    sing[5] = 0.0
    r_s, _ = system(hermitian(rng, sing), delta, 0, 40.0)
    out.append(case("singular", "directed", r_s, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))
    indef = eig.copy()
    indef[7] = -0.3
    r_i, _ = system(hermitian(rng, indef), delta, 0, 40.0)
    out.append(case("indefinite", "directed", r_i, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))
    tiny = eig.copy()
    tiny[3] = 1e-10
    r_t, _ = system(hermitian(rng, tiny), delta, 0, 42.0)
    out.append(case("pivot_tiny", "directed", r_t, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))

    # last pivot negative or below 2^-24 of the largest entry, where no later
    # range check would see it
    head = good[:N - 1, :N - 1]
    col = good[:N - 1, N - 1]
    last = np.real(good[N - 1, N - 1] - col.conj() @ np.linalg.solve(head, col))
    for name, pivot in (("last_pivot_neg", -0.05), ("last_pivot_tiny", 1e-9)):
        r_last = good.copy()
        r_last[N - 1, N - 1] += pivot - last
        scale = 2.0 ** 40 / np.max(np.abs(r_last))
        r_q = quantize_r(r_last, scale)
        # p consistent with delta, so that the solution itself stays small
        p_last = (np.array(r_q, dtype=complex) / scale) @ delta * scale
        p_last = [complex(int(np.rint(x.real)), int(np.rint(x.imag))) for x in p_last]
        out.append(case(name, "directed", r_q, p_last, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))

    # exponent range
    r_zero = quantize_r(np.zeros((N, N), complex), 1.0)
    out.append(case("r_zero", "directed", r_zero, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))
    r_big = quantize_r(good / np.max(np.abs(good)), 2.0 ** 44 + 5)
    out.append(case("r_beyond", "directed", r_big, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))
    p_big = list(p_int)
    p_big[4] = complex(p_big[4].real, 2 ** 44 + 3)
    out.append(case("p_beyond", "directed", r_int, p_big, 0, MU_ONE // 2, BOUND_MAX, zero_old, SOLVE_FAIL))
    r_small, _ = system(good, delta, 0, 10.0)
    p_huge = [complex(int(x.real * 2 ** 33), int(x.imag * 2 ** 33)) for x in p_int]
    scale_p = 2.0 ** 43 / max(max(abs(x.real), abs(x.imag)) for x in p_huge)
    p_huge = [complex(int(x.real * scale_p), int(x.imag * scale_p)) for x in p_huge]
    out.append(case("delta_beyond", "directed", r_small, p_huge, 0, MU_ONE // 2, BOUND_MAX, zero_old,
                    SOLVE_FAIL))
    # largest accepted entry: bit 43 of the largest diagonal entry set
    edge_scale = (2.0 ** 44 - 4096) / np.max(np.abs(good))
    r_edge = quantize_r(good, edge_scale)
    p_edge = [complex(int(x.real * 8), int(x.imag * 8)) for x in p_int]
    out.append(case("range_edge", "directed", r_edge, p_edge, 0, MU_ONE // 2, BOUND_MAX, zero_old, UPDATE))

    # norm bound, with the bound from the expected Q2.14 values
    cq = np.array([complex(a, b) for a, b in q214(-0.5 * delta)])
    norm28 = int(np.sum(np.abs(cq) ** 2))
    out.append(case("norm_fail", "directed", r_int, p_int, 0, MU_ONE // 2, norm28 // 32, zero_old,
                    NORM_FAIL))
    out.append(case("norm_pass", "directed", r_int, p_int, 0, MU_ONE // 2, norm28 // 16 + 64, zero_old,
                    UPDATE))

    # p zero with regularization, then saturation
    c_old = rnd_vec(rng, 1.0, 1.5)
    p_zero = [0j] * N
    out.append(case("p_zero", "directed", r_int, p_zero, 40000, MU_ONE // 2, BOUND_MAX, q214(c_old),
                    UPDATE))
    r_sat, p_sat = system(good, -rnd_vec(rng, 6.0, 3.0) / 0.5, 0, 38.0)
    out.append(case("saturate", "directed", r_sat, p_sat, 0, MU_ONE // 2, BOUND_MAX, zero_old, UPDATE))

    # slot_clear in mid-solve, then the same system again
    out.append(case("abort", "abort", r_int, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, None, abort=700))
    out.append(case("after_abort", "directed", r_int, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, UPDATE))
    out.append(case("reset", "abort", r_int, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, None, abort=-1500))
    out.append(case("after_reset", "directed", r_int, p_int, 0, MU_ONE // 2, BOUND_MAX, zero_old, UPDATE))
    return out


def hex96(re, im):
    mask = (1 << ACC_BITS) - 1
    return f"{((im & mask) << ACC_BITS) | (re & mask):024x}"


def main():
    parser = argparse.ArgumentParser(description="Write the solver unit test cases.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=200)
    parser.add_argument("--out", required=True, help="case file for the testbench")
    parser.add_argument("--meta", required=True, help="JSON for the checker")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cases = directed_cases(rng) + op3_cases(rng) + bu3_cases(rng) + random_cases(rng, args.random)
    with open(args.out, "w", encoding="ascii") as f:
        f.write(f"{len(cases)}\n")
        for n, c in enumerate(cases):
            words = [((im & 0xffff) << 16) | (re & 0xffff) for re, im in c["c_old"]]
            f.write(f"{n} {c['lambda']:04x} {c['mu']:04x} {c['bound']:08x} {c['abort']} {n % 8} {n % 4}\n")
            f.write(" ".join(f"{w:08x}" for w in words) + "\n")
            for re, im in c["acc"]:
                f.write(hex96(re, im) + "\n")
    with open(args.meta, "w", encoding="ascii") as f:
        json.dump(cases, f)


if __name__ == "__main__":
    main()
