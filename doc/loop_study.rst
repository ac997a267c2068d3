Loop study
==========

The reference model closes the adaptation loop of one chain around a PA
model and measures the first-adjacent-channel improvement that the
requirements ask for. This note records the ceiling of the adopted forward
path, what software can do to raise it, the fifth-order spill term, and the
loop control that we propose for the RTL, with its figures after 16 and 64
updates of the chain. All runs are in the model only. The RTL has the
adopted filters but none of the loop control described here.

Setup
-----

The stimulus is the 100 MHz carrier of ``dv/tests/cases/carrier_100m.hex``
(-15 dBFS rms, 9 dB PAPR). The PA is the class-AB memory polynomial
(orders 1, 3 and 5, memory depth 3) that L. Ding et al. use in the
simulation results of "A robust digital baseband predistorter constructed
using memory polynomials", IEEE Transactions on Communications, 2004, and
which they take from J. Kim and K. Konstantinou, "Digital predistortion of
wideband signals based on power amplifier model with memory", Electronics
Letters, 2001. We could read neither paper, so we give no section number.
The nine coefficients were checked against several independent public
implementations that cite the 2004 paper, and the large majority agree with
every value we use.

* Tap ``d`` of the PA is placed ``d`` samples apart at 921.6 MS/s, so its
  memory spans 2.2 ns. The source's own sample interval is not used.
* Only the drive is scaled. It was set once, on the carrier without DPD,
  for a mean first-adjacent ACLR of -30 dBc, and never on a DPD result. The
  output scale makes the small-signal gain one. At that drive the gain is
  compressed by 2.7 dB at the carrier peak.
* ``pa_model.py --write`` writes the drive, the output scale and the
  coefficients to ``dv/tests/cases/pa_model.txt``, which the SystemVerilog
  testbench reads too, and ``--check`` compares the file with the generator.

======== ================ ===================
Region   Bypass ACLR, dBc Measured by
======== ================ ===================
L3       -30.80           ``make test_aclr_model``
U3       -29.33
L5       -52.77
U5       -51.82
======== ================ ===================

The loop uses the model's bit-exact forward path with the adopted filters
(32-tap ``XTAP`` and ``ITAP``, 96-tap region filter, correlation past the
regenerated transient, as the interface specification states them), the
correlation and a double precision solve. Each slot captures 8,192
reference samples and the ORx model adds noise at -80 dBFS. ``LAMBDA`` is
2^-6, the norm bound is 4, ``RB_MARGIN`` is 0.25 and ``MU`` is the reset
value 0.5, except in the runs of the adopted loop control, which program
0.25. We count every slot of the chain as one of its updates, check
and monitor slots included, so 16 updates are 16 slots.

A ceiling case has no loop. It finds the coefficients by Gauss-Newton on
the PA output itself, with a finite-difference Jacobian, and minimizes the
power within 49.14 MHz of the centre of each adapted region. It estimates
the best that the forward path can hold. Two iterations from zero are used.

Ceiling of the adopted forward path
-----------------------------------

======================================= ====== ====== ====== ======
Case (improvement over bypass, dB)      L3     U3     L5     U5
======================================= ====== ====== ====== ======
All four sub-bands adapted              16.78  14.98  2.87   5.55
L3 and U3 alone                         16.39  16.13  -2.97  -3.50
L3 alone                                15.31  1.22   -1.81  -5.09
L5 and U5 alone                         0.26   -0.18  9.76   8.82
16-tap filters before the change        10.92  10.58  -3.20  -2.53
======================================= ====== ====== ====== ======

Figures of sub-bands that a case does not adapt show what the adapted ones
do to them. U3 misses 15 dB even with ideal coefficients, and the
fifth-order pair reaches about 10 dB only when the third-order pair is
idle. With the third-order pair at work, the fifth-order regions carry its
spill and stay within a few dB of bypass.

Programmable ceiling
--------------------

Software programs the tap values and the NCO frequencies. The taps are real
and symmetric, so every extractor and interpolator response is symmetric
about the sub-band centre. An asymmetric response, which passes more of
the carrier side, is reached only by moving the pair NCO toward the
carrier.

