Fujisawa-DPD interface specification
====================================

Fujisawa-DPD sits between eight baseband chains and their DACs. Each chain's
signal passes through crest-factor reduction (CFR) and a fixed delay, and a
correction computed at the quarter rate is added in four adjacent sub-bands:
the lower and upper third-order regions (L3, U3) and the lower and upper
fifth-order regions (L5, U5). A shared adaptation engine owns the observation
receiver (ORx) for one slot at a time and updates one sub-band of one chain
per slot.

This note states what is seen at the ports and registers, closely enough to
build a bit-exact model of the forward path and to verify the block from its
ports. Names of widths and codes are those of ``rtl/fuj_dpd_defs.vh`` and
``rtl/fuj_regmap.vh``.

Parameters and builds
---------------------

=============== ======= ====================================================
Parameter       Default Meaning
=============== ======= ====================================================
``N_CHAIN``     8       chains, 1 to 8 (2 for the layout run, 4 in proofs)
``FRAME_SLOTS`` 32      frame table entries (8 in proofs)
``CFR_EN``      1       both CFR stages
``FIFTH_EN``    1       fifth-order pair (L5, U5)
``FARROW_EN``   1       fractional-delay stage of the alignment
=============== ======= ====================================================

The default build has every unit and option. The
minimal build sets ``CFR_EN``, ``FIFTH_EN`` and ``FARROW_EN`` to 0.

Clocks and resets
-----------------

============ ========= ==================================================
Clock        Frequency Contents
============ ========= ==================================================
``clk_dp``   460.8 MHz forward paths, adaptation engine, scheduler, APB
``clk_obs``  230.4 MHz write side of the observation FIFO
============ ========= ==================================================

Both clocks come from one synthesizer at exactly 2:1, and every rising
``clk_obs`` edge falls on a rising ``clk_dp`` edge. They must reach the block
in that phase, with their trees balanced as for one clock, because every path
between the two domains is timed at this edge relation: one ``clk_dp`` period
for setup and the common edge for hold. The fixed pop latency of the
observation FIFO and the scheduler's marker of ``clk_obs`` edges hold only in
this phase. The crossings are built with synchronizers, except the edge
marker, as listed under Crossing.

``rst_dp_n`` and ``rst_obs_n`` are active low, asserted asynchronously and
released through a reset synchronizer, so the logic leaves reset two edges of
its own clock after the pin rises.

* While ``clk_dp`` logic is in reset, ``s_axis_tready`` is low on every chain,
  ``m_axis_tvalid`` is low, ``pready`` is low (an APB access waits), ``irq``
  is low and the ORx control outputs are low.
* A datapath reset clears every register, setting and coefficient of the block
  except the FIFO write side.
* While either domain is in reset, or for the flush that follows, the
  observation FIFO is held empty on both sides and ``s_axis_orx_tready`` is
  low. Each side sees the other side's reset through a synchronizer. An
  observation reset during a slot ends that slot with ``ORX_LOST``. The
  datapath side sees the reset up to four cycles after ``rst_obs_n`` falls,
  so a reset that starts in the last four cycles of a slot ends the next
  owned slot instead, in its second cycle, if it is still seen there.
* The synchronized datapath reset is released on the second ``clk_dp`` edge
  after ``rst_dp_n`` rises, and ``s_axis_tready`` rises on the next edge.
  The first cycle after that release is an ordinary cycle: a beat offered
  then is accepted when ``s_axis_tready`` is high, and an APB access started
  then completes normally. A write already waiting through the reset
  completes one cycle after the release, and a read three cycles after it,
  because its two wait states run from the cycle after the release.

Top-level ports
---------------

Per-chain streams are flattened, chain ``c`` in bits ``[64c+63:64c]`` of the
data vectors and bit ``c`` of the valid and ready vectors.

======================= ====== =========== ==========================================
Port                    Dir    Width       Notes
======================= ====== =========== ==========================================
``clk_dp``              in     1
``rst_dp_n``            in     1           asynchronous assert, active low
``clk_obs``             in     1
``rst_obs_n``           in     1           asynchronous assert, active low
``s_axis_tvalid``       in     N_CHAIN     chain input, ``clk_dp``
``s_axis_tready``       out    N_CHAIN     registered
``s_axis_tdata``        in     64 N_CHAIN  two samples per beat
``m_axis_tvalid``       out    N_CHAIN     chain output, ``clk_dp``
``m_axis_tready``       in     N_CHAIN
``m_axis_tdata``        out    64 N_CHAIN  two samples per beat
``s_axis_orx_tvalid``   in     1           observation, ``clk_obs``
``s_axis_orx_tready``   out    1           low only in reset and flush
``s_axis_orx_tdata``    in     32          one sample, I in 15:0, Q in 31:16
``s_axis_orx_tuser``    in     5           tag {sub-band[1:0], chain[2:0]}
``orx_retune``          out    1           ``clk_dp``, see the ORx contract
``orx_chain``           out    3           held for the slot
``orx_tune``            out    16          held for the slot
``orx_settle``          out    16          held for the slot
``psel``                in     1           APB4, ``clk_dp``
``penable``             in     1
``pwrite``              in     1
``paddr``               in     16          byte address
``pwdata``              in     32
``pstrb``               in     4
``pprot``               in     3           ignored
``prdata``              out    32
``pready``              out    1
``pslverr``             out    1
``irq``                 out    N_CHAIN     level, one per chain
======================= ====== =========== ==========================================

Beat format: sample 0 in bits 31:0 (I in 15:0, Q in 31:16) and sample 1 in
bits 63:32. Every sample component is two's complement Q1.15. Sample 0 is
the earlier in time.

Chain streams
-------------

The chain pipeline advances on one enable, ``adv``, which is a flop output,
so ``m_axis_tready`` never reaches the pipeline combinationally.
``s_axis_tready`` equals ``adv``. The output buffer holds two beats, and its
head is the output register. An output stall, a cycle with ``m_axis_tvalid``
high and ``m_axis_tready`` low, makes ``adv`` low from the next cycle.
``adv`` then stays low until a cycle begins with the output buffer empty,
and is high from that cycle on until the next stall.

* Every cycle with ``s_axis_tready`` high enters one beat into the chain. When
  ``s_axis_tvalid`` is high the beat is the offered data and is valid. When it
  is low the beat is a zero beat with its valid bit cleared. Invalid beats
  travel through the pipeline like any other and are dropped at the output.
  They never take an entry of the output buffer.
* The beat index ``b`` counts entered beats, valid or not, from 0 for the
  first beat after a datapath reset. Sample ``n`` of the chain is sample
  ``n mod 2`` of beat ``floor(n/2)``.
* Beats with even index are the sub-band boundaries. Sub-band sample ``m``
  belongs to beats ``2m`` and ``2m+1``.
* A valid beat accepted in cycle ``t`` and first presented on ``m_axis`` in
  cycle ``p`` sees exactly ``L`` cycles with ``adv`` high from ``t`` to
  ``p - 1``, where ``L`` is the forward latency. With no output stall in
  cycles ``t`` to ``t + L - 1`` that is cycle ``t + L``. A beat waits in the output
  buffer only while ``adv`` is low, so a beat accepted after the buffer has
  drained never waits behind a beat held up by an earlier stall. Beats leave
  in order, and a presented beat stays until it is taken. The pipeline never
  freezes on idle input, so a gap in the input flushes it.
* Output data depends only on the sequence of entered beats (valid or zero),
  the settings and the coefficient banks, never on when ``m_axis_tready``
  was low.

================ ============ ===================================
Build            ``L``        Composition
================ ============ ===================================
``CFR_EN = 0``   44 cycles    ``FUJ_LAT_CORE``
``CFR_EN = 1``   80 cycles    ``FUJ_LAT_CORE + FUJ_LAT_CFR``
================ ============ ===================================

``FUJ_LAT_CORE`` is 44 cycles and ``FUJ_LAT_CFR`` is 36 cycles, 18 for each
CFR stage. With ``CFR_EN = 1`` beat ``b`` leaves the CFR in the cycle in
which beat ``b + 36`` enters the chain. Everything behind the CFR (basis
generator, extractors, predistorters, main-path delay and the capture taps)
works on beat ``b`` from then on.

Per chain, ``IDLE_CNT`` counts cycles with ``s_axis_tready`` high and
``s_axis_tvalid`` low, ``STALL_CNT`` counts cycles with ``m_axis_tvalid``
high and ``m_axis_tready`` low, and ``SAT_CNT`` counts valid output beats in
which at least one of the four output components saturated in the final
sum. A beat is counted in the cycle in which it is transferred on
``m_axis``.

Forward-path arithmetic
-----------------------

The forward path is bit-exact. All values below are integers, the widths are
those of the stored results, and the operators mean:

* ``rnd(v, s)`` is ``floor((v + 2^(s-1)) / 2^s)``, round half up, exact for
  negative ``v`` (an arithmetic shift after adding the half).
* ``sat(v, w)`` clamps ``v`` to ``[-2^(w-1), 2^(w-1) - 1]``, and ``satu(v, w)``
  clamps to ``[0, 2^(w-1) - 1]``.
* Complex values are written ``a = aI + j aQ``.

``x[n]`` is the CFR output, which is the chain input when ``CFR_EN = 0``.

CFR
~~~

The CFR has two stages in series with the same arithmetic. Stage 1 takes
the chain input ``v[n]`` and stage 2 takes the output of stage 1. Each stage
``t`` has a threshold ``T = CFR_THRESH[t]`` (0 to 32767, in Q1.15 units), a
bypass bit ``CFR_CTRL[t]`` and a pulse ``h[0..28]`` (``CFR_PULSE[t][i]``,
complex Q1.15) centred on tap 14. Samples before ``n = 0`` are zero, and
zero beats enter the stage like any other.

