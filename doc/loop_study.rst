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

====== ====== ====== ====== ====== ======= ======= ======= ======= =========
Offset L3     U3     L5     U5     Rise L3 Rise U3 Rise L5 Rise U5 Stability
====== ====== ====== ====== ====== ======= ======= ======= ======= =========
0      3.96   4.78   4.51   3.49   0.00    0.12    0.31    0.04    met
1024   -4.57  -6.48  -16.95 -16.81 2.71    2.09    1.58    2.93    missed
2048   0.29   -3.08  -10.10 -9.84  10.83   9.09    11.39   14.77   missed
3072   0.14   -2.99  -10.65 -9.91  12.06   10.18   16.32   17.75   missed
4096   0.93   -2.23  -9.65  -8.97  10.67   8.50    12.85   14.69   missed
5120   3.54   -0.69  -5.47  -2.79  6.57    4.52    8.50    11.93   missed
6144   3.00   -0.70  -3.47  -3.57  0.00    0.00    0.00    0.00    met
7168   3.55   5.47   4.08   4.15   0.00    0.06    0.37    0.01    met
====== ====== ====== ====== ====== ======= ======= ======= ======= =========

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

Update schedules and gain models
--------------------------------

A second controller, ``dv/model/loop_schedule.py``, tries the schedules
and loop-gain models that the block could build with one solver, one ORx
and fixed slots. It keeps the visit rule of the loop control above. The
chain stays on a sub-band for a visit, every slot first checks the pending
update of that sub-band with the rollback test (``RB_MARGIN`` 0.25), and
the last slot of a visit checks without committing. A failed check rolls
back and adds one to the step shift ``k`` (0 to 3), and a check that
lowers the residual takes one off. Every slot counts as an update. There is
no settling or rebase rule. After the 16th update the tail of the schedule
repeats and the loop keeps adapting, so the stability figure tests a loop
that goes on working, not a held set. Each case forks at slot 32 into a run
with the PA held and a run with the drive 1 dB higher.

The schedules are:

* rotation: L3, U3, L5, U5, four slots each;
* third-order first: L3, U3, L3, U3, four slots each, then the rotation
  (six updates of L3 and of U3 in the 16);
* L3 8, U3 8: one visit of eight slots each, then the rotation;
* fifth-order pair disabled: L3 and U3 only, for good.

The gain models are:

* none: the fit is stepped as it is;
* scalar: one complex gain per sub-band, measured at every check as in
  the loop control above (quality 1/4, magnitude 1/4 to 2, within 90
  degrees of the last), with the probe step ``MU >> 2`` until the first
  kept measurement;
* 3 x 3 across basis orders: a complex matrix ``P`` between ``b1``, ``b2``
  and ``b3``, the same for the four memory taps. One check measures it
  from the step ``S`` and the change of the fit ``D``, both as 3 x 4
  arrays (order by tap), as ``P = D S^H (S S^H)^-1``. It is kept only if
  the smallest eigenvalue of ``S S^H`` is at least a quarter of the
  largest.

``make loop_schedule_study`` gives every row. Figures are in dB: the
improvement over bypass at the 16th update, the largest rise of ACLR from
the 16th to the 64th update, and, for the drive raised by 1 dB at slot 32,
the improvement over the driven PA's bypass with the set held at the
drift and at the 64th update.

