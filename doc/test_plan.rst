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

The three top-level benches (this one, the closed-loop bench and the
isolation bench) share one harness, ``dv/tb/fuj_tb_harness.sv``. It holds the
DUT with every port connected, both clocks from one process (``clk_obs``
rises with every second rising edge of ``clk_dp``), the power-on reset and
the APB master. A bench can stop ``clk_obs`` and start it again on any rising
edge of ``clk_dp``, which keeps the 2:1 phase. The master drives the setup and enable phases on falling
edges of ``clk_dp`` and takes ``pready``, ``prdata`` and ``pslverr`` at the
rising edge, before any register of the DUT moves, as an APB4 requester
would. Each bench keeps its own stimulus, checks and logs. Each checker has
one bind file beside it in ``rtl/`` (``fuj_<unit>_chk_bind.sv``), which the
top-level builds take from ``rtl/fuj_dpd_chk.f`` and the unit benches from
their own file lists.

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
  Level 3 (``+BP=3``) keeps the output ready for 20 to 400 cycles at a time
  and stalls it between the runs for one cycle (80 percent), 2 to 4 cycles
  (15 percent) or ``L + 9`` to ``2 L + 1`` cycles (5 percent).
* Data: each component is a sum of four uniform values, scaled so that the
  sample magnitude peaks at the test amplitude (16384 LSB, -6 dBFS), and 2
  percent of the components sit at that peak. In the full-scale test three
  in eight components are ``0x7fff``, ``0x8000`` or ``0x8001`` and the rest
  are uniform over the whole range.
* APB: the script's ``W``, ``R``, ``WAIT`` and ``SYNC`` lines, with 0 to 2
  idle cycles between accesses, random ``pprot`` and random ``pwdata`` on
  reads. ``SYNC`` waits until every chain has entered 64 beats after the
  ``SYNC`` line was reached. After ``TIGHT`` the accesses follow each other
  with no idle cycle, so writes complete every second cycle and reads every
  fourth, until ``LOOSE``. ``HOLD c`` keeps ``m_axis_tready`` of chain ``c``
  low until ``RELEASE c``, so the chain enters no beat in between.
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
   * - Latency in advancing cycles
     - In every top-level test (``+ADV_CHECK=1``), every valid beat
       accepted in cycle ``t`` and first presented in cycle ``p`` must have
       seen exactly ``L`` cycles with ``s_axis_tready`` high in cycles ``t``
       to ``p - 1``. Every output beat is checked, whatever the output did.
   * - Drain after a stall
     - In the same tests the bench infers the output buffer from the ports.
       A valid beat enters the buffer once ``L`` cycles with
       ``s_axis_tready`` high have passed since it was accepted, and leaves
       it when it is taken. After a cycle with ``m_axis_tvalid`` high and
       ``m_axis_tready`` low, ``s_axis_tready`` must be low from the next
       cycle until a cycle begins with the buffer empty, and it must be high
       in every other cycle from the fourth cycle after the reset ends.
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

Two checks of the models themselves run in CI before any top-level result is
trusted. ``test_ref_model`` runs the reference model's self-tests and feeds
the top-level and solver checkers logs made by the model, and
``test_loop_ref_model`` runs the loop-control reference and the stability
checker on hand-worked cases.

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
     - Default build, both chains programmed and swapped to bank 1, reads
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
   * - ``test_regs_minimal``
     - 20,000
     - The script of ``test_regs_map`` on the minimal build.
     - The same without the CFR, the fifth-order pair and the Farrow stage.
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
     - Minimal build (``CFR_EN = 0``, ``FIFTH_EN = 0``, ``FARROW_EN = 0``,
       four chains),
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
       the cycle after the reconfiguring access to the entry of ``b0 + 36``
       after a reconfiguration) and just after each end.
     - ``pslverr`` and ``FLIP_PEND`` with the CFR. The run fails if any
       window received no access.
   * - ``test_fwd_stall_single``
     - 30,000
     - Default build, every input beat valid, output ready level 3, so
       single-cycle stalls fall between long runs of full traffic.
     - R4-6: the latency of every beat in advancing cycles and the drain
       after every stall, bit-exact output.
   * - ``test_fwd_stall_random``
     - 30,000
     - Default build, the mixed input and output patterns.
     - R4-6 with idle beats among the stalls.
   * - ``test_fwd_stall_nocfr``
     - 30,000
     - Build without the CFR, as ``test_fwd_stall_single``.
     - R4-6 at ``L = 44``.
   * - ``test_fwd_commit_wait``
     - 20,000
     - Default build, continuous traffic, accesses back to back. Per chain
       and round, a ``COMMIT`` that moves ``NCO3_FREQ``, then after 0 to 5
       idle cycles one or two fifth-order ``XTAP`` writes and a second
       ``COMMIT``, then twelve ``STATUS`` reads. New third- and fifth-order
       sets are swapped in afterwards, so the correction shows the NCO
       phase.
     - R4-1: the second commit waits for the entry of ``b0 + 36`` with
       ``COMMIT_PEND`` high, and the third-order NCO restarts at ``b0``
       with the first set's frequency, bit-exact. The run fails unless a
       commit waited.
   * - ``test_fwd_reconfig_pend``
     - 20,000
     - Default build, continuous traffic, accesses back to back. ``COEF``
       writes to inactive banks every second cycle after three kinds of
       access: a ``COMMIT`` that reconfigures the third-order pair, an
       ``NCO3_FREQ`` write while a second commit waits behind a CFR
       commit, and a reconfiguring ``COMMIT`` that follows a swap of the
       same pair while the chain's output is held, so both wait for one
       boundary.
     - R4-2 and the two ``FLIP_PEND`` cases that the model's self-test alone
       checked before: ``pslverr`` from the cycle after the closing access
       through the clear at ``b0 + 36``, a write in the application cycle
       refused, the swap cancelled and the select kept. The run fails
       unless each of these cases was hit, together with the last cycle
       held and the first cycle after it.
   * - ``test_fwd_nocfr``
     - 30,000
     - Build without the CFR, basic script.
     - Latency 44 on every measured beat, forward path without the CFR.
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
     - Latency 80 on every beat.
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
the run. By default a test requires ``long_gap``, ``gap_latency``,
``idle_cnt_checked``, ``stall_longer_than_pipeline`` and
``stall_cnt_checked``, and a test whose fragment sets
``TOP_REQUIRE_<test>`` requires the points listed there instead.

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
   * - ``peak_train``
     - the last beat of a programmed train of peaks entered the CFR
     - ``test_cfr_busy``, ``test_cfr_bu1``
   * - ``single_stall``
     - ``m_axis_tready`` low for exactly one cycle with a valid beat waiting
     - ``test_fwd_stall_single``, ``test_fwd_stall_random``
   * - ``drain_after_stall``
     - every beat held back by a stall has left the output
     - ``test_fwd_stall_single``, ``test_fwd_stall_random``
   * - ``counter_clear``
     - accepted write to ``IDLE_CNT`` or ``STALL_CNT``
     - ``test_regs_map``
   * - ``pslverr``
     - access answered with ``pslverr``
     - ``test_regs_map``

Measured latency
----------------

Every test prints the forward latency it measured (line ``LATENCY`` of
``build/top/<test>/sim.log``). The specification's ``L`` is 80 cycles with
the CFR and 44 without it. In ``test_cfr_latency`` (46,324 beats) and
``test_fwd_gap`` (45,927 beats) every valid beat left exactly 80 cycles after
it entered, and in ``test_fwd_nocfr`` every measured beat 44 cycles.

Not covered yet
---------------

* ``test_obs_reset``, ``test_fwd_gap`` and ``test_fwd_full_scale`` run the
  model's basic script, because the script generator has no case of its own
  for them.
* The slot outcomes, ``orx_retune``, rollback, quarantine and isolation are
  tested by the closed-loop and isolation benches below, not by this bench.

Netlist tests
-------------

The netlist tests run one build after synthesis: the minimal build
(``CFR_EN``, ``FIFTH_EN`` and ``FARROW_EN`` at 0) at ``N_CHAIN = 2`` and
``FRAME_SLOTS = 32``. ``make netlist`` has Yosys read it from the file list
of ``make elab``, with the capture SRAMs built from fakeram tiles, and
flatten it.
``syn/netlist.ys`` then runs the coarse steps of Yosys's ``synth`` without
``alumacc``, maps the memories, constant tables and multiplexers, and writes
a word-level netlist of 35,441 cells (4,903 flop cells, 2,332
multipliers and 6 SRAM tiles). The run fails on an initial value, a latch,
an asynchronous load, an unmapped memory or a tile count other than six.

The operators stay word-level cells, so this netlist is not mapped to gates.
What it does test is what synthesis changes in behaviour: the flops and
resets as inferred, every ``if`` and ``case`` turned into multiplexers that
pass an unknown select on, the tables and memories mapped to logic, and no
initial value anywhere. A netlist mapped to Yosys's gate cells did not fit
the shared machine (see the known issues).

In simulation the tiles are replaced by their behavioural model
(``dv/models/fakeram7_2048x39.v``), and a shell (``dv/netlist/fuj_dpd_top.sv``)
gives the netlist the name and parameters of the top, so the benches
instantiate it unchanged. The shell stops a bench that asks for other
parameters. The bound checkers name RTL modules and are not compiled.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Target
     - Simulator
     - Checks
   * - ``test_netlist_fwd_minimal``
     - Verilator
     - The script, seed (108) and plusargs of ``test_fwd_minimal``, at the two
       chains of the netlist. The bench's online checks and
       ``check_top.py`` judge it as they judge the RTL.
   * - ``test_netlist_xstart``
     - Icarus
     - Reset from an unknown state, below.

The flat netlist gives about 100 MB of C++, so the Verilator build compiles
it at ``-O0``. ``write_verilog`` marks every case it writes for a ``$pmux``
as ``parallel_case``, and with the random initial state such a select
overlaps before reset, which stopped the first run at time zero. The case
checks of ``--assert`` are therefore off in this build only
(``--no-assert-case``), and the bench's own assertions stay on.

``test_netlist_xstart`` (``dv/tb/fuj_tb_xstart.sv``, Icarus) starts with
every flop and RAM word unknown, which is Icarus's default, and every input
known:

* Both reset pins are unknown at time zero and fall together before the
  first clock edge. No edge runs with the pins high first, because known
  inputs would then clear flops that only the reset should clear.
  ``rst_dp_n`` stays low for 16 ``clk_dp`` cycles and ``rst_obs_n`` for 12
  more.
* From the first edge that samples ``rst_dp_n`` low through the second edge
  after it rises, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``irq``
  and the ORx control outputs must be 0. ``s_axis_orx_tready`` must be 0
  through the second ``clk_dp`` edge after ``rst_obs_n`` rises.
* For 4,096 ``clk_dp`` cycles from the first cycle the logic runs,
  ``s_axis_tready``, ``m_axis_tvalid``, ``s_axis_orx_tready``,
  ``orx_retune``, ``orx_chain``, ``orx_tune``, ``orx_settle``, ``pready``,
  ``pslverr`` and ``irq`` must hold no X or Z at any falling edge of
  ``clk_dp``. Both ready outputs must be high at the end.
