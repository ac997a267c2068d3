Known issues
============

This list holds every missing feature, missed target, failing test and known
defect of the block as it stands. Each entry gives the reason.

Features not built
------------------

* ``make pnr`` has run to the end on one unit only (``fuj_async_fifo``,
  which passes). ``fuj_sched`` at two chains was still routing when the
  figures were taken, ``fuj_nco`` was stopped in placement, and the other
  listed units were not started, so ``make pnr-report`` fails on their missing reports. The state
  of every run is in the Layout section of Synthesis and timing.
* ``fuj_cfr_stage``, ``fuj_corr_acc`` and ``fuj_sb_pd`` cannot be laid out
  below 100,000 cells. None of them has a parameter that sizes it or a part
  to lay out alone, and the RTL change that would add one is not made.
* The solver's glue logic in ``fuj_solver`` and the alignment's glue logic
  in ``fuj_align`` appear in no layout, because those two units are laid
  out by their parts.
* ``make coverage`` builds every simulating test with Verilator's line and
  branch coverage, runs it and merges the data of the passing tests, but it
  has not been run to the end on the current design. A full run took about
  four hours at two jobs, so it is not part of CI and we give no coverage
  figure.
* The CFR has no counter of skipped peaks. Allocator ``b mod 16`` takes the
  peak of beat ``b`` and is always free again one beat before its next use,
  so no peak is ever skipped, even with a peak in every beat
  (``test_cfr_busy``).

Targets not met or not measured
-------------------------------

* ACLR, second and last attempt. With the published class-AB PA model at
  -30 dBc, 16 updates of the chain give -5.87 / -5.61 / -20.35 / -22.98 dB
  (L3, U3, L5, U5) in the model (``make test_aclr_model``), against the
  required 15 dB in every sub-band. The RTL loop with the real alignment
  (``make test_adapt_loop``) quarantines the chain after 11 updates
  (``NORM_FAIL`` in L3 and U3, ``ORX_CLIP`` in L5 and U5). Its records then
  give -6.78 / -5.90 / -23.39 / -18.59 dB when ``dv/model/check_adapt.py``
  is run on them by hand, because make stops at the failed simulation. The
  best figure of any run of the specified design is the model's ceiling with
  ideal coefficients, 10.9 / 10.6 dB in L3 / U3, and the best loop figure is
  the proposal's 4.4 / 4.7 / -1.0 / -0.7 dB (``make
  test_aclr_model_proposal``). The reasons, from the loop study: the 16-tap
  extractor and interpolator cap the third-order improvement near 11 dB, the
  PA's AM/PM rotates the third-order loop gain by 32 to 41 degrees so the
  damped update diverges at this drive, and the third-order correction
  spreads through the PA into the fifth-order regions.
* ACLR with the 32-tap extractor and interpolator and the 96-tap region
  filter. The RTL loop of one chain (``make test_adapt_loop``, PA at
  -30 dBc, the loop study's adopted tap design, NCO3 at 100 MHz) reaches 16
  updates in 34 slots without a quarantine and ends at -7.70 / -6.40 /
  -16.22 / -17.74 dB against bypass (L3, U3, L5, U5). Every sub-band sees
  ``ROLLBACK`` outcomes and L5 and U5 end in ``ORX_CLIP``. The loop-gain
  correction, step rule and rotation rule that the loop study calls for are
  not built, so the damped update still walks away from the optimum.
* The slot budget is met where it was measured: 30,194 cycles from slot
  start to the end of the solve with ``ORX_SETTLE`` 40 (``make
  test_unit_adapt``), and ``UPDATE`` at a slot length of 32,768 cycles with
  ``ORX_SETTLE`` 64 (``make test_iso_slot_budget``). With the largest settle
  count and a full capture the sum is about 39,600 cycles of 40,960. That
  case is worked out from the phase figures and was not run.
* Timing is met before placement (``make synth``, worst ``clk_dp`` slack
  +293.7 ps), but on two earlier states of the RTL: the blocks were
  synthesized before this round of changes to the chain, the capture, the
  alignment, the observation front and the solver, and the top before the
  changes to the adaptation engine and the top wiring. Both states are given
  in ``doc/synthesis.rst``. A full ``make synth`` takes about six and a half
  hours on this machine and was not run again. Hold is not checked before
  placement.
* Units above 40,000 cells need layout at reduced sizes or unit by unit
  (``make synth``): ``fuj_chain`` (1,449,246 with its parts), ``fuj_capture``
  (586,354 with its extractor), ``fuj_cfr_stage`` (294,719, two per chain),
  ``fuj_regs`` (255,187), ``fuj_interp_comb`` (198,819), ``fuj_corr_acc``
  (192,385), ``fuj_sb_extract`` (182,923, two per chain), ``fuj_obs_front``
  (146,394), ``fuj_align`` (117,693), ``fuj_solver`` (111,699) and
  ``fuj_sb_pd`` (101,541, two per chain).
* ``make formal`` runs in CI and decides every task it holds (Proofs in the
  test plan). Its limits:

  * On the shared host it took 41 min 50 s with ``-j2``, 21 min 38 s of it in
    the strict slot count task (``count_pdr``), which is too long for a CI
    share. It has not been timed on an idle host.

  * The coefficient harness with the CFR takes the clear of a pair at the
    entry of ``b0 + FUJ_LAT_CFR`` as given. Only the chain bench and the
    bound checker check that timing.
  * The FIFO task in CI is unbounded at the 2:1 clock ratio with 4 entries.
    At 16 entries (``pdr_ratio2``) it passed in 22 min 40 s in this round and
    runs in ``make formal_fifo_long``, with the free-clock tasks
    ``pdr_async`` (4 entries, unbounded) and ``bmc_async16`` (16 entries, 40
    steps). Those two were not completed in this round: ``bmc_async16`` was
    stopped at step 37 of 40 to free the host, and ``pdr_async`` was not
    started. Their last recorded result is a pass, and the FIFO RTL and its
    harness have not changed since.
  * The helper assertions of the pend and wait groups read RTL registers by
    hierarchical name (``cb_req_q``, ``cb_settle_q``, ``sf_slot_len_q``,
    ``sf_cnt_q``, ``sf_end_q``, ``sf_guard_q``). Renaming one makes
    ``read_slang`` fail, so the proof fails rather than passes.
  * The scheduler harness drives the chains' closed-pair inputs (review case
    R5-12) as free inputs and treats them like a reconfiguration.
  * The bounded runs ``formal_coef_bmc`` and ``formal_sched_bmc`` add nothing
    to the unbounded tasks and were not run in this round.

