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
 s_axis ──► input reg ──► CFR x2 ──┬──────────── main-path delay ───────────┐
            (CFR_EN)               │                                        ▼
                                   └► basis ─► NCO mix ─► decim FIR ─► PD ─► interp FIR ─► up-shift ─► sum/sat ─► out buffer ─► m_axis
                                      b1 b2 b3  L/U pairs  32 taps    12 coef  32 taps                    (adv)
                                                                      2 banks
                                                                      + shift
                                                                        ▲
 APB4 ──► fuj_regs (shadow + commit, counters, irq) ──── coefficient banks ┘
                                                                        ▲
 s_axis_orx ──► observation front ─► capture ─► alignment ─► correlation ─► solver ──┘
  (clk_obs)     async FIFO, gain,    4,096 ORx   65 lags,     16 MACs         Cholesky,
                96-tap region filter 8,192 ref   Farrow 1/8   48-bit          shift
                      scheduler and isolation manager (frame table, slots, watchdogs, rollback, quarantine)
```

## Status

This is a partial delivery: the adaptation loop runs end to end with the
32-tap forward filters and the 96-tap region filter, but it misses the ACLR
target, the loop control that should hold its gains is a plan in the model
only, and `make pnr` has laid out one unit. `doc/known_issues.rst` lists
everything missing, failing or open.

Working at the top level:

- Eight chains (`N_CHAIN`) at two samples per cycle, AXI4-Stream in and out,
  registered `s_axis_tready`, a two-entry output buffer, and a pipeline that
  never freezes on idle input.
- Two CFR stages per chain (`CFR_EN`), each with peak detection against its
  threshold, 16 pulse allocators and carrier-shaped pulses of up to 29 taps
  loaded over APB, with the shadow and commit rules of the other settings.
- Basis terms b1, b2, b3, the conjugate-sharing NCO mixer, 32-tap
  decimate-by-4 extraction, the 12-coefficient memory polynomial with L and U
  interleaved, 32-tap interpolate-by-4, the coherent up-shift and the
  saturating sum, for the third- and fifth-order pairs (`FIFTH_EN`).
- Active and shadow coefficient banks per sub-band with a 4-bit shift per
  bank, flips on a sub-band boundary, and a rollback that cancels a swap
  still waiting for its boundary.
- The adaptation loop: asynchronous observation FIFO, normalization with the
  latched NCO phase, 96-tap region filter, capture SRAMs behind the RAM
  wrapper, reference regeneration, the alignment search over 65 lags with
  the quality test, the eighth-sample estimate, the stored delay (with its
  grid phase) per sub-band and the Farrow stage (`FARROW_EN`), the correlation accumulator,
  the block-floating-point Cholesky solver with the damped update and the
  norm bound, and the scheduler with strict and work-conserving modes, the
  32-slot frame table, watchdogs, provisional updates, rollback and
  quarantine.
- The APB4 register file at its final addresses, with the coefficient access
  rules, the CFR registers, counters and per-chain interrupts, and the C
  header `sw/fuj_dpd_regs.h`, checked against the specification's tables.

The default build has all three options. Each option left out alone is
linted and elaborated, and the minimal build without all three is also
tested at the top.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Forward latency, default build with the CFR | constant, at most 80 cycles | 70 cycles on every beat, 46,217 beats | `make test_cfr_latency` |
| Forward latency, `CFR_EN = 0` | constant, at most 80 cycles | 34 cycles on every beat | `make test_fwd_nocfr` |
| Forward latency under output stalls | constant, at most 80 cycles | every beat presented after exactly 70 cycles with `adv` high, 57,389 beats with 221 single-cycle stalls | `make test_fwd_stall_single` |
| Forward path and CFR against the model | bit-exact | 0 mismatches in every top-level forward and CFR test | `make test` (`test_fwd_*`, `test_cfr_*`) |
| Register map | every field's access, reset and `pslverr` | every register word of every chain swept at the top; 530 header values against the specification | `make test_regs_fields test_regs_spec` |
| Solver, error of `c_new` | `2^-12` up to condition number `10^4` | worst `2^-14.15` over 261 updates, norms from `2^-10` up | `make test_solver` |
| Slot phases with the real alignment | one slot within 40,960 cycles | capture 4,416, alignment 11,283, correlation 12,408, solve 2,058; 30,194 from slot start to solve done (settle 40) | `make test_unit_adapt` |
| Slot length at the top | 40,960 cycles | `UPDATE` at 40,960 and 32,768 cycles, `OVERRUN` at 28,672 (settle 64) | `make test_iso_slot_budget` |
| Strict-mode isolation, 8 chains | other chains bit-identical, programmed slots in every frame | 10 of 10 runs (5 fault kinds, 2 faulted chains): 70 of 70 other-chain outputs bit-identical over 10,078,340 beats, owned slots equal to the model in 30 of 30 frames | `make test_iso_{clip,tag,stop,stall,norm}_c3` and `_c6` |
| Slot trace, strict and work-conserving | equal to the model | 7 of 7 frames per run | `make test_iso_trace_strict test_iso_trace_wc` |
| ACLR improvement, model loop, 16 updates of the chain | at least 15 dB per sub-band | -5.87 / -5.61 / -20.35 / -22.98 dB (L3, U3, L5, U5), missed | `make test_aclr_model` |
| ACLR improvement, RTL loop | at least 15 dB per sub-band | quarantined after 11 updates; -6.78 / -5.90 / -23.39 / -18.59 dB at that point, missed (measured before this round of changes, which now quarantine after 12) | `make test_adapt_loop` (figures from its records, see the known issues) |
| Timing of the full-size design, ASAP7 slow corner, no placement | 460.8 MHz (2,170 ps) and 230.4 MHz (4,340 ps) | met: worst `clk_dp` +293.7 ps at the top, every block +365.8 ps or more inside itself, `clk_obs` +3,210.1 ps | `make synth` |

The ACLR runs use a published class-AB memory polynomial PA scaled to
-30 dBc without DPD, and both miss the target by a wide margin. The loop
study (`doc/loop_study.rst`) gives the measurements: the specified 16-tap
extractor and interpolator cap the third-order improvement near 11 dB even
with ideal coefficients, and the PA's AM/PM rotates the third-order loop
gain by 32 to 41 degrees, so the damped update does not converge at this
drive. A proposal with longer filters reaches 4.4 / 4.7 / -1.0 / -0.7 dB
(`make test_aclr_model_proposal`) and is not adopted.

Both clocks are met before placement. `make synth` synthesizes the
full-size default design (13,149,973 cells) bottom up with the stock ASAP7
flow, each block once, and times it at the slow corner with the timing
models of the blocks, without placement (`doc/synthesis.rst`). The worst
`clk_dp` slack is +293.7 ps at the top, every block meets 460.8 MHz inside
itself (worst +365.8 ps in `fuj_obs_front`), and `clk_obs` has +3,210.1 ps.
The blocks and the top were synthesized from two earlier states of the RTL,
and later changes to the blocks have not been synthesized again.

## Documents

- `doc/interface.rst`: ports, number formats, register map and ordering rules.
- `doc/design_review.rst`: the review cases, their fixes and covering tests.
- `doc/test_plan.rst`: the tests and cover points.
- `doc/loop_study.rst`: the closed-loop measurements behind the ACLR miss.
- `doc/known_issues.rst`: what is missing or failing.
- `sw/fuj_dpd_regs.h`: the C register header.

## Building and testing

The test command is:

```
make test
```

`make lint` runs Verilator `-Wall` and slang on the default and minimal
builds, on each option left out alone and on the units that are built alone,
and `make elab` has Yosys read the same designs and look for latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
unit tests, the forward-path, closed-loop and isolation top-level tests and
the model runs, and reports the tests listed as known failures without
counting them. `make mutants` applies the 30 rows of
`dv/mutants/mutants.tsv` (deliberate test bugs) to copies and runs the test
named for each, and `make mutants-equiv` proves the listed survivors
equivalent with eqy. `make formal` runs the proofs listed in the test plan,
each decided (unbounded) at four chains and eight slots. `.ci/run` installs
SciPy and runs lint, elab, test, formal, mutants and mutants-equiv. The
requirements name SciPy's Welch estimate, and `.ci/run` installs SciPy from
PyPI.

`make coverage`, `make synth`, `make synth-unit UNIT=<module>` and `make
pnr` run outside CI. `make pnr` takes the design through the stock
OpenROAD flow for ASAP7 unit by unit at two chains, from one configuration
(`syn/pnr_config.mk`) and one SDC (`syn/pnr.sdc`), and `make pnr-report`
reads every run's reports and fails on a missing report, a negative setup
or hold slack at the slow or fast corner, an unrouted net or a DRC
violation. The Layout section of `doc/synthesis.rst` lists the units, their
sizes and the state of each run.
