#!/usr/bin/env python3
"""Write the sample streams of the correlation accumulator unit test."""

import argparse
import json
import random

FULL_NEG = -32768
FULL_POS = 32767
MODE_RUN = 0
MODE_CLEAR = 1
MODE_RESTART = 2
MODE_RESET = 3
CORR_SAMPLES = 1945  # one slot, past the region filter's transient


def cplx_word(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def random_sample(rng):
    return [(rng.randint(FULL_NEG, FULL_POS), rng.randint(FULL_NEG, FULL_POS)) for _ in range(4)]


def extreme_sample(rng):
    return [(rng.choice((FULL_NEG, FULL_POS)), rng.choice((FULL_NEG, FULL_POS))) for _ in range(4)]


# y1 and y2 give conj(y1) y2 an imaginary part near +2^31, y1 and y3 a real
# part near -2^31, and y1 with itself +2^31.
WORST_SIGNS = [(FULL_NEG, FULL_NEG), (FULL_POS, FULL_NEG), (FULL_POS, FULL_POS), (FULL_NEG, FULL_POS)]


def random_gap(rng):
    return 0 if rng.random() < 0.7 else rng.randint(1, 12)


def make_case(case_id, pair, samples, gaps, mode=MODE_RUN, abort_at=0, pre_clear=1,
              measure=False, note=""):
    return {
        "id": case_id,
        "pair": pair,
        "mode": mode,
        "abort_at": abort_at,
        "pre_clear": pre_clear,
        "measure": measure,
        "note": note,
        "samples": samples,
        "gaps": gaps,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--short", type=int, default=20, help="random short streams")
    parser.add_argument("--out", required=True)
    parser.add_argument("--meta", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    cases = []

    def add(pair, samples, gaps, **kw):
        cases.append(make_case(len(cases), pair, samples, gaps, **kw))

    def randoms(n):
        return [random_sample(rng) for _ in range(n)]

    def rgaps(n):
        return [random_gap(rng) for _ in range(n)]

    # random streams of a full capture
    add(0, randoms(CORR_SAMPLES), rgaps(CORR_SAMPLES), note="random, third-order pair, gaps")
    add(1, randoms(CORR_SAMPLES), rgaps(CORR_SAMPLES), note="random, fifth-order pair, gaps")
    add(0, randoms(CORR_SAMPLES), [0] * CORR_SAMPLES, measure=True, note="random, no gaps, cycle count")

    # full scale for the 48-bit headroom
    add(0, [list(WORST_SIGNS) for _ in range(2048)], [0] * 2048, note="full scale, fixed signs")
    add(1, [list(WORST_SIGNS) for _ in range(2048)], [0] * 2048, note="full scale, fifth pair")
    add(0, [extreme_sample(rng) for _ in range(2048)], rgaps(2048), note="full scale, random signs")
    add(1, [[(FULL_NEG, FULL_NEG)] * 4 for _ in range(2048)], [0] * 2048, note="all -32768")

    # short streams
    add(1, randoms(4), rgaps(4), note="exactly four samples")
    add(0, randoms(3), rgaps(3), note="three samples, nothing accumulated")
    add(1, randoms(1), [0], note="one sample")

    # aborts, each followed by a stream that must show nothing of the aborted one
    add(0, randoms(501), rgaps(501), mode=MODE_CLEAR, abort_at=500, note="slot_clear mid-stream")
    add(1, randoms(300), rgaps(300), note="stream after slot_clear")
    add(1, randoms(6), [0] * 6, mode=MODE_CLEAR, abort_at=6, note="slot_clear before done")
    add(0, randoms(40), [0] * 40, note="stream after a late slot_clear")
    add(0, randoms(701), rgaps(701), mode=MODE_RESTART, abort_at=700, note="start mid-stream")
    add(1, randoms(257), rgaps(257), pre_clear=0, note="stream of the restart")
    add(1, randoms(101), rgaps(101), mode=MODE_RESET, abort_at=100, note="reset mid-stream")
    add(0, randoms(64), rgaps(64), note="stream after reset")

    for _ in range(args.short):
        n = rng.randint(4, 40)
        add(rng.randint(0, 1), randoms(n), rgaps(n), pre_clear=rng.randint(0, 1),
            note="random short stream")

    with open(args.out, "w") as f:
        f.write(f"{len(cases)}\n")
        for c in cases:
            n = len(c["samples"])
            f.write(f"{c['id']} {c['pair']} {n} {c['mode']} {c['abort_at']} {c['pre_clear']}\n")
            for s, gap in zip(c["samples"], c["gaps"]):
                y1, y2, y3, e = s
                phi = (cplx_word(*y3) << 64) | (cplx_word(*y2) << 32) | cplx_word(*y1)
                f.write(f"{gap} {phi:024x} {cplx_word(*e):08x}\n")
    meta = [{k: v for k, v in c.items() if k not in ("samples", "gaps")} for c in cases]
    with open(args.meta, "w") as f:
        json.dump(meta, f, indent=1)


if __name__ == "__main__":
    main()