* Every chain gets valid beats on three cycles in four and its output
  stalls one cycle in eight, and the ORx offers a constant sample.
* A read of ``ID`` waits through the reset. After it, 56 accesses read the
  reset values of the register map (global registers and, per chain,
  ``CTRL``, ``IRQ_STATUS``, ``LAST_OUTCOME``, ``FAIL_CNT``, ``MU``,
  ``FAIL_LIMIT``, ``CLIP_LEVEL``, one extractor tap and the twelve L3 bank 0
  coefficients), write and read back ``IRQ_ENABLE``, and expect ``pslverr``
  at an unused global address and at the window of chain ``N_CHAIN``. Read
  data must be known on every completed read.

Results
~~~~~~~

We ran ``make netlist-test`` on commit 3308775, on four shared cores beside
other runs, and did not record the times. An earlier run on commit d19255a took
473 s and 1.1 GB for ``make netlist``, and builds of 659 s and 529 s for the
two benches.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Result
   * - ``make netlist``
     - 35,441 cells (4,903 flop cells), every check of ``syn/netlist.ys``
       passed
   * - ``test_netlist_xstart``
     - Passed. 4,099 cycles checked after the datapath reset, 57 APB
       accesses.
   * - ``test_netlist_fwd_minimal``
     - Passed. 29,206 beats compared with the model and no mismatch, 213
       accesses, one datapath and one observation reset.

We checked that the test can fail. On a copy of the RTL with the reset of
``IRQ_STATUS`` removed, a deliberate test bug run with the same bench in
Icarus, it reported unknown read data and an unknown ``irq`` after the
enable was written (3,971 errors). A copy with the reset of the APB read
counter removed passed, because the counter clears itself in the first
cycle after reset.

Closed-loop tests
-----------------

The closed-loop testbench (``dv/tb/fuj_tb_adapt.sv``, targets in
``dv/mk/top_adapt.mk``) runs two chains and two frame entries with a PA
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
                        (known failure)
test_adapt_op1          the same with L3 and U3 only, carrier touching the region
                        edge (OP-1, known failure, in ``make release-check``)
test_adapt_slot         one slot replayed bit-exactly by the model: reference
                        energy, residual power and ``c_new`` against ``2^-12``,
                        then the forward path with the new set
test_adapt_ref_start    one L3 slot with ``ORX_SETTLE`` 4 replayed as in
                        ``test_adapt_slot``. The model places the reference
                        start by the capture rule, from the cycle in which the
                        front stores address 39 and the cycles in which the
                        owner's beats reach the tap, so ``DELAY``,
                        ``RES_POWER`` and ``REF_ENERGY`` must be those of the
                        specified start
test_adapt_op3          one update from zero lowers the residual by about
                        ``(1 - mu)^2`` (OP-3, known failure)
test_adapt_op2          successive updates at different NCO phases, the residual
                        falls every time (OP-2, known failure)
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
test_adapt_r21_norm     L3 update, then ``NORM_BOUND`` lowered to 1 before its
                        check slot: the check passes and the solve ends with
                        ``NORM_FAIL``, the select and the active set stay,
                        ``PROVISIONAL`` is clear and ``FAIL_CNT`` is 1 (R2-1)
test_adapt_r21_overrun  the same ending with ``OVERRUN``: a first check slot times
                        the solver's writes by polling the bank over APB, and the
                        next check slot is made 15 cycles longer than the first
                        write's offset from the retune, so that its guard point
                        falls on about the sixth of the 13 writes (R2-1)
test_adapt_r25          software writes the provisional update halved into the
                        inactive bank and swaps to it, then a slot with the ORx
                        clipping ends with ``ORX_CLIP`` and the software set stays
                        active (R2-5)
test_adapt_r47          one-cycle output stall while ``m_axis`` presents a beat 3 to
                        20 beats before ``b_last + 4`` of the second slot:
                        ``STREAM_GAP`` (R4-7). The stall is placed from the first
                        ORx sample with the expected tag after the retune, and the
                        checker finds the reference start as far after that sample
                        as in a first slot, where the capture rule places it
test_adapt_r47_late     the same stall 3 to 24 beats after ``b_last + 4``: any
                        outcome but ``STREAM_GAP`` (R4-7)
test_adapt_r411         ``clk_obs`` held low with no reset through a whole slot
                        while the owner's stream flows: ``ORX_TIMEOUT``, counted,
                        and no ``orx_retune`` (R4-11)
test_adapt_r23          two L3 updates, then the bench switches chain 0's PA to
                        ``adapt_pa_memory.txt`` (one-sample memory taps doubled):
                        ``DELAY`` stays for two more slots (R2-3)
test_adapt_op4          PA at -40 dBc (``adapt_pa_mild.txt``), L3 only: 8 updates,
                        then 8 more that must all end with ``UPDATE`` with
                        ``DELAY`` unchanged (OP-4)
test_adapt_op4_u3       the same on U3
test_adapt_settle_same  L3 of chain 0 in every slot with ``ORX_SETTLE`` 400, and
                        the ORx model (``+ORX_SETTLE_JUNK``) clips every sample
                        inside the settle count, which then carries the expected
                        tag. Three slots must end with ``UPDATE``, because the
                        capture starts only on settled samples
test_adapt_r512         the owner's output held from 20,000 cycles after the
                        retune to past the end of a 40,600-cycle slot, with a
                        ``COMMIT`` of ``NCO3_FREQ`` in the hold: ``STATUS``
                        shows the pair closed and the commit still pending
                        after the slot end, the slot ends with ``RECONFIG``, and
                        ``UPDATE_CNT`` and ``FAIL_CNT`` stay (R5-12)
test_adapt_slot_parity  two L3 slots with a two-cycle output stall between them,
                        so the second retune beat has the other parity. Both are
                        replayed by the model as in ``test_adapt_slot``, the
                        second with the stored delay moved by 4 eighths, and
                        ``RES_POWER`` must match bit for bit
test_adapt_r57          a second ``COMMIT`` writes ``NCO3_FREQ`` back while the
                        first set is in the CFR, a ``COEF`` write of L3 50 cycles
                        after the first application ends with ``pslverr``, and
                        the bank is zero after the second clear (R5-7)
test_adapt_r45          the ``UPDATE`` swap of L3 waits behind a held output and
                        ``clk_obs`` stops for the next L3 retune wait: that slot
                        ends with ``ROLLBACK`` and ``BANK_SEL`` keeps its value
                        (R4-5)
test_adapt_obs_restart  L3 slots of 16,384 cycles with a beat in every cycle and
                        a rising ``clk_obs`` edge starting every slot. With
                        ``clk_obs`` running the retune starts in slot cycle 2.
                        In the next slot ``clk_obs`` stops after slot cycle 0 and
                        rises again in slot cycle 40, and the one retune must
                        start there, last two cycles and tune the ORx. Both
                        slots must end with ``OVERRUN`` at the guard point
test_adapt_obs_late     the same with ``clk_obs`` stopped from 100 cycles before
                        the slot start until slot cycle 255, and in the next slot
                        until slot cycle 256, the last two cycles of the retune
                        wait: the retune must start on that first edge
test_adapt_regs_hw      two slots replayed by the model as in ``test_adapt_slot``
                        (L3, U3), then a sweep of chain offsets ``0x000`` to
                        ``0x0fc``. ``LAST_OUTCOME``, ``RES_POWER``,
                        ``REF_ENERGY``, ``DELAY`` and ``UPDATE_CNT`` of L3 and
                        U3 must equal the model's values, and every
                        ``RES_POWER``, ``REF_ENERGY`` and ``DELAY`` word pair
                        must be nonzero. An idle beat in the next slot (L5)
                        gives ``STREAM_GAP``, and a second sweep must show
                        ``LAST_OUTCOME`` ``0x123`` with every other
                        hardware-set word unchanged
test_adapt_fr5          an ``RTAP`` commit between an L3 update and its check
                        clears ``PROVISIONAL``, ``RES_POWER`` and
                        ``REF_ENERGY`` and keeps ``DELAY`` and both banks, and
                        the next slot ends with ``UPDATE``. A second ``RTAP``
                        commit 20,000 cycles into an owned L3 slot ends that
                        slot with ``RECONFIG``, with ``UPDATE_CNT`` and
                        ``FAIL_CNT`` kept (FR-5)
test_adapt_r58          L3, U3 and L5 banks loaded by software, then
                        ``NCO3_FREQ`` changed, committed and written back while
                        the output is held: ``STATUS`` shows L3 and U3 closed,
                        and after the application both banks of L3 and U3 are
                        zero and L5 is unchanged (R5-8)
test_adapt_r44          ``FAIL_LIMIT`` 1 and an L3 update, then its check slot
                        clipped by the ORx: the slot ends with ``ROLLBACK``,
                        which also quarantines the chain in the same cycle.
                        ``BANK_SEL`` must be back at its value before the
                        update, with that bank unchanged (R4-4)
test_adapt_obs_reset_*  strict frame {chain 1, chain 0} of 33,000-cycle slots,
                        L3 only. A 6-cycle observation reset 1,000 cycles into
                        chain 1's slot ends it with ``ORX_LOST``. Chain 0's
                        slot must raise ``orx_retune`` in the first cycle from
                        its second with a beat on a rising ``clk_obs`` edge and
                        end with ``UPDATE``, one more ``UPDATE_CNT[0]``, a valid
                        ``DELAY[0]``, ``BANK_SEL[0]`` flipped, ``FAIL_CNT``
                        kept and U3, L5 and U5 unchanged (``_next``). The
                        ``_idle`` run adds the same reset in an idle slot of
                        the first frame, and chain 1's retune is checked the
                        same way
test_adapt_search_*     the first L3 slot after reset ends during its alignment
                        search, about 2,000 cycles after the capture's last
                        sample, by an ``RTAP[0][5]`` change and ``COMMIT``
                        (``_reconfig``, ``RECONFIG``) or by a 6-cycle
                        observation reset (``_orx_lost``, ``ORX_LOST``), or
                        at the search's end by ``MIN_ENERGY`` 0xffffffff
                        (``_low_signal``, ``LOW_SIGNAL``). In ``_overrun``,
                        with frames of one slot and ``ORX_SETTLE`` 2,800, the
                        first L3 slot reads ``DELAY[0]`` back to back to find
                        the cycle in which its search stores, and
                        ``NCO3_FREQ`` is then changed and written back, which
                        ends that slot with ``RECONFIG`` and clears the delay
                        and banks. The next slot retunes in the same slot
                        cycle, and its length puts its guard point 2 cycles
                        before the earliest store cycle and its last cycle
                        not before the latest, so it ends with ``OVERRUN``. In
                        every run ``DELAY[0]`` must stay invalid, with
                        ``RES_POWER[0]``, ``REF_ENERGY[0]``,
                        ``UPDATE_CNT[0]`` and ``BANK_SEL[0]`` kept and
                        ``FAIL_CNT`` kept, or one higher after ``OVERRUN``
