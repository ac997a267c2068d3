Top-level test plan
===================

The top-level testbench (``dv/tb/fuj_tb_top.sv``) instantiates
``fuj_dpd_top`` with the project's checkers bound, drives every chain, the
observation port and the APB port, and checks the port rules while it runs.
It sees the block only at its ports. The data are checked afterwards by the
reference model, which replays the logs written by the bench
(``dv/model/check_top.py``), so every expected value comes from the model and
none from the design. Simulation starts from a random initial state with
assertions on.

Each test is one make target ``test_<name>`` in ``dv/mk/top.mk`` and runs
three steps, any of which fails the target:

1. ``dv/model/gen_case.py`` writes the APB script of the test (register
   programming, and swaps, commits and reads during traffic).
2. The bench runs the script while it drives random traffic, writes
   ``apb.log``, ``in<c>.log``, ``out<c>.log`` and ``rst.log``, and checks
   online.
3. ``dv/model/check_top.py`` computes the expected output of every valid beat
   and the expected ``pslverr`` and read data, and compares.

Seeds are fixed per test. The default build (with the CFR) and the build
without the CFR run two chains, and the minimal build four, because eight
chains with the CFR take about 25 CPU minutes to compile. Builds go to
``build/top/<build>``, runs to ``build/top/<test>``.

Stimulus
--------

Every stream has its own seeded generator (xorshift64*), so a run is
reproducible from the test seed alone.

* Input valid pattern per chain: bursts of 8 to 400 beats, random valid at 30
  to 90 percent, gaps of 1 to 40 cycles and of 100 to 1,500 cycles, and one
  long gap at a random point (3,000 cycles, 6,000 in ``test_fwd_gap``). Idle
  cycles present random data with ``tvalid`` low.
* Output ready pattern per chain: ready runs, random ready at 50 to 90
  percent, stalls of 1 to 6 cycles and long stalls of ``L + 8`` to
  ``4 L + 200`` cycles that fill the output buffer and hold the chain.
* Data: each component is a sum of four uniform values, scaled so that the
  sample magnitude peaks at the test amplitude (16384 LSB, -6 dBFS), and 2
  percent of the components sit at that peak. In the full-scale test three
  in eight components are ``0x7fff``, ``0x8000`` or ``0x8001`` and the rest
  are uniform over the whole range.
* APB: the script's ``W``, ``R``, ``WAIT`` and ``SYNC`` lines, with 0 to 2
  idle cycles between accesses, random ``pprot`` and random ``pwdata`` on
  reads. ``SYNC`` waits until every chain has entered 64 beats after the
  ``SYNC`` line was reached.
* Observation port: random samples and tags, 90 percent valid, each beat held
  until accepted.

Resets
~~~~~~

Reset pins change on the falling edge of ``clk_dp``. ``rst.log`` gives the
first rising edge of ``clk_dp`` that samples the pin low. For a pin that
rises before edge ``r``, the logic leaves reset after edge ``r + 1`` (two
synchronizer edges), and the bench checks that ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``irq`` and the ORx control outputs are low on
every edge from the assertion through ``r + 1``.

A reset is applied while the APB driver is idle and at least one valid beat is
in flight. A datapath reset lasts 3 to 300 cycles. Its first-cycle access is a
write of one coefficient word of L3 bank 1 of a random chain, read back right
after, and starts in one of three ways:

========= ===========================================================
Option    Access
========= ===========================================================
0         started during the reset, waits with ``pready`` low
1         setup phase sampled at ``r + 1``, access phase at ``r + 2``
2         setup phase sampled at ``r + 2``, the first edge the logic runs
========= ===========================================================

Every chain is offered a valid beat from the first edge an AXI-Stream master
may drive one (sampled at ``r + 1``) and holds it until it is accepted. After
the read-back the bench replays the script's setup block, the lines before the
first ``WAIT`` or ``SYNC``, so the chains run configured in the new epoch.

An observation reset lasts 2 to 100 ``clk_obs`` cycles. Its write is started
during the reset (option 0), sampled at ``r + 1`` (option 1) or four
``clk_dp`` cycles later, after the two ``clk_obs`` synchronizer edges (option
2). The observation input offers a beat on the first ``clk_obs`` edge after
the pin rises. The resets of one test cycle through the three options.