=============================================== ====== ====== ====== ======
Programmed change (all four adapted), dB        L3     U3     L5     U5
=============================================== ====== ====== ====== ======
Adopted tap design, NCO3 100, NCO5 200 MHz      16.78  14.98  2.87   5.55
XTAP and ITAP pass 70 MHz                       16.58  14.37  3.25   4.35
Pass 90 MHz, stop 125 MHz                       16.81  16.16  -2.04  2.43
Third-order stop weight 1                       17.45  16.65  -4.37  -1.82
NCO3 90 MHz                                     17.74  18.22  1.79   4.30
NCO3 85 MHz                                     18.26  19.24  1.22   3.44
NCO3 80 MHz                                     18.29  19.46  1.40   3.26
NCO5 185 MHz                                    17.54  15.42  3.00   5.16
NCO3 85 MHz, third-order stop weight 1          19.17  18.64  -3.08  -1.80
NCO3 85, NCO5 190 MHz (adopted)                 18.34  19.20  2.35   4.04
NCO3 85, NCO5 190 MHz, L3 and U3 alone          17.80  19.17  -1.01  0.88
NCO3 85, NCO5 190 MHz, L5 and U5 alone          0.17   -0.19  10.22  9.46
=============================================== ====== ====== ====== ======

The NCO move is the only change that lifts both third-order sub-bands well
past 15 dB. The tap designs trade the third-order pair against the
fifth-order pair. We adopt NCO3 at 85 MHz and NCO5 at 190 MHz with the
adopted tap design, the best balance of the four sub-bands.

A moved NCO needs the observation path to follow:

* The ORx tune code stays on the region centre (100 or 200 MHz), so the
  region filter stays a real symmetric filter centred on the region. The
  tune code is already its own register, so only its value changes.
* The regenerated terms leave the capture unit's extractor at the NCO
  frequency. Before the region filter copy they must be moved by the
  offset between the ORx tune and the pair NCO. This takes one offset NCO,
  with zero phase at the retune edge and sample ``m`` timed at the
  extractor's centre tap, and one complex multiply per regenerated term at
  the sub-band rate. The alignment reference is one of those terms and
  needs nothing else.
* What is left of the phase is constant within a slot and becomes part of
  the loop gain. The measured loop gain of L3 and U3 is rotated by -68 and
  -72 degrees with the NCO at 85 MHz, against -64 and -66 degrees at
  100 MHz (``make aclr_model_study``, second and first gain tables).
* A change of the offset is a reconfiguration of the pair.

The model runs this with ``--orx-centre``.

Fifth-order spill term
----------------------

The third-order correction ``d`` reaches the fifth-order regions through
the PA as ``2 abs(x)^2 d`` (same side, L3 into L5) and ``x^2 conj(d)``
(opposite side, U3 into L5, and the mirror for U5). We put a term that
carries both into the empty ``b1`` slot of the fifth-order pair. Both
``abs(x)^2`` and ``x^2`` go through the same-side third-order mixer and
extractor. The same-side product uses that sub-band's third-order
predistorter output, the opposite-side product the conjugate of the other
one, and the combined term is the same-side product plus half the
opposite-side product. The third-order output is ready only after the
fifth-order sum has started, so the product is delayed by a lag of one or
more sub-band samples. Lag 0 does not fit the 80-cycle budget and is shown
for reference. These cases keep the NCOs at 100 and 200 MHz.

================================================ ====== ====== ====== ======
Term in the ``b1`` slot (all four adapted), dB   L3     U3     L5     U5
================================================ ====== ====== ====== ======
None (adopted)                                   16.78  14.98  2.87   5.55
Both sides, lag 0 (reference only)               16.32  14.98  2.75   5.05
Both sides, lag 1                                16.33  14.96  2.82   4.82
Both sides, lag 2                                16.28  14.92  2.86   4.83
Same side, lag 1                                 16.33  14.94  2.85   4.74
Opposite side, lag 1                             16.30  14.93  2.79   4.97
================================================ ====== ====== ====== ======

