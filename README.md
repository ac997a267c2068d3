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
only, and `make pnr` has laid out ten of the sixteen listed units, six
of them before its report reader required the crossing section. The
known-issues list (Known issues) holds everything missing, failing or open.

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
- The adaptation loop: asynchronous observation FIFO (`clk_obs` must reach
  the block in phase with `clk_dp` at exactly 2:1, interface specification,
  Clocks and resets), normalization with the latched NCO phase, 96-tap
  region filter, capture SRAMs behind the RAM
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
| Forward latency, default build with the CFR | constant, at most 80 cycles | 80 cycles on every beat, 46,324 beats | `make test_cfr_latency` |
| Forward latency, `CFR_EN = 0` | constant, at most 80 cycles | 44 cycles on every beat | `make test_fwd_nocfr` |
| Forward latency under output stalls | constant, at most 80 cycles | every beat presented after exactly 80 cycles with `adv` high, 36,204 beats | `make test_fwd_stall_single` |
| Forward path and CFR against the model | bit-exact | 0 mismatches in every top-level forward and CFR test, with designed and full-range 32-tap sets | `make test` (`test_fwd_*`, `test_cfr_*`) |
| Register map | every field's access, reset and `pslverr` | every register word of every chain swept at the top; 642 header values against the specification | `make test_regs_fields test_regs_spec` |
| Solver, error of `c_new` | `2^-12` up to condition number `10^4` | worst `2^-14.15` over 261 updates, norms from `2^-10` up | `make test_solver` |
| Slot phases with the real alignment | one slot within 40,960 cycles | capture 4,422, alignment 11,288, correlation 12,029, solve 2,058; 29,826 from slot start to solve done (settle 40) | `make test_unit_adapt` |
| Slot length at the top | 40,960 cycles | `UPDATE` at 40,960 cycles, `ROLLBACK` (a check outcome) at 32,768, `OVERRUN` at 28,672 (settle 64) | `make test_iso_slot_budget` |
| Strict-mode isolation, 4 chains (8 in `make release-check`) | other chains bit-identical, programmed slots in every frame | 5 of 5 runs pass at four chains (5 fault kinds on chain 3) in `.ci/run` at commit a17d00a; 10 of 10 at eight chains (5 fault kinds on chains 3 and 6) at commit 207875b, with the other 17 targets of `test_iso_8chains` passing too, each made on its own with `ISO_N_CHAIN=8`; that commit comes before the change of when a slot takes its settings | `make test_iso_{clip,tag,stop,stall,norm}_c3`, `make ISO_N_CHAIN=8 test_iso_{clip,tag,stop,stall,norm}_{c3,c6}`, `make test_iso_8chains` |
| Slot trace, strict and work-conserving | equal to the model | every frame of both runs | `make test_iso_trace_strict test_iso_trace_wc` |
| ACLR improvement, model of the built design, 16 updates of the chain | at least 15 dB per sub-band | -6.29 / -5.62 / -13.94 / -19.47 dB (L3, U3, L5, U5), missed | `make test_aclr_model` |
| ACLR improvement, RTL loop, 16 updates of the chain | at least 15 dB per sub-band | -8.30 / -6.92 / -16.62 / -18.04 dB, no quarantine, missed | `make test_adapt_loop` |
| ACLR improvement, revised loop control (model only) | at least 15 dB per sub-band | 1.28 / 3.00 / -0.76 / 0.48 dB, missed | `make test_aclr_model_loop_control` |
| ACLR improvement, schedule study (model only) | at least 15 dB per sub-band | best of fifteen cases 4.11 dB in L3 and 8.30 dB in U3 (two different cases), missed; a projected step on the `b1` taps with probe slots counted reaches 13.43 / 13.87 dB in L3 / U3 with the fifth-order pair off, missed | `make loop_schedule_study loop_schedule_projected` |
| Stability, updates 16 to 64 | no sub-band loses more than 1 dB, no quarantine | RTL not run to the end (known failure); the revised loop control in the model holds in 16 of 16 cases (eight start offsets, two ORx seeds), but only because its coefficients stop changing after the first round | `make test_adapt_stable`, `make aclr_model_sweep` |
| Proofs at 4 chains and 8 slots | the five groups of the requirements, each decided | 19 of 19 tasks pass, every proof task unbounded except the strict slot count (45 steps in CI, unbounded in `make formal_sched_long`, not run since), the two cover tasks at 100 and 60 steps | `make formal` |
| Mutants m031 to m058, each on its narrowest unit test | every row killed or proved equivalent, at most two waived in the table | 26 killed, m057 proved equivalent, m053 waived (the table's second waiver); 2,182 CPU s for the 28 copies, so these rows run in `make release-check`, not in CI | `make mutants-release` |
| Time of `.ci/run` | about 30 minutes on eight cores, inside 90 minutes on two | 60 min 45 s and 7,253 CPU s on two cores (`taskset -c 0,1`, empty home, a quiet host) at commit ff697a3, passed with 109 tests and 6 known failures; eight cores not timed | `.ci/run` |
| Layout at two chains, slow and fast corners | routed, no DRC, no negative slack | 10 of the 16 listed runs pass (see Layout below), and the other 6 have no finished layout | `make pnr-report` |
| Timing of the full-size design, ASAP7 slow corner, no placement | 460.8 MHz (2,170 ps) and 230.4 MHz (4,340 ps) | all 12 blocks, the chain with its parts and the top with its blocks timed (17,066,657 cells), no failing path; worst `clk_dp` +8.4 ps at the top (a path through three blocks, listed as a timing risk), worst inside a block +290.9 ps (`fuj_cfr_stage`); `clk_obs` +1,998.7 ps (`fuj_obs_front`), at commit e4bbdff, before the slot-settings change of the alignment and the adaptation unit | `make synth` |
| Word-level netlist, minimal build at two chains | passes one top-level test | `test_fwd_minimal`'s script passes, 29,206 beats bit-exact against the model, at commit 3308775 | `make test_netlist_fwd_minimal` |
| Reset from an unknown state, same netlist in Icarus | every control output known after reset | low in reset and known on 4,099 cycles after it, read data known on 57 APB accesses, at commit 3308775 | `make test_netlist_xstart` |

The ACLR runs use a published class-AB memory polynomial PA scaled to
-30 dBc without DPD, and every run misses the target by a wide margin. The
Loop study gives the measurements. With the 32-tap
filters the forward path holds 16.8 / 15.0 dB in L3 and U3 with ideal
coefficients, and 18.3 / 19.2 dB with both NCOs moved toward the carrier.
The loop is the limit. Its gain is rotated by 64 to 72 degrees and differs
between the directions of the twelve coefficients, so the damped update
with unit gain walks away from the optimum, and even the planned scalar
gain correction reaches only 4 to 5 dB. A study of fifteen schedules, gain
models and steps found none above 5 dB in both L3 and U3, because an
update driven by the fit rests where the fit is zero, and that is not the
set of least residual. The fifth-order regions stay under 6 dB at the
ceiling while the third-order pair is at work.

`make synth` ran to the end at commit e4bbdff, and Synthesis and timing
gives the figures of every block. The alignment and the adaptation unit
changed after it (when a slot takes its settings) and were not synthesized
again.

## Layout

The units below went through the stock OpenROAD flow for ASAP7 to the
routed and extracted layout, one run each, and each passed its row of
`make pnr-report` as the reader stood when the run was made.
Cells are the standard cells placed, without tap and filler cells. WNS and
WHS are the worst setup and hold slack on the extracted parasitics.

| Run | Parameters | Commit | Cells | WNS WC / BC (ps) | WHS WC / BC (ps) | DRC | Unrouted | Make target |
|---|---|---|---|---|---|---|---|---|
| `fuj_async_fifo` | defaults | 5b69853 | 3,541 | +1,195.3 / +1,332.8 | +13.2 / +5.4 | 0 | 0 | `make pnr-fuj_async_fifo` |
| `fuj_cfr_gain` | defaults | d19255a | 3,462 | +513.0 / +1,187.9 | +45.9 / +37.5 | 0 | 0 | `make pnr-fuj_cfr_gain` |
| `fuj_solver_seq` | defaults | d19255a | 1,355 | +1,281.2 / +1,526.4 | +27.9 / +40.0 | 0 | 0 | `make pnr-fuj_solver_seq` |
| `fuj_solver_post` | defaults, spread | b233baf | 4,335 | +806.3 / +1,073.3 | +12.9 / +27.4 | 0 | 0 | `make pnr-fuj_solver_post` |
| `fuj_align_lane` | defaults, spread | b233baf | 6,039 | +720.9 / +1,275.9 | +26.0 / +33.5 | 0 | 0 | `make pnr-fuj_align_lane` |
| `fuj_align_peak` | defaults, spread | b233baf | 6,844 | +1,122.5 / +1,301.9 | +24.6 / +38.9 | 0 | 0 | `make pnr-fuj_align_peak` |
| `fuj_rsqrt` | defaults, spread | b233baf | 7,835 | +684.3 / +1,505.6 | +28.4 / +29.5 | 0 | 0 | `make pnr-fuj_rsqrt` |
| `fuj_sched` | `N_CHAIN=2`, utilization 11 % | 6dbac58 | 21,071 | +64.9 / +725.2 | +81.0 / +36.1 | 0 | 0 | `make pnr-fuj_sched` |
| `fuj_align_mul` | `TAG_W=50` | 207875b | 4,951 | +1,198.0 / +1,493.1 | +13.7 / +30.2 | 0 | 0 | `make pnr-fuj_align_mul` |
| `fuj_nco` | defaults, spread | 207875b | 11,374 | +13.5 / +675.9 | +41.7 / +38.3 | 0 | 0 | `make pnr-fuj_nco` |

The two clocks of `fuj_async_fifo` are timed in phase at 2:1, so its
crossings are timed like any other path. Their worst slack is +1,332.8 ps
for setup and +5.4 ps for hold, both at BC. The scheduler, the alignment
multiplier and the NCO have one clock and pass the current reader. The
other rows were taken
before `make pnr-report` required the list of clocks and their crossings,
so it fails on their old reports until they are run again.
"Spread" is a lower utilization and placement density with one free site
beside every cell, set per unit for pin access (Synthesis and timing,
Layout). No other unit has a finished layout. The runs of the default list
without one are the CFR stage, the Farrow stage, the coefficient bank, the
solver's store and multiply-accumulate units and the basis generator, and
larger units such as the
extractor, the predistorter, the interpolator, the capture, the accumulator,
the observation front and the register file are not in the list, because
they need a sizing change or a split first (Known issues).
`make pnr-report` therefore fails on the 6 runs of the default list that
have no reports. Synthesis and timing (Layout) gives the
partition, the size of each unit and the reason for every unit not laid
out.

## Documents

- `doc/interface.rst`: ports, number formats, register map and ordering rules.
- `doc/design_review.rst`: the review cases, their fixes and covering tests.
- `doc/test_plan.rst`: the tests and cover points.
- `doc/loop_study.rst`: the closed-loop measurements behind the ACLR miss.
- `doc/known_issues.rst`: what is missing or failing.
- `doc/synthesis.rst`: synthesis, timing and the layout runs.
- `sw/fuj_dpd_regs.h`: the C register header.

## Building and testing

The test command is:

```
make test
```

`make lint` runs Verilator `-Wall` and slang on the default and minimal
builds, on each option left out alone and on the units that are built alone,
and `make elab` has Yosys read the same designs and look for latches,
combinational loops, undriven and multiply driven nets. On the builds of the
whole block it also fails on any flop that samples the other clock outside
the synchronizers listed in `syn/cdc.py`. `make test` runs the
unit tests, the forward-path, closed-loop and isolation top-level tests and
the model runs, and reports the tests listed as known failures without
counting them, as long as each fails only at the check its entry names.
Each test is a make job that starts as soon as its own build is done.
Simulations build without coverage. `make coverage` runs the tests again
with Verilator's line and user coverage in `build/coverage/build`, merges
the data of the passing tests and writes
`build/coverage/report/report.txt`, and `make coverage COV_RUN_TESTS=0`
reports again on the data of the last such run. `make mutants` applies the
58 rows of `dv/mutants/mutants.tsv` (deliberate test bugs) to copies and
runs each copy against the tests named in its row, cheapest first, until
one fails, and `make mutants-equiv` proves the listed survivors equivalent
with eqy. `make formal` runs the proofs listed in the test plan at four
chains and eight slots.

`.ci/run` installs any missing tool that has a Debian package, fails with
the name of one that has none, installs SciPy, whose Welch estimate the
requirements name, and makes `make ci`, which runs lint, elab, test, formal, mutants and
mutants-equiv in one make call on one job server and prints each phase's
verdict, wall time and CPU time. The mutant baselines reuse the builds of
`make test`. `make coverage` is not in CI, because the instrumented builds
took more than twice as long to compile.

`make release-check` holds the runs that CI cannot hold and is made before a
release: the default build at eight chains with the CFR
(`test_fwd_full`), the loop stability run (`test_adapt_stable`), review case
OP-1 (`test_adapt_op1`), the loop study (`aclr_model_study`), the long
proof tasks (`formal_fifo_long`, `formal_coef_bmc`, `formal_sched_bmc`,
`formal_sched_long`), every isolation test at eight chains
(`test_iso_8chains`, four chains in CI) and the netlist tests (`make
netlist-test`). The test plan gives the reason for
each.

`make synth`, `make synth-unit UNIT=<module>` and `make pnr` run outside
CI. `make pnr` takes the design through the stock OpenROAD flow for ASAP7
unit by unit at two chains, from one configuration
(`syn/pnr_config.mk`) and one SDC (`syn/pnr.sdc`), and `make pnr-report`
reads every run's reports and fails on a missing report, a negative setup
or hold slack at the slow or fast corner, an unrouted net or a DRC
violation. The Layout section of Synthesis and timing lists the units,
their sizes and the state of each run.

`make netlist-test` synthesizes the minimal build at two chains with Yosys
into a flat word-level netlist (`make netlist`) and runs it twice: on the
top-level bench with the script and model check of `test_fwd_minimal`
(`test_netlist_fwd_minimal`, Verilator), and from an unknown state in
Icarus, where every control output must be low in reset and known after it
(`test_netlist_xstart`). The Netlist tests section of the test plan gives
the checks.