*Detection.* With ``q[n] = vI[n]^2 + vQ[n]^2`` (exact), sample ``n`` is a peak
when the stage is not bypassed and

``q[n] > T^2``, ``q[n] > q[n-1]`` and ``q[n] >= q[n+1]``.

Two peaks are therefore at least two samples apart, and a beat holds at most
one peak.

*Weight.* For a peak, ``qc = min(q[n], 2^31 - 1)`` is normalized to
``qn = qc 2^(2e)`` in ``[2^29, 2^31)`` with the integer ``e`` in 0..15. With
the table

``RSQ[i] = round(2^18.5 / sqrt(i + 0.5))`` for ``i = 64..255`` (16 bits
unsigned, round half away from zero),

``r = RSQ[qn[30:23]]``, ``tq = rnd(T r, 15 - e)``, ``gq = min(max(32768 -
tq, 0), 32767)`` and the weight is

``wI = rnd(gq vI[n], 15)``, ``wQ = rnd(gq vQ[n], 15)``.

``gq`` approximates ``2^15 (1 - T / abs(v[n]))``, so ``w`` is the part of the
peak above the threshold. The table is generated by ``rtl/gen/fuj_cfr_rsq_gen.py``
into ``rtl/fuj_cfr_rsq_rom.v``.

*Cancellation.* Every peak ``np`` subtracts its pulse ``w h[k]`` at samples
``n = np + k - 14``, ``k = 0..28``. With the exact sum over all peaks that
reach sample ``n``

``PI[n] = sum (wI hI[k] - wQ hQ[k])`` and ``PQ[n] = sum (wI hQ[k] + wQ hI[k])``,

the stage output is

``yI[n] = sat(rnd(2^15 vI[n] - PI[n], 15), 16)`` and the same for Q.

A bypassed stage outputs ``y = v`` with the same latency. A pulse of a peak
in beat ``b`` covers beats ``b - 7`` to ``b + 7`` for a peak on either
sample. Sixteen pulse allocators serve a stage, and the peak of beat ``b``
is taken by allocator ``b mod 16``, which is free again one beat before its
next use. Every peak therefore gets an allocator and no peak is ever
skipped, even with a peak in every beat, when all sixteen allocators run at
once.

Basis generator
~~~~~~~~~~~~~~~

The basis terms use ``u = 4 abs(x)^2`` in Q3.12 so that each term uses the
16-bit range for typical peaks up to about -4 dBFS.

=========== ======================================================== ========
Quantity    Definition                                               Format
=========== ======================================================== ========
``u``       ``satu(rnd(xI^2 + xQ^2, 16), 16)``                       Q3.12
``u2``      ``satu(rnd(u * u, 12), 16)``                             Q3.12
``b1``      ``sat(rnd(u * xI, 12), 16)`` and the same for Q          Q1.15
``b2``      ``sat(rnd(u2 * xI, 12), 16)`` and the same for Q         Q1.15
``b3``      ``sat(rnd(u2 * b1I, 12), 16)`` and the same for Q        Q1.15
=========== ======================================================== ========

``b3`` is formed from the saturated ``b1``.

NCO
~~~

Each pair has a 32-bit frequency word ``F`` (``NCO3_FREQ``, ``NCO5_FREQ``).
The phase of sample ``n`` is ``phi[n] = (n - n0) F mod 2^32``, where ``n0``
is the first sample after reset (``n0 = 0``) or the first sample of the
boundary beat at which a commit last changed ``F`` (``n0 = 2 b0``). A commit
that leaves ``F`` unchanged leaves the phase running.

The table index is ``k = phi[31:20]`` (truncation), quadrant ``q = k[11:10]``
and address ``a = k[9:0]``. The quarter-wave table holds, for ``a = 0..1023``,

``T[a] = round(32767 sin(2 pi (a + 0.5) / 4096))`` (round half away from zero)

and sine and cosine of sample ``n`` are

===== ============== ==============
``q`` ``s[n]``       ``c[n]``
===== ============== ==============
0     ``T[a]``       ``T[1023-a]``
1     ``T[1023-a]``  ``-T[a]``
2     ``-T[a]``      ``-T[1023-a]``
3     ``-T[1023-a]`` ``T[a]``
===== ============== ==============

so the angle is ``2 pi (k + 0.5) / 4096``. The table is generated by
``rtl/gen/fuj_qwave_gen.py`` into ``rtl/fuj_qwave_rom.v``.

Sub-band extractor
~~~~~~~~~~~~~~~~~~

The upper sub-band of a pair is shifted down by ``e^(-j phi)`` and the lower
one up by ``e^(+j phi)``, with the pair's ``s`` and ``c``. For each basis term
``b`` (``b1``, ``b2``, ``b3`` for both pairs):

=========== ========================================================
Quantity    Definition
=========== ========================================================
``vU``      ``vUI = sat(rnd(bI c + bQ s, 15), 16)``,
            ``vUQ = sat(rnd(bQ c - bI s, 15), 16)``
``vL``      ``vLI = sat(rnd(bI c - bQ s, 15), 16)``,
            ``vLQ = sat(rnd(bQ c + bI s, 15), 16)``
=========== ========================================================

Each sub-band ``S`` has a 32-tap real symmetric decimating filter with taps
``h_S[0..31]``, ``h_S[i] = h_S[31-i]``, programmed as the sixteen values
``XTAP[S][i]``, ``i = 0..15``, in Q1.15. The decimation phase puts the newest
input sample of sub-band sample ``m`` at ``n = 4m + 3``:

``y_S[m] = sat(rnd(sum over i = 0..31 of h_S[i] v_S[4m + 3 - i], 15), 16)``

for I and Q alike. The sum is exact, and samples before ``n = 0`` are zero.

Sub-band predistorter
~~~~~~~~~~~~~~~~~~~~~

``y_{S,k}[m]`` is the extracted term ``k`` (1 to 3) of sub-band ``S``. The
active bank of sub-band ``S`` holds twelve mantissas ``C[i]``, ``i = (k-1) 4 +
d``, each ``{Q[31:16], I[15:0]}`` in Q2.14, and one shift ``E`` (0 to 15), so
coefficient ``i`` is ``C[i] 2^-E``. With ``P = sum over k and d = 0..3 of
C[(k-1)4+d] y_{S,k}[m-d]`` as an exact complex sum of integer products,

``z_S[m] = sat(rnd(PI, 14 + E), 16) + j sat(rnd(PQ, 14 + E), 16)``.

The shift keeps the 16-bit multipliers and gives a small coefficient set the
same relative precision as a large one.

Sub-band sample ``m`` uses the bank that is active at beat ``2m`` (see
Settings changes). With ``DPD_BYPASS`` set, ``z`` is zero for every
sub-band.

Interpolator and combiner
~~~~~~~~~~~~~~~~~~~~~~~~~

Each sub-band has a 32-tap real symmetric interpolating filter ``g_S``
(``ITAP[S][i]``, ``i = 0..15``, in Q2.14, ``g_S[i] = g_S[31-i]``). The
sub-band stream is zero-stuffed with ``z_S[m]`` placed at sample ``4m + 4``:

``w_S[n] = sat(rnd(sum over i = 0..31 of g_S[i] zu_S[n + 32 - i], 14), 16)``

where ``zu_S[4m + 4] = z_S[m]`` and ``zu_S`` is zero elsewhere. The sum is
exact and holds eight nonzero products. ``w_S[n]`` is the correction for
sample ``n``, and its newest extractor input is at most sample ``n + 31`` of
``x``, so output beat ``b`` needs beat ``b + 15`` (``b + 14`` for odd ``b``).
The group delay of both filters (31 samples) plus the one-sample placement
gives exactly 32 samples, so a beat's correction stays in that beat.

The up-shift of sample ``n`` uses the same ``s[n]`` and ``c[n]`` as the
down-shift of sample ``n``. Per pair, with ``A = wU + wL`` and ``B = wU - wL``
(17 bits each),

``rI = AI c - BQ s`` and ``rQ = AQ c + BI s``,

and the output sample is

``yI[n] = sat(rnd(2^15 xI[n] + r3I[n] + r5I[n], 15), 16)``

and the same for Q. ``r5`` is zero when ``FIFTH_EN = 0``. ``SAT_CNT``
counts a valid beat when any of its four ``sat`` here clamped.

Settings changes
----------------

Settings of the forward path (``FWD_CTRL``, ``NCO3_FREQ``, ``NCO5_FREQ``,
``XTAP``, ``ITAP``, ``CFR_CTRL``, ``CFR_THRESH``, ``CFR_PULSE``) and of the
adaptation are written to shadow registers
and applied by a write of 1 to ``COMMIT``. A commit written in the APB access
that completes in cycle ``t`` is applied at boundary beat ``b0``, the first
even beat entered in a cycle after ``t``. With ``CFR_EN = 1`` it also waits
for the previous commit, applied at ``b0'``, to reach the core. It is then
applied at the first even beat entered in a cycle after both ``t`` and the
entry of ``b0' + 36``, so one set at most is in the CFR and
``STATUS.COMMIT_PEND`` stays high while the commit waits. All shadow values
written in accesses that complete before the application cycle are applied
together.

* A commit that changes a pair's NCO frequency or any of the sixteen
  ``XTAP`` or ``ITAP`` values of either of its sub-bands is a
  reconfiguration of that pair. The values are compared with the set
  applied by the previous commit, also while that set is still in the CFR.
  Both coefficient banks of the pair are cleared to zero, its pending swaps
  and flips are cancelled, and its stored delays, residuals and provisional
  flags are cleared. An owned slot whose sub-band belongs to that pair ends
  with ``RECONFIG`` when the pair is closed (below) in any of its cycles,
  and no solver write lands in or after the clear.
* A shadow write that completes in the application cycle is not applied with
  that commit and does not close the pair. It belongs to the next commit.