No variant raises L5 or U5, even at lag 0, so the term is not built. The
fifth-order miss is set by the fifth-order forward path, which reaches
about 10 dB alone, and by the third-order correction that lands in the
same regions.

Loop gain
---------

The loop gain of a sub-band is measured with the capture data held fixed.
A step of -0.25 times the first fit is applied to the sub-band's
coefficients, the fit is taken again, and the gain is the projection of
the change of the fit on the step. An ideal loop has a gain of one at zero
phase. Coupling is the change of another sub-band's fit, relative to its
own first fit. The residual is the region-filtered error power after the
step over the one before it.

====== ===== ====== ======== ====== ====== ====== ======
Step   Gain  Phase  Residual To L3  To U3  To L5  To U5
====== ===== ====== ======== ====== ====== ====== ======
L3     0.726 -68.4  0.928    \-     0.343  0.958  0.590
U3     1.066 -71.5  0.844    0.317  \-     0.560  0.871
L5     1.241 13.7   1.031    0.147  0.067  \-     0.316
U5     1.112 20.0   0.957    0.073  0.172  0.374  \-
====== ===== ====== ======== ====== ====== ====== ======

Phases are in degrees. These are the adopted NCOs (``make
aclr_model_study``, second table). The third-order gain is rotated by about
70 degrees, and a third-order step moves the fifth-order fits by 0.56 to
0.96 of their own size. The L5 step of -0.25 times its fit raises
its own residual.

Loop control
------------

The model's loop control (``--loop-control``) is the plan for the RTL. The
constants are the model's defaults, and the make targets program ``MU`` to
0.25 (``0x2000``).

* **Rotation.** The chain visits its enabled sub-bands in the order L3,
  U3, L5, U5. An active visit has ``VISIT`` = 4 slots. Its last slot checks
  the pending update and commits none, so no sub-band leaves a visit with
  a provisional update, and no other sub-band commits between an update,
  its check and the gain measurement of that check.
* **Settling.** Every active visit leaves its sub-band settled, with the
  residual and reference energy of the set it kept as the baseline. A
  settled sub-band's visit is one monitor slot.
* **Rebase.** A monitor slot compares with the baseline only if no
  sub-band of the chain has changed its coefficients on air since the
  baseline was taken. Otherwise its capture becomes the new baseline and
  the slot ends with ``CONFIRM``. With nothing committed in between, the
  sub-band resumes (the slot becomes the first of an active visit) only if
  its residual rose by more than ``MON_MARGIN`` = 0.5 over the baseline.
* **Gain estimate.** Each sub-band holds a complex loop gain ``g`` (Q2.14,
  reset 1), and the update is ``c_new = c_old - (mu / g) delta``. A check
  slot measures the gain along the step ``s`` under check, read as the
  difference of the two banks. The fit it was made from is ``-(g / mu) s``,
  so with the new fit ``delta`` the change is ``d = delta + (g / mu) s``
  and the measurement is ``s^H d / s^H s``. It is kept if ``abs(s^H d)^2``
  is at least ``s^H s d^H d / 4``, if its magnitude is within 1/4 to 2,
  and, after the first one, if it is within 90 degrees of ``g``. It then
  replaces ``g``. Until the first kept measurement the step is ``MU >> 2``
  (probe step).
* **Step.** The step is ``mu = MU >> k`` with ``k`` in 0 to 3. A failed
  check, ``NORM_FAIL`` or ``SOLVE_FAIL`` sets ``k`` to one more than the
  shift of the step that failed. A passing check whose residual is
  strictly lower (``res_new E_old < res_old E_new``) takes one off.

A failed check flips back and ends the slot with ``ROLLBACK`` as before,
and the next slot of the visit solves again from the restored set with the
new gain and the smaller step. A check that passes confirms its update
even when the new solve of the same slot ends with ``NORM_FAIL`` or
``SOLVE_FAIL``. The failure only adds to ``k``. A step that rounds to the
active set writes nothing and ends with ``HOLD``, as does the last slot of
a visit that had nothing to check. A reconfiguration of a pair
sets ``g`` of both its sub-bands to the software value, ``k`` to 0, clears
their settled flags and drops a measurement in progress with the pending
check. The rotation then starts again at L3.