Online checks
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Ports in reset
     - No port accepts a transfer while its domain is in reset, as listed
       above. ``s_axis_orx_tready`` is low while ``rst_obs_n`` is low, for the
       two synchronizer edges after it rises, and from the third ``clk_obs``
       edge of a datapath reset.
   * - AXI-Stream
     - ``m_axis_tvalid`` and ``m_axis_tdata`` hold while stalled, and no valid
       or ready output is unknown after reset. The bench's own drivers are
       checked by the same rule.
   * - Latency
     - A valid beat accepted in cycle ``t`` is measured when the output
       buffer was empty for it: the previous beat left before ``t + L`` and
       ``s_axis_tready`` stayed high from ``t`` to ``t + L``. A measured beat
       must be presented exactly at ``t + L``, and no beat may be presented
       earlier. The run prints the minimum and maximum measured and fails
       unless both equal ``L`` and every chain measured at least one beat.
   * - Order and count
     - No output beat without an accepted input beat, and every accepted
       beat leaves by the end of the final drain. Beats in flight at a
       datapath reset are dropped from the expected queue.
   * - APB timing
     - Writes complete with no wait state and reads with two, for accesses
       that run wholly out of reset. An access left without ``pready`` for
       1,000 cycles out of reset fails.
   * - ``IDLE_CNT``, ``STALL_CNT``
     - The bench counts the port events of each chain, restarts its count on
       an accepted write to the register (the event of that cycle is lost)
       and on a datapath reset, and compares every read with its count. Each
       read is preceded by 8 cycles of valid input and ready output on every
       chain, so no event is in flight when it is sampled. Besides the
       script's reads, the bench reads both counters of a random chain every
       3,000 or 5,000 cycles and clears one of them in 40 percent of cases.
   * - Watchdog
     - A run that has not finished after four times its length plus 200,000
       cycles fails.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 34 36

   * - Target
     - Cycles
     - Stimulus
     - Covers
   * - ``test_fwd_basic``
     - 30,000
     - Default build, eight chains programmed and swapped to bank 1, reads
       during traffic.
     - Bit-exact forward path with fixed coefficients; latency ``L`` on every
       measured beat; counters.
   * - ``test_fwd_swap``
     - 30,000
     - Software swaps and coefficient writes under traffic and output
       backpressure.
     - Whole-set flips on a sub-band boundary, ``pslverr`` while a flip is
       pending (LE-2, software part).
   * - ``test_fwd_reconfig``
     - 30,000
     - Commits that change NCO words and taps under traffic.
     - Reconfiguration clears both banks of the pair (LE-5, bank part),
       commit boundary rule.
   * - ``test_fwd_bypass``
     - 20,000
     - ``DPD_BYPASS`` set and cleared.
     - Zero correction at unchanged latency.
   * - ``test_regs_map``
     - 20,000
     - Reads and writes over the register map, ranges, strobes and windows
       above ``N_CHAIN``.
     - Access rules, reset values, ``pslverr``, counter clear by write.
   * - ``test_fwd_reset``
     - 40,000
     - Three datapath resets in mid-traffic, options 0, 1 and 2.
     - Reset of one domain alone, ports closed in reset, access and beats in
       the first cycle after reset.
   * - ``test_obs_reset``
     - 30,000
     - Three observation resets in mid-traffic, options 0, 1 and 2.
     - The chains and APB are not disturbed by an observation reset (checked
       by the model across it), ``s_axis_orx_tready`` in reset.
   * - ``test_fwd_minimal``
     - 30,000
     - Minimal build (``FIFTH_EN = 0``, ``FARROW_EN = 0``, four chains),
       basic script.
     - Minimal build end to end, fifth-order registers answer ``pslverr``.
   * - ``test_fwd_gap``
     - 60,000
     - Gap-heavy traffic and a 6,000-cycle gap per chain, with the output
       always ready so that every valid beat is measured.
     - BU-2 and the chain part of LE-1: latency of every beat, a TDD-style
       gap flushes the pipeline.
   * - ``test_fwd_full_scale``
     - 20,000
     - Full-scale and extreme samples.
     - Saturation points of the forward path, ``SAT_CNT``.
   * - ``test_fwd_flip_cfr``
     - 30,000
     - Default build. COEF writes and ``STATUS`` reads after software swaps
       and pair reconfigurations, inside the windows in which only the CFR
       holds ``FLIP_PEND`` (entry of ``b0 + 16`` to ``b0 + 51`` after a swap,
       ``b0 + 1`` to ``b0 + 36`` after a reconfiguration) and just after
       each end.
     - ``pslverr`` and ``FLIP_PEND`` with the CFR. The run fails if any
       window received no access.
   * - ``test_fwd_nocfr``
     - 30,000
     - Build without the CFR, basic script.
     - Latency 34 on every measured beat, forward path without the CFR.
   * - ``test_regs_fields``, ``test_regs_fields_minimal``
     - 20,000
     - Every register word of every chain from the specification's tables:
       reset values, writes to read-only words, reads of write-only words,
       range edges, byte lanes, bank rules, holes of every window.
     - Access type, reset value and ``pslverr`` of every field.
   * - ``test_cfr_peaks``
     - 20,000
     - Carrier with carrier-shaped pulses and thresholds below its peaks.
     - Bit-exact CFR, peak reduced.
   * - ``test_cfr_close``
     - 20,000
     - The same with peaks closer together than one pulse.
     - Overlapping pulses.
   * - ``test_cfr_busy``, ``test_cfr_bu1``
     - 20,000
     - Trains of 32 and 48 beats with a peak in every beat, on both
       samples.
     - All 16 allocators busy, BU-1.
   * - ``test_cfr_commit``
     - 30,000
     - Pulse tables and thresholds written under traffic and committed.
     - Shadow and commit of the CFR settings.
   * - ``test_cfr_latency``
     - 60,000
     - Gap-heavy traffic with the output always ready.
     - Latency 70 on every beat.
   * - ``test_cfr_regs``
     - 20,000
     - Register sweep on the CFR registers.
     - CFR register access rules.