* The pair is closed from the cycle after the access that makes the pending
  commit a reconfiguration, which is the ``COMMIT`` write or a later shadow
  write while the commit waits. From then on ``FLIP_PEND`` of both
  sub-bands of the pair is high, software writes and swaps of the pair end
  with ``pslverr``, solver writes to the pair are dropped, and flip requests
  of the pair wait and are cancelled at ``b0``. A pending commit that has
  been a reconfiguration of a pair in any cycle stays one until it is
  applied, even if a later shadow write restores the old values, so the
  dropped writes and cancelled flips are always followed by the clear.
* The correction is unspecified for output beats ``b0 - 42`` to ``b0 + 41``
  when the commit changed any forward-path setting or is a reconfiguration
  of a pair, including one whose values were written back before ``b0``.
  Those beats still leave
  in order and at the latency ``L``, and the main signal ``x`` in them is
  exact. From beat ``b0 + 42`` on, the output equals the model run with the
  new settings from beat ``b0``, the phase restarted as stated above and
  the cleared banks.
* A commit that changes a CFR setting leaves output beats ``b0 - 58`` to
  ``b0 + 57`` unspecified, main signal included. From beat ``b0 + 58`` on,
  the output equals the model run with the new CFR settings over the whole
  input.

With ``CFR_EN = 1`` the CFR takes its new settings at the entry of ``b0``,
and the rest of the forward path takes them when ``b0`` leaves the CFR,
``FUJ_LAT_CFR`` beats later. Every beat therefore meets the same settings
in the CFR and behind it, and the rules above hold unchanged in beat terms.
The times that move are these:

=============================================== =============== ====================
Event                                           ``CFR_EN = 0``  ``CFR_EN = 1``
=============================================== =============== ====================
CFR settings applied                            no CFR          entry of ``b0``
Other forward settings applied                  entry of ``b0`` entry of ``b0 + 36``
Pending flips of the pair cancelled             entry of ``b0`` entry of ``b0``
Provisional flags, delays and residuals cleared entry of ``b0`` entry of ``b0``
``RECONFIG`` decided                            pair closed     pair closed
Banks of the pair cleared                       entry of ``b0`` entry of ``b0 + 36``
=============================================== =============== ====================

A row reads as the cycle in which that beat enters, and the change is seen
from the next cycle. ``RECONFIG`` is decided in every cycle in which the pair
is closed, from the cycle after the closing access through the entry of
``b0``. The provisional flags, stored delays and residuals of
both sub-bands of the pair are cleared in the application cycle, so from
that cycle on no rollback or quarantine flips back an update of the pair
made before it, although with ``CFR_EN = 1`` the banks are cleared 36 beats
later.
``FLIP_PEND`` of both sub-bands of a reconfigured pair stays high from the
access that closed the pair through the clear (see below), so no write lands
in a bank that is still to be cleared and no write survives the clear.

Each sub-band has banks 0 and 1 and a select bit. A flip of the select is
requested by a software swap, a hardware swap at the end of a slot or a
rollback. A flip requested in cycle ``t`` (for a software swap, the APB
access completes in ``t``) is applied at the first even beat ``b0`` entered
in a cycle after ``t``: sub-band samples ``m >= b0 / 2`` use the new bank and
earlier ones the old, so all twelve coefficients change together between two
sub-band samples. ``STATUS.FLIP_PEND`` of the sub-band is high from cycle
``t + 1`` through the cycle in which beat ``b0 + 16`` enters, and low from
the next cycle. That covers the predistorter's distance from the input, so
a coefficient write accepted after ``FLIP_PEND`` falls never meets a bank
the predistorter still reads. The register file decides ``pslverr`` from
``FLIP_PEND`` in the cycle in which the access completes.

With ``CFR_EN = 1`` the select still changes at the entry of ``b0`` and
travels with the beat through the CFR, so the bank rule in beat terms is
the same. ``FLIP_PEND`` is held longer to cover the CFR:

========================================== ============== ==============
Cause                                      ``CFR_EN = 0`` ``CFR_EN = 1``
========================================== ============== ==============
flip requested in ``t``, applied at ``b0`` ``b0 + 16``    ``b0 + 52``
reconfiguration of the pair at ``b0``      ``b0``         ``b0 + 36``
========================================== ============== ==============

The table gives the last beat whose entry cycle still has ``FLIP_PEND``
high. It rises in cycle ``t + 1`` for a flip and in the cycle after the
access that makes the pending commit a reconfiguration of the pair. When
both apply, the later end holds, except that with ``CFR_EN = 0`` the
application of a reconfiguration also ends the window of an earlier flip of
the pair, because both banks are zero from then on.
Stall cycles before the entry of the last beat named are covered, so
``FLIP_PEND`` stays high while the chain waits to enter it.

A rollback request for a sub-band whose flip is still waiting for its
boundary cancels that flip. The select keeps its value, the active bank
stays on air and the set in the inactive bank does not go on air. This happens
when an ``UPDATE`` swap waits behind a held output and the next slot of the
sub-band ends with a counted outcome without a beat entering, which with
``clk_obs`` stopped is the ``ORX_TIMEOUT`` of its retune wait, turned into
``ROLLBACK`` by the pending check. ``FLIP_PEND`` then falls
in the next cycle unless an earlier flip still holds it. A rollback that
arrives in the cycle in which the flip is applied is a new request and
flips back at the following boundary.

Observation path and ORx contract
---------------------------------

The ORx delivers one sample per ``clk_obs`` cycle (230.4 MS/s, the sub-band
rate) of the tuned sub-band of the selected chain, tagged with the chain and
sub-band it was tuned to. The contract, which the testbench ORx model follows:

* ``orx_chain``, ``orx_tune`` and ``orx_settle`` show the owner's values
  from the second cycle of an owned slot to its end. ``orx_tune`` is the
  owner chain's ``ORX_TUNE`` of the slot's sub-band.
* ``orx_retune`` is high for exactly two ``clk_dp`` cycles that form one
  ``clk_obs`` period, starting on the ``clk_dp`` edge that coincides with a
  rising ``clk_obs`` edge, and the path is timed as a synchronous 2:1
  transfer. A one-cycle pulse could fall between two ``clk_obs`` edges, and
  a synchronizer would move the mixer restart by up to one ORx sample, so
  neither is used. The ORx tunes on the ``clk_obs`` edge that samples it
  high, and its digital mixer phase is zero for the sample taken at that
  edge.
* The owner chain's pair NCO phase ``theta`` is latched for that same edge.
  It is the phase of sample 0 of the owner's beat that enters in the first
  cycle of the pulse. The scheduler raises ``orx_retune`` only in a cycle in
  which the owner chain enters a beat. That beat can be odd, because the
  chain's beat parity and the ``clk_obs`` phase are unrelated, and the
  alignment absorbs the resulting one-beat offset as part of the loop
  delay.
* The reference capture starts at an even beat of the owner, so that the
  regenerated sub-band samples fall on the chain's own decimation grid, and
  the pair NCO phase of that beat is latched separately to preload the
  regeneration NCO.
* After ``orx_settle`` ``clk_obs`` cycles, the ORx delivers samples tagged
  with the new chain and sub-band.

The ORx applies ``e^(-j theta)`` relative to the chain for an upper sub-band
and ``e^(+j theta)`` for a lower one, where ``theta`` is the chain's pair
NCO phase at the retune edge, because the lower sub-band was shifted with
``e^(+j phi)``. The normalization therefore multiplies the sub-band's gain
``NORM_GAIN[S]`` by ``e^(-j theta)`` for U3 and U5 and by ``e^(+j theta)``
for L3 and L5 at slot start.

Observation front arithmetic
----------------------------

The observation front is bit-exact from the samples that leave the FIFO. The
operators ``rnd``, ``sat`` and the table ``T`` are those of the forward path.
All values are integers, and every quantity below is stored at the width
given.

Crossing
~~~~~~~~

The FIFO holds 16 entries of ``{tag, sample}`` (37 bits). Its read side
pops every entry as soon as the write is visible through the pointer
synchronizers, at most one per ``clk_dp`` cycle, so there is no read
backpressure. The cycle in which an entry leaves the FIFO is its pop cycle
``P``, and ``x[m] = xI + j xQ`` is the ``m``-th popped sample since the last
datapath reset. Popped samples keep their order, and none is repeated.

With the clocks in their 2:1 phase, where every rising ``clk_obs`` edge falls
on a rising ``clk_dp`` edge, the pop latency is fixed. A sample accepted at
the port on the rising ``clk_obs`` edge that starts datapath cycle ``a`` has
``P = a + 3`` and leaves the front (see Outputs) in cycle ``a + 9``.

Every signal that passes between the clocks is listed below. No other flop
samples a signal of the other clock, which ``make elab`` checks on every
build of the whole block.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Signal
     - Direction
     - Synchronizer
   * - FIFO write pointer, 5-bit gray code
     - to ``clk_dp``
     - one ``fuj_sync`` per bit (``u_sync_wr_ptr``)
   * - FIFO read pointer, 5-bit gray code
     - to ``clk_obs``
     - one ``fuj_sync`` per bit (``u_sync_rd_ptr``)
   * - FIFO storage, 16 x 37 bits
     - to ``clk_dp``
     - read register ``af_rd_data_o``, which takes an entry only after its
       write pointer has passed the read side's synchronizer
   * - Read side out of reset
     - to ``clk_obs``
     - ``fuj_sync`` ``u_sync_live``, which opens the write side
   * - Write side open
     - to ``clk_dp``
     - ``fuj_sync`` ``u_sync_open``, which reports the write side's reset to
       the slot as ``ORX_LOST``
   * - Joint FIFO reset (both reset inputs)
     - both ways
     - ``fuj_rst_sync`` ``u_rst_wr`` and ``u_rst_rd``
   * - ``clk_obs`` toggle
     - to ``clk_dp``
     - none, timed at the edge relation. ``fuj_obs_edge`` compares the
       toggle with its ``clk_dp`` copy, and the two differ exactly in the
       ``clk_dp`` cycle that a rising ``clk_obs`` edge starts, so a cycle is
       marked only on a real edge, the first after a stop included. The
       toggle and its copy are cleared by the datapath reset only, whose
       release reaches the toggle at the same edge relation.
   * - ``rst_dp_n`` and ``rst_obs_n``
     - into own clock
     - ``fuj_rst_sync`` at the top, one per clock