Every part uses the solver's complex MAC and its reciprocal square root.
The measurement needs three dot products of twelve terms and the
reciprocals of ``s^H s``, ``abs(g)^2`` and ``MU``, once per slot, in the
solver after the solve. The rotation, the settled flags, ``k`` and the
monitor compare sit in the scheduler, and the monitor compare is the
rollback test on the stored baseline.

Why the rebase rule
~~~~~~~~~~~~~~~~~~~

The loop control of the previous plan had no rebase rule, took gain
measurements at a quality of 1/16, resumed a settled sub-band at
``RB_MARGIN`` and ran at ``MU`` = 0.5. Its stability pass held for few
starts of the chain's slots. The traces show two effects:

* After the first round every monitor finds its residual raised by the
  other sub-bands' visits. L3 and U3 move each other's residual by up to
  8 dB and the third-order pair raises the fifth-order residuals by up to
  16 dB. The monitor resumes the sub-band, whose visit lowers its own
  residual by raising its partner's, and the pair ping-pongs.
* Two captures of one slot sequence fall on different stretches of the
  carrier. With the coefficients held, the normalized residual of L3
  changes by 0.7 to 1.0 dB from one capture to the next at zero
  coefficients and by up to 2 dB part-way through adaptation, where
  ``RB_MARGIN`` is 0.97 dB. Checks and monitors then decide on which
  stretch they saw.

The rebase rule removes the first effect, ``MON_MARGIN`` keeps the monitor
out of the capture spread, and ``MU`` = 0.25 halves the spill of each step
into the other regions. A gain quality of 1/16 lets a change of the fit
that is independent of the step through about half the time ((15/16)^11
for twelve complex terms), against 4 % at 1/4 ((3/4)^11).

Results
-------

``make test_aclr_model_loop_control`` starts the loop at offset 0 with ORx
seed 1:

========= ============ =========================== =========== ==============================
Sub-band  Bypass, dBc  After 16 updates, dBc       Improvement Outcomes in the 16
========= ============ =========================== =========== ==============================
L3        -30.80       -32.07                      1.28        ``UPDATE`` 3, ``ROLLBACK`` 1
U3        -29.33       -32.33                      3.00        ``UPDATE`` 3, ``CONFIRM`` 1
L5        -52.77       -52.01                      -0.76       ``UPDATE`` 2, ``ROLLBACK`` 2
U5        -51.82       -52.30                      0.48        ``UPDATE`` 2, ``ROLLBACK`` 2
========= ============ =========================== =========== ==============================

From the 16th to the 64th update no region rose, and the chain was not
quarantined. With ``--trace`` the run prints every slot with its outcome,
residual, gains and step shifts.

``make aclr_model_sweep`` starts the same loop at eight offsets over one
carrier period (1,024 sub-band samples apart, where one slot moves the
capture by 4,096) with ORx seeds 1 and 2. ACLR is always measured on the same
16,384 samples of the carrier.

============================================== ====== ====== ====== ======
Sweep, 16 cases (dB)                           L3     U3     L5     U5
============================================== ====== ====== ====== ======
Lowest improvement after 16 updates            -0.19  -0.57  -2.16  -1.83
Highest improvement after 16 updates           1.82   3.03   1.18   2.31
Largest rise, updates 16 to 64                 0.00   0.00   0.00   0.00
============================================== ====== ====== ====== ======

Two more carriers (the shipped generator settings with seeds 2 and 3) were
run by hand at offsets 0 to 3072 with ORx seed 1. All eight cases meet the
stability limit. The lowest improvements are -0.62, 0.28, -2.72 and -2.53
dB (carrier 2) and 1.64, -0.43, -5.93 and -5.42 dB (carrier 3), and one
case resumed a sub-band after update 16 and rose by 0.52 dB in L5.

On the shipped carrier every case meets the stability limit and none is
quarantined. The rise is
zero because, with the PA unchanged, no sub-band resumes after the first
round: every first monitor rebases and no later monitor sees a rise past
``MON_MARGIN``. The 16..64 test therefore shows that the loop holds what
it has, and does not exercise a resumed visit. The target is missed in
every sub-band by at least 11.9 dB, and L5 and U5 end below bypass at several
offsets.

