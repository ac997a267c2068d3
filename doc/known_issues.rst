Known issues
============

This list holds every missing feature, missed target, failing test and known
defect of the block as it stands. Each entry gives the reason.

Features not built
------------------

* ``make pnr`` has run to the end on ten units (``fuj_async_fifo``,
  ``fuj_cfr_gain``, ``fuj_solver_seq``, ``fuj_solver_post``,
  ``fuj_align_lane``, ``fuj_align_peak``, ``fuj_rsqrt``, ``fuj_sched``,
  ``fuj_align_mul`` and ``fuj_nco``),
  each of which passed ``make pnr-report`` as the reader stood when it was
  made. Six of them were made before the reader required the clock list
  and the crossings, and fail it on those reports until they are run
  again. The other six listed units have no finished run, so ``make
  pnr-report`` also fails on their missing reports. Detailed routing took
  5 to 71 minutes for 1,300 to 11,400 cells on the shared machine, and
  ``fuj_solver_mac`` (38,630 cells) and ``fuj_solver_store`` (48,752) are
  above the size that routes here in one round. The
  state of every run is in the Layout section of Synthesis and timing.
* The loop control of the loop study (loop-gain estimate, step rule,
  visits with settling, confirm and reconfiguration rules) is a plan in
  the model only (``make test_aclr_model_loop_control``). The review of its
  revision (LD-1 to LD-20 in the design review) holds the RTL until a
  schedule, step and gain model are shown to reach the target within 16
  updates, and the schedule study that followed found none (see the ACLR
  entry below). None of it is in the RTL.
* The offset NCO in the regeneration that an NCO moved toward the carrier
  needs (Loop study) is not built, so the RTL runs the pair NCOs on the
  region centres.
* ``fuj_corr_acc`` and ``fuj_sb_pd`` cannot be laid out below 100,000
  cells. Neither has a parameter that sizes it or a part to lay out alone,
  and the RTL change that would add one is not made. ``fuj_cfr_stage`` has
  the layout-only parameter ``NALLOC`` (pulse allocators), but even at
  one allocator it has 40,567 cells after synthesis, and no reduced run
  has been made. A reduced run also has a smaller sum tree than the full
  stage, so its timing would not cover the full tree.
* The solver's glue logic in ``fuj_solver`` and the alignment's glue logic
  in ``fuj_align`` appear in no layout, because those two units are laid
  out by their parts.
* ``make coverage`` runs the tests again with coverage in its own build
  folder, and it is not part of ``.ci/run``. With every simulation built
  with coverage, a ``.ci/run`` on eight cores had finished 3 of its 29
  simulation builds after 36 minutes, against about 15 minutes for all of
  them without coverage on the earlier CI run, so simulations build without
  coverage by default. A run of the coverage steps on 22 of the 93
  simulating tests that are not known
  failures (the unit tests but the chain and adaptation smoke tests, and
  nine top-level forward-path tests) gave 99.1 percent of lines and 98.6
  percent of branches (Code coverage in the test plan). That figure leaves
  out the closed-loop and isolation tests and the ``minimal`` and ``nocfr``
  builds. Verilator scores 4,478 of the 13,435 RTL lines (a continuous
  assignment without ``?:`` and an instance get no point).
* The CFR has no counter of skipped peaks. Allocator ``b mod 16`` takes the
  peak of beat ``b`` and is always free again one beat before its next use,
  so no peak is ever skipped, even with a peak in every beat
  (``test_cfr_busy``).

Targets not met or not measured
-------------------------------