======================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========
Case                                                    L3    U3    L5    U5    Rise L3 Rise U3 Rise L5 Rise U5 Held L3 At 64 L3 Held U3 At 64 U3
======================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========
Rotation, scalar gain, ``MU`` 0.25                      1.28  3.00  -0.76 0.48  -0.22   -1.90   3.98    5.91    1.33    1.63     3.53    5.62
Rotation, scalar gain, ``MU`` 0.5                       2.96  3.49  -0.37 0.80  1.40    -2.06   5.22    6.89    1.41    1.41     5.14    5.14
Third-order first, scalar gain, ``MU`` 0.5              3.15  5.24  -5.17 -5.66 1.09    -0.05   1.41    1.54    1.03    1.03     4.01    4.01
Third-order first, scalar gain, ``MU`` 0.75             0.10  -1.77 -4.32 -3.77 1.44    -1.47   5.04    7.91    0.34    6.04     -0.16   3.27
Third-order first, scalar gain, ``MU`` 1                1.16  8.30  -4.76 -5.34 0.19    0.61    1.03    0.65    0.84    0.84     6.65    6.65
Third-order first, no probe step, ``MU`` 0.5            2.27  5.67  -0.71 0.19  2.63    -1.48   5.53    7.58    0.01    0.01     5.90    5.90
Third-order first, gain from the first check only       4.11  4.30  -4.39 -4.57 2.05    -0.83   2.33    2.17    1.13    1.13     5.42    5.42
Third-order first, no gain correction                   -0.99 0.41  -2.43 -2.87 0.64    0.37    1.78    2.34    -1.43   -1.43    -0.51   -0.51
Third-order first, 3 x 3 gain across orders             -1.20 -1.12 -5.32 -5.80 0.34    0.44    0.85    0.92    -1.81   -1.81    -1.83   -1.83
Third-order first, last slot of a visit commits         1.90  7.65  -4.24 -4.23 0.94    -0.35   1.24    1.79    0.82    0.96     6.09    6.35
L3 8, U3 8, scalar gain, ``MU`` 0.5                     1.88  7.68  -4.26 -4.26 0.50    0.31    0.90    0.93    1.19    1.19     6.23    6.23
Fifth-order pair disabled, scalar gain, ``MU`` 0.5      3.15  5.24  -5.17 -5.66 0.70    -0.17   0.78    1.01    1.03    1.03     4.01    4.01
Third-order first, ``LAMBDA`` 2^-10                     -1.11 -1.02 -5.31 -5.81 0.32    0.46    0.91    0.92    -1.73   -1.73    -1.75   -1.75
Third-order first, ``LAMBDA`` 2^-3                      3.01  -0.93 -5.89 -4.89 0.35    0.28    0.59    0.49    2.01    2.56     -0.96   -0.68
Third-order first, region filter pass 48 MHz            4.09  6.49  -5.02 -5.52 0.93    -0.14   1.26    1.33    1.95    1.95     5.21    5.21
======================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========

Unless a row says otherwise, the settings are those of ``make
test_aclr_model_loop_control`` (NCO3 85 MHz, NCO5 190 MHz, ORx on the
region centres, ``LAMBDA`` 2^-6, ORx seed 1, start offset 0). The first
row has the first 16 slots of that target, without its settling and rebase
rules after them. With the fifth-order pair disabled, L5 and U5 are not
linearized and their figures show only the spill of the third-order pair.

No case reaches 15 dB in L3 or U3. The best L3 figure is 4.11 dB (gain
from the first check only), the best U3 figure 8.30 dB (``MU`` 1), and no
case is above 5 dB in both. Five cases meet the stability limit in every
sub-band they adapt: L3 8 and U3 8, the fifth-order pair disabled,
``LAMBDA`` 2^-10 and 2^-3, and the 3 x 3 gain. In eleven of the fifteen
drift runs, among them four of those five, L3 and U3 end within 0.01 dB
of the set held at the drift, so the loop does not track the PA. The run
that wins most back after the drift (``MU`` 0.75, 5.7 dB in L3) rises by
up to 7.9 dB without it. The region filter's pass band at 48 MHz raised
both third-order figures by about 1 dB. One run of that case at start
offset 2048 (by hand, with ``--start-offset 2048``) gave 5.38 and 5.83 dB
but lost up to 4.6 dB in L3 and U3 after the 16th update.

The stability of the L3 8 and U3 8 case is one sample. Run by hand at start
offsets 1024, 2048 and 3072 it reaches -0.80 and -1.84, 0.38 and 9.95, and
-0.18 and 8.78 dB in L3 and U3, and rises by up to 5.5, 6.3 and 7.5 dB
after the 16th update, so it misses the limit at all three. With ORx seed 2
at offset 0 it gives 1.87 and 7.69 dB and meets the limit.

What a loop could reach
~~~~~~~~~~~~~~~~~~~~~~~

``make loop_schedule_reference`` runs references on L3 and U3 with the
ORx noise off, each with the Jacobian by finite differences on one fixed
capture, which the block cannot make:

* Gauss-Newton on the loop's own region-filtered error (24 captures per
  sub-band and round) gives 9.79 and 8.85 dB in L3 and U3 after one round,
  13.74 and 14.72 dB after two and 15.03 and 16.44 dB after three. The
  squared norms of the sets are 0.28 and 0.25.
* Newton on the fit, with the exact 12 x 12 gain, aims each sub-band at
  the set where its fit is zero. Its first round drives the coefficients
  to the edge of their range (squared norms 48.8 and 59.1, where 96 is
  every component at full scale) and gives -10.28 and -9.54 dB, and the
  second gives -13.82 and -14.72 dB.