``test_regs_spec`` runs no simulation. It reads the register tables and the
outcome table of the specification and checks every address, field, reset
value, range and code of ``sw/fuj_dpd_regs.h`` and of the model's register
table against them.

Cover points
------------

The bench counts these points and prints them at the end of every run. A test
names the points it must hit, and a required point with a count of zero fails
the run. Every test requires ``long_gap``, ``gap_latency`` and
``idle_cnt_checked``, and every test but ``test_fwd_gap``, whose output is
never stalled, also requires ``stall_longer_than_pipeline`` and
``stall_cnt_checked``.

.. list-table::
   :header-rows: 1
   :widths: 32 48 20

   * - Point
     - Event
     - Required by
   * - ``swap_under_traffic``
     - accepted ``SWAP`` write within 16 cycles of a valid beat of the chain
     - ``test_fwd_swap``
   * - ``commit_under_traffic``
     - accepted ``COMMIT`` write within 16 cycles of a valid beat
     - ``test_fwd_reconfig``
   * - ``long_gap``
     - valid beat after at least 2,000 idle beats
     - all
   * - ``gap_latency``
     - that beat measured at exactly ``L``
     - all
   * - ``burst_64``
     - 64 consecutive valid beats
     -
   * - ``stall_longer_than_pipeline``
     - ``m_axis`` stalled for more than ``L`` cycles
     - all but ``test_fwd_gap``
   * - ``pipeline_freeze``
     - ``s_axis_tready`` low out of reset
     -
   * - ``full_scale_input``
     - beat with a component at ``0x7fff`` or ``0x8000``
     - ``test_fwd_full_scale``
   * - ``dp_reset_inflight``
     - datapath reset with valid beats in flight
     - ``test_fwd_reset``
   * - ``obs_reset_inflight``
     - observation reset with valid beats in flight
     - ``test_obs_reset``
   * - ``apb_wait_through_dp_reset``
     - option 0 access completed after a datapath reset
     - ``test_fwd_reset``
   * - ``apb_first_cycle_dp``
     - option 1 or 2 access completed after a datapath reset
     - ``test_fwd_reset``
   * - ``beat_first_cycle_dp``
     - beat offered in the first cycle after a datapath reset accepted
     - ``test_fwd_reset``
   * - ``apb_during_obs_reset``
     - APB write completed during an observation reset
     - ``test_obs_reset``
   * - ``apb_first_cycle_obs``
     - option 1 or 2 access after an observation reset
     - ``test_obs_reset``
   * - ``beat_first_cycle_obs``
     - chain beat offered in the first cycle after an observation reset
       accepted
     - ``test_obs_reset``
   * - ``orx_first_cycle_obs``
     - ORx beat offered on the first ``clk_obs`` edge after its reset
     - ``test_obs_reset``
   * - ``idle_cnt_checked``
     - ``IDLE_CNT`` read matched the bench's count
     - all
   * - ``stall_cnt_checked``
     - ``STALL_CNT`` read matched the bench's count
     - all but ``test_fwd_gap``
   * - ``counter_clear``
     - accepted write to ``IDLE_CNT`` or ``STALL_CNT``
     - ``test_regs_map``
   * - ``pslverr``
     - access answered with ``pslverr``
     - ``test_regs_map``