* ACLR with the 32-tap extractor and interpolator and the
  96-tap region filter. The PA is the published class-AB model at -30 dBc
  and the target is 15 dB in every sub-band within 16 updates of the chain.

  ========================================= ====== ====== ====== ====== ==============================================
  Run                                       L3     U3     L5     U5     Make target
  ========================================= ====== ====== ====== ====== ==============================================
  Model, design as built                    -6.29  -5.62  -13.94 -19.47 ``make test_aclr_model``
  RTL loop of one chain                     -8.30  -6.92  -16.62 -18.04 ``make test_adapt_loop``
  Model, revised loop control, NCOs moved   1.28   3.00   -0.76  0.48   ``make test_aclr_model_loop_control``
  Schedule study, best L3                   4.11   4.30   -4.39  -4.57  ``make loop_schedule_study``
  Schedule study, best U3                   1.16   8.30   -4.76  -5.34  ``make loop_schedule_study``
  Projected b1 step, probes counted         13.43  13.87  off    off    ``make loop_schedule_projected``
  Ceiling of the built filters              16.78  14.98  2.87   5.55   ``make aclr_model_study``
  Best programmable ceiling                 18.34  19.20  2.35   4.04   ``make aclr_model_study``
  ========================================= ====== ====== ====== ====== ==============================================

  Figures are improvements over bypass in dB after 16 updates, or with
  ideal coefficients for the ceilings. The RTL loop reaches 16 updates in
  34 slots without a quarantine, with ``ROLLBACK`` in every sub-band and
  ``ORX_CLIP`` in L5 and U5. The reasons, from the loop study: the loop gain
  is rotated by 64 to 72 degrees and differs between the directions of the
  twelve coefficients, so a damped update with unit gain walks away from
  the optimum, and even the planned scalar gain correction reaches only 4
  to 5 dB in three updates. The schedule study that followed (Loop study,
  Update schedules and gain models) ran fifteen schedules, gain models and
  steps in the model, and no case is above 5 dB in both L3 and U3. Every
  update of the form ``c - mu M^-1 delta`` rests where the fit is zero, and
  that is not the set of least residual: the fit there is still 0.55 (L3)
  and 0.39 (U3) of its size at zero. A projected step on the four ``b1``
  taps with a 12 x 4 gain measured in probe slots comes closest, 13.43 /
  13.87 dB with the probe slots counted among the 16 updates and the
  fifth-order pair off, and 14.72 / 17.00 dB with the probes made before the
  counted updates. Those figures are from one start offset and one ORx seed,
  and that step is not built. The fifth-order ceiling stays under 6 dB with
  the third-order pair at work (9.8 / 8.8 dB for the fifth-order pair
  alone), and no spill term in the empty ``b1`` slot raises it, so that
  term is not built. The review of the plan (LC-11) notes that the
  fifth-order ceilings minimize power dominated by the third-order regions
  and are not strict upper bounds.
* Loop stability (64 updates, no sub-band may lose more than 1 dB after the
  16th). ``test_adapt_stable`` runs it at the top and is a known failure,
  not run to the end on this RTL (about 11 to 27 CPU minutes), because the
  loop control is not built. The revised loop control of the loop study
  holds the limit in the model in 16 of 16 cases, eight start offsets with two ORx seeds (``make
  aclr_model_sweep``), but only because its coefficients stop changing after
  the first round, and it wins nothing back after a 1 dB drive rise. The
  second review of the plan (LD-1 to LD-20 in the design review) holds the
  loop-control RTL until a schedule is shown that reaches the target within
  16 updates and tracks a drifting PA. Its case LD-1 shows that three
  updates per sub-band with the programmed step of 0.25 cap even an exact
  loop at 5.6 dB.
