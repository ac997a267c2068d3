Synthesis and timing
====================

The design is synthesized with the stock OpenROAD flow for ASAP7 and timed
with OpenSTA at the slow corner (the SS NLDM libraries) on the synthesized
netlist. There is no placement, so the figures contain no wire delay and no
clock skew, and the reset nets are not timed. The figures show which pipeline
stages are too long and how large each unit is. They do not sign off the
clock.

The clocks are the specification's: ``clk_dp`` at 460.8 MHz (2,170 ps) and
``clk_obs`` at 230.4 MHz (4,340 ps). Only setup is checked, because hold
means little before the clock tree is built.

Bottom-up flow
--------------

The slang front end elaborates every instance as a module of its own, so a
top synthesized in one run holds eight copies of the chain. The top with one
chain and no CFR took about 90 minutes and 2.4 GB in Yosys at commit 7520c4f.
``make synth`` therefore
synthesizes the design bottom up, in one run per block:

* Each block in ``SYNTH_BLOCKS`` (``syn/synth.mk``) is synthesized once, as
  the top of its own run, with every other listed block as a black box. The
  hierarchy below it is kept.
* OpenSTA times the block's netlist with clocks only and writes a timing
  model of it with ``write_timing_model``.
* A block is timed with the models of its parts (``SYNTH_PARTS_<block>``),
  so the chain waits for its four parts, the capture unit for the extractor
  and the top for the chain and the units beside it. The timing run stops
  when a cell of the netlist has no model, because OpenSTA would otherwise
  link it as an empty black box and leave its paths untimed.

The block syntheses do not depend on each other, so ``make -j4 synth`` runs
four of them side by side, and the timing runs follow as their parts are
ready. No run in the table of full-size results needed more than 1.3 GB.

The blocks are the four heavy parts of the chain (``fuj_cfr_stage``,
``fuj_sb_extract``, ``fuj_sb_pd``, ``fuj_interp_comb``), the chain itself,
and the large units at the top (``fuj_regs``, ``fuj_align``,
``fuj_obs_front``, ``fuj_corr_acc``, ``fuj_solver``, ``fuj_capture``).
``fuj_capture`` has the extractor of its regeneration path as a part.

The model is a Liberty cell with the block's ports. We checked its contents
on a small block with input, output and internal registers and one
combinational path. It holds:

* setup and hold checks from every data input to its clock pin,
* clock-to-output arcs, as tables over the output load,
* combinational arcs from input to output,
* the input pin capacitance and the block's area.

Paths inside a block are therefore timed in the block's own run, and paths
through its ports are timed in its parent, where the real driver and load are
seen. The ports of the top get the delays of ``syn/fuj_dpd.sdc``.

Note the following limits of the models:

* The setup and hold values are single numbers, taken at the input slew of
  the block's own run. A slow transition at a block input in the parent is
  not reflected in them.
* Every instance of a block shares one model. The flow writes a black box
  with the parameters of its instance, which OpenSTA cannot read, so they
  are stripped from the parent's netlist. The instances differ only in
  ``CHAIN_ID`` (the chain), which selects the chain number compared in
  ``fuj_coef_bank``, and ``PAIR`` (the extractor), which names the
  instance. The chain is synthesized with ``CHAIN_ID = 0``.
* The flow keeps only modules above 1,000 gate equivalents, which needs an
  area for every black box. A block synthesized in its own run has none at
  that point, so every module is kept.

Running the flow
----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make synth``
     - The full-size design (``N_CHAIN = 8``, ``FRAME_SLOTS = 32``, CFR,
       fifth order and Farrow stage on), bottom up as above. It prints the
       cells and instances of every block, the run time and memory of each
       run, and the worst slack of each run per clock. With ``-j4`` four
       blocks are synthesized at a time.
   * - ``make synth-<block>``
     - One block of ``SYNTH_BLOCKS`` with its parts, and their figures.
   * - ``make synth-unit UNIT=<module>``
     - One unit, flattened, timed against ``syn/unit.sdc`` with one clock on
       the port ``clk``.
   * - ``make synth-unit-sta UNIT=<module>``
     - Times a netlist made by ``synth-unit`` again, with the SRAM macro
       library loaded and with both clocks where the unit has them.