Measured latency
----------------

Every test prints the forward latency it measured (line ``LATENCY`` of
``build/top/<test>/sim.log``). The specification's ``L`` is 70 cycles with
the CFR and 34 without it. In ``test_cfr_latency`` (46,324 beats) and
``test_fwd_gap`` (45,927 beats) every valid beat left exactly 70 cycles after
it entered, and in ``test_fwd_nocfr`` every measured beat 34 cycles.

Not covered yet
---------------

* ``test_obs_reset``, ``test_fwd_gap`` and ``test_fwd_full_scale`` run the
  model's basic script, because the script generator has no case of its own
  for them.
* The slot outcomes, ``orx_retune``, rollback, quarantine and isolation are
  tested by the closed-loop and isolation benches below, not by this bench.

Closed-loop tests
-----------------

The closed-loop testbench (``dv/tb/fuj_tb_adapt.sv``, targets in
``dv/mk/top_adapt.mk``) runs two chains and eight frame entries with a PA
model per chain (``dv/tb/fuj_pa_model.sv``, the published memory polynomial
of ``dv/tests/cases/pa_model.txt``) and the shared ORx model
(``dv/tb/fuj_orx_model.sv``), which follows the ORx contract of the
specification. The test programs ``NORM_GAIN`` from the known ORx gain and
loop phase, as software would after a calibration. ``dv/model/check_adapt.py``
checks each run against the reference model.

======================= ==========================================================
Target                  Checks
======================= ==========================================================
test_adapt_loop         16 updates of chain 0 over L3, U3, L5, U5; SciPy Welch on
                        16,384 PA output samples, bypass against adapted, 15 dB
test_adapt_op1          the same with L3 and U3 only, carrier touching the region
                        edge (OP-1)
test_adapt_slot         one slot replayed bit-exactly by the model: reference
                        energy, residual power and ``c_new`` against ``2^-12``,
                        then the forward path with the new set
test_adapt_op3          one update from zero lowers the residual by about
                        ``(1 - mu)^2`` (OP-3)
test_adapt_op2          successive updates at different NCO phases, the residual
                        falls every time (OP-2)
test_adapt_gap_idle     idle input beat during capture gives ``STREAM_GAP`` and
                        changes nothing (LE-1)
test_adapt_gap_stall    output backpressure during capture, the same (LE-1)
test_adapt_gap_settle_* idle beat (``_idle``) or output stall (``_stall``) 40
                        cycles after the retune, inside the settle wait (LE-1)
test_adapt_delay_0      nominal delay 0 (BU-4)
test_adapt_delay_1950   nominal delay 1,950 (BU-4)
test_adapt_reset_obs    observation reset mid-slot gives ``ORX_LOST``, not counted,
                        and an APB access in the first cycle after it
test_adapt_reset_dp     datapath reset mid-slot clears everything, and an APB
                        access in the first cycle after it
======================= ==========================================================

Isolation tests
---------------

The isolation testbench (``dv/tb/fuj_tb_iso.sv``, targets in
``dv/mk/top_iso.mk``) runs eight chains with four frame entries and the same
PA and ORx models as the closed-loop bench. Each chain reads the carrier file
from its own offset and advances only on accepted beats, so its data never
depend on another chain. Inputs have random gaps and outputs random stalls,
except around every slot start and from the owner's retune to past the end
of its capture. ``dv/model/fuj_model_sched.py`` gives the owner and sub-band
of every slot from the specification, taking the outcome of an owned slot
from ``LAST_OUTCOME`` as the block reported it, and ``dv/model/check_iso.py``
writes the APB script of each test and checks the logs against that model.

Every run checks:

* one ``orx_retune`` in every owned slot and none in an idle one, two
  ``clk_dp`` cycles long, starting on a rising ``clk_obs`` edge, in the first
  cycle from the slot's second in which the owner enters a beat;
* ``orx_chain``, ``orx_tune`` and ``orx_settle`` of the model's owner and
  sub-band, changing only at a slot start, and no control output unknown
  out of reset;