* The slot budget is met where it was measured: 29,826 cycles from slot
  start to the end of the solve with ``ORX_SETTLE`` 40 (``make
  test_unit_adapt``), and ``UPDATE`` at a slot length of 40,960 cycles with
  ``ORX_SETTLE`` 64 (``make test_iso_slot_budget``, where a slot of 32,768
  cycles ends with ``ROLLBACK``, an outcome of the loop's check). With
  the largest settle count and a full capture the specification's sum is
  about 40,150 cycles of 40,952. That case is worked out from the phase
  figures and was not run.
* The alignment window (``j = 8`` to 1,031) is not moved past the region
  filter's 95-sample transient. Its first samples compare the
  regeneration's zero history with the front's earlier samples. The
  review's simulation found the peak lag unchanged and the fraction moved
  by under 0.02 eighths, but no test of the block measures it.
* ``make synth`` times the whole design with no failing path, but the
  worst ``clk_dp`` path of the top meets the clock by only +8.4 ps without
  placement or wires (Synthesis and timing, Full-size results). It starts
  at a settings bit of the register file, passes through the pending-flip
  output of a chain and the quarantine-release request of the register
  file, and ends in the scheduler's slot state, so it crosses three blocks
  in one cycle. A register on either block output would cut it and has not
  been added, so the top is likely to fail after layout. A block's netlist
  depends on every RTL file, so any edit makes every block run again. Hold
  is not checked before placement.
* Units above 40,000 cells need layout at reduced sizes or unit by unit
  (``make synth``, own cells): ``fuj_sb_extract`` (308,703, two per chain),
  ``fuj_cfr_stage`` (288,936, two per chain), ``fuj_obs_front``
  (266,388), ``fuj_corr_acc`` (192,385), ``fuj_align`` (117,985),
  ``fuj_solver`` (111,699), ``fuj_chain`` (105,333 of its own, without its
  parts), ``fuj_sb_pd`` (101,541, two per chain), ``fuj_capture``
  (744,124 of its own, 1,052,827 with its extractor), ``fuj_regs``
  (384,859) and ``fuj_interp_comb`` (342,287, one per chain), all at
  commit e4bbdff.
* The probed-gain loop (projected step, gain RAM, bypass guard) is built on
  a branch that is not part of this delivery. Merged with this commit it
  passed lint, elab, formal and the mutant rows, but its test phase failed
  ``test_ref_model``, the four register-map tests, ``test_adapt_op2``,
  ``op3``, ``lp1``, ``lp4`` and ``restore``, and ``test_adapt_lp2`` passed
  while listed as a known failure. The loop that ships is therefore still
  the fit-zeroing update, with the ACLR figures given above.
* Coverage instrumentation was measured on the CFR unit bench, with the Verilator command of
  ``build-test_unit_cfr`` run with and without ``--coverage-line
  --coverage-user`` on the loaded shared host: 97.7 against 55.1 CPU seconds
  to compile, and 6.98 against 6.03 CPU seconds for one run of 600,000
  cycles. No other bench was measured to the end. The larger benches grow
  more: Verilator wrote 77 C++ files for the closed-loop bench with
  coverage against 40 without, and 45 against 23 for the behavioural
  capture bench, so their compile time may nearly double.
* ``make release-check`` has not run to the end. Four of its five checks
  (``aclr_model_study``, ``formal_fifo_long``, ``formal_coef_bmc`` and
  ``formal_sched_bmc``) were started with ``RELEASE_TIMEOUT=90`` and each
  was stopped by that time-out in its first task, which shows only that
  their commands start. The builds for ``test_fwd_full`` and for
  ``test_adapt_stable`` and ``test_adapt_op1`` were started and stopped
  unfinished to free the memory of the shared host. The last results of
  the long proofs are those in the test plan, and ``test_adapt_stable`` has
  never run to the end. The fifth check, ``netlist-test``, passed on its own
  (Netlist tests in the top-level test plan). Of the two checks that later
  left CI, ``formal_sched_long`` (the unbounded count proof, which passed
  when it was part of ``make formal``) has not been made since. ``make
  test_iso_8chains`` passed at commit 207875b, and each of its 27 runs,
  the four delay-edge cases among them, also passed made one at a time
  (Isolation results in the test plan). That commit comes before
  the change of when a slot takes its settings, and nothing has run at
  eight chains since.
* The closed-loop and isolation runs, which hold most of the simulation
  time, are bound by whole slots, and the first frame after a reset is
  ``FRAME_SLOTS`` idle slots of 40,960 cycles. The closed-loop bench builds
  with two frame entries (``test_adapt_gap_idle`` runs 123,784 cycles, of
  which 81,920 are that first frame). The isolation bench keeps four,
  because its fault, trace and quarantine runs program four-entry tables,
  and its runs stop after the last slot their checks read.
* ``make formal`` runs in CI and decides every task it holds (Proofs in the
  test plan). Its limits:

  * The unbounded strict slot count task (``count_pdr``) took 21 min 38 s of
    a 41 min 50 s ``make -j2 formal`` on the shared host, so CI runs it
    bounded at 45 steps (``count_bmc``), which never reaches a full
    eight-entry frame, and the unbounded task runs in ``make
    release-check``.

  * The coefficient harness with the CFR takes the clear of a pair at the
    entry of ``b0 + FUJ_LAT_CFR`` as given. Only the chain bench and the
    bound checker check that timing.
  * The FIFO task in CI is unbounded at the 2:1 clock ratio with 4 entries.
    At 16 entries (``pdr_ratio2``) it passed in 22 min 40 s in its last run and
    runs in ``make formal_fifo_long``, with the free-clock tasks
    ``pdr_async`` (4 entries, unbounded) and ``bmc_async16`` (16 entries, 40
    steps). Those two were not completed in their last run: ``bmc_async16`` was
    stopped after step 36 of 40 to free the host, and ``pdr_async`` was not
    started. Their last recorded result is a pass, and the FIFO RTL and its
    harness have not changed since.
  * The helper assertions of the pend and wait groups read RTL registers by
    hierarchical name (``cb_req_q``, ``cb_settle_q``, ``sf_slot_len_q``,
    ``sf_cnt_q``, ``sf_end_q``, ``sf_guard_q``). Renaming one makes
    ``read_slang`` fail, so the proof fails rather than passes.
  * The scheduler harness drives the chains' closed-pair inputs (review case
    R5-12) as free inputs and treats them like a reconfiguration.
  * The bounded runs ``formal_coef_bmc`` and ``formal_sched_bmc`` add nothing
    to the unbounded tasks and have not been run to the end.