``make synth`` reruns a block when a source in the file list, its
configuration or an SDC file changes. Each run writes its netlist, model and
timing summary to ``synth/out`` in the build folder.

The summary script (``syn/report.py``) fails when a report, a log or a
section of it is missing, when a line is not recognized, when a black box is
not one of the block's parts, or when a clock has no timed path in any run.
It returns 3 for a negative slack and 1 or 2 for any other failure.

Note that ``synth-unit`` finds no clock in a unit without a port named
``clk`` (``fuj_obs_front``) and treats the SRAM macros of ``fuj_capture`` as
black boxes. Its timing report for these two units therefore leaves paths
untimed while it shows no failure, and their figures come from
``synth-unit-sta``. A unit's inputs get 110 ps of input delay and its
outputs 30 ps there, because every unit port is driven or captured by a
register of a neighbouring unit.

Timing exceptions
-----------------

* There is no exception between the clocks. ``clk_obs`` is created in
  phase with ``clk_dp`` at twice its period, as the two clocks arrive from
  one synthesizer, so every crossing listed in the interface specification
  (Observation front arithmetic, Crossing) is timed at its edge relation.
  The same holds in the block SDC of ``make synth`` and the unit SDC of
  ``synth-unit-sta``.
* Paths from the reset inputs and to every asynchronous clear are false
  paths, because reset nets are buffered only at placement.
* At the top, the ports get 20 % of the period as maximum and 5 % as minimum
  delay.

There are no multicycle paths and no other exceptions.

Full-size results
-----------------

The full-size design (eight chains, 32 frame entries, every option) was
synthesized block by block and timed with ``make -j3 synth`` on commit
e4bbdff. The run took 95 minutes
on three cores of a shared machine. The alignment and the adaptation unit, which
is part of the top's own logic, changed after that commit (a slot takes its
settings in its first cycle, and the alignment stores its delay one cycle
later), and neither the alignment nor the top was synthesized again. The slack of a block comes from its own
timing step. The chain is timed with the models of its four parts, and the
top with the models of its seven blocks, so every path through a block port
is timed.

.. list-table::
   :header-rows: 1
   :widths: 18 8 13 14 14 13 20

   * - Block
     - Instances
     - Cells (own)
     - Cells with parts
     - Synthesis (min, GB)
     - Timing (min, GB)
     - Worst ``clk_dp`` slack (ps)
   * - ``fuj_cfr_stage``
     - 16
     - 288,936
     - 288,936
     - 26.9, 1.1
     - 1.1, 1.1
     - +290.9
   * - ``fuj_sb_extract``
     - 17
     - 308,703
     - 308,703
     - 24.2, 1.2
     - 1.5, 1.2
     - +447.8
   * - ``fuj_sb_pd``
     - 16
     - 101,541
     - 101,541
     - 10.7, 0.4
     - 2.7, 0.5
     - +464.3
   * - ``fuj_interp_comb``
     - 8
     - 342,287
     - 342,287
     - 28.4, 0.9
     - 4.7, 1.5
     - +690.0
   * - ``fuj_chain``
     - 8
     - 105,333
     - 1,845,980
     - 5.2, 0.3
     - 15.2, 0.6
     - +458.4
   * - ``fuj_capture``
     - 1
     - 744,124
     - 1,052,827
     - 58.0, 2.2
     - 2.0, 2.6
     - +361.0
   * - ``fuj_regs``
     - 1
     - 384,859
     - 384,859
     - 17.6, 0.8
     - 3.4, 2.0
     - +1,069.1
   * - ``fuj_align``
     - 1
     - 117,985
     - 117,985
     - 9.3, 0.4
     - 0.4, 0.5
     - +823.8
   * - ``fuj_obs_front``
     - 1
     - 266,388
     - 266,388
     - 21.1, 0.9
     - 0.7, 1.0
     - +415.6 (``clk_obs`` +1,998.7)
   * - ``fuj_corr_acc``
     - 1
     - 192,385
     - 192,385
     - 13.6, 0.7
     - 0.6, 0.8
     - +583.6
   * - ``fuj_solver``
     - 1
     - 111,699
     - 111,699
     - 5.5, 0.4
     - 0.3, 0.5
     - +793.0
   * - ``fuj_dpd_top``
     - 1
     - 172,674
     - 17,066,657
     - 7.8, 0.6
     - 0.6, 1.2
     - +8.4 (``clk_obs`` +3,210.1)