* the owned slots of every chain in every frame, counted from the ORx
  control trace, against the model, and in strict mode exactly the weight of
  every chain that is ready at each of its entries;
* ``SCHED_STATUS``, ``QUAR_STATUS``, ``FAIL_CNT`` and ``LAST_OUTCOME`` read
  after every slot start and near every slot end.

The strict-mode isolation runs use the table [0, 3, 5, 6], a slot length of
32,768 cycles and two frames. A fault acts only while the ORx is tuned to
the faulted chain, and each run is compared with the same script and seed
without the fault (``build/iso/iso_base``).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Stimulus
     - Checks
   * - ``test_iso_trace_strict``, ``test_iso_trace_wc``
     - Three tables over six frames with a chain of every kind (all
       sub-bands, none enabled, not adapting, quarantined after one clip,
       U3 and U5 only, disabled for a frame, L5 only, in no table), one
       release, and the other mode from frame 5.
     - Slot trace against the model in both modes, including the next
       ready chain of a work-conserving slot. Retunes at owner beats of both
       parities (R2-4).
   * - ``test_iso_<fault>_c3``, ``test_iso_<fault>_c6``
     - Fault on chain 3 or 6: ORx clip (``clip``), wrong tag (``tag``), ORx
       stream that stops (``stop``), output held not ready during capture
       (``stall``) and a norm bound of 1 (``norm``).
     - Every slot of the faulted chain ends with ``ORX_CLIP``,
       ``ORX_TAG``, ``ORX_TIMEOUT``, ``STREAM_GAP`` or ``NORM_FAIL``, no
       update, quarantine only for a counted outcome. Every other chain's
       output is bit-identical to the unfaulted run, with the same
       retunes, ``LAST_OUTCOME`` reads and owners.
   * - ``test_iso_quar_all``
     - Every chain clips with a failure limit of 1, so all eight are
       quarantined at once, then one chain is released per slot.
     - Frame 3 idles with ``QUAR_STATUS`` and ``IRQ_SUMMARY`` at ``0xff``
       and the slot index running. Frames 4 and 5 give the released chains
       their slots.
   * - ``test_iso_reconfig``
     - ``NCO3_FREQ`` of chain 0 committed at offsets 60, 2,500, 10,000,
       22,000 and 29,500 of its own slots, which by the specification's
       slot budget fall in the settle wait, capture, alignment, correlation
       and solve, and once in chain 1's slot (LE-5).
     - Own slots end with ``RECONFIG`` and the other slot does not. After
       each, no provisional flag, no stored delay, zero residual and both
       banks zero. Chain 1 is compared with the run without the commits.
   * - ``test_iso_swap_boundary``
     - A software swap of L3 completes 5 cycles before the slot, so the
       flip is pending at the capture start. Later a hardware flip held
       by a 150-cycle output stall across a slot end meets a coefficient
       write every third cycle (LE-2).
     - The slot starts on the new bank and ends with ``UPDATE``. Every
       write to the inactive bank while the flip is pending answers
       ``pslverr``.
   * - ``test_iso_rollback_check``
     - A bad update (``NORM_GAIN`` negated), then an ORx clip in its check
       slot (LE-3).
     - The check slot ends with ``ROLLBACK``.
   * - ``test_iso_power_step``
     - L3 of chain 0 adapts for four frames, then the input steps up by
       2 dB (OP-5).
     - Needs six updates and no ``ROLLBACK`` in the last four slots before
       the step, then no ``ROLLBACK`` after it.
   * - ``test_iso_slot_budget``
     - One slot per frame at lengths from 40,960 down to 16,384.
     - The 40,960-cycle slot ends with ``UPDATE``. The shortest length
       without ``OVERRUN`` is printed.
   * - ``test_iso_delay_outside``, ``test_iso_delay_edge_plus``,
       ``test_iso_delay_edge_minus``
     - Continuous traffic, ORx delay 32, ``NOM_DELAY`` 61 and ``ALIGN_Q``
       4. The loop delay is 48 past ``D0`` from the start, or moves by +32
       or -32 after a first update has stored it.
     - Outside: every slot ends with ``ALIGN_FAIL``, no delay is stored and
       nothing is updated. Edges: the reference slot stores a delay within
       3/8 of ``D0``. The next slot is the check slot of that update, so
       its ``ALIGN_FAIL`` ends it with ``ROLLBACK``, and the later slots end
       with ``ALIGN_FAIL``. The ``DELAY`` word never changes.
   * - ``test_iso_low_signal``
     - ``MIN_ENERGY`` 16 on chain 0, an update at full level, then a frame
       of valid zero beats and a frame 20 dB down, then full level (R2-2).
     - Both low frames end with ``LOW_SIGNAL``, with ``STATUS``, ``DELAY``,
       ``UPDATE_CNT``, ``RES_POWER`` and ``FAIL_CNT`` unchanged and the
       update still provisional. The last slot does not end with
       ``LOW_SIGNAL``.