The input of every ``fuj_sync`` comes straight from a flop, so no
combinational glitch is sampled. Note that ``rst_dp_n`` also gates the ORx
control outputs directly, so they are low from the first instant of a
reset. A ``clk_dp`` flop holds that gate low until two edges after the
pin rises.

Either reset clears both FIFO pointers at once. Each side leaves reset two of
its own clock edges after both reset inputs are high, and the write side
raises ``s_axis_orx_tready`` only after it has seen the read side out of
reset through a synchronizer. A sample accepted before a reset of either side
is either popped before that reset or never.

Slot settings
~~~~~~~~~~~~~

``of_retune_i`` is high in one cycle ``t0`` (the first cycle of
``orx_retune``) with the owner's chain ``C`` and sub-band ``S``, the latched
pair NCO phase index ``theta`` (12 bits) and the adaptation settings that the
slot took in its first cycle. Every sample with ``P >= t0 + 4`` uses the
settings of that retune:

* the effective gain ``g`` below, from ``NORM_GAIN[S]`` and ``theta``;
* the expected tag ``{S, C}`` and ``CLIP_LEVEL``;
* the region filter taps ``RTAP[P]`` of the pair of ``S`` (``P = 0`` for L3
  and U3, 1 for L5 and U5).

A datapath reset sets ``g = 0``, all taps to 0, the expected tag to 0 and
``CLIP_LEVEL`` to ``0x7fff``. Two retunes must be at least 10 cycles apart,
and a slot clear must not fall in the 9 cycles after a retune.

Effective gain
~~~~~~~~~~~~~~

``theta`` indexes the quarter-wave table exactly as the NCO index ``k`` does,
which gives ``s`` and ``c``. With ``NORM_GAIN[S] = NI + j NQ`` in Q2.14, the
gain is ``NORM_GAIN[S] e^(-j theta)`` for U3 and U5 and ``NORM_GAIN[S]
e^(+j theta)`` for L3 and L5:

=========== ========================================================
Sub-band    Gain, Q2.14
=========== ========================================================
U3, U5      ``gI = sat(rnd(NI c + NQ s, 15), 16)``,
            ``gQ = sat(rnd(NQ c - NI s, 15), 16)``
L3, L5      ``gI = sat(rnd(NI c - NQ s, 15), 16)``,
            ``gQ = sat(rnd(NQ c + NI s, 15), 16)``
=========== ========================================================

Normalization and region filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each popped sample is multiplied by the gain, with the exact sum of the two
products rounded once:

``eI[m] = sat(rnd(xI gI - xQ gQ, 14), 16)`` and
``eQ[m] = sat(rnd(xI gQ + xQ gI, 14), 16)``, Q1.15.

The region filter has 96 taps ``h[i] = RTAP[P][i]`` for ``i = 0..47`` and
``h[i] = h[95-i]``, in Q1.15. It takes one sample per popped sample, with
no decimation:

``y[m] = sat(rnd(sum over i = 0..95 of h[i] e[m-i], 15), 16)``

for I and Q alike. The sum is exact and needs 39 bits. ``e[m-i]`` is zero
before the first sample after a datapath reset. Neither a retune nor an
observation reset clears the filter history, so the first 95 outputs after a
retune still hold samples of the earlier settings.

Outputs
~~~~~~~

Sample ``m`` leaves on ``of_valid_o`` in cycle ``P + 6`` with ``y[m]`` on
``of_data_o`` (``{Q, I}``), its raw tag on ``of_tag_o`` and its raw clip
flag on ``of_clip_o``. A raw sample is clipped when ``abs(xI)`` or
``abs(xQ)`` is at least ``CLIP_LEVEL``, with ``abs(-32768) = 32768``. A
sample whose output cycle falls in or after a datapath reset is lost.

Slot status
~~~~~~~~~~~

The status flags look at the outputs only, and only while the front is
armed. The front is armed from cycle ``t0 + 10`` of a retune, which is the
output cycle of the first sample with the new settings, until the next slot
clear. In cycle ``t0 + 9`` every flag and the clip count are cleared, and a
slot clear (``of_slot_clear_i``) clears them and disarms the front. Each
flag is set at the end of the cycle that meets its condition and is visible
from the next cycle. An output is in capture when ``of_capture_i`` is high in
its output cycle.

============================ ===================================================
Output                       Set when, while armed
============================ ===================================================
``of_tag_seen_o``            an output carries the expected tag
``of_tag_changed_o``         an output in capture carries another tag
``of_clip_over_o``           the count of clipped outputs in capture exceeds the
                             ``CLIP_LIMIT`` of the retune (13-bit count,
                             saturating)
``of_stalled_o``             ``STALL_CYCLES`` (32) consecutive cycles without an
                             output pass while ``of_tag_seen_o`` is high
``of_orx_lost_o``            the crossing is closed, armed or not (see below)
============================ ===================================================

``of_orx_lost_o`` is cleared by a slot clear and set in every cycle in which
the read side sees the write side closed, that is in reset or flushing after
a reset of either side. A reset of the observation domain alone of any length
sets it within 4 ``clk_dp`` cycles of ``rst_obs_n`` falling. After a datapath
reset it is set until the first slot clear after the crossing has reopened.

Scheduling
----------

The scheduler divides time into slots of ``SLOT_LEN`` cycles and frames of
``FRAME_LEN`` slots. Slot ``i`` of a frame (``i = 0..FRAME_LEN-1``) belongs
to ``FRAME_TABLE[i]``. ``MODE``, ``FRAME_LEN``, ``SLOT_LEN`` and the table are
written to shadow registers, and a write of 1 to ``FRAME_COMMIT`` applies
them all together in the last cycle of the current frame, so the next frame
starts with them. That last cycle still ends with the old ``SLOT_LEN``, and
the owner of the new frame's first slot is chosen from the new table and
mode. After a datapath reset the table is empty and the first
slot starts in the cycle after the reset ends.

Frame and owner
~~~~~~~~~~~~~~~

A chain is ready when its ``CTRL.ADAPT_EN`` is set, it is not quarantined and
at least one of its built sub-bands is enabled in ``CTRL.SB_EN``. The owner of
a slot is decided in the last cycle of the slot before it:

* Strict mode (``MODE`` 0): the chain of the slot's own entry, if the entry is
  valid, names a chain below ``N_CHAIN`` and that chain is ready. Otherwise
  the slot has no owner and idles for its full length.
* Work-conserving mode (``MODE`` 1): the chain of the first entry at or after
  the slot's own index (below ``FRAME_LEN``) whose chain is ready, and if
  there is none, the first such entry from index 0. A slot idles only when no
  chain of the table is ready.

A chain takes its sub-bands in the order L3, U3, L5, U5, starting with the
first enabled one after the sub-band of its last owned slot (L3 after a
reset), and skipping disabled and unbuilt sub-bands. An idle slot records
``IDLE`` in ``LAST_OUTCOME`` of the chain of its entry, unless that chain is
quarantined. ``STATUS.ADAPT_ACTIVE`` of a chain takes the value of
``ADAPT_EN`` and not quarantined at every slot end, so disabling adaptation
takes effect at the next slot boundary.

Slot sequence
~~~~~~~~~~~~~

In the first cycle of a slot every shared unit is cleared, and the owner's
active adaptation settings are taken for the whole slot. A commit applied in
that cycle or later is used from the chain's next slot. Three settings are
read later instead: ``MIN_ENERGY`` in the cycle in which the alignment ends,
``RB_MARGIN`` when the residual check starts and ``FAIL_LIMIT`` at each
counted outcome, so a commit applied in the slot can change them for the
running slot. In an owned slot ``orx_chain``, ``orx_tune`` and
``orx_settle`` show the owner's values from the second cycle of the slot to
its end. The phases then run in order, each answering the next:

=========== ================================================== ===========
Phase       Starts                                             Limit
=========== ================================================== ===========
Retune      the first cycle from the second cycle of the slot  256
            in which the owner enters a beat and a rising
            ``clk_obs`` edge falls
Capture     the cycle after the two-cycle ``orx_retune``       16,384
Alignment   the cycle after the capture ends                   12,288
Correlation the cycle after the alignment ends                 14,336
Solve       after the residual check                           4,096
=========== ================================================== ===========

The limit of a phase counts its cycles. A phase that reaches its limit, or
any phase still running ``8`` cycles before the slot ends, ends the slot with
``OVERRUN``, except the retune wait. A retune wait that reaches its limit
ends the slot with ``ORX_TIMEOUT`` when no rising ``clk_obs`` edge fell in
any of its 256 cycles, and with ``STREAM_GAP`` otherwise, because with the
edges present only the owner's stream can have kept the retune from starting.
Beats that the owner entered during the wait do not change this, since a beat
can enter in a cycle without an edge just before or after an output stall.
The cycle in which the limit is reached is not part of the wait. The first
outcome that is not ``UPDATE`` ends the slot at once, and the slot then idles
to its end. Of outcomes decided in one cycle, ``ORX_LOST`` wins, then the
guard point's ``OVERRUN``, then a phase limit, then the answer of the running
phase, in which ``LOW_SIGNAL`` wins over the alignment's own outcome.
``RECONFIG`` replaces any of them (Outcomes).