"Cells (own)" counts the standard cells of the block's run without its
black-box parts, and "Cells with parts" adds every instance of its parts,
so the top's figure is the whole design. Each row is printed by ``make
synth-<block>`` and the whole table by ``make synth``. Run times are wall
clock on a machine shared with other jobs.

No path fails. The worst paths are:

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Block
     - Start and end
     - Slack (ps)
   * - ``fuj_dpd_top``
     - ``u_regs`` (the forward settings) through ``ch_flip_pend_o`` of a
       chain and ``rg_quar_release_o`` of the register file to
       ``u_sched/sq_state_q``
     - +8.4
   * - ``fuj_dpd_top`` (``clk_obs``)
     - input ``s_axis_orx_tvalid`` to the observation front
     - +3,210.1
   * - ``fuj_chain``
     - ``u_fwd_path/g_pair[0].u_pd`` to ``u_fwd_path/u_interp_comb``
     - +458.4
   * - ``fuj_cfr_stage``
     - ``g_prod[2].g_smp[1].lo_s15`` to ``c_s16`` of the same product
     - +290.9
   * - ``fuj_capture``
     - ``cp_rtap_q`` to a group register of the regeneration's region filter
     - +361.0
   * - ``fuj_regs``
     - ``ap_off_q`` to ``g_chain[0].u_chain/rtap_q``
     - +1,069.1
   * - ``fuj_interp_comb``
     - ``g_pair[0].hist_u_q`` to ``g_pair[0].u_fir_u/g_out[3].g_win[1].hi_s1``
     - +690.0
   * - ``fuj_obs_front`` (``clk_obs``)
     - ``u_fifo/af_rd_bin_q`` to the first flop of its pointer synchronizer
     - +1,998.7

The worst path of the top crosses three blocks in one cycle: a settings
bit of the register file reaches the pending-flip output of a chain, which
the register file turns into the quarantine-release request, and the
scheduler's slot state takes it. It meets the clock by 8.4 ps without
placement or wires, so it is likely to fail after layout. A register on the
pending-flip output of the chain or on the release request fixes it and has
not been made. The chain's figure of 1,845,980 cells and the top's of
17,066,657 are far past what ``make pnr`` can take whole, which is why the
layout runs unit by unit.

The path that gates the stored-delay write, ``slot_live`` from the
scheduler to ``al_live_i`` of the alignment, meets the clock by +520.1 ps
for setup and +346.3 ps for hold in the top netlist of this run (read with
``report_checks`` into that pin, from the outputs of ``make synth``).

Timing fixes at the top
-----------------------

Two groups of top-level paths are built the way they are for timing:

* The synchronized datapath reset (``u_rst_sync_dp``) is one unbuffered net
  before placement with the load of every clear of the domain, so it reaches
  only asynchronous clears. The top gates the ORx controls with a registered
  run flag (``orx_run_q``, cleared by the reset and set one cycle after it),
  and the Farrow ready has no reset term. Used as data, the reset net
  showed about -1,185,000 ps.
* The scheduler's owner choice would start at the slot counter or the slot
  length, form the guard point by an add and a compare (800 ps), select the
  slot outcome in ``fuj_sched`` and, in every ``fuj_sched_chain``, the
  quarantine decision and the chain's readiness, then filter the 32 frame
  entries and pick the next owner (970 ps). With the hierarchy kept this
  logic is not optimized across the module boundaries. ``fuj_sched_frame``
  therefore forms the slot end and the guard point one cycle ahead as
  registered flags, and registers during the slot the order of the chains'
  first entries in the frame, so that the readiness only enters an
  eight-way pick in the last cycle.

Unit runs
---------