Known defects
-------------

* Review case IR-3 is open: when ``clk_obs`` stops after the edge that
  starts a retune and before the edge that samples it, the ORx never tunes
  and the slot is charged to the owner as a tag or stall outcome.
* Review case R5-11 is open: idle beats ``b_last + 1`` to ``b_last + 4``,
  whose observation the Farrow stage reads, are not checked by the stream
  watch. No test places an idle beat there, because the reference start is
  seen at the ports only through ``REF_ENERGY`` of a slot that updates.
* Review case R5-9 is open for one half. A shadow write that completes in
  the application cycle is not applied (``test_unit_regs``), but that it
  does not close the pair was checked against the RTL by reading only,
  because no top-level test places an access in the application cycle.
* Review case R5-8 is tested for the cleared banks only
  (``test_adapt_r58``). The output beats around ``b0`` of a reconfiguration
  whose values were written back are not compared with the model.
* In the RTL loop every U3 update was rolled back or raised the residual.
  Adapted alone, U3 converges (``test_adapt_op4_u3`` at -40 dBc, and by
  hand at -30 dBc until the norm bound stops it). In the full loop its
  residual at zero U3 coefficients rose from a ratio of 0.449 to 1.01 after
  two L3 updates, and the model shows the L3 correction raising U3's
  distortion by 1.0 to 2.4 dB. So the rollbacks look like L3's correction
  reaching U3 between an update and its check slot, not a U3 fault.

Failing tests
-------------