The capture begins with the settle wait. The ORx tunes on the rising
``clk_obs`` edge that starts cycle ``t0 + 2``, where ``t0`` is the first
cycle of ``orx_retune``. The samples accepted at the port on that edge and on
the ``orx_settle`` rising edges after it are not defined by the contract,
whatever tag they carry. The capture therefore takes the expected tag only
from a settled output, that is an output of the observation front in cycle
``t0 + 2 orx_settle + 13`` or later. By the pop latency under "Crossing" this
is the output of the first sample accepted on edge ``orx_settle + 1`` after
the tuning edge. The rule matters when a slot retunes to the chain and
sub-band of the slot before, because the ORx can still deliver that tag
while it settles.

A settled output with the expected tag must come in cycle ``t0 + 2
orx_settle + 64`` at the latest, or the slot ends with ``ORX_TIMEOUT``. From
that output to the last captured sample, a stall of the front
(``of_stalled_o``) ends the slot with ``ORX_TIMEOUT``, another tag in capture
with ``ORX_TAG`` and a clip count above ``CLIP_LIMIT`` with ``ORX_CLIP``.
Note that the stall flag counts from the first output with the expected tag,
settled or not, so an ORx that pauses for 32 cycles after an unsettled
sample with that tag ends the slot with ``ORX_TIMEOUT``. The reference capture then runs as
stated under "Capture and regeneration".

The owner's stream is watched from the first cycle of ``orx_retune``, also
during the settle wait, because a lost beat moves the chain's NCO phase
against the ORx mixer, which was zeroed at the retune. With ``b_r`` the beat
that the owner enters in that cycle and ``b_last`` the last reference beat,
the capture phase ends with ``STREAM_GAP`` on:

* a cycle in which the owner's ``s_axis_tready`` is low, or its
  ``m_axis_tvalid`` is high while ``m_axis_tready`` is low, from the first
  cycle of ``orx_retune`` to the cycle in which beat ``b_last + 4`` is
  presented on ``m_axis`` (``L`` cycles after it entered). The Farrow stage
  reads the observation of the four beats after the last reference beat.
* an idle beat (entered with ``s_axis_tvalid`` low) among beats ``b_r - 36``
  to ``b_last`` with ``CFR_EN = 1``, or ``b_r`` to ``b_last`` with ``CFR_EN
  = 0``. These are the beats that reach the capture tap from the retune on,
  so idle beats are checked where the reference is taken.

The gap cycle of a stall is the cycle of the stall, and that of an idle beat
is the cycle in which the beat reaches the capture tap. The capture phase
acts on the gap two cycles after the gap cycle, but not
before the cycle after its own start, and in that cycle ``STREAM_GAP`` wins
over ``ORX_TIMEOUT``, ``ORX_TAG`` and ``ORX_CLIP``.

``ORX_SETTLE`` counts ``clk_obs`` cycles and is at most 2,800 (5,600
datapath cycles), because the slot budget is: the clear cycle 1, retune wait
256, settle 5,600 and the first-sample window 64, capture 8,192, alignment
11,500, correlation 11,670 (1,945 samples of 6 cycles) with its replay
start of about 340 and the pipelines about 30, solve 2,500, about 40,150 of
the 40,952 cycles before the guard point. The alignment's reference energy ``Ea`` fails the
``MIN_ENERGY`` test when its bits 47:16 are below ``MIN_ENERGY``. The test
is made in the cycle in which the alignment ends, with the value in force in
that cycle, so a commit applied in the slot up to the cycle before changes
it. A failed test ends the slot with ``LOW_SIGNAL``, and the alignment then
stores no delay.

A solve that is still running when the slot's outcome is decided, for
example at the guard point during its writes, is aborted in the next cycle.
From that cycle on it presents no write and gives no ``done``, and nothing of
it runs into the next slot. A write presented in the cycle of the decision
still reaches the inactive bank, unless the decision is a reconfiguration of
the pair. This is harmless because the select is not flipped, and a failure
after a passed check discards ``c_new`` in any case.

At the end of a slot that ended with ``UPDATE`` the scheduler requests the
flip of the owner's sub-band, which the chain applies at its next boundary
beat. A slot ends exactly ``SLOT_LEN`` cycles after it started, whatever
happened inside it.

Adaptation
----------

A slot runs retune and settle, capture, alignment, correlation and solve for
one sub-band ``S`` of the owner chain. The error ``e[m]`` is the normalized,
region-filtered ORx sample, and ``phi_i[m] = yf_{S,k}[m-d]`` with ``i =
(k-1) 4 + d`` are the region-filtered extracted terms regenerated from the
captured reference. All are Q1.15 complex.

Capture and regeneration
~~~~~~~~~~~~~~~~~~~~~~~~

* The capture starts (``cp_start``) in the cycle after the first settled
  output of the observation front that carries the expected tag (see Slot
  sequence). Every later output
  is stored, the first one at address 0, so address 0 holds the output
  after the first tagged one. The reference starts at the first even owner
  beat that reaches the capture tap in a cycle after the one in which the
  sample at address 39 is stored, so the pre-roll ``n_pre`` is exactly 40
  samples. One sample is stored every second cycle, so the sample at
  address 40 is stored in the cycle of the reference start or in the cycle
  after it (``h`` under Alignment). The observation capture stores
  ``n_pre + D0 + 2,088`` samples, at most 4,096, where ``D0`` is
  ``NOM_DELAY``. The error of sub-band sample ``j`` is formed from the
  samples around address ``n_pre + di + j`` by the Farrow stage, where
  ``di + f / 8`` is the delay that the alignment chose for the slot.