The figures below were measured on commit 7520c4f with ``synth-unit`` and
``synth-unit-sta``, before the bottom-up flow existed, and each needs
``make synth-unit`` with the same ``UNIT`` first. No path failed in any of
these runs.

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 16 28

   * - Module
     - Build
     - Cells
     - Worst slack (ps)
     - Make target
   * - ``fuj_regs``
     - ``N_CHAIN = 8``
     - 176,060
     - +1,388.4
     - ``make synth-unit-sta UNIT=fuj_regs``
   * - ``fuj_coef_bank``
     - ``FIFTH_EN = 1``
     - 22,740
     - +1,598.6
     - ``make synth-unit-sta UNIT=fuj_coef_bank``
   * - ``fuj_solver``
     - all sub-modules
     - 110,084
     - +763.3
     - ``make synth-unit-sta UNIT=fuj_solver``
   * - ``fuj_corr_acc``
     -
     - 192,385
     - +583.6
     - ``make synth-unit-sta UNIT=fuj_corr_acc``
   * - ``fuj_obs_front``
     - two clocks
     - 146,642
     - +569.9 (``clk_dp``), +3,882.1 (``clk_obs``)
     - ``make synth-unit-sta UNIT=fuj_obs_front``
   * - ``fuj_capture``
     - SRAMs as fakeram7_2048x39 tiles
     - 568,748 (6 macros)
     - +274.4
     - ``make synth-unit-sta UNIT=fuj_capture``
   * - ``fuj_sched``
     - ``N_CHAIN = 8``, ``FRAME_SLOTS = 32``
     - 30,338
     - +400.1
     - ``make synth-unit-sta UNIT=fuj_sched``

At the same commit the top with one chain and no CFR (``CFR_EN = 0``) had
876,855 cells and a worst ``clk_dp`` slack of +362.6 ps. Its worst path ran
from the upper-band output register of the first pair's extractor
(``xt_y_upper_o``) into a first product stage of that pair's predistorter.
About 650 ps of it was a chain of thirteen buffers that synthesis puts on
this high-fanout net, where placement would build a sized tree.

With the clocks in phase, ``fuj_obs_front`` was synthesized and timed again
on commit 5b69853 (262,158 cells) with ``make synth-unit-sta
UNIT=fuj_obs_front``. No path failed. The worst slack was +473.0 ps on
``clk_dp`` and +2,005.7 ps on ``clk_obs``, whose worst path is now a
crossing, from the read pointer to the first flop of its synchronizer. In
this netlist every synchronizer is fed
by one flop through one inverter, because the library's flops have only an
inverted output. The top bit of each gray pointer is taken from the binary
pointer's top bit, which has the same value.

Units above 40,000 cells
------------------------

These units must go through layout at reduced sizes or unit by unit. The
counts are those of the full-size results above.

* ``fuj_chain``, 105,333 own cells (coefficient banks, basis generator and
  forward-path glue), 1,845,980 with its parts
* ``fuj_capture`` (744,124 own cells including 6 macros, 1,052,827 with its
  extractor)
* ``fuj_regs`` at eight chains with the CFR on (384,859)
* ``fuj_interp_comb`` (342,287, one per chain)
* ``fuj_sb_extract`` (308,703 each, two per chain and one in the capture
  unit)
* ``fuj_cfr_stage`` (288,936 each, two per chain)
* ``fuj_obs_front`` (266,388)
* ``fuj_corr_acc`` (192,385)
* ``fuj_align`` (117,985)
* ``fuj_solver`` (111,699)
* ``fuj_sb_pd`` (101,541 each, two per chain)

Below the limit are the basis generator (36,040 in the chain run), each
``fuj_interp_fir`` (32,906), ``fuj_sched`` (30,338) and ``fuj_coef_bank``
(23,476 in the chain run).

Layout
------