test_adapt_wc_obs_reset work-conserving frame {chain 0, chain 1} of
                        33,000-cycle slots, L3 only, with chain 1 never
                        ready. A 6-cycle observation reset 1,000 cycles into
                        chain 0's first slot ends it with ``ORX_LOST``. The
                        next slot, of chain 1's entry, must show chain 0 as
                        owner in ``SCHED_STATUS``, raise ``orx_retune`` in the
                        first cycle from its second with a beat on a rising
                        ``clk_obs`` edge and end as chain 0's slot of
                        ``test_adapt_obs_reset_next``
test_adapt_corr_lost    a 6-cycle observation reset in the correlation of the
                        first L3 slot after reset, 15,500 cycles after the
                        capture's last sample: ``ORX_LOST``, with
                        ``RES_POWER[0]`` and ``REF_ENERGY[0]`` still zero and
                        ``UPDATE_CNT[0]``, ``BANK_SEL[0]``, ``PROVISIONAL``
                        and ``FAIL_CNT`` kept. ``DELAY[0]`` must be valid,
                        which shows that the search had ended before the reset
test_adapt_commit_clear ``NORM_BOUND`` 1 committed while chain 0's output is
                        held across the start of its first L3 slot. In an idle
                        slot before, the bench measures how many beats enter
                        after the output is held and how many cycles after the
                        release the first beat enters. It then holds the
                        output with an even beat next and releases it so that
                        this beat, ``b0``, enters in a cycle without a rising
                        ``clk_obs`` edge, between the slot's clear cycle and
                        ``t0``. From its records of ``clk_obs`` edges, entered
                        beats and the ``COMMIT`` access it finds ``b0`` and
                        the due retune cycle, and the run fails when ``b0``
                        missed its place. The slot must end with ``UPDATE``
                        and the next L3 slot with ``NORM_FAIL``
test_adapt_commit_t0    the same with an odd beat next, so that ``b0`` enters
                        in ``t0``
test_adapt_min_energy   ``MIN_ENERGY`` 0xffffffff applied 1,000 cycles after
                        the retune of the first L3 slot, in its capture: the
                        slot ends with ``LOW_SIGNAL`` and stores nothing, as
                        in ``test_adapt_search_low_signal``. It is set back to
                        0 12,000 cycles after the capture end, when the
                        alignment has ended, and applied again at that point
                        of the next L3 slot, in its correlation. That slot
                        must end with ``UPDATE``
======================= ==========================================================

The ``settle_same``, ``r512``, ``r57``, ``r45``, ``obs_restart``,
``obs_late``, ``obs_reset_*``, ``search_*``, ``wc_obs_reset``,
``corr_lost``, ``commit_*``, ``min_energy``, ``fr5``, ``r58`` and ``r44``
runs are judged by the bench alone from the registers and ports, with
expectations taken from the specification. In every closed-loop test the
bench also checks that ``orx_retune`` rises only in a cycle that a rising
``clk_obs`` edge starts. The bound checker ``fuj_adapt_chk`` checks the same
in every RTL simulation of ``fuj_dpd_top``, from the time of each ``clk_obs``
edge and not from the scheduler's edge marker. It also checks that the marker
is high in exactly the cycles whose first edge is also a rising ``clk_obs``
edge, from the second cycle out of datapath reset on. A run with the
harness's ``+CLK_OFFSET``, which moves ``clk_obs`` out of the required phase,
fails that check. In the ``obs_restart``, ``obs_late``, ``obs_reset_*``
and ``commit_*`` runs the bench finds the retune cycle of each checked slot
from its own record of rising ``clk_obs`` edges and of the owner's entered
beats, by the rule under "Slot sequence", and the slot must raise
``orx_retune`` exactly there, once and for two cycles, or not at all when no
such cycle falls in the 256-cycle wait. The ``ref_start``, ``obs_restart``
and ``obs_late`` tests are in ``dv/mk/top_adapt_timing.mk``, and
``regs_hw``, ``fr5``, ``r58`` and ``r44`` in ``dv/mk/top_adapt_review.mk``.

The check-slot cases (``r21_*``, ``r25``, ``r23``, ``op4``) place the chain in
every second frame entry, so that each of its slots captures the same carrier
segment as the one before. The PA files ``adapt_pa_memory.txt`` and
``adapt_pa_mild.txt`` are written by ``pa_model.py`` (``--memory-scale 2`` and
``--target -40``), and the bench loads the first one with ``+PA_ALT``.

Isolation tests
---------------

The isolation testbench (``dv/tb/fuj_tb_iso.sv``, targets in
``dv/mk/top_iso.mk``) runs four chains with four frame entries and the same
PA and ORx models as the closed-loop bench. ``make release-check`` builds it
again at eight chains and runs every test on it but the known failure
``test_iso_power_step`` (``test_iso_8chains``). Four entries are the most that a
test's table needs, and the bench is built with no more, because the first
frame after a reset idles for ``FRAME_SLOTS`` slots of 40,960 cycles. A run
stops after the last slot that its checks read. Where that slot idles, the
run ends 6,000 cycles into it, once the outcome of the slot before and the
final state have been read. Each chain reads the carrier file
from its own offset and advances only on accepted beats, so its data never
depend on another chain. Inputs have random gaps and outputs random stalls,
except around every slot start and from the owner's retune to past the end
of its capture. ``dv/model/fuj_model_sched.py`` gives the owner and sub-band
of every slot from the specification, taking the outcome of an owned slot
from ``LAST_OUTCOME`` as the block reported it except in a slot that holds
an observation reset, which ends with ``ORX_LOST``, and ``dv/model/check_iso.py``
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
  after every slot start and near every slot end;
* ``RECONFIG`` in exactly the owned slots in which a commit that changes the
  NCO frequency or taps of the slot's pair is applied, with the application
  cycle worked out from the write log and the owner's ready log (R4-10).

The strict-mode isolation runs use the table [0, 3, 1, 2] at four chains
and [0, 3, 5, 6] at eight, a slot length of 32,768 cycles and two frames.
The faulted chain sits in the second entry, so a fault that leaked would
reach the later slots of the same frame and the next frame. At eight chains
each fault also runs on chain 6, in the last entry.

Four chains were checked against a planted fault on a copy of the RTL (a
deliberate test bug, never in ``rtl/``): a slot that ends with
``ORX_CLIP``, ``ORX_TAG``, ``ORX_TIMEOUT``, ``STREAM_GAP`` or
``NORM_FAIL`` is cut short one cycle after its outcome is known, so every
later slot starts early. Each of the five ``test_iso_<fault>_c3`` runs
fails on it, at ``a_slot_length`` of the scheduler checker in the first
faulted slot. With that stop lifted
(``ISO_RUN_FLAGS`` with ``+verilator+error+limit+100000``) the five runs
went on to the end, and ``check_iso.py compare`` found the output of each
of the three other chains different from the unfaulted run in all five, so
the comparison fails on the leak by itself as well. A fault acts only while the ORx is tuned to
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
       release, and the other mode from frame 5. At four chains a chain
       takes more than one kind in turn: chain 1 has no sub-band in frames
       1 and 2, then U3 and U5 and is disabled for a frame, chain 2 is in
       no table of frames 1 and 2, and chain 3 runs L5 only after its
       release.
     - Slot trace against the model in both modes, including the next
       ready chain of a work-conserving slot. Retunes at owner beats of both
       parities (R2-4).
   * - ``test_iso_<fault>_c3`` (and ``_c6`` at eight chains)
     - Fault on chain 3 (or 6): ORx clip (``clip``), wrong tag (``tag``), ORx
       stream that stops (``stop``), output held not ready during capture
       (``stall``) and a norm bound of 1 (``norm``).
     - Every slot of the faulted chain ends with ``ORX_CLIP``,
       ``ORX_TAG``, ``ORX_TIMEOUT``, ``STREAM_GAP`` or ``NORM_FAIL``, no
       update, quarantine only for a counted outcome. Every other chain's
       output is bit-identical to the unfaulted run, with the same
       retunes, ``LAST_OUTCOME`` reads and owners.
   * - ``test_iso_quar_all``
     - Every chain clips with a failure limit of 1, so all are quarantined
       at once, then one chain is released per slot, in the order of the
       table of frames 2 to 4 ([2, 3, 1, 0] at four chains).
     - Frame 3 idles with ``QUAR_STATUS`` and ``IRQ_SUMMARY`` showing every
       chain and the slot index running. Frames 4 and 5 give the released
       chains their slots.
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
   * - ``test_iso_power_step`` (known failure)
     - L3 of chain 0 adapts for four frames with the input 2 dB below the
       carrier file's level, then the input steps up by 2 dB (OP-5). Every
       PA is set to -45 dBc (``iso_pa_45dbc.txt``).
     - Needs six updates, no ``ROLLBACK`` in the last four slots and
       ``UPDATE`` in the last slot before the step, and a raw residual that
       grows by more than the margin in the slot after it, so that a raw
       comparison would roll back. Then no ``ROLLBACK`` after the step, and
       every check slot's decision agrees with ``RES_POWER`` and
       ``REF_ENERGY`` read after it.
   * - ``test_iso_reconfig_last``
     - Continuous traffic, rollback margin 0xffff. ``NCO3_FREQ`` of chain 0
       applied in an L3 slot at offset 31,501 (after the solve), in the
       slot's last cycle, and at the second cycle of the next slot (R4-10).
     - The first two slots end with ``RECONFIG`` with ``UPDATE_CNT`` and
       ``FAIL_CNT`` unchanged. The third ends with its own outcome. In all
       three ``BANK_SEL`` keeps its value, and the provisional flag, stored
       delay, residual and both banks of L3 are clear. The application cycle
       is worked out from the ready log and must be the one aimed at.
   * - ``test_iso_reconfig_quar``
     - L3 and L5 of chain 0 with a failure limit of 1. An L3 update, then an
       ORx clip in the L5 slot with ``NCO3_FREQ`` applied 10 cycles before
       its end (R4-3). After a release, the same without the commit.
     - Both L5 slots end with ``ORX_CLIP`` and quarantine the chain. With
       the commit, L3 is no longer provisional at the quarantine, so
       ``BANK_SEL`` keeps its value and ``FLIP_PEND`` stays low in four
       reads over the 16 cycles after the slot. Without it, L3 flips back.
   * - ``test_iso_slot_budget``
     - One slot per frame at lengths from 40,960 down to 16,384.
     - The 40,960-cycle slot ends with ``UPDATE``. The shortest length
       without ``OVERRUN`` is printed.
   * - ``test_iso_delay_outside``, ``test_iso_delay_edge_plus``,
       ``test_iso_delay_edge_minus``
     - Continuous traffic, ORx delay 32, ``NOM_DELAY`` 65 and ``ALIGN_Q``
       4, rollback margin 0xffff in the edge cases. The loop delay is 48
       past ``D0`` from the start, or moves by +32 or -32 after a first
       update has stored it.
     - Outside: every slot ends with ``ALIGN_FAIL``, no delay is stored and
       nothing is updated. Edges: the reference slot retunes at an even
       beat and stores a delay within 3/8 of ``D0`` and within 1/8 of the
       alignment model's. While the bank is not zero the stored delay is used
       and no slot ends with ``ALIGN_FAIL`` (R4-9), and a ``ROLLBACK`` needs
       a measured residual that grew. After a rollback to the zero bank
       every slot ends with ``ALIGN_FAIL``. The ``DELAY`` word never
       changes.
   * - ``test_iso_delay_edge_plus_stall``,
       ``test_iso_delay_edge_minus_stall``
     - The edge cases with output holds of 7 and 8 cycles in the idle slots.
     - As the edge cases, and a later slot retunes at the other beat parity
       than the reference slot.
   * - ``test_iso_delay_parity``
     - Continuous traffic, norm bound 1, so that the bank stays zero and
       every slot measures the delay, with output holds of 7 and 8 cycles
       between the slots.
     - Every slot ends with ``NORM_FAIL`` and stores a delay. Both retune
       parities occur, the delays of one parity spread by at most 1/8, and
       the mean at even retune beats (``h = 1``) lies 4/8 below the mean at
       odd ones, within 1/8. Every delay lies within 1/8 of the alignment
       model's at its parity.
   * - ``test_iso_low_signal``
     - ``MIN_ENERGY`` 16 on chain 0, an update at full level, then a frame
       of valid zero beats and a frame 20 dB down, then full level (R2-2).
     - Both low frames end with ``LOW_SIGNAL``, with ``STATUS``, ``DELAY``,
       ``UPDATE_CNT``, ``RES_POWER`` and ``FAIL_CNT`` unchanged and the
       update still provisional. The last slot does not end with
       ``LOW_SIGNAL``.
   * - ``test_iso_apb_back_to_back``
     - Read-read, read-write, write-read, write-write and three reads, each
       group with ``psel`` held high from one access into the next.
     - Every access completes with its wait states (none for a write, two
       for a read), without ``pslverr``, and every read returns the
       specified or last written value.