Each of these stays in the suite and is listed in ``TESTS_KNOWN_FAIL`` of its
make fragment, where its reason is repeated. The entry also names the
failure line of the check that fails (``KNOWN_FAIL_LINE_<test>``), and any
other failure of the test fails ``make test`` and ``make release-check``.
``test_iso_power_step`` is not run at eight chains.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test_aclr_model``, ``test_aclr_model_loop_control``
     - The ACLR target is missed in the model, see above.
   * - ``test_adapt_loop``, ``test_adapt_op1``
     - The ACLR target is missed in the RTL loop, see above.
       ``test_adapt_op1`` was not run on the current RTL and runs in ``make
       release-check``.
   * - ``test_adapt_stable``
     - The stability requirement (64 updates of one chain with the PA at
       -30 dBc, no sub-band more than 1 dB below its figure at update 16, no
       quarantine) needs the loop control that is not built: the
       loop-gain correction, the step rule and the rotation rule. The loop
       model with that control holds the limit in every case of ``make
       aclr_model_sweep`` only because its coefficients stop changing (review
       case LD-2). The test has not been run to the end on the
       current RTL. One run needs at least 64 slots of 40,960 cycles, about
       11 CPU minutes at the speed of ``test_adapt_slot``, and up to about
       27 at its watchdog, so it runs in ``make release-check``.
   * - ``test_adapt_op2``
     - With the 32/96-tap filters the L3 residual ratio rose from 0.2051 to
       0.2133 at the fourth update, where review case OP-2 asks for a fall at
       every update. The loop gain is rotated by 64 to 72 degrees and not
       corrected, because the loop-gain correction is not built.
   * - ``test_iso_power_step``
     - With the 32/96-tap filters the chain alternates ``UPDATE`` and
       ``ROLLBACK`` before the 2 dB step even with every PA at -45 dBc, so
       the precondition of review case OP-5 (a converged chain) is not met
       and the check slot after the step rolls back. The loop-gain
       correction that should let it converge is not built.
   * - ``test_adapt_op3``
     - One update from zero lowers the L3 residual by 0.45 dB where review
       case OP-3 expects about (1 - MU)^2, 2.50 dB at ``MU`` 0.25, with the
       32/96-tap filters. The loop gain is not corrected, because the
       loop-gain correction is not built.

Test gaps and weaknesses
------------------------

* The X-start bench and the netlist shell of the netlist tests declare the
  port set of the top on their own. The three top-level benches share one
  harness.
* The netlist tests and the layout runs were made on a host shared with
  other builds, where the out-of-memory killer stopped two builds, so their
  run times are not those of an idle machine.
* The netlist tests (``make netlist-test``) run a word-level netlist of the
  minimal build at two chains (Netlist tests in the top-level test plan).
  Both passed on the current RTL with the shared harness (``make
  netlist-test``, run apart from CI).
  It is a weaker stand-in for a gate-level netlist. Its operators are not
  mapped to gates, so a fault that only the gate mapping or the ASAP7 cells
  could bring is not tested. A netlist of the
  same build mapped to Yosys's gate cells (``synth -noabc``) was stopped by
  the out-of-memory killer at 7.6 GB after 13 minutes, in the optimization
  after the mapping, on the shared machine. The ASAP7 netlists of ``make
  synth`` are made per block at full size and are not simulated.
* The netlist runs leave out the bound checkers, which name RTL modules,
  and the top-level run on the netlist has the case checks of
  ``--assert`` off, because the ``parallel_case`` pragma that
  ``write_verilog`` puts on every ``$pmux`` case fails at time zero with the
  random initial state.
* The default build is tested at the top with two chains, the build without
  the CFR with two, and the minimal build with four. Eight chains with the
  CFR took 1,495 CPU seconds and 37 minutes to compile on the loaded
  machine, so that build is tested only in ``make release-check``
  (``test_fwd_full``). The closed-loop tests run two chains and eight frame entries with
  the default build. The isolation tests run four chains and four frame
  entries without the CFR, which holds no state shared between chains, and
  run again at eight chains only in ``make release-check``
  (``test_iso_8chains``). Its runs were last made at commit 207875b,
  before the change of when a slot takes its settings.
* ``test_adapt_delay_0`` uses a 34-tap ORx filter in the ORx model in
  place of the 66 taps of the other closed-loop tests, so that the loop
  delay at ``NOM_DELAY`` 0 stays inside the search window with the longer
  forward filters.
* ``test_adapt_delay_0`` and ``test_adapt_delay_1950`` lower the residual
  by only 0.47 dB with their update, and the check asks only that it falls.
* ``test_iso_trace_strict`` checks ownership and slot counts, not slot
  outcomes.