At the set found by Gauss-Newton the fit of L3 is still 0.55 of its size at
zero, and that of U3 0.39. A loop of the form ``c_new = c_old - mu M^-1 delta``
rests only where ``delta`` is zero, whatever its gain model ``M`` and
schedule, or where its rollback test refuses every step, and neither is
the set of least residual. ``LAMBDA`` does not move that set, because
``delta`` is zero exactly where the cross vector is. The figures above
are therefore set by what the fit measures, not by the schedule, the step
or the gain estimate. To reach the target, the update would have to
minimize the residual itself, which needs the response of the region error
to each coefficient (``J`` rather than the regressors ``phi``). The block
cannot measure ``J`` exactly, because that takes captures that hold the
same signal, and two captures never do: the reference moves with every
slot and a bank swap cannot fall inside a capture. Regressors that carry
the PA's envelope-dependent gain would give ``J`` directly, but they need a
model of the PA in the capture unit, which the architecture does not have.
Part of ``J`` can be estimated in probe slots, as the next section shows.

Projected steps
~~~~~~~~~~~~~~~

Because the fit is not the objective, we also tried steps that lower the
residual itself. Only the four ``b1`` taps of a sub-band adapt, and all
twelve regressors describe what a step does. A step ``s`` of the ``b1``
taps is taken to change the region error by ``phi M s``, where ``M`` is a
12 x 4 complex gain of the sub-band, and the step that minimizes the
predicted residual is ``s = -mu (M^H A M)^-1 M^H p``, where ``A`` is the
regularized ``R`` and ``p`` the cross vector of the slot's own capture.
With all twelve taps adapted and ``M`` square, this step is the fit-zeroing
step again, which is why ``b2`` and ``b3`` stay at zero. Gauss-Newton on the
loop's own error with only the ``b1`` taps free gives 9.27 and 9.52 dB in
L3 and U3 after one round, 13.20 and 13.86 after two, 14.05 and 15.15
after three and 14.46 and 15.91 after four (``make
loop_schedule_reference``, no ORx noise).

The block can measure ``M`` in probe slots. From zero, the ``b1`` taps are
set to 0.125 one at a time (tap 0, then 1, 2 and 3), the fit of each slot
is differenced with the fit of the slot before, and ``M = D S^-1``, where
the columns of ``S`` are the changes of the set and those of ``D`` the
changes of the fit. The probes write coefficients, so they count among
the 16 updates. The slot after the last probe makes the first step. The
other ways of getting ``M`` are:

* exact, by finite differences on one capture (reference only);
* the same 3 x 1 gain on every tap, from the diagonals of the exact ``M``;
* a Toeplitz ``M`` from probes of taps 0 and 3 only;
* from the fit changes of the ordinary steps, as the 3 x 3 gain above;
* probed before slot 0, as software could write it from an earlier
  calibration of the same PA, so that the probes do not count.

``make loop_schedule_projected`` gives every row, with the columns of the
table above. The rows with four probe slots visit L3 and U3 for eight slots
each and then alternate visits of four, so the fifth-order pair is not
adapted there.

============================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========
Case                                                          L3    U3    L5    U5    Rise L3 Rise U3 Rise L5 Rise U5 Held L3 At 64 L3 Held U3 At 64 U3
============================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========
Exact M once, L3 and U3 only, ``MU`` 1 (reference)            15.03 17.53 0.41  0.68  -0.21   -0.17   0.10    0.06    15.09   16.66    16.07   18.62
Exact M once, third-order first, ``MU`` 1 (reference)         15.03 17.53 0.41  0.68  11.36   13.21   0.91    0.27    6.78    6.20     9.43    8.08
Exact M every update, third-order first, ``MU`` 1 (reference) 14.87 17.44 0.35  0.73  10.37   11.10   3.05    2.36    7.38    9.72     10.00   9.92
Exact M, one 3 x 1 gain for every tap, ``MU`` 1 (reference)   0.03  5.00  -2.55 -2.81 1.12    3.56    3.66    4.50    \-      \-       \-      \-
M from 4 probe slots, L3 8, U3 8, ``MU`` 0.375                13.43 13.87 0.17  0.58  0.00    0.00    0.04    0.04    11.72   11.72    12.03   12.03
M from 4 probe slots, L3 8, U3 8, ``MU`` 0.25                 11.49 11.63 1.04  1.51  -3.81   -3.53   1.04    0.91    13.42   14.49    13.70   13.88
M from 4 probe slots, ``LAMBDA`` 2^-3, ``MU`` 0.375           11.37 14.48 0.50  0.80  -3.04   -0.81   0.48    0.43    14.41   15.52    14.35   14.08
M from 4 probe slots, L3 8, U3 8, ``MU`` 1                    11.02 12.18 -1.81 -1.63 0.01    0.03    0.02    0.02    11.47   11.47    11.33   11.33
M from 4 probe slots, secant correction, ``MU`` 1             11.19 11.50 -1.61 -1.36 -1.67   -3.60   -0.15   -0.47   14.64   16.35    15.57   16.39
M from 2 probe slots as Toeplitz, L3 4, U3 4, ``MU`` 1        2.68  -1.11 -2.74 -2.28 1.59    1.47    2.30    2.08    1.58    1.58     -0.51   -0.51
M from the fit changes of the steps, ``MU`` 0.5               0.52  4.11  -0.12 -0.94 1.73    1.87    1.06    1.28    0.60    4.32     2.70    5.57
M probed before slot 0, L3 and U3 only, ``MU`` 1              14.72 17.00 -0.12 0.19  0.05    0.07    0.02    0.03    14.02   15.34    15.06   18.10
============================================================= ===== ===== ===== ===== ======= ======= ======= ======= ======= ======== ======= ========