The delay cases take their expected outcome from the specification's
alignment table applied to the alignment model (``fuj_model_align.py``),
which runs the search on the closed-loop model's chain, PA and ORx. The
model's ORx is placed on the grid that the bench's ORx has against the
reference at each retune parity, which follows from the reference start of
the specification. The bench's loop delay at ORx delay 0 is then 33 1/4
sub-band samples at an even retune beat and 33 3/4 at an odd one
(``loop_delay_quarters`` in ``fuj_model_adapt.py``), and ``NOM_DELAY`` is
its whole part, 33. On four carrier segments the model measures 33 1/8 or
33 1/4 at an even beat and 33 5/8 or 33 3/4 at an odd one. The checker fails when the model does not give
``ALIGN_FAIL`` outside the window at both parities, or does not put a
passing peak on the search edge at the parity of the reference slot. At
``ALIGN_Q`` 4 the model's peak passes with a margin of about 13 at the loop
delay and about 10 on the edge, and the best lag of a delay 48 outside the
window reaches about 0.18 of the threshold. At an odd retune beat the model
finds the -32 shift at lag -31, which the table treats like the edge while
a delay is stored and the bank is not zero.

The loop delay that a slot measures moves by half a sub-band sample with the
parity of the owner's beat at the retune, and the specification corrects a
stored delay by 4/8 in a slot of the other parity. The correction itself is
seen at the ports only through the residual, which the delay cases do not
judge, so ``test_iso_delay_parity`` checks the measurements and the
``_stall`` cases check that a parity change leaves the alignment outcomes
as the table gives them.

OP-5 cannot be set up with the specified PA at -30 dBc. The closed-loop
model alternates ``UPDATE`` and ``ROLLBACK`` on L3 after three updates, as
the block does (``closed_loop.py --subbands L3 --chain-updates 10`` gives 6
updates and 4 rollbacks). When the model's input is scaled by 2 dB at that
drive, the normalized residual of the next check slot also grows by several
dB, well past the margin, so the case's premise that the residual follows
the reference energy does not hold there. With every PA at -45 dBc and the
input 2 dB below the file's level the model converges and the step leaves
the normalized residual below the margin. ``iso_pa_45dbc.txt`` is written
by ``pa_model.py --target -45``.

The reconfiguration cases run continuous traffic, so that the APB script
can place an application on a chosen cycle.

Isolation results
~~~~~~~~~~~~~~~~~

These figures were measured with the alignment and the Farrow stage at the
top, at eight chains and four frame entries, at commit 207875b. Each line
names the make target that measured it. The targets were made one at a
time with ``ISO_N_CHAIN=8``, not through ``test_iso_8chains``, and the
known failure ``test_iso_power_step``, which that target leaves out, was
made the same way. Outside the two delay rows, every figure equals the
one measured at commit c41ca9d.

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
     - 70 of 70 chain outputs, 9,646,630 output beats compared
     - the same ten targets
   * - Owned slots per chain and frame, from the ORx control trace
     - equal to the model in 30 of 30 frames, and every ready chain got its
       weight in every strict frame
     - the same ten targets
   * - Slot trace in both modes
     - equal to the model in 7 of 7 frames per run, retunes at owner beats
       of both parities (8 even and 7 odd in strict mode, 5 even and 17 odd
       in work-conserving mode)
     - ``test_iso_trace_strict``, ``test_iso_trace_wc``
   * - All chains quarantined, then released one per slot
     - frame 3 idle with all eight quarantined, frames 4 and 5 owned by the
       released chains in table order
     - ``test_iso_quar_all``
   * - Slot length with the real alignment and ``ORX_SETTLE`` 64
     - ``UPDATE`` at 40,960 cycles, ``ROLLBACK`` (an outcome of the check)
       at 32,768, ``OVERRUN`` at 28,672 and below
     - ``test_iso_slot_budget``
   * - First check slot after a 2 dB input step, every PA at -45 dBc (OP-5)
     - Known failure, at eight chains as at four. The chain alternates
       ``UPDATE`` and ``ROLLBACK`` before the step (6 updates), so it is
       not converged, and the check slot after the step rolls back.
       With the 16-tap filters of an earlier design the test passed.
     - ``test_iso_power_step``
   * - Reconfiguration applied after the solve, in the slot's last cycle
       and one boundary after the slot (R4-10)
     - ``RECONFIG``, ``RECONFIG`` and ``UPDATE``. ``BANK_SEL`` of L3 kept
       its value and L3 was cleared in all three, and ``UPDATE_CNT`` did not
       move in the first two.
     - ``test_iso_reconfig_last``
   * - Quarantine 10 cycles after a reconfiguration of the provisional L3
       (R4-3)
     - no flip back (``FLIP_PEND`` low in 4 of 4 reads). Without the
       reconfiguration, L3 flipped back (``FLIP_PEND`` high in 3 of 4
       reads).
     - ``test_iso_reconfig_quar``
   * - Passing peak on lag +32 or -32 with a stored delay and a nonzero
       bank (R4-9)
     - ``UPDATE`` in every slot after the shift (2 of 2 per run), with
       ``DELAY`` unchanged and each check decision agreeing with the
       measured residuals. The reference slot stored 65.125 at ``D0`` 65,
       where the alignment model gives 65.125 to 65.25, at four chains and
       at eight.
     - ``test_iso_delay_edge_plus``, ``test_iso_delay_edge_minus``
   * - Delay measured at both retune parities
     - 33.125 at even retune beats and 33.625 at odd ones, 4 slots each
       with no spread, so the even parity sees the loop exactly 4/8 shorter.
       The alignment model gives 33.125 to 33.25 and 33.625 to 33.75, at
       four chains and at eight.
     - ``test_iso_delay_parity``

At commit 207875b, with ``NOM_DELAY`` 33, every one of the 27 targets of
``test_iso_8chains`` passed, and so did the two reference runs. The four
delay-edge cases ran first. Each target was made by its own
``make ISO_N_CHAIN=8 <target>`` on two cores of a shared host, which is the
make that ``test_iso_8chains`` runs for all of them at once. The bench was
built with two C++ jobs in place of four (``ISO_SPLIT``), in 186 s and
317 CPU s. A fault run's figure leaves out the unfaulted run, and that of
``test_iso_reconfig`` leaves out its reference run. The known failure at
the end failed only on its known failure lines, with 6 updates before the
step as at c41ca9d. After these runs, ``make test_iso_8chains`` itself ran
the 27 targets again on the same bench, one at a time, and passed in
3,114 CPU s.

At commit c41ca9d every run of ``test_iso_8chains`` had passed, 23 targets
and the two reference runs, made two at a time. That commit generated the
cases with ``NOM_DELAY`` 32, before the nominal delay of the isolation
cases was fitted again to 33. The four delay-edge cases were known failures
then and were left out, and of them only ``test_iso_delay_edge_plus`` was
run at eight chains, where it failed its precondition.

.. list-table::
   :header-rows: 1
   :widths: 46 18 14 22

   * - Run at eight chains
     - Result at 207875b
     - CPU s
     - Result at c41ca9d
   * - ``iso_base`` (unfaulted run)
     - pass
     - 111
     - pass
   * - ``test_iso_clip_c3``
     - pass
     - 110
     - pass
   * - ``test_iso_tag_c3``
     - pass
     - 108
     - pass
   * - ``test_iso_stop_c3``
     - pass
     - 107
     - pass
   * - ``test_iso_stall_c3``
     - pass
     - 106
     - pass
   * - ``test_iso_norm_c3``
     - pass
     - 105
     - pass
   * - ``test_iso_clip_c6``
     - pass
     - 109
     - pass
   * - ``test_iso_tag_c6``
     - pass
     - 104
     - pass
   * - ``test_iso_stop_c6``
     - pass
     - 103
     - pass
   * - ``test_iso_stall_c6``
     - pass
     - 108
     - pass
   * - ``test_iso_norm_c6``
     - pass
     - 103
     - pass
   * - ``test_iso_trace_strict``
     - pass
     - 132
     - pass
   * - ``test_iso_trace_wc``
     - pass
     - 139
     - pass
   * - ``test_iso_quar_all``
     - pass
     - 126
     - pass
   * - ``reconfig_ref`` (reference run)
     - pass
     - 151
     - pass
   * - ``test_iso_reconfig``
     - pass
     - 156
     - pass
   * - ``test_iso_swap_boundary``
     - pass
     - 97
     - pass
   * - ``test_iso_rollback_check``
     - pass
     - 70
     - pass
   * - ``test_iso_slot_budget``
     - pass
     - 87
     - pass
   * - ``test_iso_low_signal``
     - pass
     - 95
     - pass
   * - ``test_iso_delay_outside``
     - pass
     - 99
     - pass
   * - ``test_iso_delay_edge_plus``
     - pass
     - 96
     - known failure
   * - ``test_iso_delay_edge_minus``
     - pass
     - 98
     - not run
   * - ``test_iso_delay_edge_plus_stall``
     - pass
     - 105
     - not run
   * - ``test_iso_delay_edge_minus_stall``
     - pass
     - 95
     - not run
   * - ``test_iso_delay_parity``
     - pass
     - 187
     - pass
   * - ``test_iso_reconfig_last``
     - pass
     - 174
     - pass
   * - ``test_iso_reconfig_quar``
     - pass
     - 116
     - pass
   * - ``test_iso_apb_back_to_back``
     - pass
     - 4
     - pass
   * - ``test_iso_power_step``
     - known failure
     - 136
     - known failure

Alignment unit tests
--------------------

