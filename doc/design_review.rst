Design review
=============

The architecture was reviewed before any RTL was written, with only the
requirements and the plan at hand, and the review was repeated on the
changed text for every later change of the microarchitecture. Each section
below holds the cases of one review. A case with a fix held for the text as
it stood, and the text was changed as the fix column says. A case marked
open has no fix yet. The last column names the test that covers the case,
or says why the case is still open. Tests are make targets.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OP-1
     - The ORx tuned to L3 also sees the edge of a 100 MHz carrier, about
       30 dB above the distortion. Used raw as the error, the loop cancels
       carrier leakage through b1 and the residual used for rollback is
       dominated by it.
     - high
     - A 48-tap programmable region filter per chain and pair on the
       normalized ORx stream, and the same filter on the regenerated basis.
     - open. ``test_adapt_op1`` is a known failure, because the ACLR target
       is missed until the loop control is built
   * - OP-2
     - The loop phase between the chain's NCO and the ORx mixer changes
       between two updates of one sub-band, and the damped update diverges
       once the phase error passes about 90 degrees.
     - high
     - ``orx_retune`` falls on an owner-chain boundary, the ORx mixer phase is
       zero at that edge, and the latched pair NCO phase is folded into the
       normalization gain at slot start.
     - open. ``test_adapt_op2`` is a known failure, because the loop gain is
       not corrected and the residual rose at the fourth update
   * - OP-3
     - With ``c_new = c_old + mu delta`` the distortion grows by ``1 + mu``
       per update.
     - high
     - ``c_new = c_old - mu delta`` with ``delta`` the least-squares fit of
       the error.
     - ``test_solver`` (closed-loop case). ``test_adapt_op3`` at the top is
       a known failure: one update from zero lowers the L3 residual by 0.45
       dB where about 2.50 dB is expected, because the loop gain is not
       corrected
   * - OP-4
     - Near convergence a residual 45 dB down still passes a peak-to-mean
       test, so the stored delay walks and updates alternate with rollbacks.
     - medium
     - Accept a lag only when ``abs(C)^2 2^q`` reaches the product of the
       reference and ORx energies over the window.
     - ``test_unit_align_full``, ``test_unit_align_int`` (converged
       residual keeps the stored delay); ``test_adapt_op4`` (L3 with the PA
       at -40 dBc, 8 more updates kept with ``DELAY`` unchanged)
   * - OP-5
     - Third-order residual scales with the cube of signal power, so a 1 dB
       rise in traffic reads as a 3 dB worse update and quarantines a
       healthy chain.
     - medium
     - Store the reference energy with each residual and compare
       ``res_new E_old`` with ``(1 + margin) res_old E_new``.
     - open. ``test_iso_power_step`` (every PA at -45 dBc) is a known
       failure, because the chain does not converge before the input step
       with the 32/96-tap filters

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LE-1
     - With a chain that froze on idle input, a 400-cycle input gap during
       capture left the reference continuous while the ORx kept running, and
       the misaligned update passed every check. What the previous slot left
       in the ORx FIFO also changed another chain's capture.
     - high
     - The chain never freezes on idle input. An idle beat or output stall
       of the owner from retune to the last captured beat ends the slot with
       ``STREAM_GAP``. The FIFO read side pops every beat and discards
       outside captures.
     - chain part: ``test_fwd_gap``; capture part ``test_adapt_gap_idle``,
       ``test_adapt_gap_stall``, ``test_adapt_gap_settle_idle`` and
       ``test_adapt_gap_settle_stall``
   * - LE-2
     - Adaptation is disabled at a slot boundary while the hardware swap
       still waits for the chain's boundary. Software writes the inactive
       bank and the swap then puts a mixed set on air.
     - high
     - Coefficient writes and software swaps answer ``pslverr`` while any
       flip of the chain is pending, shown in ``STATUS.FLIP_PEND``.
     - ``test_fwd_swap`` (software flip held pending by output
       backpressure); the hardware-swap case ``test_iso_swap_boundary``
       (hardware flip held by an output stall across a slot end, a
       coefficient write every third cycle)
   * - LE-3
     - A bad L3 update whose check slot clips the ORx is never measured, a
       successful U3 slot resets the failure count, and the bad set stays.
     - high
     - Updates stay provisional until measured. A counted failure in the
       check slot rolls back, and quarantine rolls back every provisional
       update.
     - ``test_iso_rollback_check``
   * - LE-4
     - Reference regeneration started its NCO at its own phase, so the cross
       vector was rotated by an arbitrary angle per capture.
     - high
     - Latch the owner's pair NCO phase at the reference start and preload
       the regeneration NCO with it.
     - ``test_unit_capture`` (regenerated terms against the chain's),
       ``test_adapt_slot`` (``RES_POWER`` replayed bit for bit)
   * - LE-5
     - A carrier reconfiguration committed while another chain owned the
       engine cleared nothing, leaving sets fitted at the old frequency on
       air.
     - high
     - Every commit that changes a pair's NCO word or taps clears both banks
       of the pair, its stored delays, residuals and pending flips and
       checks, whenever it lands.
     - ``test_iso_reconfig`` (commit in another chain's slot and in each
       phase of the chain's own slot); bank clearing also
       ``test_fwd_reconfig``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BU-1
     - A 32-tap CFR pulse on the odd sample of a beat spans 17 beats, so an
       allocator collides with its next user, and one rotating table gives
       only one tap pairing.
     - high
     - Pulses of up to 29 taps centred on tap 14, and an even/odd pairing
       bit per allocator.
     - ``test_unit_cfr`` (peaks on both samples and on every beat for 32
       beats, all sixteen allocators busy)
   * - BU-2
     - A chain that froze on idle input held 72 beats through a 0.5 ms TDD
       gap, so the latency was neither constant nor bounded.
     - high
     - The chain advances whenever the output has room and idle cycles
       enter as invalid zero beats.
     - ``test_fwd_gap`` (latency of every beat, gap of several thousand
       cycles)
   * - BU-3
     - One shared exponent for R and p loses the significant bits of p as a
       sub-band converges, 16 times over the 2^-12 target at k = 10.
     - medium
     - Separate exponents for R and p, and the accuracy target is tested on
       ``c_new``.
     - ``test_solver`` (p scaled down by up to 2^-20)
   * - BU-4
     - At a nominal delay under 25 the lag search read ORx addresses before
       the first captured sample.
     - medium
     - The ORx capture starts 40 sub-band samples before the reference.
     - ``test_adapt_delay_0``, ``test_adapt_delay_1950``

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A check slot passes and the solver writes ``c_new`` into the inactive
       bank, then ``NORM_FAIL`` (or ``OVERRUN`` during the writes) is a
       counted outcome of the check slot, and the rollback flips to the
       rejected or half-written set.
     - high
     - The provisional flag is cleared when the check passes, before the
       first write. After that a failure discards ``c_new`` and never flips.
     - ``NORM_FAIL`` case: ``test_unit_sched`` (stand-in units) and
       ``test_adapt_r21_norm``; ``OVERRUN`` during the writes:
       ``test_adapt_r21_overrun``
   * - R2-2
     - A chain sending valid zero beats passes the quality test with 0 >= 0
       and then fails alignment or the solve, so a healthy idle chain is
       quarantined. At light load the fit is dominated by ORx noise.
     - high
     - A per-chain ``MIN_ENERGY`` tested before alignment. Below it the slot
       ends with ``LOW_SIGNAL``, which is not counted and changes nothing.
     - ``test_iso_low_signal``
   * - R2-3
     - Re-estimating the delay from a converged residual mistakes a change
       of the PA's memory for a loop delay change, and the false delay
       rotates the region edges until updates increase the distortion.
     - high
     - The delay is measured only while the sub-band's active coefficients
       are all zero and is kept for later updates.
     - rule: ``test_unit_align_full``, ``test_unit_align_int`` (a nonzero
       bank keeps the stored delay); PA memory change at the top:
       ``test_adapt_r23``
   * - R2-4
     - A one-cycle ``orx_retune`` at 460.8 MHz can fall between two
       230.4 MHz edges and be missed, and stretching it through a
       synchronizer moves the mixer restart by up to one ORx sample.
     - high
     - ``orx_retune`` is two ``clk_dp`` cycles aligned to one ``clk_obs``
       period and timed as a synchronous 2:1 path, and theta is latched for
       that ``clk_obs`` edge.
     - ``test_iso_trace_strict``, ``test_iso_trace_wc`` (owner beats of
       both parities); the pulse rule is checked in every isolation run
   * - R2-5
     - Software writes a good set and swaps to it while an update is still
       provisional. A later counted failure rolls back to the unchecked
       update, or activates a set software had only staged.
     - high
     - An accepted software coefficient write or swap clears that
       sub-band's provisional flag and stored residual.
     - register side: ``rg_sw_touch`` pulse in ``test_unit_regs``;
       scheduler: ``test_unit_sched`` (stand-in units); top level:
       ``test_adapt_r25``
   * - R2-6
     - One NCO serves a pair, so the lower sub-band was shifted by
       ``e^(+j phi)``, yet the plan applied ``e^(-j theta)`` to both
       sub-bands and left L3 and L5 wrong by twice theta.
     - high
     - The normalization uses ``e^(-j theta)`` for U3 and U5 and
       ``e^(+j theta)`` for L3 and L5.
     - ``test_adapt_op2`` (L3 updates at different NCO phases, a known
       failure with the 32/96-tap filters, see the known issues)

Review of the detailed plan
---------------------------

Before the CFR, the alignment, the Farrow stage and the coefficient shift
were built, their detailed specification and the slot sequence were reviewed
again with only the requirements and those sections at hand. The
cases below held for that text.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - A delay of 1,905 is stored at ``NOM_DELAY`` 1,900, then software sets
       ``NOM_DELAY`` to 100. The capture now holds 2,228 samples, but the
       stored delay is still used, so the Farrow stage reads addresses that
       an earlier slot, possibly of another chain, wrote.
     - high
     - A stored delay counts only while it lies within ``D0 - 33`` to
       ``D0 + 32`` of the slot's nominal delay.
     - ``test_unit_align_full``, ``test_unit_align_int`` (window edges
       after a ``NOM_DELAY`` change)
   * - R3-2
     - After a reset or reconfiguration, software loads a converged set.
       The converged sub-band has no correlation peak and no stored delay,
       so every slot ends with ``ALIGN_FAIL`` and the chain is quarantined.
     - medium
     - With a loaded bank and no usable delay, the slot uses the nominal
       delay and stores nothing.
     - ``test_unit_align_full``, ``test_unit_align_int`` (after a reset,
       a reconfiguration and outside the window)
   * - R3-3
     - A muted chain with ``MIN_ENERGY`` 0 gives all ``Pw = 0``, the tie
       picks lag -32, the quality test passes with 0 >= 0 and the slot ends
       with ``ALIGN_FAIL``.
     - low
     - A peak with ``Pw = 0`` never passes the quality test.
     - ``test_unit_align_full``, ``test_unit_align_int`` (all-zero
       reference and observation)
   * - R3-4
     - A ``c_new`` component of 3.0 saturates to 1.99994 at ``E = 0``, and
       the norm test on the saturated set passes a set whose true norm is
       above the bound.
     - medium
     - A component that does not fit 16 bits at ``E = 0`` ends the slot
       with ``SOLVE_FAIL``.
     - ``test_solver`` (saturating case ends with ``SOLVE_FAIL``)
   * - R3-5
     - An update that cancels ``c_old`` leaves ``c_new = 2^-15``. An error of
       ``2^-25`` in ``mu delta`` is then ``2^-10`` relative to ``c_new``, so
       no finite precision meets a bound relative to ``c_new`` alone.
     - medium
     - The bound is relative to the larger of ``c_ref`` and ``mu delta_ref``,
       which is the relative error of ``c_new`` when ``c_old = 0``.
     - ``test_solver`` (every ``UPDATE`` case is judged by this bound. No
       case is known to cancel most of ``c_old``)
   * - R3-6
     - A clipped full-scale ORx sample gives ``abs(e)^2 = 2^31``, which wraps
       in a 32-bit product, so the residual power falls when it should rise.
     - low
     - Entry parts are formed in 33 bits.
     - ``test_unit_corr`` (full-scale streams, and every sample at
       ``-32768``)
   * - R3-7
     - An ``UPDATE`` flip waits for a boundary because the chain's output is
       stalled, and a quarantine rolls the same sub-band back before the
       boundary. Both requests merge into one flip, so the provisional set
       goes on air.
     - medium
     - A rollback request while a flip of the same sub-band waits for its
       boundary cancels that flip, and the select keeps its value
       (``fuj_coef_bank``).
     - ``test_unit_chain``, ``test_unit_chain_cfr`` (bank inputs driven
       directly), ``formal_coef`` (pend group); at the ports a
       ``ROLLBACK`` flip back in ``test_adapt_r45`` (see R4-5)
   * - R3-8
     - A frame commit and the owner choice of the next frame's first slot
       fall in the same cycle, so it was open which table decides.
     - medium
     - The last cycle ends with the old ``SLOT_LEN`` and the first slot's
       owner comes from the new table and mode. The scheduler already did
       this; the specification now says it.
     - ``formal_sched`` (slot count per frame)
   * - R3-9
     - An owner whose output is stalled for the 256-cycle retune wait ended
       the slot with ``OVERRUN``, which is counted, where the same stall in
       capture gives ``STREAM_GAP``.
     - low
     - The retune wait ends the slot with ``STREAM_GAP`` when ``clk_obs``
       edges were seen in it (see R4-11 and R5-5).
     - ``test_unit_sched`` (retune-wait cases), ``formal_sched`` wait
       group (unbounded, k-induction)
   * - R3-10
     - Forming the CFR weight needs three multiplies of two stages each, the
       normalization and the shift, which does not fit 4 + 3 cycles after the
       peak sample arrives.
     - medium
     - The stage latency follows the built pipeline, within the 80-cycle
       limit.
     - ``test_unit_cfr`` (latency on every beat)
   * - R3-11
     - With ``ORX_SETTLE`` 3,000 the slot budget left about 20 cycles before
       the guard point once the clear cycle, the first-sample window, the
       replay start and the pipelines were counted.
     - low
     - ``ORX_SETTLE`` is at most 2,800, about 420 cycles of margin.
     - register range in ``test_regs_map``

Review of the CFR timing and the alignment at the top
-----------------------------------------------------

The change that puts the CFR into the default build and brings the alignment
search and the Farrow stage to the top was reviewed with only the
requirements and the changed sections of the interface
specification. The rows are the cases that failed for that text.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - With ``CFR_EN = 1`` a ``COMMIT`` that changes ``NCO3_FREQ`` is
       applied at beat 2,000, and a second one that changes a fifth-order
       ``XTAP`` completes four cycles later and is applied at beat 2,004.
       Behind the CFR the first set is due at the entry of beat 2,036 and
       the second at 2,040, so two sets are in flight, and up to 9 with one
       shadow write per commit. The plan sets no depth. A single holding
       stage that takes the second set with its due beat restarts the
       third-order NCO at beat 2,004 instead of 2,000, so its phase differs
       from the model's from then on.
     - medium
     - With ``CFR_EN = 1`` a ``COMMIT`` stays pending until the previous
       set has reached the core at the entry of its ``b0 + 36``, so one set
       is in flight.
     - ``test_fwd_commit_wait``
   * - R4-2
     - With ``CFR_EN = 1`` a ``COMMIT`` that changes ``NCO3_FREQ``
       completes in cycle 100, beat 201 enters in cycle 101 and beat 202 in
       cycle 102, the application cycle. A ``COEF`` write of L3 completing
       in cycle 102 finds ``FLIP_PEND`` low and lands. The plan says it
       survives the clear at the entry of beat 238, but also that no write
       lands in a bank still to be cleared, and a plain clear as the table
       gives it loses the word. Nothing says whether a solver write or a
       software swap of the pair in cycle 102 lands, survives or is
       cancelled.
     - medium
     - Raise ``FLIP_PEND`` of the pair in the cycle after the access that
       makes the pending commit a reconfiguration, and drop solver writes
       to the pair from then, so nothing lands before the clear. The
       survival rules are deleted.
     - ``test_fwd_reconfig_pend`` (software writes and swaps only, the
       dropped solver writes are not tested)
   * - R4-3
     - With ``CFR_EN = 1`` a ``COMMIT`` that changes ``NCO3_FREQ`` is
       applied at beat 2,000, and ten cycles later the chain's L5 slot ends
       with its fourth counted outcome in a row at ``FAIL_LIMIT`` 4 while
       L3 holds a provisional update. The table of moved times leaves out
       the provisional flags, stored delays, residuals and the ``RECONFIG``
       decision. If the flags clear at beat 2,000, L3 keeps its select. If
       they clear with the banks at beat 2,036, L3 flips back at beat 2,012
       and ``FLIP_PEND`` stays high to beat 2,063, so a ``COEF`` write of L3
       at beat 2,040 is refused by one reading and accepted by the other.
     - low
     - Add a row. The pair's provisional flags, stored delays and residuals
       are cleared and ``RECONFIG`` is decided at the entry of ``b0`` in
       both builds.
     - ``test_iso_reconfig_quar`` and ``test_iso_reconfig_last`` with
       ``CFR_EN = 0`` only, where the banks are cleared in the same cycle
   * - R4-4
     - ``FAIL_LIMIT`` is 4 and ``FAIL_CNT`` is 3 when the check slot of U3
       ends with ``ROLLBACK``. In its last cycle the flip back of the
       ``ROLLBACK`` and the quarantine's flip backs of every provisional
       sub-band are requested, U3 included because nothing clears its flag
       first. By the new rule a rollback request that finds the other's
       flip still waiting cancels it, so the rejected set stays on air while
       adaptation stops. Treating the two requests as toggles gives the
       same result.
     - high
     - The two flip backs of one sub-band in one cycle are one request, and
       the sub-band flips back once. The scheduler already forms one
       rollback bit per sub-band from both causes. The rule is now in the
       specification.
     - ``test_adapt_r44`` (``FAIL_LIMIT`` 1, so the ``ROLLBACK`` of a
       clipped L3 check slot also quarantines the chain in the same cycle,
       and ``BANK_SEL`` returns to its value before the update). It also
       passes on the RTL from before the rule was written down.
   * - R4-5
     - The plan's example for the cancel, an ``UPDATE`` swap waiting behind
       a stalled output when a quarantine arrives, cannot happen. The swap
       waits only while the owner enters no beat. A later slot of that
       chain then ends at the retune limit with ``STREAM_GAP``, which is not
       counted, and every counted outcome needs beats entered from the
       retune on, which apply the swap within two beats. The cancel can be
       reached only by forcing, so its lines stay uncovered and mutants on
       them survive.
     - low
     - The case does not hold. Since R4-11 a retune wait with no rising
       ``clk_obs`` edge ends with ``ORX_TIMEOUT`` although the owner entered
       no beat. With the owner's output held from before the end of an
       ``UPDATE`` slot and ``clk_obs`` stopped for the next retune wait of
       the sub-band, that timeout meets the pending check, so the slot ends
       with ``ROLLBACK`` while the swap still waits, and the flip back
       cancels it. The cancel stays as specified and is not excluded.
     - ``test_adapt_r45`` at the ports (the select keeps its value);
       ``test_unit_chain``, ``formal_coef`` (pend group)
   * - R4-6
     - The owner's ``m_axis_tready`` is low for one cycle some time before
       its slot, and every later input beat is valid. The output buffer then
       keeps one beat, so every beat is presented ``L + 1`` cycles after it
       enters, and no cycle from the retune on is a stall or an idle beat.
       The PA output is half a sub-band sample late against the stored
       delay, and its sub-band content is rotated against the ORx mixer by
       the phase that the sub-band offset turns in one clock (78 degrees at
       100 MHz), with no outcome raised. The plan itself puts half a
       sample of timing error at about 10 dB of cancellation at the region
       edge, below the 15 dB target.
     - high
     - After an output stall ``adv`` stays low until the output buffer is
       empty, so a beat entered while ``adv`` is high always leaves exactly
       ``L`` cycles later. The retune, which starts on an entered beat, then
       always finds the buffer empty.
     - ``test_fwd_stall_single``, ``test_fwd_stall_random`` and
       ``test_fwd_stall_nocfr`` at the ports, with no slot running
   * - R4-7
     - With ``CFR_EN = 1`` the last reference beat is written in cycle
       ``c`` and leaves ``m_axis`` in cycle ``c + 34``. An output stall in
       cycle ``c + 10`` comes after the check has ended and delays the PA
       output of the last 25 reference beats by one beat. The last 12 or so
       error samples (``j`` up to 2,047) then reach the correlation half a
       sample late and rotated, with no ``STREAM_GAP``.
     - medium
     - The stall part of the check runs until the last reference beat and
       the four beats after it, which the Farrow stage reads, have been
       taken at ``m_axis``.
     - ``test_adapt_r47``, and ``test_adapt_r47_late`` with the stall
       just after the watch
   * - R4-8
     - Two rules check idle beats. The slot sequence checks
       ``s_axis_tvalid`` at the chain input from the retune to the cycle in
       which the last reference beat is written, and the capture checks the
       beats leaving the CFR from ``cp_start``. With ``CFR_EN = 1`` they are
       36 beats apart. An idle beat entered 10 cycles before the last
       reference beat is written is not a reference beat, but it fails the
       first rule only. With ``ORX_SETTLE`` 0 and the first tagged output 20
       cycles after the retune, an idle beat entered 10 cycles before the
       retune fails the second rule only.
     - low
     - Keep one rule. Idle beats are checked on the beats leaving the CFR,
       where the reference is taken, from the retune to the last reference
       beat, and stalls at the ports as in R4-7.
     - ``test_adapt_gap_idle``, ``test_adapt_gap_settle_idle`` (one rule,
       at the capture tap), the stream-watch assertions of
       ``fuj_adapt_chk``
   * - R4-9
     - A converged U3 with a stored delay runs with ``ALIGN_Q`` 10. Its
       observation no longer correlates with the reference, so the largest
       of the 65 noise values of ``Pw`` passes the quality test in nearly
       every slot, and in 2 slots of 65 it lies at lag -32 or +32. The table
       then gives ``ALIGN_FAIL``, which is counted and in a check slot rolls
       a good update back, although a peak inside the window would only
       have kept the stored delay.
     - low
     - When a delay is stored and the active bank is not all zero, the
       stored delay is used whatever ``l*`` is. The edge row applies only
       to a measurement.
     - ``test_iso_delay_edge_plus``, ``test_iso_delay_edge_minus`` and
       their ``_stall`` variants (a passing peak on lag +32 or -32 with a
       stored delay and a nonzero bank)
   * - R4-10
     - The L3 slot has finished its solve and idles. A ``COMMIT`` that
       changes ``NCO3_FREQ`` is applied in the slot's last cycle, in which
       the ``UPDATE`` swap is requested and ``LAST_OUTCOME`` is written. The
       plan does not say whether the outcome is ``UPDATE`` or ``RECONFIG``,
       nor whether a swap requested in the application cycle is one of the
       flips that the reconfiguration cancels. One reading flips the select
       to a cleared bank, clears ``FAIL_CNT``, counts an update and leaves a
       provisional flag with no stored residual. An application in the idle
       cycles after the solve raises the same question.
     - medium
     - A reconfiguration of the slot's pair applied at any time up to and
       including the slot's last cycle makes the outcome ``RECONFIG``, and
       no swap is requested.
     - ``test_iso_reconfig_last``, and every isolation run compares each
       owned slot's ``RECONFIG`` with the commits applied in it
   * - R4-11
     - ``clk_obs`` stops without an observation reset. No retune wait sees
       a rising ``clk_obs`` edge, so every owned slot of every chain ends at
       the limit of 256 with ``STREAM_GAP``. That outcome is not counted, so
       no chain is ever quarantined, and ``LAST_OUTCOME`` blames the chain
       streams, which flowed throughout. Before this change the same case
       ended with ``OVERRUN``.
     - low
     - A retune wait that ends at its limit gives ``ORX_TIMEOUT`` when no
       rising ``clk_obs`` edge was seen in it, and ``STREAM_GAP``
       otherwise. The review's first fix, which looked at the owner's
       beats, failed case R5-5.
     - ``test_adapt_r411``, ``test_unit_sched``

Review of the fixes to the CFR timing and the stream watch
----------------------------------------------------------

The fixes of R4-1 to R4-11, the stored-delay parity rule and the registered
owner choice of the scheduler were reviewed with only the requirements and
the changed interface specification.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - Without the CFR and with a valid beat in every cycle, beat A is
       presented in cycle 100 and held there by a stall, while beat B has
       its 34th cycle with ``adv`` high in the same cycle. The rule put B on
       ``m_axis`` in cycle 101, but A is still there.
     - medium
     - The rule counts cycles instead: a beat accepted in cycle ``t`` and
       first presented in cycle ``p`` sees exactly ``L`` cycles with
       ``adv`` high from ``t`` to ``p - 1``.
     - ``ADV_CHECK`` in every top-level forward test
   * - R5-2
     - Whether an idle beat leaving the pipeline takes an entry of the
       output buffer changes how long ``s_axis_tready`` stays low after a
       stall, and with it the later beat parity.
     - low
     - Idle beats never enter the output buffer. The specification says so.
     - ``test_fwd_stall_random``
   * - R5-3
     - A one-cycle output stall with full traffic keeps ``s_axis_tready``
       low for two cycles and leaves the beat parity against ``clk_obs`` as
       it was, so "an output stall of an odd number of cycles" names the
       wrong count.
     - low
     - The parity changes with an odd number of cycles with
       ``s_axis_tready`` low. The specification says so.
     - ``test_iso_delay_parity``
   * - R5-4
     - The table of requests that meet still gave the deleted rule that a
       ``COEF`` write in the cycle of a reconfiguration clear survives.
     - medium
     - The row now says that the write ends with ``pslverr``.
     - ``test_fwd_reconfig_pend``
   * - R5-5
     - The owner flows, and its output is stalled from the second cycle of
       the retune wait, so exactly one beat enters, in a cycle without a
       rising ``clk_obs`` edge. With the rule "``ORX_TIMEOUT`` when the
       owner entered a beat" the wait ends with a counted ``ORX_TIMEOUT``
       although ``clk_obs`` is healthy.
     - medium
     - A retune wait that reaches its limit gives ``ORX_TIMEOUT`` only when
       no rising ``clk_obs`` edge was seen in it, and ``STREAM_GAP``
       otherwise.
     - ``test_unit_sched`` (the case and its mirror), ``formal_sched``
       wait group (unbounded, k-induction)
   * - R5-6
     - An owner choice stored one cycle before the boundary would miss a
       quarantine decided in the slot's last cycle, for example a
       ``RECONFIG`` that replaces a counted outcome when ``b0`` enters in
       that cycle.
     - medium
     - Holds for the design. Only the search order of the frame table is
       registered; the ready bits, and with them a quarantine of the last
       cycle, still enter the choice in the last cycle. A bounded
       comparison of the old and new frame logic over 40 steps with free
       inputs found no difference at four chains and eight slots and at
       eight chains and 32 slots. The unbounded comparison was undecided.
     - ``test_iso_trace_strict``, ``test_iso_trace_wc``, ``formal_sched``
   * - R5-7
     - With the CFR, a second commit is compared either with the set of the
       first commit, still in the CFR, or with the set in the core. The two
       readings differ in whether the pair is closed, its banks cleared and
       its NCO restarted.
     - medium
     - Compare with the set applied by the previous commit, also while it
       is still in the CFR. The chain already held that set from its
       application, and the specification now says so.
     - ``test_adapt_r57`` (a second commit writes ``NCO3_FREQ`` back while
       the first set is in the CFR, and a ``COEF`` write between the two
       clears ends with ``pslverr``)
   * - R5-8
     - A reconfiguration whose values were written back before ``b0``
       changes no setting but still clears the banks while beats before
       ``b0`` are ahead of the predistorter, outside any window the
       specification leaves open.
     - low
     - The window ``b0 - 32`` to ``b0 + 31`` applies to every
       reconfiguration, also one whose values were written back, in the
       specification and in the reference model.
     - ``test_adapt_r58`` (values written back while the commit waits
       behind a held output, both banks of L3 and U3 cleared, L5 kept).
       The RTL already cleared the banks, and the test passes on the RTL
       from before the fix. The output beats around ``b0`` are not
       compared with the model
   * - R5-9
     - An access that completes in the application cycle is not applied
       with the commit, but by the closing rule it would close the pair
       after ``b0`` has passed.
     - low
     - Such an access belongs to the next commit, as the specification now
       says. The RTL holds it because ``COMMIT_PEND`` is low from the cycle
       after the application unless another ``COMMIT`` completed in it, so
       the write cannot close the pair before that commit.
     - ``test_unit_regs`` (a shadow write that completes in the application
       cycle is not applied and waits for the next commit). That the write
       does not close the pair is read from the RTL only, because no
       top-level test places an access in the application cycle, so the row
       stays open for that half
   * - R5-10
     - An idle beat entered before the retune reaches the capture tap 36
       cycles later. Whether the watch acts on it from its entry or from
       its arrival at the tap decides between ``STREAM_GAP`` and an
       earlier ``ORX_TAG``.
     - medium
     - The gap cycle of an idle beat is the cycle in which it reaches the
       capture tap, as built. The specification says so.
     - ``test_adapt_gap_settle_idle``
   * - R5-11
     - Idle beats ``b_last + 1`` to ``b_last + 4``, which the Farrow stage
       reads, are not checked, and an idle ``b_last + 4`` is never
       presented, so the stall window has no end.
     - low
     - Check idle beats to ``b_last + 4`` and end the stall window ``L``
       cycles after ``b_last + 4`` entered. Not made. The stall window of
       the RTL already ends a fixed 37 cycles after the last reference
       write, but idle beats after ``b_last`` are not checked.
     - open. No test places an idle beat on ``b_last + 1`` to
       ``b_last + 4``, and the fix is not made without one, because the
       top-level benches locate ``b_last`` only to within a few beats (see
       ``test_adapt_r47``)
   * - R5-12
     - A pair closed by a reconfiguration whose ``b0`` falls after the slot
       end, with the owner's output stalled after the stream watch, drops
       every solver write, yet the slot ends with ``UPDATE``, counts an
       update and sets the provisional flag.
     - low
     - An owned slot ends with ``RECONFIG`` in any cycle in which its pair
       is closed, from the cycle after the closing access through the entry
       of ``b0``. The scheduler takes the chain's closed bits.
     - ``test_adapt_r512`` (the owner's output held from after the stream
       watch to past the slot end, a ``COMMIT`` of ``NCO3_FREQ`` in the
       hold), which ended with ``UPDATE`` before the fix
   * - R5-13
     - With ``FARROW_EN = 0`` a delay of 10.4 stored with ``hs = 0`` is
       used as 9 in a slot with ``h = 1`` where the true delay is 9.9, an
       error of 0.9 sample against the half sample the specification gives
       for that build.
     - medium
     - The eighths are measured and stored in every build, and with
       ``FARROW_EN = 0`` a slot uses its delay rounded to the nearest
       sub-band sample, halves up.
     - ``test_unit_align_int`` (delays stored with one half bit and used
       with the other)

Review of the loop revision
---------------------------

The revision of the forward filters and the loop control was reviewed before
design work with the requirements, the revised plan and the loop study at
hand.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - With the measured proposal's filters the ceiling with ideal
       coefficients is 16.8 / 14.98 / 2.9 / 5.6 dB (L3, U3, L5, U5), so U3
       misses narrowly and the fifth-order pair by about 10 dB, and a gain
       measured by the block costs two fits per sub-band out of 16 updates.
     - high
     - Raise the ceiling with what software programs (tap design, NCO
       frequency) and measure the ceiling table of the adopted design
       before tuning the loop. A fifth-order miss is listed with its
       ceiling.
     - ``make aclr_model_study`` (ceiling table), ``make test_aclr_model``
   * - LR-2
     - In the rotation L3, U3, L5, U5 the L3 and U3 commits land between
       an L5 update and its check. An L3 step moves the L5 fit by 0.70 of
       its size, so good L5 updates are rolled back and a gain estimate
       credits the spill to L5.
     - high
     - A rotation rule under which an update, its check and its gain
       measurement are not confounded by the chain's other commits.
     - open, loop control not built. Measured in the model by ``make
       test_aclr_model_loop_control``. ``test_adapt_stable`` is a known
       failure
   * - LR-3
     - A check that measures a lower residual but whose new solve ends with
       ``NORM_FAIL`` flips back to the old set and shrinks the step, and
       near the norm bound this repeats.
     - medium
     - A passing check confirms the set, and the failure of the new solve
       is charged to the new step only.
     - open, loop control not built
   * - LR-4
     - After a carrier move, a gain measured on the old filters, a shrunken
       step and half a gain measurement survive the reconfiguration.
     - medium
     - A reconfiguration of a pair resets its gain corrections to their
       software values, its steps to ``MU`` and drops a measurement in
       progress.
     - open, loop control not built
   * - LR-5
     - A fifth-order spill term needs the third-order predistorter output
       and one more multiply before the fifth-order sum, which the 80-cycle
       budget does not hold at lag zero.
     - low
     - Measure both spill terms in the model only, at a lag of one or
       more, and build only if the ceiling reaches the target.
     - ``make aclr_model_study`` (spill-term ceilings, term not built)

Review of the forward-filter specification
------------------------------------------

The specification of the 32-tap extractor and interpolator, the 96-tap region
filter and the correlation window was reviewed with only the requirements and
the changed specification. The review recomputed the
latency split, the settings-change windows, the slot budget, the capture
sizes and the sum widths and found them to hold.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 30 14

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - ``y[m]`` reads ``v[4m-28]`` to ``v[4m+3]``, so ``j = 7`` is the first
       extractor sample wholly inside the reference and the filtered terms
       are clean from ``j = 102``. The text derived the discard of 103
       samples from ``j = 8``, so a model written from the derivation
       would disagree by one sample.
     - low
     - The text takes ``j = 7`` as the first clean extractor sample and
       keeps the correlation start at ``j = 103`` as a one-sample margin.
     - ``test_unit_capture``, ``test_unit_corr``
   * - FR-2
     - The text said the correction of sample ``n`` needs samples up to
       ``n + 32``. The newest extractor input it uses is ``n + 31``, and a
       latency budget built on ``n + 32`` comes out one cycle short.
     - low
     - The look-ahead is stated as ``n + 31``: output beat ``b`` needs
       input beat ``b + 15``.
     - ``test_cfr_latency``, ``test_fwd_nocfr``
   * - FR-3
     - The reference energy (accumulator 91) was defined on the alignment
       reference ``a[m]``, which exists only for ``m = 0..1023``, while the
       correlation sums ``m = 106..2047``.
     - low
     - Accumulator 91 is the sum of ``abs(yf)^2`` of the alignment term over
       the correlated samples, equal to the first diagonal entry of the
       pair's ``R``.
     - ``test_unit_corr``
   * - FR-4
     - With ``FIFTH_EN = 0`` the text did not list which registers answer
       ``pslverr``. If ``NCO5_FREQ`` were accepted, a commit would
       reconfigure the absent pair and raise its ``FLIP_PEND``, and a later
       ``COEF`` write of L3 would fail.
     - low
     - The registers of the fifth-order pair that answer ``pslverr`` in that
       build are listed by range.
     - ``test_regs_fields_minimal``
   * - FR-5
     - A commit that widens ``RTAP`` between an update and its check slot
       raises the measured residual against an unchanged reference energy
       (a ratio of 1.41 in the worked case), so the check rolls back a good
       update. ``RTAP`` is not a reconfiguration and nothing clears the
       baseline.
     - low
     - A commit after which an ``RTAP`` word of a pair differs from the
       applied set clears the pair's stored residuals, reference energies
       and provisional flags in the cycle after its application, and an
       owned slot of the pair in which that cycle falls ends with
       ``RECONFIG``. Banks and stored delays are kept. The register file
       compares the shadow and active taps at the application.
     - ``test_adapt_fr5`` (a change between an update and its check, and
       one inside an owned slot), ``test_unit_regs`` (the change pulse, and
       no pulse for the same value written again). On the RTL without the
       fix, ``test_adapt_fr5`` fails: ``PROVISIONAL`` and ``RES_POWER`` of
       L3 survive the first commit, the check slot ends with ``ROLLBACK``,
       and the owned slot ends with ``UPDATE``.

Review of the loop-control plan
-------------------------------

The loop control of the loop study (loop-gain estimate, step rule, visits
with settling, confirm and reconfiguration rules) was reviewed as a plan with
only the requirements and the plan at hand. None of it is in the
RTL, so every case is open and must be settled in the plan before the
RTL is written.

.. list-table::
   :header-rows: 1
   :widths: 8 48 8 36

   * - Case
     - Failing case
     - Severity
     - Fix proposed
   * - LC-1
     - A probe step that rounds to no change gives ``s = 0``, the estimate
       becomes zero and every later step is zero, so the sub-band freezes
       with ``UPDATE`` and ``CONFIRM`` outcomes.
     - high
     - Reject a measurement below a minimum step energy, treat a zero step
       as no update, and keep the gain magnitude at 1/4 or more.
   * - LC-2
     - A clip or gap in the last slot of a visit leaves the update
       provisional while the other sub-bands commit, so its later check is
       confounded.
     - high
     - A faulted check slot flips the pending update back, a faulted slot
       advances the visit, and the outcome precedence is fault, then
       ``ROLLBACK``, then ``CONFIRM``.
   * - LC-3
     - ``CONFIRM`` clears the failure count, so a sub-band that fails every
       slot is never quarantined.
     - high
     - A failure count per sub-band, cleared only by a passing check.
   * - LC-4
     - The stability pass is one sample. Started one slot later the model
       loop loses 8 to 15 dB, and in work-conserving mode another chain's
       quarantine moves a chain's slots by exactly that much.
     - high
     - Measure over a sweep of start phases and seeds, list stability as
       failing, and make the decisions insensitive to the capture phase.
   * - LC-5
     - A commit of ``LOOP_GAIN``, ``MU`` or the loop settings between a
       step and its check corrupts the gain measured from that step.
     - medium
     - Store the step and gain used with each pending step, and apply loop
       settings only at a visit boundary.
   * - LC-6
     - Quarantine, disable or re-enable in mid-visit leaves a pending step
       whose bank difference is no longer a step.
     - medium
     - Treat each like a reconfiguration of the affected sub-bands.
   * - LC-7
     - A reconfiguration of one pair restarts the rotation while the other
       pair has an update pending, so a third sub-band commits before that
       check.
     - medium
     - Apply a reconfiguration at a slot boundary and flip back the other
       pair's pending updates first.
   * - LC-8
     - The bank difference of two sets with different shifts is not
       defined, and raw mantissas give a gain off by the shift ratio.
     - medium
     - Align both sets to the larger shift before the difference.
   * - LC-9
     - The alignment test lets pure noise through about half the time, and
       an estimate more than 90 degrees off then locks for good.
     - medium
     - Tighten the test, average measurements and bound the total rotation.
   * - LC-10
     - Updates are counted as slots by the model but ``CONFIRM`` is not
       counted by the block, so the 16th and 64th updates differ.
     - medium
     - One definition of an update for the counter and both targets.
   * - LC-11
     - The fifth-order ceilings are not upper bounds (the loop beats the
       L5 ceiling by 2.2 dB), because the ceiling minimizes power dominated
       by the third-order regions.
     - medium
     - Weight each region by its bypass power and iterate to convergence.
   * - LC-12
     - After a probe step a failed check doubles the step.
     - low
     - Take the larger of the step shift and the probe shift before the
       increment.
   * - LC-13
     - The figures of the two capture windows were taken on different sets.
     - low
     - State the set and measure stability on a fixed window.
   * - LC-14
     - Legal ``VISIT`` values leave a sub-band without a checked update in
       16 updates, and 0 or 1 are undefined.
     - low
     - Bound ``VISIT`` by the enabled sub-bands and clamp it.
   * - LC-15
     - The solver post-step is undercounted and not in the slot budget.
     - low
     - Add it to the slot budget and make its decisions bit-exact in the
       model.
   * - LC-16
     - With the estimate disabled the probe step stays for good.
     - low
     - Treat the gain as measured when the estimate is disabled.

Review of the revised loop-control plan
---------------------------------------

The loop-control plan was revised against LC-1 to LC-16 (rebase rule,
monitor margin, per-sub-band failure count, step rule after a failed probe)
and the start-phase sweep of the loop study. The revision was reviewed again
with only the requirements and the revised plan. The
review's verdict is that the loop-control RTL must not be built from this
plan until one question is answered: which update schedule, step sizes and
gain model reach the target in every sub-band within 16 updates and then
recover after a PA drift, shown in a model whose captures do not repeat with
the test carrier. None of the loop control is in the RTL, so every case
below is open.

.. list-table::
   :header-rows: 1
   :widths: 8 60 10 22

   * - Case
     - Finding
     - Severity
     - State
   * - LD-1
     - Each sub-band gets at most three updates in the first 16 slots of a
       chain with four sub-bands. With the programmed step of 0.25 and a
       probe of 1/16, even an exact linear loop keeps 0.53 of the error
       (5.6 dB), and with the reset step of 0.5 it keeps 0.22 (13.2 dB),
       so the step schedule alone caps the result below the target.
     - high
     - open
   * - LD-2
     - The 16 to 64 stability limit is met because the coefficients stop
       changing after the first round. A 1 dB drive rise at slot 32 is
       not won back, so the held loop does not track the PA.
     - high
     - open
   * - LD-3
     - The rebase rule lets the first sub-band that resumes after a drift
       reset the baselines of the other three, so they never resume.
     - high
     - open
   * - LD-4
     - Each sub-band is monitored every two periods of the test carrier,
       so the monitor margin is only ever tested on repeated signal.
     - high
     - open
   * - LD-5
     - The settled baseline shares storage with the residual register.
     - medium
     - open
   * - LD-6
     - A visit in which every slot faults settles the sub-band with no
       valid baseline, which can hold the chain at bypass for good.
     - high
     - open
   * - LD-7
     - A monitor confirm clears the failure count, so quarantine is not
       reached when every step fails.
     - medium
     - open
   * - LD-8
     - The check margin lies inside the capture-to-capture spread, so each
       step can lose up to 0.97 dB unseen.
     - medium
     - open
   * - LD-9
     - A wrong gain estimate can lock in.
     - medium
     - open
   * - LD-10
     - The measured change includes the coefficient write rounding times
       g/mu.
     - medium
     - open
   * - LD-11
     - The post-step arithmetic is exact only for some programmed step
       values.
     - medium
     - open
   * - LD-12
     - Several widths, ranges and saturation points are not given.
     - medium
     - open
   * - LD-13
     - The post-step cycle budget leaves out 12 complex products (the slot
       still has about 7,260 cycles of room).
     - low
     - open
   * - LD-14
     - Register writes can land between an update and its check.
     - medium
     - open
   * - LD-15
     - A reconfiguration or sub-band enable change in mid-adaptation leaves
       the other pair's coefficients stale.
     - medium
     - open
   * - LD-16
     - The outcome of a counted fault with a pending check is defined
       twice.
     - low
     - open
   * - LD-17
     - Edge cases of the step-shift rule are not defined.
     - low
     - open
   * - LD-18
     - Loop state is kept across quarantine, release and disable.
     - low
     - open
   * - LD-19
     - Some figures disagree within the plan.
     - low
     - open
   * - LD-20
     - Two register fields have no defined behaviour.
     - low
     - open

Review of the fixes to four defects at the ports
------------------------------------------------

Four defects were found at the block's ports against this specification:
an observation reset also ended the next owned slot, the reference capture
started two beats early, a search that ran past the end of its slot still
stored its delay, and a retune could be raised in a cycle without a
``clk_obs`` edge. The plans of their fixes were reviewed with only the
requirements, the plans and the specification. The plans are the lost flag
taken from the second cycle of a slot (set wins over the slot clear in the
front), an edge marker that compares the ``clk_obs`` toggle with its
``clk_dp`` copy instead of predicting the next edge from a synchronized
one, the start test of the capture moved to the beat's tap cycle, and a
``slot_live`` signal of the scheduler that gates the alignment's store.

.. list-table::
   :header-rows: 1
   :widths: 8 60 10 22

   * - Case
     - Finding
     - Severity
     - State
   * - IR-1
     - A search of slot A still in its select state in the clear cycle of
       the next owned slot B would have stored A's delay, because
       ``slot_live`` was high in that cycle.
     - medium
     - Fixed: ``slot_live`` is low in every clear cycle. No test drives a
       search into the next slot's clear cycle.
   * - IR-2
     - An observation reset that starts in the last four cycles of slot A is
       first seen in B's clear cycle, where the lost flag is not taken, so
       A is not ended ``ORX_LOST`` and B is if the reset is still seen.
     - low
     - Specified (Clocks and resets). Not tested.
   * - IR-3
     - ``clk_obs`` stops after the edge that starts the retune and before
       the edge that samples it. The ORx never tunes, the scheduler has
       left the wait, and the slot is charged to the owner as a tag or
       stall outcome.
     - low
     - Open (Known issues).

Cases worked through without a finding: a reset over before B's clear
cycle, a reset still active in or starting in the clear cycle, a reset in
an idle slot, a datapath reset alone, ``clk_obs`` stopped from cycle 1 and
restarted at cycle 40, the first edge after a restart in the last two
cycles of the wait, the reference start with ``CFR_EN`` 0 and 1 on even
and odd retune beats, an owner gap and a ``clk_obs`` stall in the pre-roll,
and a slot ended in or before the store cycle of its search.

Review of the slot settings
---------------------------

Two defects were found by reading the RTL against this specification. The
scheduler took ``orx_tune`` and ``orx_settle`` in the clear cycle of a slot
while the adaptation unit took the other settings in the first cycle of
``orx_retune``, so a commit applied between the two gave the ORx the old
tune code and settle count and the front and capture the new gain and settle
count. And the alignment compared ``Ea`` with ``MIN_ENERGY`` in its last
cycle while the scheduler compared it one cycle later, so a commit applied
in that cycle could store a delay in a slot that ended ``LOW_SIGNAL``. The
plan of the fix takes every slot setting in the clear cycle, leaves
``MIN_ENERGY``, ``RB_MARGIN`` and ``FAIL_LIMIT`` read when used, and moves
the alignment's store to the cycle of its ``done``, gated by ``slot_live``
only. It was reviewed with only the requirements and the plan, by working
cases through the plan's text. Nothing was simulated for the review. Cases
SS-2, SS-4, SS-7, SS-9 and SS-22 held and are not listed.

.. list-table::
   :header-rows: 1
   :widths: 8 60 10 22

   * - Case
     - Finding
     - Severity
     - State
   * - SS-1
     - A commit applied in the clear cycle itself is not placed by the rule.
     - medium
     - Specified: a commit applied in the first cycle of a slot or later is
       used from the chain's next slot (Slot sequence).
       ``test_adapt_commit_clear`` applies one between the clear cycle and
       ``t0`` and ``test_adapt_commit_t0`` one in ``t0``. None is applied
       in the clear cycle itself.
   * - SS-3
     - A commit written before a slot can miss it when a stall holds back
       its boundary beat, and software cannot tell.
     - medium
     - Holds with the specification: ``STATUS.COMMIT_PEND`` stays high until
       the commit is applied.
   * - SS-5
     - The window of cycles in which a reconfiguration ends the slot is not
       given in the plan.
     - medium
     - Holds with the specification: the pair is closed from the cycle after
       the access that makes the commit a reconfiguration, and a slot of
       that pair ends with ``RECONFIG`` when it is closed in any of its
       cycles.
   * - SS-6
     - "When the alignment ends" is not tied to a cycle, and the plan calls
       two cycles the end.
     - medium
     - Specified: the test is made in the cycle in which the alignment ends
       (its ``done``), with the value in force in that cycle. The store
       around that cycle is tested in ``test_unit_align_full`` and
       ``test_unit_align_int``, and a ``MIN_ENERGY`` commit in the capture
       and in the correlation in ``test_adapt_min_energy``. No test applies
       one in the cycle before the ``done``.
   * - SS-8
     - With the store one cycle later, a correlation that read the stored
       delay in the ``done`` cycle would read the previous one.
     - medium
     - Specified: the correlation takes the delay from the alignment's
       result, not from the store (Phase handshake). Not tested apart.
   * - SS-10
     - The outcome when several are decided in one cycle (guard point,
       ``LOW_SIGNAL``, the alignment's outcome) is not given, and one is
       counted while the other is not.
     - medium
     - Specified: the order of the scheduler, ``ORX_LOST``, the guard
       point, a phase limit, then the running phase's answer with
       ``LOW_SIGNAL`` first (Slot sequence). No test decides two outcomes
       in one cycle.
   * - SS-11
     - A late ``done`` in the next slot's clear cycle could store under the
       new owner.
     - low
     - Holds: ``slot_live`` is low in every clear cycle (IR-1).
   * - SS-14
     - One commit can take effect partly in the running slot
       (``MIN_ENERGY``, ``RB_MARGIN``, ``FAIL_LIMIT``) and partly in the
       next. Taking ``MIN_ENERGY`` and ``RB_MARGIN`` in the clear cycle too
       would leave only ``FAIL_LIMIT``.
     - medium
     - Kept and specified. The three settings are read in one cycle each,
       so no slot sees two values of one setting, and the scheduler and
       its laid-out run stay unchanged (``test_adapt_min_energy``).
   * - SS-15
     - Shadow writes while a commit waits join it, so a set can be torn.
     - medium
     - Holds with the specification: every shadow write completed before
       the application cycle is applied with it, and ``COMMIT_PEND`` shows
       the wait.
   * - SS-16, SS-17
     - A commit written just after a slot starts now waits for the chain's
       next slot, and a fix of a failed slot cannot reach a slot that
       follows at once.
     - low
     - Accepted. The window lost is the retune wait, 1 to 257 cycles.
   * - SS-18
     - A reset of one domain during a slot is not covered by the plan.
     - medium
     - Holds with the specification: an observation reset ends the slot
       with ``ORX_LOST`` and a datapath reset clears the block.
   * - SS-19
     - With every unit on the slot's own taps, the reason for ending a slot
       with ``RECONFIG`` after an ``RTAP`` change is gone.
     - low
     - Specified: the slot would store a residual measured through the old
       taps after the clear of the stored residuals.
   * - SS-20
     - The outcome of a retune that never starts is not named.
     - low
     - Holds with the specification: the retune wait ends with
       ``STREAM_GAP`` or ``ORX_TIMEOUT``.
   * - SS-21
     - Equality in the ``MIN_ENERGY`` test and a ``FAIL_LIMIT`` lowered
       below the count are not defined.
     - low
     - Specified: ``Ea`` fails when its bits 47:16 are below
       ``MIN_ENERGY``, and a counted outcome that brings the count to
       ``FAIL_LIMIT`` or above quarantines the chain.