* The delay cases of the isolation bench are fitted to a reference slot
  that retunes at an even beat, where the loop lies 1/8 to 2/8 past
  ``D0``. At an odd beat it lies 5/8 to 6/8 past, so in
  ``test_iso_delay_edge_minus_stall`` the slots of that parity find the
  shifted loop at lag -31, not on the edge. The table gives them the stored
  delay all the same, but for them the case does not test the edge.
* The delay cases and ``test_iso_delay_parity`` compare each measured delay
  with the alignment model within 1/8, not exactly, because the model runs
  neither the bench's noise nor its carrier segment.
* OP-4 is tested at the top only with the PA at -40 dBc
  (``test_adapt_op4``, ``test_adapt_op4_u3``), because the loop does not
  converge with the specified PA. ``test_adapt_r23`` shows the stored delay
  kept after a change of the PA's memory, but not that a new measurement
  would have moved it.
* ``test_iso_power_step`` (OP-5) runs every PA at -45 dBc and starts the
  input 2 dB low, because L3 alternates ``UPDATE`` and ``ROLLBACK`` with the
  specified PA in the model as in the block. It checks that comparing raw
  residuals would have rolled back at the step. With the 32/96-tap filters
  it fails, see the failing tests.
* ``test_adapt_r47`` places its stall from a reference start calibrated on
  the slot before, and its checker still allows the capture to start up to
  10 beats earlier in a slot whose tag matches at the retune. Since the
  capture waits for a settled sample, and the pop latency and ``n_pre`` are
  specified, that allowance is wider than the specification needs.
* The stored-delay parity correction is judged at the ports only with
  ``CFR_EN = 1`` and ``FARROW_EN = 1`` (``test_adapt_slot_parity``). The
  rounding of ``FARROW_EN = 0`` is tested in the alignment unit bench only
  (``test_unit_align_int``).
* R4-3 and R4-10 are tested at the top without the CFR only, because the
  isolation bench has none.
* The output-buffer rule of R4-6 is checked on every beat of every
  top-level forward test (``ADV_CHECK``), but its effect on a slot is not
  tested.
* The reconfiguration offsets of ``test_iso_reconfig`` are placed in each
  slot phase by the specification's phase budget. The phase boundaries are
  not seen at the ports.
* A guard point leaves its slot 8 cycles, so an ``OVERRUN`` can only meet a
  search that is within 8 cycles of its store. ``test_adapt_search_overrun``
  therefore places the guard point of its second slot from the store cycle
  that ``DELAY`` reads (5 cycles apart) showed in the first slot, and it
  assumes that both searches take equally long. The bench checks only that
  both slots retune in the same slot cycle.
* The register sweep with hardware-set values (``test_adapt_regs_hw``)
  runs on chain 0 of the default build only, and ``UPDATE_CNT`` reaches 1
  in it. ``test_regs_map`` still sees those fields at their reset values.
* The rollback cancel of a waiting flip (review cases R3-7 and R4-5) is
  reached through the ports only with ``clk_obs`` stopped
  (``test_adapt_r45``). The quarantine's flip back of a waiting swap is
  reached only in the chain unit bench, which drives the bank's inputs
  directly.
* ``test_fwd_reconfig_pend`` places ``COEF`` writes on exact cycles under
  continuous traffic, and a swap with a reconfiguration at one boundary
  behind a held output. The earliest write it checks is two cycles after
  the closing access, because APB needs a setup cycle, and the dropped
  solver writes of a closed pair are not tested at the top.
* ``check_top.py`` leaves a few reads unchecked in every run (status bits
  read close to a change whose cycle the specification does not fix). The
  count is printed in each summary.
* The quarter-wave, reciprocal-square-root, CFR and Farrow tables are
  generated. Their generators are committed and reproduce the files exactly.
* Mutants: 58 rows are drawn. m012, m018, m020 and m057 survive and are
  proved equivalent with eqy (``make mutants-equiv``). m022 (the sign of one
  lane accumulator of the alignment, which leaves the lane only through its
  absolute value) survives and is waived, because its eqy run did not close.
  m053 (a two-cycle delay of the reciprocal square root, which the
  specification allows) survives and is waived, so the table has no waiver
  left for a later survivor. Rows whose code moved keep their old text at
  the new line: m015 sits in the shared rounding include, and m030 names the
  ``~cb_apply`` term in full because its line gained an earlier
  ``~cb_cancel``.