``test_unit_align_full`` and ``test_unit_align_int`` run ``fuj_align`` alone
with two chains, at ``FARROW_EN`` 1 and 0. The bench
(``dv/unit/align/tb_align.sv``) plays the replay from the capture of each
case, with a chosen start latency and random gaps, and also plays the
scheduler's part of the handshake: ``slot_clear``, reset, ``al_live_i`` and
the pair reconfiguration. ``align_gen.py`` writes the cases and
``align_check.py`` applies the outcome table of the specification to the
alignment model (``fuj_model_align.py``). After every search the checker
compares the outcome, ``Ea`` and the delay used, and it compares all eight
stored delays after every search, reset and reconfiguration.

We expect a measured delay in the table only when ``al_live_i`` is high in
the done cycle and the pair has not been reconfigured by the end of it. The
bench drives the done-cycle cases from ``al_done`` at the port, in the same
cycle, as the scheduler does. It reports the cycles in which it moved
``al_live_i`` and the reconfiguration input, and the checker fails a case
that missed its cycle. A drop in the cycle before the done cycle cannot be
placed from the ports, so it is placed by the done cycle of the search
before it, which runs at the same replay timing. That case fails when the
two searches differ in length.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cases
     - Checks
   * - Lags at every pass boundary and at -32 and +32, nominal delays 0 and
       1,950, every eighth, ten random searches
     - Peak, ``k``, delay and ``ALIGN_FAIL`` at the search edges. At the
       full replay rate the search ends within 11,500 cycles.
   * - Ties, equal neighbours, ``8 B`` exactly on ``(2i - 1) A``, full-scale
       copies
     - The lowest lag wins a tie, ``k`` rounds half away from zero, exact
       sums at full scale.
   * - Stored delays with zero and nonzero banks, window edges ``D0 - 33``
       and ``D0 + 32`` and one past them, half bits 0 and 1, all-zero
       reference and observation
     - Each row of the outcome table and the half-bit correction.
   * - Reconfiguration of a pair between searches, and of the owner's pair
       at cycles 2,000 and 11,000 of a search
     - Both delays of the pair are cleared and the search stores nothing.
   * - Slot ended at cycles 900, 6,000 and 11,000 of a storing search
     - Nothing is stored.
   * - Slot ended in the cycle before the done cycle, from a stored delay
       other than the one measured
     - Nothing is stored and the table is unchanged.
   * - Slot ended in the done cycle, once from then on and once for that
       cycle alone
     - Nothing is stored and the table is unchanged.
   * - Slot ended in the cycle after the done cycle
     - The model's delay is stored.
   * - Owner's pair reconfigured in the done cycle, with ``al_live_i`` high
       and with ``al_live_i`` falling in the same cycle
     - Both delays of the pair are cleared and nothing is stored.
   * - Reference energy below ``2^16``
     - The delay is stored, since the alignment applies no energy test.
   * - ``slot_clear`` at cycles 3, 900, 5,000 and 11,190, reset at cycles
       4,000 and 11,100, a start in the first cycle after reset
     - No ``done`` after the clear, the table is unchanged after a clear
       and empty after a reset.

``test_unit_farrow_full`` and ``test_unit_farrow_int`` check the Farrow
stage against the same model with random, smooth and full-scale captures
under three backpressure patterns, and with streams aborted part way.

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

Limits of the review-case tests at the top
------------------------------------------

OP-4, R2-1, R2-3, R2-5, R4-7 and R4-11 have closed-loop tests, listed above. These
parts of them are weaker than the review cases ask.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Case
     - Limit
   * - OP-4
     - ``test_adapt_op4`` runs with the PA driven to -40 dBc, because the
       loop does not converge with the specified PA at -30 dBc (see the
       known issues). L3 and U3 are adapted alone, one per test, and the
       tests measure no ACLR.
   * - R2-1
     - ``test_adapt_r21_overrun`` places the guard point from the write
       times of the previous check slot, polled over APB every five cycles.
       The first write came 110 cycles later in the first update slot than
       in the check slots, so the placement holds for check slots only.
   * - R2-3
     - ``test_adapt_r23`` shows that ``DELAY`` stays after the PA's memory
       changes. It does not show that a new measurement would have given
       another delay.

Code coverage
-------------

``make coverage`` runs the tests of ``make test`` again in a build folder of
its own (``coverage/build``), with every simulation built with Verilator's
line, branch and user coverage (``SIM_COVERAGE=1``). It then merges the data
of the passing tests and scores every RTL file against
``dv/coverage/exclusions.txt``. The goal is 90
percent of lines and 90 percent of branches over the CI tests. Every cover
property of the bound checkers and every cover point of the top-level bench
must be hit, unless the exclusion file lists it with the reason it cannot be
reached. The report is ``coverage/report/report.txt`` in the build folder, and
``coverage/report/holes.txt`` lists every line and branch that no passing
test reached. ``make test`` and CI build without coverage, because the
instrumented builds took over twice as long to compile. A figure named in
``COV_GOAL_KNOWN_MISS`` (``dv/mk/coverage.mk``) that stays under the goal is
reported as a known miss and does not fail the report, and it fails the
report once it reaches the goal, so that the list is kept current. Every
other fault of the data or the exclusions still fails it.