``make pnr`` takes the design through the stock OpenROAD flow for ASAP7,
from synthesis to the routed and extracted layout. One configuration
(``syn/pnr_config.mk``) and one SDC (``syn/pnr.sdc``) serve every run. A
run lays out one unit, and make variables choose the unit, its parameters,
its clocks and, where the pins or the router need more room, its
utilization, placement density and cell padding:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Meaning
   * - ``PNR_UNITS``
     - Units laid out, one run each. The default list is in ``syn/pnr.mk``.
   * - ``PNR_PARAMS_<unit>``
     - Parameters of the unit's top, as ``NAME=VALUE`` pairs.
   * - ``PNR_CLOCKS_<unit>``
     - Clock and port pairs (default ``clk_dp:clk``).
   * - ``PNR_OBS_PORTS_<unit>``
     - Port patterns timed against ``clk_obs``. Every other port is timed
       against the first clock.
   * - ``PNR_UTIL_<unit>``
     - Core utilization in percent (default 40).
   * - ``PNR_DENSITY_<unit>``
     - Target density of global placement (default 0.55).
   * - ``PNR_PAD_<unit>``
     - Free sites on each side of every cell in detailed placement
       (default 0).
   * - ``PNR_CORES``
     - Threads of each run (default 3).

``make pnr`` runs the list in order and then ``make pnr-report``.
``make pnr-fuj_sched`` runs one unit, and ``make pnr PNR_UNITS=fuj_sched``
runs one unit and its report. Each run works in ``pnr/<unit>`` of the build
folder. None of this is part of CI.

Constraints
~~~~~~~~~~~

The clocks are the specification's, ``clk_dp`` at 2,170 ps and ``clk_obs``
at 4,340 ps. Every port except a clock gets a maximum delay of 20 % and a
minimum delay of 5 % of the period of its domain, on inputs and outputs
alike, because a unit port is driven or sampled by a register of a
neighbouring unit. The reset inputs are timed like data, so recovery and
removal at the asynchronous clears are checked after the reset nets are
buffered. There is no timing exception.

In a unit with both clocks (``fuj_async_fifo``) the clocks are created in
phase, ``clk_obs`` at twice the period of ``clk_dp``, so every crossing is
timed at its edge relation. Setup then has one ``clk_dp`` period, also on the
path from a FIFO word to the read register, and hold is checked on the
common edge. The corner script writes the worst setup and hold slack of the
paths from each clock to each other one at both corners, and ``make
pnr-report`` fails when the clock list is not the unit's, when a pair of
clocks has no timed path or when a slack is negative.

Note that the port delays are measured from an ideal clock, while the
registers inside the unit see the propagated clock. An input that goes
straight to a register therefore fails hold by about the clock insertion
delay until the flow buffers it. In the scheduler run the clock tree step
inserted 1,115 hold buffers (worst hold before repair -107 ps, at
``u_frame.sf_table_q``). At the top the launching register of a neighbour
has a similar insertion delay, so these buffers are pessimistic and cost
area only.

Both corners are timed on the parasitics extracted from the final layout,
with the platform's one extraction model. The slow corner (WC) uses the SS
libraries and the fast corner (BC) the FF libraries.

Partition
~~~~~~~~~

The whole design is far above 40,000 cells (see the full-size results
above), so the layout is taken unit by unit at two chains, and a unit too
large to route here alone is laid out by its parts. We aimed at runs of at
most 20,000 to 30,000 cells, because about 20,000 cells take up to 40
minutes on eight cores and 60,000 take 18 GB.

* ``fuj_sched`` is laid out whole at ``N_CHAIN = 2``. Its 5,302 pins do not
  fit the perimeter of a die at 40 % utilization, so it is placed at 11 %.
* ``fuj_solver_post``, ``fuj_align_lane``, ``fuj_align_peak``,
  ``fuj_rsqrt`` and ``fuj_nco`` are placed at 30 % utilization and a
  density of 0.45, with one free site on each side of every cell. In the
  first routing pass of every run that finished at the defaults, most
  violations were end-of-line and spacing violations on M1 and M2 (in ``fuj_cfr_gain``, 405 of 859 were
  M2 end-of-line keep-out), while global routing used at most 35 % of any
  layer and had no overflow. The first ``fuj_solver_post`` run
  showed the same pattern (495 of its 1,298 first-pass violations were M2
  end-of-line keep-out) and needed four to five minutes per pass, so the
  spread is meant to give the pins room and cut the number of passes.
  The first ``fuj_nco`` run had 3,582 M2 end-of-line keep-out violations
  of 8,943 in its first pass, with global routing at 49 % of M2.