The same sweep with the rules of the previous plan (``--no-rebase
--gain-quality 0.0625 --monitor-margin 0x4000``, ``MU`` 0.5, ORx seed 1):

====== ====== ====== ====== ====== ====== ====== ====== ====== ===========
Offset L3     U3     L5     U5     Rise L3 Rise U3 Rise L5 Rise U5 Stability
====== ====== ====== ====== ====== ====== ====== ====== ====== ===========
0      3.96   4.78   4.51   3.49   0.00   0.12   0.31   0.04   met
1024   -4.57  -6.48  -16.95 -16.81 2.71   2.09   1.58   2.93   missed
2048   0.29   -3.08  -10.10 -9.84  10.83  9.09   11.39  14.77  missed
3072   0.14   -2.99  -10.65 -9.91  12.06  10.18  16.32  17.75  missed
4096   0.93   -2.23  -9.65  -8.97  10.67  8.50   12.85  14.69  missed
5120   3.54   -0.69  -5.47  -2.79  6.57   4.52   8.50   11.93  missed
6144   3.00   -0.70  -3.47  -3.57  0.00   0.00   0.00   0.00   met
7168   3.55   5.47   4.08   4.15   0.00   0.06   0.37   0.01   met
====== ====== ====== ====== ====== ====== ====== ====== ====== ===========

These runs were started by hand with ``closed_loop.py --loop-control
--stability 64 --start-offset N``, the programmed NCOs and the options
above. The case at offset 3072 is quarantined at slot 62. Rules in between
were run the same way over the eight offsets with ORx seed 1. The table
gives the options added to the adopted defaults, the lowest improvement
after 16 updates and the largest rise from the 16th to the 64th (L3, U3,
L5, U5):

================================================================================= ============================ ========================
Options                                                                           Lowest at 16                 Largest rise
================================================================================= ============================ ========================
``--mu 0x4000 --gain-quality 0.0625 --monitor-margin 0x4000``                     -4.57, -6.48, -16.95, -16.81 0.30, 0.06, 0.95, 0.20
``--gain-quality 0.0625 --monitor-margin 0x4000``                                 1.31, -1.70, -5.18, -5.51    0.15, 0.00, 0.51, 0.04
``--mu 0x4000 --gain-quality 0.0625 --monitor-margin 0x4000 --rb-margin=-0x2000`` 0.14, -2.99, -10.65, -9.91   0.00, 0.00, 0.00, 0.00
``--gain-quality 0.0625 --monitor-margin 0x4000 --rb-margin=-0x2000``             0.00, 0.00, 0.00, 0.00       0.00, 0.00, 0.00, 0.00
``--gain-quality 0.0625 --monitor-margin 0x4000 --settle 2``                      1.31, -1.70, -5.18, -5.51    4.27, 4.98, 12.74, 13.56
``--monitor-margin 0x4000``                                                       0.12, -0.56, -2.16, -1.81    0.08, 0.00, 0.70, 0.30
``--visit 2 --rounds 2``                                                          -0.43, -0.38, -3.11, -3.10   0.00, 0.00, 0.00, 0.00
``--check-same``                                                                  -0.51, -0.80, -4.30, -4.30   0.00, 0.00, 0.00, 0.00
``--probe-shift 1``                                                               -0.99, -1.86, -6.60, -6.13   0.00, 0.00, 0.00, 0.00
================================================================================= ============================ ========================

The first row is the previous plan with the rebase rule. ``--rb-margin=-0x2000``
makes a check pass only if the residual fell by an eighth, ``--settle 2``
settles a sub-band only after a visit that lowered its residual by less
than a quarter, and ``--check-same`` compares the residual with the one
predicted for the set before the step on the same capture. These runs and
the previous rules' sweep were made before the model took the rules of
the plan for a step that rounds to no change (``HOLD``), for the shift
after a failed step (one more than the shift that failed) and for the
failure count per sub-band. The sweep of the adopted rules was made after.