Verilator gives no point to a continuous assignment without ``?:`` or to an
instance, so 4,478 of the 13,435 lines of ``rtl/*.v`` are scored. Code that
only the minimal build, the build without the CFR or the eight-chain build
elaborates is counted only when a test of that build is run.

Last measured coverage
~~~~~~~~~~~~~~~~~~~~~~

The figures below come from an earlier form of the coverage steps, run on
22 of the 93 simulating tests outside ``TESTS_KNOWN_FAIL`` with the
instrumented models compiled at ``-O0``. They are not the figure over the
CI tests that the goal asks for.

=============================== ============ ============
Scope                           Lines        Branches
=============================== ============ ============
All scored RTL, 22 tests        4,437/4,478  2,710/2,749
                                (99.1 %)     (98.6 %)
=============================== ============ ============

Every file not listed here was at 100 percent of both.

======================= ================ ================
File                    Lines            Branches
======================= ================ ================
``fuj_adapt.v``         112/148 (75.7 %) 58/87 (66.7 %)
``fuj_align.v``         161/162          81/82
``fuj_align_peak.v``    134/134          70/71
``fuj_coef_bank.v``     42/44            32/36
``fuj_dpd_top.v``       14/15            13/14
``fuj_regen.v``         88/88            38/39
``fuj_rsqrt.v``         57/57            33/34
``fuj_sched.v``         109/110          70/71
======================= ================ ================

The tests that ran, and passed, are ``test_solver``, the unit tests
``test_unit_align_full``, ``test_unit_align_int``, ``test_unit_capture``,
``test_unit_cfr``, ``test_unit_corr``, ``test_unit_farrow_full``,
``test_unit_farrow_int``, ``test_unit_fwd1``, ``test_unit_fwd3``,
``test_unit_obs``, ``test_unit_regs`` and ``test_unit_sched``, and the
top-level tests ``test_fwd_basic``, ``test_fwd_reset``, ``test_obs_reset``,
``test_regs_map``, ``test_fwd_swap``, ``test_fwd_full_scale``,
``test_fwd_reconfig_pend``, ``test_fwd_flip_cfr`` and ``test_cfr_busy``.

These were not run, because their instrumented builds and runs did not fit
the time on the shared host:

* every other top-level test, with the ``minimal`` and ``nocfr`` builds,
  which were not built;
* every closed-loop test (``test_adapt_*``) and isolation test
  (``test_iso_*``);
* ``test_unit_chain`` and ``test_unit_chain_cfr``;
* ``test_unit_adapt``, whose default run passed and whose minimal run was
  stopped, so that none of its data is merged.

The tests in ``TESTS_KNOWN_FAIL`` were left out, because the data of a
failing test is never merged.

Holes
~~~~~

No hole has a test of its own, and none is excluded. The ``fuj_adapt.v``
holes are the slot outcomes and aborts that only the closed-loop and
isolation tests reach.

.. list-table::
   :header-rows: 1
   :widths: 26 42 32

   * - Line
     - Code not reached
     - Status
   * - ``fuj_sched.v`` 334
     - the correlation phase ends with an outcome other than ``UPDATE``
     - Reachable at the top, where ``fuj_adapt`` passes on a refused
       regeneration. The unit bench never drives it, and no top-level test
       with adaptation was run.
   * - ``fuj_align.v`` 190
     - a replay pass ends short
     - Not analysed. The unit bench's replay never ends early.
   * - ``fuj_align_peak.v`` 104
     - the peak search waits for the shared multiplier
     - Not analysed.
   * - ``fuj_regen.v`` 147
     - the source counter stops at its maximum
     - Not analysed.
   * - ``fuj_rsqrt.v`` 99
     - the rounded product saturates
     - Not analysed.
   * - ``fuj_coef_bank.v`` 138
     - the settle load without the CFR
     - Reachable only in the ``nocfr`` and ``minimal`` builds, which were
       not run.
   * - ``fuj_coef_bank.v`` 154, 181, 193
     - solver writes of coefficient and exponent words
     - Reachable. No test with adaptation was run. Line 193 was not
       analysed further.
   * - ``fuj_dpd_top.v`` 154
     - a reconfiguration of the owner's pair in its slot blocks the
       solver's writes
     - Reachable. The tests that reconfigure an owning chain (for example
       ``test_iso_reconfig``) were not run.

Cover points
~~~~~~~~~~~~

All 24 points of the top-level bench were hit in the nine top-level tests
that ran, and six of the seven cover properties of the checkers. ``c_full`` of
``fuj_async_fifo_chk`` is listed as missed in the exclusion file, because
the read side pops one entry on every ``clk_dp`` edge and ``clk_dp`` runs at
twice ``clk_obs``, so the FIFO never fills at the specified clocks. The
report of this run passes, over its 22 tests only.

Proofs
------

``make formal`` runs the SymbiYosys proofs of the five groups that the
requirements name, at four chains and eight frame slots. Every task must end
in ``PASS``. A task that fails, ends undecided or cannot start (a tool missing
from ``PATH``) fails the target, and the target checks for ``sby``, ``yosys``,
``yosys-abc``, ``yosys-smtbmc``, ``yices-smt2`` and ``bitwuzla`` before it
starts. In ``.ci/run`` it runs beside ``make test`` and the mutants.

The harnesses are in ``dv/formal``. Each ``.sby`` file and each make fragment
(``dv/mk/formal_*.mk``) states what its tasks carry. The scheduler harness
cuts the slot timer to 6 bits and the slot length to 4 to 40 cycles, and
leaves unit answers and register inputs free. The coefficient harness puts
four bank instances on one free solver bus and watches one freely chosen
word, which stands for every word. The FIFO harness follows two marked
writes through resets of either side. All timing numbers in the harnesses
come from ``fuj_dpd_defs.vh`` (``FUJ_FLIP_SETTLE``, ``FUJ_LAT_CFR``), so the
proofs follow the RTL when the pipeline depth changes.

Two groups needed helper assertions before they were decided. They are proved
with the group and read RTL registers by hierarchical name, which only
``read_slang`` resolves, so these two groups are read with ``read_slang``.

* With the CFR, the ``FLIP_PEND`` window runs for 52 beats and abc pdr had
  stopped at frame 55 undecided. The helpers state that the bank's request
  and settle registers equal the reference flip model, that the delayed clear
  is the one the environment counts down, and that a flip cancelled by a
  rollback no longer waits. k-induction then closes at depth 3.
* The retune wait outcome is checked one slot after the wait. The helpers tie
  the slot timer, its end and guard flags and the slot length registers to
  the frame model of the harness, so that every induction trace of 45 steps
  contains a whole slot of at most 40 cycles from its clear cycle. abc pdr
  had run 16 minutes without a result.

Both were checked against a planted fault on copies of the RTL: a settle load
one beat long in ``fuj_coef_bank`` and swapped ``STREAM_GAP`` and
``ORX_TIMEOUT`` codes in ``fuj_sched``. The first fails the settle helper at
step 4 and the second fails the wait outcome at step 29 of the base case. A
bounded run of the first fault without the helpers was stopped at step 42
with no failure, because the longer window only shows after the 52 beats of
the CFR case.

Proof groups in CI
~~~~~~~~~~~~~~~~~~

The times are the wall clock of each task in one ``make -j2 formal`` run
on a shared host, with a load average between 11 and 19 on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 26 22 20 14 18

   * - Requirement
     - Task
     - Engine
     - Depth
     - Time
   * - Exclusive ownership of the observation path and the solver
     - ``sched`` ``own_pdr``
     - abc pdr
     - unbounded
     - 1 min 5 s
   * - Each chain's slot count per frame (strict mode)
     - ``sched`` ``count_bmc``
     - smtbmc yices
     - 45 steps
     - see below
   * - A faulted slot ends exactly at its length
     - ``sched`` ``len_pdr``
     - abc pdr
     - unbounded
     - 1 min 12 s
   * - Retune wait outcome (review cases R3-9, R5-5)
     - ``sched`` ``wait_ind``
     - smtbmc yices, k-induction
     - unbounded, k = 45
     - 5 min
   * - Scheduler reachability
     - ``sched`` ``cover``
     - smtbmc yices, cover
     - 100 steps
     - 7 min 26 s
   * - Atomic commits
     - ``coef`` ``atomic_ind``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 3 min 9 s
   * - Atomic commits, beats in flight
     - ``coef`` ``atomic_pdr``
     - abc pdr
     - unbounded
     - 29 s
   * - Atomic commits with the CFR
     - ``coef`` ``atomic_cfr``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 1 min 19 s
   * - Beats in flight with the CFR
     - ``coef`` ``atomic_cfrctl``
     - abc pdr
     - unbounded
     - 3 min 33 s
   * - Commits reach only the owning chain
     - ``coef`` ``owner_ind``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 1 min 56 s
   * - The same with the CFR
     - ``coef`` ``owner_cfr``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 41 s
   * - Hardware and software writes
     - ``coef`` ``write_ind``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 11 min 16 s
   * - The same with the CFR
     - ``coef`` ``write_cfr``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 3 min 38 s
   * - Reconfiguration clears the pair
     - ``coef`` ``clear_ind``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 2 min 27 s
   * - The same with the CFR
     - ``coef`` ``clear_cfr``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 2
     - 1 min 28 s
   * - FLIP_PEND timing
     - ``coef`` ``pend_ind``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 3
     - 27 s
   * - FLIP_PEND timing with the CFR
     - ``coef`` ``pend_cfr``
     - smtbmc bitwuzla, k-induction
     - unbounded, k = 3
     - 21 s
   * - Async FIFO order, nothing lost or duplicated (2:1 clocks, 4 entries)
     - ``fifo`` ``pdr_ratio2_4``
     - abc pdr
     - unbounded
     - 2 min 53 s
   * - FIFO reachability (free clocks, 4 entries)
     - ``fifo`` ``cover``
     - smtbmc yices, cover
     - 60 steps
     - 2 min 9 s

``make -j2 formal`` passed in 53 min 50 s of wall clock (40 min 38 s of
CPU) in that run, with the unbounded count proof (``count_pdr``, abc pdr)
in place of ``count_bmc``. ``count_pdr`` alone took 34 min 56 s of wall
clock and 1,222 CPU s, half of the proofs, so it now runs in ``make
release-check`` (``formal_sched_long``) and CI runs the bounded task of the
same properties. ``count_bmc`` passed in 108 CPU s on a loaded host. At 45
steps it checks the owner of every slot and the count of every frame that
ends within 45 cycles of reset, which after the 16-cycle first frame is any
table of up to seven entries with slots of 4 cycles, but never a full
eight-entry frame. It was checked against a planted fault on a copy of the
RTL (strict mode picking the slot's chain as the work-conserving mode
does), which fails the owner assertion at step 18.

Long runs outside CI
~~~~~~~~~~~~~~~~~~~~

These add depth or size to groups that CI already decides, and run in ``make
release-check``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Tasks
     - Last result
   * - ``formal_fifo_long``
     - ``pdr_ratio2``: abc pdr, 2:1 clocks, 16 entries, unbounded
     - Passed in 22 min 40 s in its last run.
   * - ``formal_fifo_long``
     - ``bmc_async16``: abc bmc3, free clocks, 16 entries, 40 global steps
     - Stopped in its last run after step 36 without a counterexample, to
       free the host. The last complete run passed.
   * - ``formal_fifo_long``
     - ``pdr_async``: abc pdr, free clocks, 4 entries, unbounded
     - Not run on the current RTL. The last run passed in about 28 minutes.
   * - ``formal_coef_bmc``
     - smtbmc bitwuzla to depth 12 on every property of each coefficient
       group, the direct statement of the atomic group included
     - Not run on the current RTL. A group needs up to 24 minutes.
   * - ``formal_sched_bmc``
     - smtbmc yices to depth 70 (own, len, wait)
     - Not run on the current RTL. The last run passed, when these tasks were
       part of ``formal_sched``.
   * - ``formal_sched_long``
     - ``count_pdr``: abc pdr on the count group, unbounded
     - Passed in 34 min 56 s (1,222 CPU s) on a loaded host, when it was part
       of ``formal_sched``. Not run since.

Properties in the bound checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property is also a concurrent assertion of a bound checker, so
it is checked in every top-level test (``rtl/fuj_dpd_chk.f``), and the
scheduler checker also in ``test_unit_sched``. The helper assertions are not
listed, because they tie a harness model to RTL registers and say nothing at
the ports. When these assertions were added, ``lint-checkers-default``,
``lint-checkers-minimal``, ``test_unit_sched``, ``test_fwd_basic`` and
``test_iso_trace_strict`` were run with them and passed. The other tests were not run
with them, and whether each new assertion's condition is reached in a test
was not measured.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Group
     - Proof property
     - Checker assertion
   * - own
     - Owner chain in range, changed only at a slot clear
     - ``a_owner_range``, ``a_owner_boundary`` (``fuj_sched_chk``)
   * - own
     - Retune, unit start and solver write only with a valid owner, and the
       ORx chain is the owner
     - ``a_orx_owner``
   * - own
     - ORx chain, tune and settle held from the cycle after the clear to the
       slot end
     - ``a_orx_held``
   * - own
     - No start, retune or write in the clear cycle, at most one start per
       cycle
     - ``a_start_quiet_at_clear``, ``a_start_onehot``
   * - own
     - Phase order (retune, capture, alignment, correlation, solve) and the
       solver write window
     - ``a_cap_order``, ``a_al_order``, ``a_ca_order``, ``a_sv_order``,
       ``a_write_window``
   * - own
     - ``orx_retune`` lasts exactly two cycles
     - ``a_retune_two``, ``a_retune_max``
   * - own
     - Swaps and rollbacks only at the slot end and only for the owner, a
       swap only for the owner's sub-band, a rollback only of a provisional
       set
     - ``a_flip_at_end``, ``a_flip_owner``, ``a_swap_owner_sb``,
       ``a_rollback_provisional``
   * - len
     - A slot, faulted or not, ends exactly at its length, never later, with
       the right index, and a frame commit only at a frame end
     - ``a_slot_length``, ``a_slot_not_long``, ``a_slot_index``,
       ``a_frame_commit``
   * - count
     - In strict mode each slot belongs to its entry's chain when that chain
       is ready, and each chain gets its programmed slots in every frame
     - ``a_strict_owner``, ``a_strict_count``
   * - wait
     - A retune wait at its limit ends with ``STREAM_GAP``, ``ORX_TIMEOUT``
       or ``ROLLBACK`` as the edges and the provisional bit say
     - ``a_wait_outcome``
   * - atomic
     - The active set changes only by a flip or a clear, and a flip moves to
       the whole other set at once
     - ``a_active_stable``, ``a_flip_takes_whole_set`` (``fuj_coef_bank_chk``)
   * - atomic
     - A word changes only while its bank is inactive and no flip is
       pending, a beat in flight that names the inactive bank keeps
       ``FLIP_PEND`` high, and a flip comes only while ``FLIP_PEND`` is high
     - ``a_write_scope``, ``a_pending_banks_stable``,
       ``a_in_flight_closed``, ``a_flip_while_pend``
   * - owner
     - A solver write for another chain changes no word, and a word changes
       only by a clear or a write that names it
     - ``a_owner_only``, ``a_write_scope``
   * - write
     - Solver and software writes land on the addressed word of the inactive
       bank, and a solver write never moves a select
     - ``a_hw_write_lands``, ``a_sw_write_lands``, ``a_flip_only_when_due``
   * - clear
     - A reconfiguration zeroes both banks of the pair, keeps the select and,
       without the CFR, cancels a waiting flip
     - ``a_clear_word``, ``a_flip_only_when_due``, ``a_clear_cancels_flip``
   * - pend
     - ``FLIP_PEND`` follows the reference window, the flip comes in the
       cycle after ``b0`` enters, the pair is closed while it is zeroed, and
       a cancelled flip never reaches the select
     - ``a_pend_while_waiting``, ``a_pend_settle``, ``a_pend_idle``,
       ``a_pend_while_reconfig``, ``a_flip_when_due``,
       ``a_flip_only_when_due``, ``a_closed_at_clear``,
       ``a_rollback_cancels``
   * - fifo
     - Each write leaves exactly once and in order, nothing from before a
       reset, within ``DEPTH + 2`` read edges, and no transfer while a side
       is in reset
     - ``a_read_in_order``, ``a_read_all``, ``a_read_in_time``,
       ``a_no_write_closed``, ``a_no_read_closed``
       (``fuj_async_fifo_chk``)

Clock-domain crossings
----------------------

The crossings listed in the interface specification (Observation front
arithmetic, Crossing) are checked for structure, timing and function.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Check
     - Run
     - Fails on
   * - Structure
     - ``make elab`` (``syn/cdc.py`` on every build of the whole block)
     - a register, memory port or output of one clock whose data, enable or
       clear is reached from a register, memory or input of the other clock,
       except at the synchronizers that the script lists, logic ahead of a
       ``fuj_sync``, a raw reset pin reaching anything but a reset
       synchronizer and the ORx control gate, or a listed synchronizer that
       is not found
   * - Timing after synthesis
     - ``make synth``, ``synth-unit-sta``
     - a negative slack, with the clocks in phase and no exception between
       them
   * - Timing after layout
     - ``make pnr-fuj_async_fifo`` and ``make pnr-report``
     - a negative crossing slack at either corner, or a pair of clocks
       without a timed path
   * - Order and loss
     - ``make formal`` (``fifo`` group) and the reset tests
     - see Proof groups in CI and Resets

The script follows each register's inputs back through the combinational
cells of the flattened design to registers, memories and ports. A bitwise
cell is followed bit by bit and any other cell as a whole, so a crossing
may be reported that no single bit has, but none is lost in a cell. A
register clocked by anything but a clock port, a clock used as data and a
cell type the script does not know all fail the check. The ORx control
gate (``orx_out_en``) is the only net the script takes as ``clk_dp`` without
tracing it, because it combines the raw reset pin with a ``clk_dp`` flop.

We checked that the script fails on four copies of ``rtl/`` with one planted
crossing each (deliberate test bugs, never applied to the product). Each
copy was elaborated as in ``elab-minimal`` and ended with exit code 1.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Planted crossing
     - Change
     - Reported
   * - Read side compares the raw write pointer
     - ``af_rd_pop`` compares ``af_rd_gray_q`` with ``af_wr_gray_q``
     - ``af_rd_bin_q``, ``af_rd_gray_q``, ``af_rd_valid_o`` and
       ``af_rd_data_o`` sample ``af_wr_gray_q``
   * - Logic ahead of a synchronizer
     - ``fuj_obs_edge`` synchronizes ``oe_toggle_q ^ rst_obs_n``
     - its ``sy_meta_q`` samples ``oe_toggle_q`` and the ``clk_obs`` reset
       through logic
   * - FIFO word read at the write address
     - ``af_rd_data_o`` reads ``af_mem_q[af_wr_bin_q]``
     - ``af_rd_data_o`` samples ``af_wr_bin_q``
   * - Clear from the other clock
     - ``oe_toggle_dp_q`` of ``fuj_obs_edge`` is cleared by the ``clk_obs``
       reset
     - its clear samples the ``clk_obs`` reset synchronizer

Note that the script does not check that a value synchronized bit by bit is
gray-coded, nor where two separately synchronized signals meet. The second
occurs once, where the FIFO write side combines its view of the read side's
reset with the synchronized read pointer. Both are covered by the FIFO proof
at 2:1 clocks in CI, and the proof with free clocks has not been run on the
current RTL. The script runs on the builds of the whole block only, not on
the units that are elaborated alone. On the default build it took 19 CPU s
and 2.8 GB, and ``make -j2 elab`` passed with it in 646 CPU s (901 s of wall
clock on the shared host). ``make synth`` has timed the whole design with
the clocks in phase (Synthesis and timing, Full-size results), and
``synth-unit-sta`` has not been run since they were put in phase.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate test bugs.
Each row names one line of the RTL, the text replaced there, its
replacement and the run that should catch it. ``dv/mutants/run.sh`` applies
a row to a copy of the tree under ``mutants`` in the build folder, never to
``rtl/``, builds the copy and runs it. A run is a make goal with the
variables that narrow it to one build of a unit bench (``FWD3_BUILDS``,
``UNIT_CHAIN_BUILDS``, ``UNIT_SCHED_BUILDS``, ``UNIT_ADAPT_BUILDS``,
``UNIT_CAPTURE_BUILDS`` and ``UNIT_REGS_BUILDS``). A failed build or a
wall-clock time-out is never counted as a kill. Every run must also pass on
the unchanged tree.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.sh`` lists the candidate lines of the files it is given,
sorts them into control and datapath lines by the signal that the line
assigns or tests, draws lines with ``shuf`` from a seeded stream and picks
one fault per line from a fixed list of operators: ``+`` and ``-`` swapped,
``==`` and ``!=`` swapped, ``&`` to ``|``, ``&&`` to ``||``, ``>=`` to ``>``,
``>`` to ``>=``, ``<`` to ``<=``, an inverted condition, a constant moved by
one, a dropped negation and a bit tied to zero. Rows are only ever added.
With ``MUTANT_CLASS`` set, every row of a draw is of that class, a file that
was drawn before may be drawn again, and a line that already has a row is
never drawn.

* m001 to m030 are the first draw across the units, 15 in each class.
* m031 to m058 were drawn one file at a time, so that every unit with logic
  has a row and every unit of more than about 300 lines has one row of each
  class. This draw added 14 rows of each class. Each row came from one
  call of the form ``MUTANT_CLASS=control dv/mutants/draw.sh 1 "<run>"
  rtl/<file>``, in the order of the rows.
* The adaptation loop (``fuj_solver``, ``fuj_solver_seq``,
  ``fuj_solver_store``, ``fuj_sched``, ``fuj_sched_chain``,
  ``fuj_sched_resid``, ``fuj_adapt``, ``fuj_regs``, ``fuj_regs_chain`` and
  ``fuj_coef_bank``) was left out of the second draw. Its rows all come from
  the first draw, and ``fuj_solver_seq``, ``fuj_solver_store`` and
  ``fuj_adapt`` have none.
* The generated constant tables (``fuj_qwave_rom``, ``fuj_farrow_rom``,
  ``fuj_rsqrt_seed`` and ``fuj_cfr_rsq_rom``), the synchronizers
  ``fuj_sync`` and ``fuj_rst_sync``, which have no candidate line, and the
  include files of constants have no row.

Rows of the second draw
~~~~~~~~~~~~~~~~~~~~~~~

Each row was run once with ``dv/mutants/run.sh --one``, the command that
``make mutant-rows`` runs for every row, under ``taskset -c 2-5`` with two
rows at a time on a shared host. CPU seconds are user and system time from
``/usr/bin/time`` for the copy, its build and its run. Every run below
passed on the unchanged tree first.

===== ======================= ======= ======================================== ========== =====
Row   Unit                    Class   Run                                      Result     CPU s
===== ======================= ======= ======================================== ========== =====
m031  ``fuj_capture``         control ``test_unit_capture`` (``beh``)          killed     86
m032  ``fuj_capture``         data    ``test_unit_capture`` (``beh``)          killed     88
m033  ``fuj_cfr_stage``       control ``test_unit_cfr``                        killed     38
m034  ``fuj_cfr_stage``       data    ``test_unit_cfr``                        killed     36
m035  ``fuj_chain``           control ``test_unit_chain`` (``f1``)             killed     210
m036  ``fuj_chain``           data    ``test_unit_chain`` (``f1``)             killed     265
m037  ``fuj_dpd_top``         control ``test_unit_adapt`` (``default``)        killed     189
m038  ``fuj_dpd_top``         data    ``test_unit_adapt`` (``default``)        killed     241
m039  ``fuj_sched_frame``     control ``test_unit_sched`` (``default``)        killed     73
m040  ``fuj_sched_frame``     data    ``test_unit_sched`` (``default``)        killed     76
m041  ``fuj_regen``           data    ``test_unit_capture`` (``beh``)          killed     102
m042  ``fuj_align``           control ``test_unit_align_full``                 killed     22
m043  ``fuj_align_peak``      data    ``test_unit_align_full``                 killed     23
m044  ``fuj_basis_gen``       control ``test_unit_fwd1``                       killed     51
m045  ``fuj_solver_lzd``      control ``test_solver``                          killed     19
m046  ``fuj_cfr``             control ``test_unit_cfr``                        killed     36
m047  ``fuj_fwd_path``        control ``test_unit_fwd3`` (``f1``)              killed     49
m048  ``fuj_split_mul.vh``    data    ``test_unit_fwd1``                       killed     57
m049  ``fuj_rsqrt_mul``       data    ``test_solver``                          killed     19
m050  ``fuj_obs_edge``        data    ``test_unit_adapt`` (``default``)        killed     194
m051  ``fuj_async_fifo``      control ``test_unit_obs``                        killed     40
m052  ``fuj_nco``             control ``test_unit_capture`` (``beh``)          killed     105
m053  ``fuj_rsqrt``           control ``test_solver``                          survived   19
m054  ``fuj_solver_post``     control ``test_solver``                          killed     20
m055  ``fuj_interp_fir``      data    ``test_unit_fwd3`` (``f1``)              killed     49
m056  ``fuj_region_fir``      data    ``test_unit_obs``                        killed     37
m057  ``fuj_solver_mac``      data    ``test_solver``                          equivalent 18
m058  ``fuj_solver_rnd.vh``    data    ``test_solver``                          killed     18
===== ======================= ======= ======================================== ========== =====

The rows took 2,182 CPU seconds in all. The narrow runs of the first
draw's forward-path, scheduler and chain rows were checked the same way and
killed their rows: m016 (48 CPU s) and m017 (46) with one build of
``test_unit_fwd3``, m019 (80) and m021 (81) with one build of
``test_unit_sched``, and m030 (274) with one build of ``test_unit_chain``.
m018 and m020 are proved equivalent and were not run again.

Survivors
~~~~~~~~~

* m038 drives ``orx_settle`` to all ones while the ORx controls are gated
  off. ``tb_unit_adapt`` did not look at the ORx controls in reset, and now
  checks in every cycle of datapath reset that they are low, as the
  specification states. The row is killed by that check.
* m052 breaks the phase load of the NCO, which only the reference
  regeneration uses. It survived ``test_unit_fwd1`` (69 CPU s), whose bench
  holds the load low, and runs the capture bench instead, which kills it.
* m057 widens a replication whose upper bits the declaration drops. It is
  proved equivalent with eqy by ``dv/mutants/equiv.sh m057``, the script
  that ``make mutants-equiv`` runs, in 202 CPU s.
* m053 starts the count of ``fuj_rsqrt`` at 63 in place of 1, which delays
  every reciprocal square root by two cycles with the same result. The
  sequencer waits for the result, so the solve keeps a constant length below
  2,500 cycles, which is all that the specification fixes. It is waived.
* m058 truncates the solver's internal mantissa rounding in place of
  rounding half up. The change stays far inside the 2^-12 accuracy bound,
  and the specification leaves the internal rounding free, so the checks
  at the solver's ports could not see it. The bound checker
  ``fuj_solver_post_chk`` now compares every mantissa of the post stage with
  its own round-half-up of the 33-bit value, and kills the row.

The verdict on these rows and the five narrowed ones was taken with ``make
mutants MUTANT_ROWS_DONE=1 MUTANT_IDS="m016 m017 m019 m021 m030 m031 ...
m058"`` on the results above. Every baseline passed, 31 rows were killed,
and the two survivors are the proved m057 and the waived m053. The whole
``make mutants`` was not run on the 58-row table.

The copies of the 28 new rows take 2,182 CPU s, on top of the 3,383 CPU s
that the first 30 rows took in the last ``.ci/run``, before the narrowing
above. The rows on ``fuj_dpd_top`` and ``fuj_obs_edge`` (624 CPU s together)
and on ``fuj_chain`` (475) cost most, because their narrowest bench builds
the whole top or the whole chain.

Continuous integration
----------------------

``.ci/run`` installs SciPy and makes ``make ci`` with one job per core, at
most eight (``CI_JOBS`` sets another number). ``make ci`` makes every phase
in one make call, so that all phases draw their jobs from one job server and
the cores stay busy while the long runs of one phase go on.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Phase
     - Runs
     - Starts
   * - ``long-builds``
     - the build of the isolation bench, the longest of ``make test``
     - at once
   * - ``lint-elab``
     - ``make lint elab``
     - at once
   * - ``test``
     - ``make test``
     - after ``long-builds``
   * - ``formal``
     - ``make formal``
     - at once
   * - ``mutant-rows``
     - every row of the mutant table on its own copy
     - at once
   * - ``mutants``
     - the baseline runs on the unchanged tree, then the verdict
     - after ``test`` and ``mutant-rows``
   * - ``mutants-equiv``
     - ``make mutants-equiv``
     - at once

* ``make test`` makes each test a job of its own, which starts as soon as
  its build is done. The closed-loop, isolation and ACLR model tests come
  first. A test whose build fails is reported as not built and is not run.
* A test in ``TESTS_KNOWN_FAIL`` is excused only when it fails at the check
  that its entry names. Its log must hold one make error only, that of its
  own recipe at exit code 1, and every failure line in it (``FAIL``, ``TB
  FAIL``, ``ERROR``, ``MISMATCH``, a Verilator ``%Error`` or ``%Fatal``, a
  Python traceback) must match the entry's ``KNOWN_FAIL_LINE_<test>``. Any
  other failure, a time-out, a failed build or a pass fails the target.
* Each phase leaves its log, exit code and times in ``ci`` in the build
  folder and prints one line (``ci: <phase> passed in <N> s, <M> CPU s``).
  The wall time is counted from the phase's own start, and the CPU time is
  that of every process the phase waited for. ``make ci`` prints every
  phase log when all have ended, and fails when any phase failed or left no
  result.
* The baseline runs of the mutant table run in the build folder of ``make
  test`` and reuse its builds, so the ``mutants`` phase waits for ``test``.
  Every simulation build depends on ``infra/vflags_sim``, which is rewritten
  only when the simulation flags change, so a binary is reused only when the
  same sources were built under the same flags.
* Verilator's run-time library is compiled once for each compiler command
  into ``infra/vlib`` in the build folder and copied into every later build,
  the mutant copies included (``dv/mk/vlib_cache.sh``). A unit bench is
  compiled as one C++ file without precompiled headers. The top-level,
  closed-loop and isolation benches are compiled file by file.
* The closed-loop and isolation benches compile their model code at ``-O2``
  instead of Verilator's ``-Os``, because their runs take minutes. The other
  benches keep ``-Os``, which builds faster.
* Simulations build without coverage (``SIM_COVERAGE=0``). ``make
  coverage`` runs apart from CI.

Measured cost
~~~~~~~~~~~~~

These figures were measured one target at a time with ``/usr/bin/time``
(user and system CPU seconds) on a shared host with a load average between
12 and 25 on eight cores, so CPU seconds are the figure to compare. Wall
times are not given.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Run
     - CPU s
     - Note
   * - ``build-test_fwd_basic`` (default, two chains)
     - 186
     -
   * - ``build-test_fwd_minimal`` (four chains)
     - 128
     -
   * - ``build-test_fwd_nocfr`` (two chains)
     - 131
     -
   * - One top-level run (``test_fwd_basic``, ``test_fwd_minimal``,
       ``test_fwd_gap``)
     - 6 to 12
     - 27 such runs in CI
   * - Closed-loop bench build (``build/adapt``)
     - 237
     -
   * - The 30 closed-loop runs of ``make test``, one at a time
     - 1,305
     - 2 to 30 for most, 52 for ``op2``, 175 and 179 for ``op4`` and
       ``op4_u3``, 212 for ``loop``
   * - Chain bench, one build (``build-test_unit_chain`` builds two)
     - about 240
     - 482 for ``build-test_unit_chain``, 491 for the two CFR builds; a run
       of three seeds takes 3 to 5
   * - ``build-test_unit_regs`` (three builds), ``build-test_unit_adapt``
       (two), ``build-test_unit_sched`` (two), ``build-test_unit_capture``
       (two), ``build-test_unit_fwd3`` (two)
     - 178, 195, 151, 104, 63
     -
   * - The four alignment and Farrow builds
     - 70
     -
   * - Isolation bench build, eight chains
     - 376
     - ``make release-check`` only
   * - Isolation bench build, four chains
     - 197
     - the ``long-builds`` phase
   * - One isolation run, eight chains
     - 104 to 129
     - ``iso_base`` 111, ``clip_c3`` 104, ``trace_strict`` 129
   * - One isolation run, four chains
     - 57 to 125
     - 64 for ``iso_base`` and a fault run, 125 for ``delay_parity``, 26
       runs with the two reference runs
   * - ``count_bmc`` (``formal_sched``)
     - 109
     - replaces ``count_pdr``, 1,222 CPU s on an earlier loaded host
   * - ``elab-default``, ``elab-no_cfr``
     - 90, 95
     - five such elaborations at eight chains in ``make elab``
   * - ``lint-verilator-default``, ``lint-checkers-default``
     - 28, 38
     -

Four chains roughly halve the isolation bench, because the forward paths
and the PA and ORx models of every chain are simulated on every cycle, and
only the adaptation engine is shared.

The table was measured before the unit benches were built as one C++ file
with the cached run-time library and the closed-loop and isolation benches
at ``-O2`` (Continuous integration). Paired runs on two cores of a loaded
host, each pair made minutes apart, gave for that change:

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - Run
     - CPU s before
     - CPU s after
     - Change
   * - The 23 unit bench builds of ``make test``, fresh folder
     - 1,220.7
     - 1,003.6
     - -17.8 %
   * - The 30 mutant rows of CI (``make mutant-rows``)
     - 1,188.1
     - 762.0
     - -35.9 %, same verdicts
   * - Closed-loop bench build, then ``test_adapt_op2``
     - 182.1, 44.8
     - 216.3, 27.1
     - run -40 %
   * - Isolation bench build, then ``test_iso_trace_wc``
     - 189.2, 78.9
     - 200.4, 46.0
     - run -42 %
   * - ``build-test_fwd_basic``, then ``test_fwd_basic`` at ``-O2``
     - 149.3, 5.9
     - 177.5, 4.4
     - not taken

The outputs of the ``-O2`` runs were the same as those of the ``-Os`` runs.
The eight-chain isolation runs of the table were made again at commit
207875b, before this change: the build took 317 CPU s and the runs 4 to 187
CPU s each (Isolation results).

An earlier measurement on a more loaded host found that Verilator wrote each
clocked block of the top as one C++ function of several MB unless split:
gcc had spent over 1,100 CPU seconds on one file of ``build-test_fwd_basic``
when it was stopped, against 641 s for the whole build split at 4,000
statements. The top-level, closed-loop and isolation benches were split
then, and now every simulation build is (``VFLAGS_SPLIT`` in the
``Makefile``). In that measurement the chain bench was not split and took
1,076 CPU s for its two builds, and in this one, unsplit, it left two
C++ files of 6 and 7 MB. Split, its two builds took 482 CPU s here, but
the unsplit build here was stopped unfinished, so the two figures come
from different hosts.

Time of ``.ci/run``
~~~~~~~~~~~~~~~~~~~

``.ci/run`` was run at commit ff697a3 on a clean clone with an empty
``HOME``, confined to two cores (``taskset -c 0,1``, so that ``nproc`` gave
2 and ``make ci`` ran two jobs). For its first four minutes one isolation
simulation ran on another core, and after that nothing else ran on the
host. It passed in 60 min 45 s, inside the limit of 90 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Phase
     - Wall s
     - CPU s
     - Result
   * - ``long-builds``
     - 243
     - 243
     - passed
   * - ``lint-elab``
     - 673
     - 740
     - passed
   * - ``test``
     - 2,683
     - 4,750
     - 109 passed, 6 known failures
   * - ``formal``
     - 461
     - 518
     - 19 of 19 tasks pass
   * - ``mutant-rows``
     - 787
     - 800
     - 26 of 30 rows killed
   * - ``mutants``
     - 33
     - 61
     - baselines pass, 3 survivors proved equivalent and 1 waived
   * - ``mutants-equiv``
     - 112
     - 141
     - 3 of 3 equivalent
   * - whole run
     - 3,645 (60 min 45 s)
     - 7,253 (sum of the phases)
     -

The phases overlap, so their wall times do not add up. The run before the
build changes, at commit 14be23e on two cores of another quiet host, took
103 min 19 s and 12,286 CPU s, of which 8,621 in the test phase and 1,547
in the mutant rows, with 106 tests and 6 known failures. The paired runs
under Measured cost give the part of the difference that comes from the
build changes, and the rest comes from the two hosts, which were not
compared with each other. Eight cores were not timed.

Release check
-------------

``make release-check`` runs what CI cannot hold and is made before a
release. It reports known failures as ``make test`` does, and any other
run that does not pass fails it. A test leaves ``make test`` for
this target only when it is named in ``RELEASE_ONLY`` of its make fragment
with the reason, and other targets join through ``RELEASE_CHECKS``.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Target
     - What it holds
     - Why it is outside CI
   * - ``test_fwd_full``
     - The basic forward script on all eight chains of the default build
       with the CFR, checked bit-exactly by the model
     - The compile alone takes about 25 CPU minutes. CI tests the default
       build at two chains and the register file at eight.
   * - ``test_adapt_stable``
     - Loop stability, 64 updates of chain 0 (known failure)
     - 11 to 27 CPU minutes for one run
   * - ``test_adapt_op1``
     - Review case OP-1, the 16-update loop on L3 and U3 (known failure)
     - About 6 CPU minutes, and ``test_adapt_loop`` measures the same loop
       over all four sub-bands in CI
   * - ``aclr_model_study``
     - Loop gains and every ceiling and loop case of the loop study
     - About 20 minutes on two cores, and it measures no target that CI
       does not
   * - ``formal_fifo_long``, ``formal_coef_bmc``, ``formal_sched_bmc``,
       ``formal_sched_long``
     - The long proof tasks listed under Proofs
     - 20 minutes or more per task. CI keeps a shorter proof of each
       property, ``count_bmc`` for the count group of ``count_pdr``.
   * - ``test_unit_chain_cfr_nofifth``
     - The chain bench with the CFR and without the fifth-order pair, three
       seeds
     - A build of the chain bench takes about 240 CPU s, and this option
       build is otherwise only linted and elaborated. CI runs the chain
       bench without the CFR in both ``FIFTH_EN`` builds and with the CFR
       and the fifth-order pair.
   * - ``test_iso_8chains``
     - Every isolation test on a bench of eight chains, with each fault on
       chains 3 and 6
     - The eight-chain build and its runs take about twice the CPU time of
       the four-chain bench, which CI runs with each fault on chain 3. A
       planted leak between chains failed all five fault runs at four
       chains (Isolation tests).
   * - ``mutants-release``
     - Mutant rows m031 to m058 (deliberate test bugs), each on its
       narrowest run, and the equivalence proof of m057
     - Their copies take 2,182 CPU s, which the two-core budget of CI
       measured before they were drawn does not hold. CI runs rows m001 to
       m030 and their proofs.
   * - ``netlist-test``
     - Word-level netlist of the minimal build at two chains, on the
       top-level bench and from an unknown state in Icarus (Netlist tests)
     - Yosys, Icarus and Verilator builds of about 25 minutes together