* ``fuj_sync`` and ``fuj_rst_sync`` are laid out inside ``fuj_async_fifo``,
  which holds both reset synchronizers and the synchronizers of its pointers
  and flags. A die for one of them alone is too small for detailed
  placement.
* ``fuj_solver`` (111,699 cells) is laid out by its parts ``fuj_solver_seq``,
  ``fuj_solver_store``, ``fuj_solver_post`` (with ``fuj_solver_lzd``),
  ``fuj_solver_mac`` and ``fuj_rsqrt``. The solver's own glue logic is in
  no run.
  Two of these parts are above the aim on their own. The flow's synthesis
  gives 48,752 cells for ``fuj_solver_store``, whose 92 words of 74 bits
  are flops with two read ports, and 38,630 for ``fuj_solver_mac``.
* ``fuj_align`` is laid out by its parts ``fuj_align_lane``,
  ``fuj_align_mul`` (with the tag width of its instance, ``TAG_W = 50``)
  and ``fuj_align_peak``.
* ``fuj_cfr_stage`` takes its number of pulse allocators from the
  parameter ``NALLOC`` (default 16, the specification's count). A smaller
  value exists only to size a layout run. The allocators that remain keep
  their beats modulo 16, and the peaks of the other beats are not
  cancelled. The sum tree then has fewer terms, so the timing of a reduced
  run does not cover the full tree. The list holds the stage at
  ``NALLOC = 1``, last. ``fuj_cfr_gain`` is laid out alone.
* ``fuj_corr_acc`` and ``fuj_sb_pd`` have no parameter that sizes them and
  no part to lay out alone. Their lane and coefficient counts fix the
  schedule of the products, so they still need an RTL change before they
  can be laid out.
* ``fuj_basis_gen`` (36,040 cells in the chain run) is above that aim and
  has no parameter or part to reduce it. It is laid out whole, after the
  smaller units.
* The extractor, the interpolator, the region filter, the observation
  front, the capture and regeneration path and the register file are not
  laid out in this round.

Reading the reports
~~~~~~~~~~~~~~~~~~~

At the end of the flow's final report, ``syn/pnr_corners.tcl`` (the flow's
post-report hook) writes the worst setup and hold slack at each corner, the
standard cells and macros placed, and the unrouted signal nets, which are
nets of two or more pins without a wire. ``syn/pnr_report.py`` reads that
file, the router's violation report, the synthesis statistics and the time
and peak memory at the end of every step log of each run in ``PNR_UNITS``.
It prints one row per run and fails when a run has no final report, when a
file, a corner or a count is missing or given twice, when a line is not
recognized, when the violation report and the router's last pass give
different counts, or when a slack is negative (a slack printed as -0.0
included), a net is unrouted or the router left a violation. For a run
without a final report it names the last step reached and the violations
after the last routing pass. We checked that it fails on copies of the
``fuj_cfr_gain`` reports with a negative setup slack, a hold slack of
-0.0, a slack of ``none``, an extra line, a repeated line, a missing
corner, two unrouted nets, a violation added to the report alone and to
both report and log, a line of text in the violation report, a missing
step time, and a missing corner file, violation report or synthesis
statistics file. The violation pattern follows the format written by the
router's source, but it has not been checked against a real report that
is not empty, because every finished run here ended with none.

The corner file also lists the run's clocks and, for every ordered pair of
them, the worst setup and hold slack at each corner. The reader fails when
the clock list is missing or is not the unit's (from ``PNR_CLOCKS``), when a
pair, check or corner is missing or has no timed path, or when a crossing
slack is negative. We checked this on copies of the ``fuj_async_fifo``
corner file without the clock list, with one clock only, without one hold
line, with a slack of ``none`` and with a hold slack of -3.0. A corner file
written before the crossing section existed has no clock list, so the
single-clock runs in the table below fail the reader until they are run
again.

Results
~~~~~~~

Every run below was started with ``make pnr-<unit>`` on a machine shared
with other jobs, and the figures come from ``make pnr-report``. The commit
is that of the RTL the run read. Cells are the standard cells placed,
without tap and filler cells, and the time is the sum of the flow's step
times. "Spread" marks the utilization, density and padding given under
Partition.