* Every mutant row runs one build of its unit bench. m001 to m003, m011,
  m012, m016, m017, m019, m021, m030 and m031 to m058 were run that way and
  m012, m053 and m057 survived. The whole ``make mutants`` has not been run
  on the 58-row table, and m004 to m010, m013 to m015 and m022 to m029 were
  not run again since the last ``.ci/run``.
* The copies of m031 to m058 took 2,182 CPU seconds, which the two-core
  budget of CI did not hold when they were drawn, so they run in ``make
  release-check`` (``mutants-release``) and CI runs m001 to m030. With the
  later build changes CI has about 29 minutes to spare on two cores, but
  these rows have not been timed with them or moved back. The release
  check with these rows has not been run as a whole.
* The adaptation loop (``fuj_solver``, ``fuj_solver_seq``,
  ``fuj_solver_store``, ``fuj_sched``, ``fuj_sched_chain``,
  ``fuj_sched_resid``, ``fuj_adapt``, ``fuj_regs``, ``fuj_regs_chain`` and
  ``fuj_coef_bank``) got no rows in the second draw. ``fuj_solver_seq``,
  ``fuj_solver_store`` and ``fuj_adapt`` have no row at all, and
  ``fuj_sched`` and ``fuj_regs_chain`` have a row of one class only.
* The equivalence of the shared split-product functions with the unit
  copies they replaced was shown with Yosys for every unit except
  ``fuj_sb_extract`` (stopped unfinished), whose equivalence rests on its
  bit-exact unit and top-level tests.
* The Farrow unit test drives mostly full-scale data, so about half of its
  checked samples sit at a saturation limit.
* The CFR peak reduction with carrier-shaped pulses is small (2.6 dB
  measured, 2.1 dB in the model, ``test_cfr_peaks``), because pulses spill
  into the zero beats of the input gaps. The requirements give no CFR
  figure, so the test asks only for a reduction and for bit-exact output.
* No closed-loop test retunes in the first cycle in which the owner enters a
  beat after its output was held. In that case ``m_axis`` has already put
  out the two held beats, and the ORx model's mixer origin falls one beat off
  the one assumed by the ``NORM_GAIN`` calibration, which the bench reports
  as an error. ``test_adapt_commit_t0`` therefore lets an odd beat enter
  first and retunes in the next cycle.
* ``test_adapt_min_energy`` places its second commit after the alignment
  from the longest search (11,500 cycles) and before the end of the
  correlation from the shortest search the bench assumes (10,240 cycles),
  both counted from the capture end that the bench computes. It does not
  read when the alignment ended.
* The rule that a slot takes its settings in its first cycle is tested at
  the top through ``NORM_BOUND`` only (``test_adapt_commit_clear``,
  ``test_adapt_commit_t0``). No test changes ``ORX_SETTLE``, ``ORX_TUNE``,
  ``NORM_GAIN`` or ``NOM_DELAY`` between the clear cycle and ``t0``; the
  bound checker ``fuj_adapt_chk`` checks in every top-level run that
  ``orx_tune`` and ``orx_settle`` equal the slot's copy while
  ``orx_retune`` is high. No test applies a ``MIN_ENERGY`` commit in the
  cycle before the alignment's ``done``, and the store around that cycle
  is tested in the alignment unit bench only, whose stand-in for the
  scheduler drives ``slot_live``.
* The cache of Verilator's run-time library objects (``dv/mk/vlib_cache.sh``)
  keys each object on the compiler command, the compiler version and the
  library source with the headers beside it, but not on the headers in
  ``include/vltstd``. A Verilator upgrade that changes only those would
  reuse stale objects in an existing build folder, until ``make clean``.
  The coverage builds and the eight-chain isolation build have not been
  run with the cache, the one-file unit builds or ``-O2``.