A check that must lower the residual rolls back nearly every step, and a
loop that may resume keeps losing after update 16. The check on the same
capture, ``abs(e - g phi s)^2`` from the gain estimate, passes steps that
the scalar gain describes badly.

The study runs the variants below (``make aclr_model_study``) with the
rules of the previous plan and the adopted NCOs unless a case says
otherwise. Its table was measured with the model of the previous plan and
was not rerun. The second line of a loop control case is the largest rise from
the 16th to the 64th update. The last two cases were run alone with the
study's options. The case started one slot later spends slot 0 on a
reconfiguration and then runs 16 slots, so its captures fall on the other
half of the carrier period.

================================================ ====== ====== ====== ====== ==========================
Case                                             L3     U3     L5     U5     Outcomes other than
                                                                             ``UPDATE`` and ``CONFIRM``
================================================ ====== ====== ====== ====== ==========================
Present loop, 16-tap filters                     -5.87  -5.61  -20.35 -22.98 ``ROLLBACK`` 3, ``NORM_FAIL`` 5
Present loop, adopted filters                    -6.29  -5.62  -13.94 -19.47 ``NORM_FAIL`` 7, ``ROLLBACK`` 3
First proposal, gain measured with the PA known  4.44   4.73   -1.00  -0.65  ``ROLLBACK`` 3
Loop control, previous plan                      3.96   4.78   4.51   3.49   ``ROLLBACK`` 3
Largest rise, updates 16 to 64                   0.00   0.12   0.31   0.04
Loop control, NCO3 100, NCO5 200 MHz             6.30   -0.08  -2.37  -1.83  ``ROLLBACK`` 4
Largest rise, updates 16 to 64                   0.00   0.00   0.00   0.00
Loop control, no gain estimate                   -0.99  0.41   -2.43  -2.87  ``ROLLBACK`` 7
Largest rise, updates 16 to 64                   9.54   11.24  21.14  22.97
Loop control with retry                          4.01   4.71   4.32   3.45   ``ROLLBACK`` 2, ``RETRY`` 1
Largest rise, updates 16 to 64                   0.78   0.01   2.15   0.66
Loop control, no settling                        3.96   4.78   4.51   3.49   ``ROLLBACK`` 3
Largest rise, updates 16 to 64                   3.85   6.89   14.64  12.87
Loop control, gain per basis order               -0.35  -2.75  -7.01  -5.80  ``ROLLBACK`` 7
Largest rise, updates 16 to 64                   4.27   2.55   7.60   10.25
Loop control, ``VISIT`` 2                        -0.40  -0.36  -2.44  -2.52  ``ROLLBACK`` 2
Largest rise, updates 16 to 64                   0.00   0.00   0.00   0.00
Loop control, ``VISIT`` 8                        3.23   4.31   -1.66  -0.33  ``ROLLBACK`` 3
Largest rise, updates 16 to 64                   6.51   6.25   9.93   14.49
Loop control, reconfiguration at slot 24         3.96   4.78   4.51   3.49   ``ROLLBACK`` 3
Largest rise, updates 16 to 64                   11.84  13.47  23.94  23.12
Loop control, started one slot later             0.74   -2.39  -9.95  -9.24  ``RECONFIG`` 1, ``ROLLBACK`` 3
Largest rise, updates 17 to 65                   10.55  8.39   12.60  14.49
================================================ ====== ====== ====== ====== ==========================

Drift after settling
~~~~~~~~~~~~~~~~~~~~

``--drift-at 32 --drift-db 1`` drives the PA 1 dB harder from slot 32 on,
which raises the bypass ACLR of L3 from -30.80 to -26.69 dBc and every
normalized residual by about 4 dB. Started at offset 0 (run by hand, with
the options of ``make test_aclr_model_loop_control``), L3 is monitored
first and resumes, its two updates are rolled back, and its commits make
the baselines of U3, L5 and U5 stale. Their monitors then rebase on the
drifted residuals and never resume. After 64 slots the improvement over
the driven PA's bypass is 0.89, 2.08, -0.86 and -0.24 dB, exactly what the
held set gave at the drift. At offset 2048 it is 1.26, 1.88, 0.21 and 1.51
dB against 1.30, 2.10, 0.61 and 1.51 at the drift. The rebase rule keeps
the loop stable only by hiding a drift from all but the first sub-band
monitored. A resumed visit also starts with the smallest step whenever a
probe step failed in the first round, because the failed probe sets ``k``
to ``PROBE_SHIFT`` + 1, which is ``STEP_MAX`` (L3, L5 and U5 in the run at
offset 0).