.. list-table::
   :header-rows: 1
   :widths: 14 10 8 8 8 9 8 9 8 5 7 6

   * - Unit
     - Parameters
     - Commit
     - Cells after synthesis
     - Cells
     - WNS WC (ps)
     - WHS WC (ps)
     - WNS BC (ps)
     - WHS BC (ps)
     - DRC
     - Unrouted
     - Time (min)
   * - ``fuj_async_fifo``
     - defaults (``DATA_W = 37``, ``ADDR_W = 4``)
     - 5b69853
     - 3,569
     - 3,541
     - +1,195.3
     - +13.2
     - +1,332.8
     - +5.4
     - 0
     - 0
     - 21
   * - ``fuj_cfr_gain``
     - defaults
     - d19255a
     - 3,519
     - 3,462
     - +513.0
     - +45.9
     - +1,187.9
     - +37.5
     - 0
     - 0
     - 51
   * - ``fuj_solver_seq``
     - defaults
     - d19255a
     - 1,265
     - 1,355
     - +1,281.2
     - +27.9
     - +1,526.4
     - +40.0
     - 0
     - 0
     - 47
   * - ``fuj_solver_post``
     - defaults, spread
     - b233baf
     - 3,852
     - 4,335
     - +806.3
     - +12.9
     - +1,073.3
     - +27.4
     - 0
     - 0
     - 53
   * - ``fuj_align_lane``
     - defaults, spread
     - b233baf
     - 5,982
     - 6,039
     - +720.9
     - +26.0
     - +1,275.9
     - +33.5
     - 0
     - 0
     - 53
   * - ``fuj_align_peak``
     - defaults, spread
     - b233baf
     - 6,859
     - 6,844
     - +1,122.5
     - +24.6
     - +1,301.9
     - +38.9
     - 0
     - 0
     - 41
   * - ``fuj_rsqrt``
     - defaults, spread
     - b233baf
     - 7,975
     - 7,835
     - +684.3
     - +28.4
     - +1,505.6
     - +29.5
     - 0
     - 0
     - 35
   * - ``fuj_sched``
     - ``N_CHAIN = 2``, utilization 11 %
     - 6dbac58
     - 14,959
     - 21,071
     - +64.9
     - +81.0
     - +725.2
     - +36.1
     - 0
     - 0
     - 75
   * - ``fuj_align_mul``
     - ``TAG_W = 50``
     - 207875b
     - 4,516
     - 4,951
     - +1,198.0
     - +13.7
     - +1,493.1
     - +30.2
     - 0
     - 0
     - 8
   * - ``fuj_nco``
     - defaults, spread
     - 207875b
     - 11,996
     - 11,374
     - +13.5
     - +41.7
     - +675.9
     - +38.3
     - 0
     - 0
     - 43

The ``fuj_async_fifo`` run is the first with its clocks in phase and every
crossing timed. It took 2.5 GB at four threads, of which 15 minutes were
detailed routing (four passes, 851, 78, 35 and no violations). The corner
file that ``make pnr-fuj_async_fifo`` writes gives these worst slacks (ps)
of the paths between the clocks:

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 18 18

   * - From, to
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``clk_obs`` to ``clk_dp``
     - +1,360.7
     - +105.4
     - +1,332.8
     - +48.4
   * - ``clk_dp`` to ``clk_obs``
     - +1,803.1
     - +13.2
     - +1,771.0
     - +5.4

The worst hold slack of the whole run is that of a crossing, from the read
side to the write side at BC. The
``fuj_cfr_gain`` run took 2.2 GB at three threads, of which 42 minutes were
detailed routing (four passes, 859, 112, 72 and no violations). The
``fuj_solver_seq`` run took 1.6 GB at three threads, of which 21 minutes
were detailed routing (four passes, 470, 54, 38 and no violations).