* The reference is ``x``, taken where it enters the basis generator, with
  the pair phases, parity and valid bit of that beat and the forward
  settings that beat meets. With ``CFR_EN = 1`` the tap therefore sits
  after the CFR (the predistorter's input), and the owner beats that the
  capture counts, starts on and checks are the beats leaving the CFR.
* Idle beats and stalls of the owner end the capture phase with
  ``STREAM_GAP`` by the stream watch under "Slot sequence", which covers the
  whole capture.
* The regeneration replays the reference through a second basis generator
  and extractor whose NCO is loaded with the latched phase, after 128 zero
  beats that flush their history. The three region filters of the
  regeneration have the taps of the front. They clear their history at the
  start of every replay and take every sub-band sample before the reference
  start as zero. ``yf_{S,k}[j]`` is therefore the region filter of the
  extracted term ``k`` of the reference, with zero samples before ``j = 0``,
  and the result depends on the capture alone.
* Sample ``j = 7`` is the first whose extractor input lies wholly in the
  reference, and from ``j = 102`` on the region filter's 95-sample history
  holds no sample before ``j = 7`` either. The alignment replay discards
  ``j = 0`` to 7 and keeps ``j = 8`` onward. The correlation replay discards
  ``j = 0`` to 102, one sample more than needed, and replays the 1,945
  samples ``j = 103`` to 2,047.
* The error of ``j = 103`` is read at address ``n_pre + di + 102`` or later,
  at least 109 for any delay that the alignment can use, so it is past the
  95 outputs of the front whose history reaches before the capture start.
* A replay without a valid capture ends at once with ``STREAM_GAP``.
* The observation front and the capture unit use the region-filter taps and
  the nominal delay that the slot took in its first cycle.

Alignment
~~~~~~~~~

The alignment finds the loop delay of the slot's sub-band from the capture.
``D0`` is the slot's ``NOM_DELAY``, ``a[m]`` (``m = 0..1023``) is
the alignment reference, ``yf_{S,1}`` for the third-order pair and
``yf_{S,2}`` for the fifth-order pair, as the first 1,024 samples that the
alignment replay keeps, which are sub-band samples ``j = m + 8`` counted from
the reference start, and ``o[j]`` is the observation sample stored at address
``n_pre + j`` (``j`` may be negative down to ``-n_pre``). For every lag ``l``
from -32 to +32 the exact complex sum

``X(l) = sum over m = 0..1023 of conj(a[m]) o[m + 8 + D0 + l]``

is formed, with ``Pw(l) = XI(l)^2 + XQ(l)^2`` exact. The peak ``l*`` is the
lag with the largest ``Pw``, the lowest such lag on a tie. With the energies

``Ea = sum over m of abs(a[m])^2`` and ``Eo = sum over m of abs(o[m + 8 + D0 + l*])^2``,

the peak passes the quality test when ``Pw(l*)`` is not zero and ``Pw(l*)
2^q >= Ea Eo``, with ``q`` the slot's ``ALIGN_Q``. All of these are
exact integers.

The fractional part uses the neighbours of the peak. With ``A = 2 Pw(l*) -
Pw(l*-1) - Pw(l*+1)`` and ``B = Pw(l*+1) - Pw(l*-1)``, ``k`` is the number of
``i`` in 1..4 with ``8 B >= (2i - 1) A`` minus the number of ``i`` in 1..4
with ``-8 B >= (2i - 1) A``, so ``k`` is ``4 B / A`` rounded half away from
zero, in -4..4. ``k`` is 0 when ``A`` is 0 and when ``l*`` is -32 or +32. It
is measured in every build. The measured delay is ``D0 + l* + k / 8``,
stored as the integer part ``di = D0 + l* + floor(k / 8)`` and the eighths
``f = k mod 8``.

Each chain and sub-band has one stored delay with a valid bit, cleared by a
datapath reset and by a reconfiguration of its pair. A stored delay is
usable in a slot only while its ``di`` lies within ``D0 - 33`` to ``D0 + 32``,
because the capture holds no samples for a delay far from ``D0``; outside
that window it counts as no stored delay. The alignment phase runs the same
search in every slot, and its outcome is:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Result
   * - A delay is stored and the active bank of the sub-band is not all
       zero
     - the stored delay is used, whatever the quality test and ``l*``
   * - Quality passes, ``l*`` inside -31..+31, and the active bank is all
       zero or no delay is stored
     - the measured delay is stored and used
   * - Quality passes, ``l*`` is -32 or +32, and the active bank is all
       zero or no delay is stored
     - ``ALIGN_FAIL``, the stored delay is unchanged
   * - Quality fails, a delay is stored and the active bank is all zero
     - the stored delay is used
   * - Quality fails, no delay is stored and the active bank is not all
       zero
     - ``D0`` with ``f = 0`` is used and nothing is stored
   * - Quality fails, no delay is stored and the active bank is all zero
     - ``ALIGN_FAIL``

The window ``j = 8`` to 1,031 is not moved past the region filters'
transient, because that would add 190 cycles to each of the five replays of
the search. Its first 95 samples therefore see the zero history of the
regeneration against the earlier samples held by the front, which lowers
``Pw(l*)`` against ``Ea Eo`` when the signal before the reference start is
strong.

A converged sub-band loses its correlation peak, so a failed quality test is
not a fault. ``Ea`` is reported to the scheduler for the ``MIN_ENERGY``
test, which it applies when the alignment phase ends. A reconfiguration of
the owner's pair during the search clears the stored delays of the pair, and
the search then stores nothing. A replay that ends before delivering all its
samples ends the search with ``ALIGN_FAIL``. The search takes at most
11,500 cycles with the replay delivering one sample every two cycles after a
start latency of at most 210 cycles.

The delay that a slot sees also depends on where its reference start falls
on the observation grid. Observation samples are stored every second cycle
and the reference starts on an even owner beat, so the reference start falls
either in the cycle in which the sample at address ``n_pre`` is stored
(``h = 0``) or one cycle before it (``h = 1``). A slot with ``h = 1`` sees
the same loop 4 eighths shorter. The retune falls on a rising ``clk_obs``
edge and the latency of the observation front is constant, so ``h`` takes
one value in every slot whose retune beat is even and the other value in
every slot whose retune beat is odd. With the pop latency of this design's
observation FIFO, ``h`` is 1 when the retune beat ``b_r`` is even and 0 when
it is odd (``test_adapt_slot``, whose retunes all fall on even beats). An
odd number of cycles with ``s_axis_tready`` low between two slots of a chain
changes the parity of its later retunes. A one-cycle output stall with full
traffic holds ``s_axis_tready`` low for two cycles and leaves it unchanged.

Every stored delay therefore keeps the ``h`` of the slot that measured it,
``hs``. A slot that uses a stored delay ``di + f / 8`` forms ``E = 8 di + f
+ 4 (hs - h)`` with its own ``h`` and uses the integer part ``floor(E / 8)``
and the eighths ``E mod 8``. A delay measured in the slot itself, and ``D0``
with ``f = 0``, are used as they are. The window ``D0 - 33`` to ``D0 + 32``
applies to the stored ``di``. ``DELAY`` shows the stored delay as it was
measured, and ``hs`` cannot be read.

With ``FARROW_EN = 0`` the eighths are measured and stored as above, and a
slot uses its delay rounded to the nearest sub-band sample, halves up. That
is the integer part ``floor((E + 4) / 8)`` with ``f = 0``, where ``E`` is
``8 di + f`` of a delay measured in the slot and the corrected value above
for a stored one. ``D0`` is used as it is. The timing error of the build is
then at most half a sub-band sample whatever ``hs`` and ``h`` are.

Farrow stage
~~~~~~~~~~~~

The correlation reads the error at the slot's delay ``di + f / 8``. With
``FARROW_EN = 1`` a cubic Lagrange interpolator at ``mu = f / 8`` forms

``e[j] = sat(rnd(sum over i = 0..3 of H[f][i] o[j + di - 1 + i], 14), 16)``

for I and Q alike, where ``H[f][i] = round(2^14 L_i(f / 8))`` (round half
away from zero) and ``L_0(u) = -u (u - 1)(u - 2) / 6``, ``L_1(u) = (u + 1)(u -
1)(u - 2) / 2``, ``L_2(u) = -(u + 1) u (u - 2) / 2``, ``L_3(u) = (u + 1) u (u -
1) / 6``. The coefficients at the eight values of ``mu`` are a constant table,
so the Farrow branches collapse to one 4-tap filter per slot. ``H[0]`` is
``0, 16384, 0, 0``, so ``f = 0`` reads ``o[j + di]`` exactly. With
``FARROW_EN = 0``, ``f`` is always 0 and ``e[j] = o[j + di]``. Without the
stage the residual timing error is up to half a sub-band sample, which
limits the cancellation in a region to about 10 dB at its edge.

Correlation
~~~~~~~~~~~

The accumulators are exact two's complement sums of exact products, 48 bits,
over the samples ``m`` of the capture for which ``phi_i[m]`` has all four
lags. The first three samples of the replay only fill the lag history, so
the 1,945 replayed samples give 1,942 accumulated samples, ``m = 106`` to
2,047:

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Index
     - Value
     - Note
   * - ``i*12 - i(i-1)/2 + (j-i)`` for ``i <= j``
     - ``R_ij = sum conj(phi_i) phi_j``
     - 78 entries
   * - ``78 + i``
     - ``p_i = sum conj(phi_i) e``
     - 12 entries
   * - ``90``
     - ``sum abs(e)^2``
     - residual power
   * - ``91``
     - ``sum abs(a)^2``
     - reference energy

``a[m]`` is ``yf_{S,1}[m]`` for the third-order pair and ``yf_{S,2}[m]`` for
the fifth-order pair, summed over the same samples ``m = 106`` to 2,047 as
the other entries, so entry 91 equals the real part of ``R_00`` or ``R_44``.
Each entry's real and
imaginary parts are sums of two products, up to ``2^31`` for full-scale
samples (``-32768 - j32768``), so they are formed in 33 bits and the sums
keep all bits.

Solve and update
~~~~~~~~~~~~~~~~

The solver computes ``delta`` from ``(R + lambda mean(diag R) I) delta = p``
with ``R`` and ``p`` as above, and the update ``c_new = c_old - mu delta``,
where ``c_old = C 2^-E`` is the active bank with its shift. ``c_new`` is
written as mantissas and a shift. The shift ``E`` is the largest value in
0..15 for which every one of the 24 real components ``c`` of ``c_new`` has
``round(c 2^(14+E))`` (round half away from zero) in ``[-32768, 32767]``, and
the mantissas are those rounded values, saturated to 16 bits when ``E`` is 0.
A set whose largest component is at least 1 therefore has ``E = 0`` and the
Q2.14 step, and a smaller set keeps about 15 significant bits.

* ``SOLVE_FAIL`` ends the slot when the solve leaves the solver's range.
  With ``R`` scaled so that its largest component lies in [0.5, 1), that
  is an all-zero ``R``, an ``R`` or ``p`` component of magnitude ``2^44`` or
  more, a pivot that is not positive or is below ``2^-24``, an element of
  ``L`` of magnitude 2 or more, a substitution element of ``2^24`` or more,
  a ``delta`` component of ``2^29`` or more, or a ``c_new`` component that
  does not fit 16 bits at ``E = 0`` (magnitude about 2 or more), so a
  saturated set is never written.
* ``NORM_FAIL`` ends it when ``sum abs(c_new)^2``, computed exactly on the
  written mantissas and shift, is strictly greater than ``NORM_BOUND`` (LSB
  ``2^-24``), that is when the sum of the squared mantissas exceeds
  ``NORM_BOUND 2^(4 + 2E)``.
* The solver's schedule is fixed. ``done`` follows ``start`` by the same
  number of cycles whatever the data, at most 2,500, and the thirteen writes
  of an ``UPDATE`` (the twelve mantissas, then the shift as word 12) take
  the cycles just before ``done``. A failed solve runs the same schedule and
  writes nothing.
* Accuracy: with ``c_ref = c_old - mu delta_ref`` from a double-precision
  solution of the same system, ``norm(c_new - c_ref)`` is at most ``2^-12
  max(norm(c_ref), norm(mu delta_ref))`` for condition numbers up to
  ``10^4``, for every ``c_new`` whose largest component is at least
  ``2^-15``. With ``c_old = 0`` this is the norm-wise relative error of
  ``c_new``. The second term covers an update that cancels most of
  ``c_old``, where no finite precision meets a bound relative to the small
  result. The rounding of the mantissas alone contributes at most ``2^-15
  sqrt(24)`` relative to the largest component, about ``2^-12.7``.

The solver writes ``c_new`` into the inactive bank of ``S`` at the owner
chain only. The scheduler requests the flip at the end of the slot, so the
commit does not depend on when the solve finished.

Outcomes
~~~~~~~~

========================= ==== ======= ==========================================
Outcome                   Code Counted Meaning
========================= ==== ======= ==========================================
``UPDATE``                0    no      new coefficients committed
``IDLE``                  1    no      slot had no ready chain
``ORX_LOST``              2    no      observation reset during the slot
``STREAM_GAP``            3    no      idle beat or output stall in the stream
                                       watch, or a retune wait that reached
                                       its limit with ``clk_obs`` edges seen
``RECONFIG``              4    no      the pair was reconfigured during the slot,
                                       or its ``RTAP`` changed
``LOW_SIGNAL``            5    no      reference energy below ``MIN_ENERGY``
``ORX_TIMEOUT``           6    yes     expected tag never seen, samples stopped,
                                       or no ``clk_obs`` edge in the whole
                                       retune wait
``ORX_TAG``               7    yes     tag changed during capture
``ORX_CLIP``              8    yes     more clipped samples than ``CLIP_LIMIT``
``ALIGN_FAIL``            9    yes     peak at the search edge, or no delay known
``SOLVE_FAIL``            10   yes     pivot or exponent fault
``NORM_FAIL``             11   yes     norm bound exceeded
``OVERRUN``               12   yes     a phase ran past the slot's guard point
``ROLLBACK``              13   yes     the check slot rolled the last update back
========================= ==== ======= ==========================================

An owned slot ends with ``RECONFIG`` when the pair that holds its sub-band
is closed by a pending reconfiguration in any cycle of the slot, its first
and its last cycle included. The pair is closed from the cycle after the
access that makes the pending commit a reconfiguration through the cycle in
which ``b0`` enters and the commit is applied (see Settings changes), so the
slot also ends
with ``RECONFIG`` when ``b0`` falls after its end. A set computed for the old
settings is therefore never committed. An owned slot also ends with
``RECONFIG`` when the cycle after the application of a commit that changed
the ``RTAP`` words of its pair falls in the slot (see Provisional updates,
rollback and quarantine). ``RECONFIG`` replaces any outcome decided
earlier in the slot, so the slot requests no swap and no flip back, raises
no interrupt event, leaves ``FAIL_CNT`` and ``UPDATE_CNT`` unchanged, and
``LAST_OUTCOME`` records ``RECONFIG``.

Provisional updates, rollback and quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* An update stays provisional until a later slot of the same chain and
  sub-band has measured its residual. That check slot compares ``res_new
  E_old`` against ``(1 + margin) res_old E_new``. A grown residual, or any
  counted outcome decided before the check, flips the select back and ends
  the slot with ``ROLLBACK``.
* When the check passes, the provisional flag is cleared before the first
  write to the inactive bank. From then on a failure in the slot discards
  ``c_new`` and never flips the select.
* ``LOW_SIGNAL`` is decided from the alignment's reference energy before the
  alignment's result is used. It changes no coefficient, delay or residual
  and leaves a pending check pending.
* The delay of a sub-band is measured only while its active coefficients are
  all zero (first use, after a reconfiguration, or after software cleared
  them). Later slots use the stored delay and do not re-estimate it from the
  residual.
* An accepted software coefficient write or swap clears that sub-band's
  provisional flag and stored residual, so the next slot measures a new
  baseline and cannot roll back.
* ``RES_POWER`` and ``REF_ENERGY`` show the sub-band's stored residual and
  its reference energy. A slot stores both when its correlation ends and its
  check, if any, passes, so a later ``SOLVE_FAIL``, ``NORM_FAIL`` or
  ``OVERRUN`` keeps the new values and a ``ROLLBACK`` keeps the earlier
  ones. Clearing the stored residual (a reconfiguration of the pair, an
  ``RTAP`` change, an accepted software coefficient write or swap) sets both
  to zero.
* A commit after which any ``RTAP`` word of a pair differs from the set
  applied by the previous commit clears the stored residuals, reference
  energies and provisional flags of both sub-bands of that pair in the cycle
  after its application cycle. A residual measured through the old region
  filter is not compared with one measured through the new filter, because
  a wider filter raises the residual of a good update and the check could
  roll it back. The change is not a reconfiguration. The pair is not closed,
  and its banks, selects and stored delays are kept. An owned slot of that
  pair in which the clearing cycle falls ends with ``RECONFIG``, because it
  measures through the taps it took in its first cycle and would store that
  residual after the clear.
* Consecutive counted outcomes of a chain are counted in ``FAIL_CNT``. An
  ``UPDATE`` clears the count, and an outcome that is not counted leaves it
  unchanged. When a counted outcome brings the count to ``FAIL_LIMIT`` or
  above, the chain is quarantined: every provisional
  update is rolled back, its adaptation stops and ``IRQ_STATUS.QUARANTINE``
  is set. A write of 1 to ``QUAR_RELEASE`` releases it and clears the count.
* ``LAST_OUTCOME`` is written in the last cycle of every slot that the chain
  owned, with the slot's sub-band. An idle slot of the chain's own entry
  writes ``IDLE`` with sub-band 0, unless the chain is quarantined.
* Flips are requested in the last cycle of the slot: the swap of an
  ``UPDATE``, and the flip back of a ``ROLLBACK`` or of a quarantine. Each is
  applied at the chain's next boundary beat. A flip back that finds the
  swap of the same sub-band still waiting cancels it instead (see Settings
  changes). The flip back of a ``ROLLBACK`` and the quarantine's flip back
  of the same sub-band in the same cycle are one request, so the sub-band
  flips back once.

Register map
------------

``paddr`` is a byte address and every register is one 32-bit word. The
global window is at ``0x0000``, and chain ``c`` has a 4 KB window at
``0x1000 (c + 1)``. Fields not listed read as zero and ignore writes.

Access rules:

* Writes complete with no wait state. Reads complete with exactly two wait
  states (``pready`` high in the third cycle of the access phase).
* ``pslverr`` is raised, and nothing changes, for an address outside every
  register, a chain window at or above ``N_CHAIN``, a write to a read-only
  register, a value outside a register's stated range, and the coefficient
  rules below. CFR registers answer ``pslverr`` in a build with ``CFR_EN =
  0``.
* ``pstrb`` selects the byte lanes written. Coefficient words take only
  ``pstrb = 4'hF`` and answer ``pslverr`` otherwise. A command bit acts only
  when its byte lane is strobed. Read accesses ignore ``pstrb``.
* ``pprot`` and ``paddr[1:0]`` are ignored.
* A range check applies to the field value after the strobed lanes are
  merged with the stored value.
* A read returns the register's value in the first cycle of its access
  phase.
* Write-only registers read as zero without an error. A read that ends with
  ``pslverr`` returns zero.
* RC counters are cleared by any write, whatever its ``pstrb``. Reads do not
  clear them.
* With ``FIFTH_EN = 0``, ``CTRL.SB_EN[3:2]`` reads as zero and ignores
  writes, and a ``SWAP`` naming L5 or U5 ends with ``pslverr``.
* A frame table entry may name a chain at or above ``N_CHAIN``. The
  scheduler treats it as an empty entry.

Global window
~~~~~~~~~~~~~

============ ================== ====== ============== ============================================================
Offset       Name               Access Reset          Fields
============ ================== ====== ============== ============================================================
``0x000``    ``ID``             RO     ``0x46554a44`` identification
``0x004``    ``BUILD``          RO     build          [3:0] N_CHAIN, [9:4] FRAME_SLOTS, [16] CFR_EN, [17]
                                                       FIFTH_EN, [18] FARROW_EN
``0x008``    ``MODE``           RW     0              [0] WORK_CONSERVING (shadow)
``0x00c``    ``FRAME_LEN``      RW     FRAME_SLOTS    [5:0] 1 to FRAME_SLOTS (shadow)
``0x010``    ``SLOT_LEN``       RW     40960          [15:0] 16384 to 65535 (shadow)
``0x014``    ``FRAME_COMMIT``   W      \-             [0] apply the shadow frame at the next frame boundary
``0x018``    ``SCHED_STATUS``   RO     0              [0] frame commit pending, [12:8] slot index, [18:16] owner
                                                       chain, [19] owner valid
``0x01c``    ``QUAR_STATUS``    RO     0              [7:0] quarantined chains
``0x020``    ``IRQ_SUMMARY``    RO     0              [7:0] ``irq`` levels
``0x100+4i`` ``FRAME_TABLE[i]`` RW     0              [2:0] chain, [3] valid (shadow), i below FRAME_SLOTS
============ ================== ====== ============== ============================================================

Chain window
~~~~~~~~~~~~

Offsets are within the chain's window. "Shadow" registers take effect on
``COMMIT``; reading one returns the shadow value.

===================== =================== ====== ====== ============================================================
Offset                Name                Access Reset  Fields
===================== =================== ====== ====== ============================================================
``0x000``             ``CTRL``            RW     0      [0] ADAPT_EN (applied at the next slot boundary), [7:4]
                                                         SB_EN for L3, U3, L5, U5
``0x004``             ``COMMIT``          W      \-     [0] apply the shadow settings
``0x008``             ``STATUS``          RO     0      [0] COMMIT_PEND, [1] ADAPT_ACTIVE, [2] QUARANTINED, [7:4]
                                                         FLIP_PEND, [11:8] BANK_SEL, [15:12] PROVISIONAL
``0x00c``             ``SWAP``            W      \-     [3:0] flip the select of the sub-band
``0x010``             ``IRQ_STATUS``      W1C    0      [0] QUARANTINE, [1] UPDATE, [2] FAIL, [3] ROLLBACK
``0x014``             ``IRQ_ENABLE``      RW     0      same fields
``0x018``             ``QUAR_RELEASE``    W      \-     [0] release the quarantine
``0x020``             ``IDLE_CNT``        RC     0      idle input cycles, saturating
``0x024``             ``STALL_CNT``       RC     0      output stall cycles, saturating
``0x028``             ``SAT_CNT``         RC     0      saturated output beats, saturating
``0x02c``             ``LAST_OUTCOME``    RO     0      [3:0] outcome, [5:4] sub-band, [8] valid
``0x030``             ``FAIL_CNT``        RO     0      [3:0] consecutive counted outcomes
``0x040``             ``FWD_CTRL``        RW     0      [0] DPD_BYPASS (shadow)
``0x044``             ``NCO3_FREQ``       RW     0      third-order pair frequency word (shadow)
``0x048``             ``NCO5_FREQ``       RW     0      fifth-order pair frequency word (shadow)
``0x04c``             ``ORX_SETTLE``      RW     0      [15:0] 0 to 2800 ``clk_obs`` cycles (shadow)
``0x050``             ``NOM_DELAY``       RW     0      [10:0] 0 to 1950 sub-band samples (shadow)
``0x054``             ``LAMBDA``          RW     0      [15:0] LSB 2^-20 (shadow)
``0x058``             ``MU``              RW     0x4000 [15:0] Q1.15, at most 0x8000 (shadow)
``0x05c``             ``NORM_BOUND``      RW     0      LSB 2^-24 (shadow)
``0x060``             ``RB_MARGIN``       RW     0      [15:0] LSB 2^-16 (shadow)
``0x064``             ``ALIGN_Q``         RW     0      [4:0] quality shift q (shadow)
``0x068``             ``CLIP_LIMIT``      RW     0      [12:0] clipped samples allowed (shadow)
``0x06c``             ``FAIL_LIMIT``      RW     4      [3:0] 1 to 15 (shadow)
``0x070``             ``MIN_ENERGY``      RW     0      minimum reference energy, compared with bits 47:16 of the
                                                         sum (shadow)
``0x074``             ``CLIP_LEVEL``      RW     0x7fff [15:0] raw component magnitude that counts as clipped
                                                         (shadow)
``0x080+4S``          ``ORX_TUNE[S]``     RW     0      [15:0] tune code (shadow)
``0x090+4S``          ``NORM_GAIN[S]``    RW     0      {Q, I} Q2.14 (shadow)
``0x0a0+8S``          ``RES_POWER[S]``    RO     0      stored residual power, low word then bits 47:32
``0x0c0+4S``          ``UPDATE_CNT[S]``   RO     0      committed updates
``0x0d0+8S``          ``REF_ENERGY[S]``   RO     0      reference energy of that residual, low word then bits 47:32
``0x0f0+4S``          ``DELAY[S]``        RO     0      [11:0] integer delay ``di`` (two's complement), [14:12]
                                                         eighths ``f``, [15] valid
``0x100+64S+4i``      ``XTAP[S][i]``      RW     0      [15:0] Q1.15, i = 0..15 (shadow)
``0x200+64S+4i``      ``ITAP[S][i]``      RW     0      [15:0] Q2.14, i = 0..15 (shadow)
``0x400+128S+64K+4i`` ``COEF[S][K][i]``   RW     0      {Q, I} Q2.14 mantissa, bank K, i = 0..11
``0x430+128S+64K``    ``COEF_EXP[S][K]``  RW     0      [3:0] shift ``E`` of bank K, word 12 of the bank
``0x600+192P+4i``     ``RTAP[P][i]``      RW     0      [15:0] Q1.15, i = 0..47, pair P (shadow)
``0x800``             ``CFR_CTRL``        RW     0x3    [0] stage 1 bypass, [1] stage 2 bypass (shadow)
``0x804+4T``          ``CFR_THRESH[T]``   RW     0      [15:0] threshold, 0 to 32767, stage T (shadow)
``0x900+256T+4i``     ``CFR_PULSE[T][i]`` RW     0      {Q, I} Q1.15, i = 0..28 (shadow)
===================== =================== ====== ====== ============================================================

``S`` is the sub-band (0 L3, 1 U3, 2 L5, 3 U5) and ``P`` the pair (0 third,
1 fifth). RC counters are cleared by any write; an event in the cycle of the
write is lost.

With ``FIFTH_EN = 0`` the fifth-order registers answer ``pslverr`` for reads
and writes alike, so no write can reconfigure the fifth-order pair:

================ ================================
Register         Offsets
================ ================================
``NCO5_FREQ``    ``0x048``
``ORX_TUNE``     ``0x088`` to ``0x08c``
``NORM_GAIN``    ``0x098`` to ``0x09c``
``RES_POWER``    ``0x0b0`` to ``0x0bc``
``UPDATE_CNT``   ``0x0c8`` to ``0x0cc``
``REF_ENERGY``   ``0x0e0`` to ``0x0ec``
``DELAY``        ``0x0f8`` to ``0x0fc``
``XTAP``         ``0x180`` to ``0x1fc``
``ITAP``         ``0x280`` to ``0x2fc``
``COEF``         ``0x500`` to ``0x5f0``
``RTAP``         ``0x6c0`` to ``0x77c``
================ ================================

Coefficient access
~~~~~~~~~~~~~~~~~~

Software reads either bank at any time. The rules for ``COEF`` apply to
``COEF_EXP`` alike. A write to ``COEF`` or ``SWAP`` of a chain is accepted only while all of these hold, and otherwise ends with
``pslverr`` and changes nothing:

* ``STATUS.ADAPT_ACTIVE`` of the chain is clear;
* no flip of any sub-band of the chain is pending (``FLIP_PEND`` is zero);
* for ``COEF``, the bank written is the inactive bank of its sub-band;
* for ``SWAP``, no sub-band named in the write has a pending flip.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB ``COEF`` write and solver write
     - Cannot meet. The solver writes only for a chain whose adaptation is
       active, and ``ADAPT_ACTIVE`` changes only at a slot boundary.
   * - ``COMMIT`` while one is pending
     - Merged into one application.
   * - Shadow write in the application cycle
     - Not applied by this commit. It waits for the next one.
   * - Reconfiguration and a flip at the same boundary
     - The banks are cleared, the flip is cancelled and the select keeps its
       value. ``FLIP_PEND`` falls in the next cycle, or with ``CFR_EN = 1``
       in the cycle after the entry of ``b0 + 36``.
   * - ``COEF`` write in the cycle of a reconfiguration clear
     - Cannot meet. ``FLIP_PEND`` of the pair is high from the cycle after
       the closing access through the clear, so the write ends with
       ``pslverr``.
   * - Rollback and a flip of the same sub-band still waiting
     - The waiting flip is cancelled and the active bank stays.
   * - Software swap and hardware flip
     - Cannot meet. A software swap needs ``ADAPT_ACTIVE`` clear.
   * - ``COMMIT`` during a slot of the chain
     - Applied at the chain's boundary. The slot keeps the adaptation
       settings of its first cycle but ``MIN_ENERGY``, ``RB_MARGIN`` and
       ``FAIL_LIMIT`` (Slot sequence). A reconfiguration of the slot's pair
       ends the slot with ``RECONFIG``.
   * - ``COMMIT`` applied in the first cycle of ``orx_retune``
     - The slot keeps the adaptation settings in force before it, but
       ``MIN_ENERGY``, ``RB_MARGIN`` and ``FAIL_LIMIT``. The new ones are
       used from the next retune.
   * - Solver write and a reconfiguration clear of its pair
     - The write is dropped, and so are the rest of the slot's writes.
   * - ``FRAME_COMMIT`` completing in the last cycle of a frame
     - Applied at the end of the following frame.
   * - W1C write and a new event on the same ``IRQ_STATUS`` bit
     - The event wins and the bit stays set.
   * - Counter clear and an event in the same cycle
     - The clear wins.
   * - APB access during a datapath reset
     - Waits with ``pready`` low.

Interrupts
~~~~~~~~~~

``irq[c]`` is high while ``IRQ_STATUS & IRQ_ENABLE`` of chain ``c`` is
non-zero.

Internal interfaces
-------------------

These are not ports of the block, but several units meet on them and the
proofs and unit tests use them.

Chain settings
~~~~~~~~~~~~~~

``fuj_regs`` holds the shadow settings. Each chain receives its shadow
forward settings as one vector (field offsets ``FUJ_FC_*`` in
``fuj_dpd_defs.vh``) and a level ``commit_pend``. The chain copies the vector
into its active settings at its next boundary beat and pulses
``commit_done``, which clears ``commit_pend`` and makes ``fuj_regs`` copy the
adaptation settings to their active copies in the same cycle. The chain
compares old and new settings per pair and pulses ``reconfig[1:0]``.

Coefficient write bus
~~~~~~~~~~~~~~~~~~~~~

The solver drives ``coef_wr_valid``, ``coef_wr_chain[2:0]``,
``coef_wr_sb[1:0]``, ``coef_wr_idx[3:0]`` and ``coef_wr_data[31:0]`` to every
chain. Each chain's ``fuj_coef_bank`` decodes its own chain number and writes
the inactive bank of the sub-band. Index 12 carries the shift ``E`` in bits
3:0.

Phase handshake
~~~~~~~~~~~~~~~

The scheduler drives ``slot_clear`` (one cycle, returns every shared unit to
idle and discards its results) and per unit ``start`` (one cycle, with the
owner chain and sub-band stable from ``start`` to the end of the slot). A
unit answers with ``done`` (one cycle) and ``outcome[3:0]`` valid with it;
``UPDATE`` means the phase succeeded.

The scheduler also drives ``slot_live``, which is high in every cycle of an
owned slot whose phases still run and in which no outcome is decided. It
falls in the cycle of the decision, whatever the outcome. The alignment
stores a measured delay at the end of the cycle of its ``done``, and only
when ``slot_live`` is high in that cycle. A slot that ends in that cycle, with
``LOW_SIGNAL`` among others, therefore stores nothing, and so does a search
that goes on after its slot has ended. The correlation takes its delay from
the alignment's result, not from the stored one.

Accumulator ports
~~~~~~~~~~~~~~~~~

``fuj_corr_acc`` is started by ``ca_start``, which clears the accumulators
and latches ``ca_pair`` (0 third-order, 1 fifth-order). Samples arrive on
``ca_valid``/``ca_ready`` with ``ca_phi[95:0]`` ({y3, y2, y1}, each {Q, I})
and ``ca_err[31:0]``, and ``ca_last`` marks the last one. The first three
samples only fill the lag history and are taken back to back. From the
fourth on, at most one sample is taken every six cycles. ``ca_done`` pulses
once the last product is accumulated, 10 cycles after the last sample is
taken, with ``ca_outcome`` always ``UPDATE``. ``slot_clear`` aborts and
clears without ``done``, and it wins over a ``ca_start`` in the same cycle.

The solver reads entry ``acc_rd_idx[6:0]`` (index as in the correlation
table) and gets ``acc_rd_data[95:0]`` ({imaginary, real}, 48 bits each) one
cycle later. Indexes 92 to 127 read zero.