Known defects
-------------

* Review case R5-11 is open: idle beats ``b_last + 1`` to ``b_last + 4``,
  whose observation the Farrow stage reads, are not checked by the stream
  watch. No test places an idle beat there, because the reference start is
  seen at the ports only through ``REF_ENERGY`` of a slot that updates.
* Review cases R5-8 (the unspecified window around a reconfiguration whose
  values were written back) and R5-9 (a shadow write that completes in the
  application cycle) are specified, but no test reaches either case at the
  ports. R5-9 was checked against the RTL by reading only.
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
make fragment, where its reason is repeated.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test_aclr_model``, ``test_aclr_model_proposal``
     - The ACLR target is missed in the model, see above.
   * - ``test_adapt_loop``, ``test_adapt_op1``
     - The ACLR target is missed in the RTL loop, see above.
       ``test_adapt_op1`` was not run on the current RTL.
   * - ``test_adapt_stable``
     - The stability requirement (64 updates of one chain with the PA at
       -30 dBc, no sub-band more than 1 dB below its figure at update 16, no
       quarantine) needs the loop control that is not built yet: the
       loop-gain correction, the step rule and the rotation rule. The loop
       model with that control still loses 2.15 dB in L5 (``make
       test_aclr_model``). The test has not been run to the end on the
       current RTL. One run needs at least 64 slots of 40,960 cycles, about
       11 CPU minutes at the speed of ``test_adapt_slot``, and up to about
       27 at its watchdog, so it does not fit the ten-minute CI target.
   * - ``test_adapt_op3``
     - One update from zero lowers the L3 residual by 0.48 dB where review
       case OP-3 expects about (1 - MU)^2, 2.50 dB at ``MU`` 0.25, with the
       32/96-tap filters. The loop gain is not corrected, because the
       loop-gain correction is not built.

Test gaps and weaknesses
------------------------

* The default build is tested at the top with two chains, the build without
  the CFR with two, and the minimal build with four. Eight chains with the
  CFR took 1,495 CPU seconds and 37 minutes to compile on the loaded
  machine. The closed-loop tests run two chains and eight frame entries with
  the default build. The isolation tests run eight chains and four frame
  entries without the CFR, which holds no state shared between chains.
* OP-4 is tested at the top only with the PA at -40 dBc
  (``test_adapt_op4``, ``test_adapt_op4_u3``), because the loop does not
  converge with the specified PA. ``test_adapt_r23`` shows the stored delay
  kept after a change of the PA's memory, but not that a new measurement
  would have moved it.
* ``test_iso_power_step`` (OP-5) runs every PA at -45 dBc and starts the
  input 2 dB low, because L3 alternates ``UPDATE`` and ``ROLLBACK`` with the
  specified PA in the model as in the block. It checks that comparing raw
  residuals would have rolled back at the step.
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
* Read-only fields that hardware sets (``RES_POWER``, ``DELAY``,
  ``LAST_OUTCOME``) are read with nonzero values only in the closed-loop and
  isolation tests, not in the register sweep.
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
* Mutants: 30 rows are drawn. m012, m018 and m020 survive and are proved
  equivalent with eqy (``make mutants-equiv``). m022 (the sign of one lane
  accumulator of the alignment, which leaves the lane only through its
  absolute value) survives and is waived, because its eqy run did not close.
  Rows whose code moved keep their old text at the new line: m015 sits in
  the shared rounding include, and m030 names the ``~cb_apply`` term in
  full because its line gained an earlier ``~cb_cancel``.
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