The ``fuj_solver_post`` and ``fuj_align_lane`` runs were made side by side
at three threads each, with the host at a load of 13 to 18. Detailed
routing took 45 minutes for ``fuj_solver_post`` (four passes, 1,232, 91,
35 and no violations, 2.5 GB peak) and 42 minutes for ``fuj_align_lane``
(four passes, 952, 61, 18 and no violations, 2.7 GB peak). The clock tree
step of ``fuj_solver_post`` inserted 343 hold buffers and the global
routing step 11 more, and its worst hold slack after global routing was
+1.1 ps, which ended at +12.9 ps (WC) and +27.4 ps (BC) on the extracted
layout.

The ``fuj_align_peak`` and ``fuj_rsqrt`` runs followed, also side by side,
with the host at a load of 10 to 15. Detailed routing took 32 minutes for
``fuj_align_peak`` (four passes, 2,049, 354, 245 and no violations,
3.4 GB peak) and 27 minutes for ``fuj_rsqrt`` (six passes, 1,233, 93, 38,
1, 1 and no violations, 3.4 GB peak). Neither unit has a run at the
default spread to compare with.

The ``fuj_sched`` run took 7.5 GB at two threads. At 25 % and 13 %
utilization its pin placement failed, because the die edge held fewer
positions than the 5,302 pins.

The ``fuj_align_mul`` run was made alone at two threads, with the host at
a load of about 9. It took 2.1 GB, of which 5 minutes were detailed routing
(four passes, 839, 52, 30 and no violations). The clock tree step inserted
216 hold buffers and the global routing step 2 more.

``fuj_nco`` is its second run on this commit, also alone at two threads
with the host at a load of 4 to 11. The first, at the default spread, was
stopped in the fourth routing pass after passes of 8,943, 2,851 and 2,296
violations of about ten minutes each, the largest group of them M2
end-of-line keep-out, because at that pace it could not finish in the time we had.
With the spread the passes gave 7,075, 1,942, 1,755, 62, 2, 2 and no
violations in 37 minutes (4.5 GB peak). The worst setup path at WC runs
through the unit from ``nc_freq_i`` to ``nc_c_mag_o``, because the phase
of sample 1 is formed from ``nc_freq_i`` and looked up in the table with
no register in between. That path has only the 60 % of the period that
the two port budgets leave.

``fuj_solver_post`` is its second run. The first, at the default spread,
was stopped by the host in the third routing pass, at 80 % of that pass
with 98 violations after passes of 1,298 and 144. Its log shows the router
converging, and the stop came from outside the flow. We still gave the
second run the spread described under Partition, because the first pass
was dominated by M2 end-of-line keep-out as in every other run. The spread
made little difference to that first pass (1,232 violations against
1,298, of which 519 were M2 end-of-line keep-out). The second pass ended
with 91 violations against 144, but one pair of runs on a shared host
cannot separate the effect of the spread from that of the load.

The units that have no finished layout, with their size where we have it:

.. list-table::
   :header-rows: 1
   :widths: 24 20 12 44

   * - Unit
     - Parameters
     - Cells after synthesis
     - State
   * - ``fuj_farrow``
     - ``FARROW_EN = 1``
     - 14,077
     - Synthesized only.
   * - ``fuj_cfr_stage``
     - ``NALLOC = 1``
     - 40,567
     - Synthesized only. Even at one allocator the stage is above the
       size that routes here in one round.
   * - ``fuj_solver_mac``
     - defaults
     - 38,630 (commit 207875b)
     - Not laid out. A run on commit 207875b was stopped in global
       placement, because at this size and two threads it could not finish
       in the time we had.
   * - ``fuj_solver_store``
     - defaults
     - 48,752 (commit 207875b)
     - Synthesized only.
   * - ``fuj_coef_bank``, ``fuj_basis_gen``
     - as in ``syn/pnr.mk``
     -
     - Not run.

"Cells after synthesis" is the count of the flow's synthesis step in the
run folder of ``make pnr-<unit>``. For the units that were synthesized only,
that step was run alone with the same variables. Detailed routing took 5
to 71 minutes for 1,300 to 11,400 cells on this shared machine, so only the
smaller units could finish in one round. The units outside ``PNR_UNITS``
(the extractor, the interpolator, the region filter, the observation
front, the capture and regeneration path and the register file) have not
been laid out and have no sizing parameter.