Only one case reaches 15 dB in L3 and U3 at the 16th update and meets the
stability limit, and it is a reference: ``M`` exact and measured once,
with L3 and U3 the only sub-bands adapted. L3 passes by 0.03 dB. The same
case also wins back after the drive rise. In the rows with the rotation
after the 16th update, L5 and U5 adapt only their ``b1`` slot, which holds
nothing in a fifth-order region, so their rises show only that the
fifth-order pair needs a step rule of its own, not what one would do.

Within the rule that every slot writing coefficients counts, the best case
is ``M`` from four probe slots at ``MU`` 0.375, with 13.43 and 13.87 dB.
It holds its figures because every step after the 16th update is rolled
back, and it does not move after the drive rise. Run by hand at start
offsets 1024 and 2048 it gives 11.23 and 12.68 dB and 9.92 and 12.51 dB.
Probing L3 and U3 in alternating visits of four instead (by hand, with
``--schedule pair``) gave 10.17 and 5.11 dB, probably because the probes of
one sub-band move the other's fit between its own probe captures.
With the secant correction, each check moves ``M`` along the checked step.
That case starts lower (11.19 and 11.50 dB) but keeps gaining after the
16th update, and after the drive rise it ends at 16.35 and 16.39 dB over
the driven PA's bypass at the 64th update.

A smaller step trades the figure at the 16th update for convergence. At
``MU`` 0.25 the probed ``M`` gives 11.49 and 11.63 dB at the 16th update
and 15.30 and 15.16 dB at the 64th, with no rise, and after the drive rise
it wins back about 1 dB in L3. With ``LAMBDA`` 2^-3 at ``MU`` 0.375 it gives
11.37 and 14.48 dB, then 15.15 and 16.21 dB. So a loop with a probed ``M``
reaches the improvement figure, but only by the 64th update (the figures at
the 64th update are in each case's ``results.json``).

With ``M`` probed before slot 0, L3 and U3 reach 14.72 and 17.00 dB and
track the drive rise. Run by hand, the same case gives 13.29 and 15.22 dB
at offset 2048, where U3 rises by 2.10 dB after the 16th update, and 14.39
and 16.53 dB with ORx seed 2. A gain shared by the taps, a Toeplitz ``M``
and an ``M`` taken from the fit changes of ordinary steps all fail, so
``M`` must be probed column by column. Probed before slot 0, ``M`` does
nearly as well as the exact one with the same schedule (14.72 against
15.03 dB in L3), so within the 16 updates the shortfall comes from the
probe slots, which leave each sub-band three steps.

No variant meets the target within 16 counted updates. The projected step
is the closest, and it would need ``M`` known before the chain's first
update. Even then L3 missed 15 dB at all three starts tried.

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
* **The fit is not the objective either.** At the least-residual set of
  L3 and U3 the fit is still 0.39 to 0.55 of its size at zero, and Newton
  on the fit drives the coefficients to the edge of their range (``make
  loop_schedule_reference``). No gain model, step or schedule applied to
  the fit reaches the target, and the best of the fifteen cases of ``make
  loop_schedule_study`` gives 4.11 dB in L3 and 8.30 dB in U3. A step of
  the ``b1`` taps that minimizes the predicted residual with a 12 x 4 gain
  gets closest, 13.43 and 13.87 dB with the gain probed within the 16
  updates (``make loop_schedule_projected``).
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
* The richest gain model tried in the slot budget is the 3 x 3 gain across
  basis orders. A Broyden update of a 12 x 12 gain, or regressors weighted
  by an envelope-dependent gain, would need storage or correlation time
  that the slot does not have, and no gain model changes the set where the
  fit is zero.
* The cases of ``make loop_schedule_study`` were run at one start offset
  and one ORx seed. Only two were run again by hand, the region filter at
  offset 2048 and L3 8, U3 8 at three offsets and a second seed. None was
  combined with the settling and rebase rules of the loop control.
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