The delay cases take their expected outcome from the specification's
alignment table applied to the alignment model (``fuj_model_align.py``),
which runs the search on the closed-loop model's chain, PA and ORx at three
ORx grid phases a quarter sample apart. The checker fails when the model
does not give ``ALIGN_FAIL``. At ``ALIGN_Q`` 4 the model's peak passes with
a margin of about 11 at the loop delay, and the best lag of a delay 48
outside the window reaches about 0.22 of the threshold. The loop delay of
the bench moves by half a sub-band sample with the parity of the owner's
beat at the retune, so these cases run without gaps or stalls, where the
parity is fixed.

Isolation results
~~~~~~~~~~~~~~~~~

These figures were measured with the alignment and the Farrow stage at the
top, at eight chains and four frame entries. Each line names the make
target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Figure
     - Measured
     - Target
   * - Strict-mode isolation runs
     - 10 of 10 pass (five faults on chains 3 and 6)
     - ``test_iso_<fault>_c3``, ``test_iso_<fault>_c6``
   * - Other chains bit-identical to the unfaulted run
     - 70 of 70 chain outputs, 10,754,320 output beats compared
     - the same ten targets
   * - Owned slots per chain and frame, from the ORx control trace
     - equal to the model in 30 of 30 frames, and every ready chain got its
       weight in every strict frame
     - the same ten targets
   * - Slot trace in both modes
     - equal to the model in 7 of 7 frames per run, retunes at owner beats
       of both parities (7 even and 8 odd, 15 even and 7 odd)
     - ``test_iso_trace_strict``, ``test_iso_trace_wc``
   * - All chains quarantined, then released one per slot
     - frame 3 idle with all eight quarantined, frames 4 and 5 owned by the
       released chains in table order
     - ``test_iso_quar_all``
   * - Slot length with the real alignment and ``ORX_SETTLE`` 64
     - ``UPDATE`` at 40,960 and 32,768 cycles, ``OVERRUN`` at 28,672 and
       below
     - ``test_iso_slot_budget``

CFR tests
---------

``test_unit_cfr`` checks both stages bit for bit against the model on random
traffic with idle cycles and stalls, with carrier-shaped pulses, a peak in
every beat for 32 beats (all sixteen allocators busy, BU-1), thresholds 0 and
32767, full-scale input and CFR commits under traffic, and measures the
latency on every beat. The top-level targets ``test_cfr_peaks``,
``test_cfr_close``, ``test_cfr_busy``, ``test_cfr_bu1``, ``test_cfr_commit``,
``test_cfr_latency`` and ``test_cfr_regs`` run the ``cfr`` build (two chains,
``CFR_EN = 1``) and wait for the CFR to be live in the chain.

Review cases still without a top-level test
-------------------------------------------

These parts of the review cases have no top-level test yet. The design
review table names the tests that cover the rest.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Case
     - Missing part
   * - OP-4
     - A top-level run that stays converged for 8 more updates. The loop
       does not converge at the top (see the known issues), so the case
       cannot be set up. The alignment unit tests cover the rule that a
       decorrelated residual keeps the stored delay.
   * - R2-1
     - A check slot whose residual passes and whose solve ends with
       ``NORM_FAIL``, and one with an ``OVERRUN`` during the solver's writes,
       at the top. ``test_unit_sched`` covers the ``NORM_FAIL`` case with
       stand-in units. The ``OVERRUN`` case is not covered anywhere.
   * - R2-3
     - A converged sub-band whose PA model changes only its one-sample
       memory term. The bench's PA cannot change at run time. The alignment
       unit tests cover the rule that a nonzero bank keeps the stored delay.
   * - R2-5
     - A software set swapped in while an update is provisional, then an
       ``ORX_CLIP`` slot that must not roll back, at the top.
       ``test_unit_sched`` covers the scheduler with stand-in units.