With ``--rebase-scope pair`` a baseline goes stale only on commits of its
own pair. The 16 cases of ``make aclr_model_sweep`` then give the same
figures (run by hand with the option added), and under the same drift L5
resumes as well as L3. Its visits do not win anything back: after 64 slots
the improvement over the driven PA's bypass is 0.89, 2.05, -0.95 and -0.43
dB at offset 0 and 1.27, 1.76, 0.01 and 0.50 dB at offset 2048.

Causes
------

* **The ceiling is not the limit in L3 and U3.** With the adopted NCOs
  the forward path holds 18 to 19 dB in both, and the loop reaches a
  quarter of that.
* **The loop gain is not a scalar.** It is rotated by about 70 degrees,
  and its size and angle differ between directions of the twelve
  coefficients, because the correction is largest at the envelope peaks,
  where the PA's AM/PM acts. A scalar gain per sub-band, measured by the
  block or, in the first proposal, with the PA known, stops at 4 to 6 dB
  within three updates. One gain per basis order does worse.
* **The loop lacks the Jacobian, not the objective.** The ceiling's
  coefficients are large and cancel between ``b1``, ``b2`` and ``b3``.
  Gauss-Newton on the loop's own region-filtered ORx error, with a
  finite-difference Jacobian and no ORx noise, reaches 11.38 dB in L3
  alone in two iterations, against 15.31 dB for the ceiling of L3 alone.
  A 12 x 12 gain matrix measured once at zero, with its inverse truncated
  at a tenth of the largest singular value, gives 2.63 dB in four updates
  (``make aclr_model_study``). A loop would
  need a Jacobian that follows the correction, which takes 24 captures per
  sub-band and does not fit the slot budget.
* **Later visits undo the first.** Without settling, a second visit of a
  sub-band starts from a residual that the other sub-bands' commits have
  raised, and its trial steps are on air. The ACLR then rises by up to
  about 15 dB between the 16th and the 64th update.
* **The result depends on the data of the first captures.** The
  residual of one capture is not comparable with another's to better than
  about 1 to 2 dB, and the gain estimate depends on which fits it
  compares. With the previous rules the loop ended below bypass in U3, L5
  and U5 at most starts and missed the stability limit at five of eight
  offsets. The adopted rules make the stability hold over the sweep by
  never resuming a sub-band for a rise that the chain's own commits caused,
  but the first round still gains between -2.2 and 3.0 dB depending on the
  start.
* **The fifth-order regions follow the third-order correction.** A
  third-order step moves the fifth-order fits by more than half their size,
  and the fifth-order pair alone holds about 10 dB at most.

What was not done
-----------------

* The PA coefficients were not checked against the text of the paper.
* No loop with a gain model richer than one scalar per basis order was
  tried in the slot budget. A Broyden update of a 12 x 12 gain, or
  regressors weighted by an envelope-dependent gain, would need storage
  or correlation time that the slot does not have, and the matrix measured
  at zero already fell short.
* A fifth-order pair fed from the third-order corrected signal would carry
  the spill exactly, but it doubles the correction pipeline and cannot fit
  the 80-cycle limit, so it was not pursued.
* The model's quarantine is only counted. A run that reaches
  ``FAIL_LIMIT`` is reported and goes on adapting. The model keeps one
  failure count per chain, not the per-sub-band count of the plan.
* The sweep covers start offsets and two ORx seeds of the shipped carrier,
  and two more carriers at four offsets. One PA drive only.
* The faults, disables, quarantine and the per-sub-band failure count of
  the plan are not modelled. Neither is the rounding of the gain and the
  step factor, which the model holds in double precision.
* The ceilings minimize the power of all adapted regions together, so the
  fifth-order ceilings are dominated by the third-order regions and are
  estimates, not bounds.
