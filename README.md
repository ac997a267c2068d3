# Fujisawa-DPD

Fujisawa-DPD is an eight-chain sub-band digital predistortion and
crest-factor reduction subsystem for radios with up to 100 MHz of
instantaneous bandwidth per chain. Each chain streams 921.6 MS/s, two samples
per 460.8 MHz cycle, and receives a correction in its lower and upper third-
and fifth-order adjacent regions (L3, U3, L5, U5), computed by a memory
polynomial at the quarter rate. One shared 230.4 MS/s observation receiver and
one shared adaptation engine serve all chains in fixed-length slots.

```
            per chain (x N_CHAIN)
 s_axis ──► input reg ──► [CFR x2] ──┬──────────── main-path delay ───────────┐
                                     │                                        ▼
                                     └► basis ─► NCO mix ─► decim FIR ─► PD ─► interp FIR ─► up-shift ─► sum/sat ─► out buffer ─► m_axis
                                        b1 b2 b3  L/U pairs  16 taps    12 coef  16 taps                    (adv)
                                                                        2 banks
                                                                          ▲
 APB4 ──► fuj_regs (shadow + commit, counters, irq) ──── coefficient banks ┘
                                                                          ▲
 s_axis_orx ──► [observation front] ─► [capture] ─► [alignment] ─► [correlation] ─► solver ──┘
                                   [scheduler and isolation manager]
```

Units in brackets are not built yet; see Status.

## Status

This is a partial delivery. The forward path of every chain, the register
file and the coefficient banks are built, integrated in `fuj_dpd_top` and
tested bit for bit against the reference model. The solver, the correlation
accumulator and further adaptation units are built and tested as units but
not yet instantiated at the top. The CFR and the alignment are not built.
`doc/known_issues.rst` lists everything missing or failing.

Features that work at the top level:

- Eight chains (`N_CHAIN`) at two samples per cycle, AXI4-Stream in and out,
  registered `s_axis_tready`, a two-entry output buffer, and a pipeline that
  never freezes on idle input.
- Basis terms b1, b2, b3, the conjugate-sharing NCO mixer, 16-tap
  decimate-by-4 extraction, the 12-coefficient memory polynomial with L and U
  interleaved, 16-tap interpolate-by-4, the coherent up-shift and the
  saturating sum, for the third- and fifth-order pairs (`FIFTH_EN`).
- Active and shadow coefficient banks per sub-band with flips on a sub-band
  boundary, and forward settings with shadow and commit.
- The APB4 register file at its final addresses, with the coefficient access
  rules, counters and per-chain interrupts, and the C header
  `sw/fuj_dpd_regs.h`.

Units built and tested alone, not yet at the top: `fuj_solver`
(block-floating-point Cholesky), `fuj_corr_acc`, `fuj_obs_front` with its
asynchronous FIFO, `fuj_capture` with reference regeneration, and
`fuj_sched`, the scheduler and isolation manager. `make formal` runs the
proofs of the FIFO order and of the scheduler's ownership, slot lengths and
slot counts, outside CI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Forward latency, `CFR_EN = 0` | constant, at most 80 cycles | 34 cycles on every beat (min = max) | `make test_fwd_gap` |
| Forward path against the model | bit-exact | 0 mismatches, about 1.3 million beats over 10 tests | `make test` (top tests) |
| Solver, norm-wise relative error of `c_new` | `2^-12` up to condition number `10^4` | worst `2^-12.53` over 219 solutions with norm at least 0.5 | `make test_solver` |
| Solver latency | part of the 40,960-cycle slot | 2,020 cycles, fixed | `make test_solver` |
| Correlation, 2,040 samples | about 12,240 cycles | 12,230 cycles | `make test_unit_corr` |
| Timing of the forward-path units, synthesized netlist, ASAP7 slow corner | 460.8 MHz (2,170 ps) | worst slack +286 ps (`fuj_sb_extract`), +498 ps (`fuj_interp_comb`), +556 ps (`fuj_sb_pd`), +838 ps (`fuj_basis_gen`); no placement or wires | `make synth-unit UNIT=<module>` |
| ACLR improvement, model loop only | at least 15 dB per sub-band | 13.8 / 13.3 / -2.1 / -1.4 dB (L3, U3, L5, U5), missed | `make test_aclr_model` |

The forward latency with the CFR, the slot budget, the ACLR of the RTL loop
and the isolation figures are not measured yet, because those units are not
at the top. Timing at 460.8 MHz is not signed off: the figures above come
from synthesis without placement, and the adaptation units have not been
synthesized. The requirements name
SciPy's Welch estimate, and `.ci/run` installs SciPy from PyPI.

## Documents

- `doc/interface.rst`: ports, number formats, register map and ordering rules.
- `doc/design_review.rst`: the review cases, their fixes and covering tests.
- `doc/test_plan.rst`: the tests and cover points.
- `doc/known_issues.rst`: what is missing or failing.
- `sw/fuj_dpd_regs.h`: the C register header.

## Building and testing

The test command is:

```
make test
```

`make lint` runs Verilator `-Wall` and slang on the default and minimal
builds and on the units that are not yet at the top, and `make elab` has
Yosys read the same designs and look for latches, combinational loops,
undriven and multiply driven nets. `make mutants` applies the drawn mutant
rows of `dv/mutants/mutants.tsv` (deliberate test bugs) to copies and runs
the test named for each. `.ci/run` installs SciPy and runs lint, elab, test
and mutants. `make formal` (proofs) and `make synth-unit UNIT=<module>`
(synthesis and slow-corner timing of one unit) run outside CI.
