Known issues
============

This list holds every missing feature, missed target, failing test and known
defect of the block as it stands. Each entry gives the reason.

Features not built
------------------

* ``make pnr`` does not exist yet.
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
* The slot budget is met where it was measured: 30,194 cycles from slot
  start to the end of the solve with ``ORX_SETTLE`` 40 (``make
  test_unit_adapt``), and ``UPDATE`` at a slot length of 32,768 cycles with
  ``ORX_SETTLE`` 64 (``make test_iso_slot_budget``). With the largest settle
  count and a full capture the sum is about 39,600 cycles of 40,960. That
  case is worked out from the phase figures and was not run.
* Timing at 460.8 MHz is missed at the top (``make synth``, no placement).
  The synchronized datapath reset is used as data to gate the ORx controls,
  the capture's ready and the Farrow stage, and as one unbuffered net with
  the load of every reset flop it shows about -1,185,000 ps. The
  scheduler's owner choice from the frame counter to the slot state misses
  by 547.5 ps. The fixes (a registered flag per unit for the gating, a
  register stage on the owner choice) are described in
  ``doc/synthesis.rst`` and have not been made. Every block meets the clock
  inside itself, and ``clk_obs`` meets 230.4 MHz.
* Units above 40,000 cells need layout at reduced sizes or unit by unit
  (``make synth``): ``fuj_chain`` (1,449,246 with its parts), ``fuj_capture``
  (586,354 with its extractor), ``fuj_cfr_stage`` (294,719, two per chain),
  ``fuj_regs`` (255,187), ``fuj_interp_comb`` (198,819), ``fuj_corr_acc``
  (192,385), ``fuj_sb_extract`` (182,923, two per chain), ``fuj_obs_front``
  (146,394), ``fuj_align`` (117,693), ``fuj_solver`` (111,699) and
  ``fuj_sb_pd`` (101,541, two per chain).
* ``make formal`` runs outside CI. The coefficient-bank proofs pass with
  ``CFR_LAT`` 0 (``make formal_coef``, including the rollback cancel). With
  ``CFR_LAT`` 36 (``make formal_coef_cfr``) they are undecided: two groups
  were stopped after 27 and 30 minutes at depths 19 and 55, and three did
  not start. The FIFO and scheduler proofs were not run again after the
  top-level integration.

Known defects
-------------

* A stored delay can be off by half a sub-band sample. The delay is measured
  while the bank is all zero and reused later. An output stall of an odd
  number of cycles moves the owner's beat parity against ``clk_obs``, so a
  later retune falls on a beat of the other parity and the error is read
  half a sub-band sample off (the model moves the measured fraction by 4/8
  between the parities). The specification has no rule for it. A fix would
  store the parity with the delay and correct by 4/8 in slots of the other
  parity. The isolation delay cases run with continuous traffic for this
  reason.
* The integer part of ``DELAY`` depends on the pre-roll ``n_pre`` (40 or
  41), which depends on the pop latency of the observation FIFO, and the
  specification does not give that latency in cycles. The error stream is
  the same either way. The closed-loop checker takes the ``n_pre`` that the
  register implies.
* The review of the CFR timing and the alignment at the top (R4-1 to R4-11
  in ``doc/design_review.rst``) is open. Of the two cases rated high, R4-4
  (a rollback and a quarantine flip-back of one sub-band in the same cycle)
  holds in the RTL, which forms one rollback bit per sub-band, and the rule
  is now specified. R4-6 is a defect: a backlog left in the output buffer
  by an earlier stall moves the PA output against the stored delay, and no
  outcome reports it. The other cases have not been worked through against
  the RTL yet.
* With ``CFR_EN = 1`` a second ``COMMIT`` applied less than 36 beats after
  the first is taken early by the core behind the CFR (review case R4-1),
  so the NCO restart of the first can use the second's frequency.
* In the RTL loop every U3 update was rolled back or raised the residual.
  The cause is not found.
* The isolation bench reported that a read directly following a read with
  ``psel`` held high never completes. A directed register unit case of that
  sequence passes, so the fault may be in that bench's driver. It is not
  settled.
* No bound assertion covers the stream watch of the capture phase (the
  ``STREAM_GAP`` check from the retune).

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
     - The ACLR target is missed in the RTL loop, and the chain is
       quarantined after 11 and 9 updates.
   * - ``test_adapt_op3``
     - One update lowers the residual by 2.6 dB where review case OP-3
       expects about 6 dB. The earlier analysis puts the loop gain with the
       specified filters at about 0.76. That figure was not checked again
       with the real alignment.
   * - ``test_iso_power_step``
     - The chain alternates ``UPDATE`` and ``ROLLBACK`` before the power
       step, so the converged chain that review case OP-5 needs is never
       reached.

Test gaps and weaknesses
------------------------

* The default build is tested at the top with two chains, the build without
  the CFR with two, and the minimal build with four. Eight chains with the
  CFR took 1,495 CPU seconds and 37 minutes to compile on the loaded
  machine. The closed-loop tests run two chains and eight frame entries with
  the default build. The isolation tests run eight chains and four frame
  entries without the CFR, which holds no state shared between chains.
* Review cases R2-1 (the ``OVERRUN`` case), R2-3 (a change of the PA's
  memory), R2-5 and OP-4 have no top-level test. The test plan lists them.
* The reconfiguration offsets of ``test_iso_reconfig`` are placed in each
  slot phase by the specification's phase budget. The phase boundaries are
  not seen at the ports.
* Read-only fields that hardware sets (``RES_POWER``, ``DELAY``,
  ``LAST_OUTCOME``) are read with nonzero values only in the closed-loop and
  isolation tests, not in the register sweep.
* The rollback cancel of a waiting flip (review cases R3-7 and R4-5) cannot
  be reached through the ports, because a chain whose output stalls gets
  only ``STREAM_GAP``. The chain unit bench reaches it by driving the bank's
  inputs directly.
* Two cases of the ``FLIP_PEND`` timing with the CFR are checked only in the
  model's self-test (``test_ref_model``), not at the top: a ``COEF`` write
  accepted in the application cycle of a reconfiguration, and a swap and a
  reconfiguration at the same boundary. The APB script of the top-level
  bench counts cycles, not beats, so it cannot aim at either. In
  ``test_fwd_flip_cfr`` only one or two writes hit each exact window end.
* ``check_top.py`` leaves a few reads unchecked in every run (status bits
  read close to a change whose cycle the specification does not fix). The
  count is printed in each summary.
* The quarter-wave, reciprocal-square-root, CFR and Farrow tables are
  generated. Their generators are committed and reproduce the files exactly.
* The FIFO order proof is unbounded at the 2:1 clock ratio and with free
  clocks at depth 4, and bounded to 40 steps with free clocks at depth 16
  (``make formal_fifo``).
* Mutants: 30 rows are drawn. m012, m018 and m020 survive and are proved
  equivalent with eqy (``make mutants-equiv``). m022 (the sign of one lane
  accumulator of the alignment, which leaves the lane only through its
  absolute value) survives and is waived, because its eqy run did not close.
  Rows m015 and m030 were moved with the code they mutate: m015 into the
  shared rounding include, and m030 to the same ``~cb_apply`` term, now
  named in full because the line gained an earlier ``~cb_cancel``.
* The Farrow unit test drives mostly full-scale data, so about half of its
  checked samples sit at a saturation limit.
* The CFR peak reduction with carrier-shaped pulses is small (2.6 dB
  measured, 2.1 dB in the model, ``test_cfr_peaks``), because pulses spill
  into the zero beats of the input gaps. The requirements give no CFR
  figure, so the test asks only for a reduction and for bit-exact output.
