Bit-true datapath
=================

This chapter defines every arithmetic step of one channel exactly, so that a
model written from it reproduces the RTL bit for bit. The signal processing
follows the thesis *Reduced-Complexity Joint Frequency, Timing and Phase
Recovery for PAM Based CPM Receivers* (chapters 2, 3, 5 and 7), called the
reference thesis below, with a cubic Farrow interpolator, a tilted-phase
trellis and the fixed-point rules given here. A channel's results
depend only on its own input samples and its own configuration. They never
depend on other channels or on the cycles at which its jobs ran.

Notation
--------

All quantities are two's-complement integers unless marked unsigned.
``x >>> s`` is an arithmetic shift right, which rounds toward minus infinity.
Two operators are used throughout:

* ``rnd(x, s)`` is ``(x + 2^(s-1)) >>> s`` for ``s >= 1`` and ``x`` for
  ``s = 0`` (round half up).
* ``sat(x, w)`` clamps ``x`` to ``[-2^(w-1), 2^(w-1) - 1]``.

``wrap(x, w)`` keeps the low ``w`` bits of ``x`` and reads them as signed.
Sums are exact unless a step states a width. Intermediate widths given below
are large enough that no exact step overflows.

Jobs and symbol numbers
-----------------------

A job is one symbol of one channel. The jobs of a channel are numbered
``n = 0, 1, 2, ...`` from the start of its context. A context starts when a
commit enables a disabled channel, when a commit changes the profile, any
pulse selection, the samples per symbol or the symbol rate, and when a soft
reset completes. Input samples of a context are numbered ``k = 0, 1, 2, ...``
from the first sample that the context reads. Job ``n`` does the following:

======================  ==================================================
step                    work of job ``n``
======================  ==================================================
front end               reads its new input samples, derotates them and
                        produces filter-line samples ``4n .. 4n+3``
matched filters         outputs of symbol ``i = n - 5`` (jobs ``n >= 5``)
branch metrics, ACS     extends the trellis by symbol ``i = n - 5``
decision                hard decision of symbol ``n - 36`` (jobs ``n >= 36``)
TED, PED, monitor TED   errors of symbol ``n - 6`` (jobs ``n >= 6``)
FDD                     error of symbol ``n - 5`` (jobs ``n >= 6``)
lock monitor            window update with the errors of job ``n``
loop filters            loop outputs of job ``n``, applied by job ``n + 3``
======================  ==================================================

Jobs ``n < 5`` run the front end only. Jobs ``n < 6`` produce no errors, so
their loop outputs equal those of the previous job and the monitor ignores
them. The first decision sent is that of symbol 0, made by job 36.

Job numbers are 32 bits and wrap modulo 2^32. Every rule that compares a
job number with a small constant (``n < 3``, ``n < 5``, ``n < 6``, ``n < 36``
and the context start ``n = 0``) uses the job's age ``min(n, 63)`` instead,
which the scheduler keeps in a saturating counter, so the rules still hold
after the number wraps. Rules that use a job number modulo 4 or 16 use the
number itself.

Context that has not been written since the context started reads as the
initial value listed with each step. No memory is cleared. Every unit
substitutes these values from the job number.

Sample format
-------------

An input sample holds I in TDATA bits 15:0 and Q in bits 31:16, both signed
16-bit. Input samples ``r[k]`` with ``k < 0`` read as zero.

Carrier NCO and derotator
-------------------------

Each channel keeps a 32-bit phase accumulator ``phi`` (initial value 0).
Job ``n`` derotates its new input samples ``k = k0 .. k1`` in order with the
frequency word ``nu`` and the phase estimate ``theta`` of the loop outputs
of job ``n - 3`` (see Loop filters). For each sample:

.. code-block:: text

   angle    = (phi + theta) mod 2^32
   address  = ((angle >> 21) + 1) >> 1  mod 1024
   c        = COS[address],  s = SIN[address]
   yi       = sat(rnd(ri*c + rq*s, 15), 16)
   yq       = sat(rnd(rq*c - ri*s, 15), 16)
   phi      = (phi + nu) mod 2^32

``COS[a] = round(32767 cos(2 pi a / 1024))`` and
``SIN[a] = round(32767 sin(2 pi a / 1024))`` with round half away from zero.
The table is generated and committed with its generator. The phase wraps
exactly modulo 2^32, which is exactly modulo 2 pi.

Farrow interpolator
-------------------

Positions are unsigned fixed-point numbers in input samples with 16
fraction bits. The samples-per-symbol field ``sps`` (UQ4.12, 4.0 to 8.0) gives
the output step ``step = 4 * sps``, which is exactly a quarter symbol in
these units.

The first output position of job ``n`` is

.. code-block:: text

   P(0, 0) = 0
   P(n, 0) = P(n-1, 0) + 4*step + delta(n-3)        for n >= 1
   P(n, j) = P(n, 0) + j*step                        j = 0 .. 3

``delta(m)`` is the timing output of job ``m`` (zero for ``m < 0``). The
position never decreases, because ``4*step >= 4.0`` samples while a clamped
correction is at least ``-1.0``, and a re-seed jump is never negative.

Output ``j`` uses base point ``b = floor(P(n, j))`` and fraction
``mu = P(n, j) - b`` (16 bits), and the four derotated samples
``y[b-1], y[b], y[b+1], y[b+2]``. The highest sample that job ``n`` needs is
``h(n) = floor(P(n, 3)) + 2`` with ``h(-1) = -1``. Job ``n`` reads and
derotates the new samples ``h(n-1) + 1 .. h(n)``, which are at most 13, and
keeps the four samples ``h(n) - 3 .. h(n)`` for the next job. The window of
the first output of job ``n`` never reaches below ``h(n-1) - 3``. Derotated
samples with negative index read as zero.

Each output is the cubic Lagrange interpolant through the four samples,
computed on I and Q alike with ``x_m = y[b-1]``, ``x0 = y[b]``,
``x1 = y[b+1]``, ``x2 = y[b+2]``:

.. code-block:: text

   d3 = -x_m + 3*x0 - 3*x1 + x2
   d2 =  3*x_m - 6*x0 + 3*x1
   d1 = -2*x_m - 3*x0 + 6*x1 - x2
   d0 =  6*x0
   h2 = ((d3 * mu) >>> 16) + d2
   h1 = ((h2 * mu) >>> 16) + d1
   h0 = ((h1 * mu) >>> 16) + d0
   out = sat(rnd(h0 * 10923, 16), 16)

The ``d`` terms fit in 20 bits and the ``h`` terms in 22 bits. The four
outputs of job ``n`` become filter-line samples ``z[4n + j]``.

Timing slips
~~~~~~~~~~~~

Each channel keeps a timing estimate ``tau`` in the same units, with initial
value 0. Job ``n`` adds ``delta(n-3)``. If the result is at least ``4*step``
(one symbol) it subtracts ``4*step``, and if it is below ``-4*step`` it adds
``4*step``. Each such wrap increments the slip counter. The estimate
returns to the middle of its range after a wrap, so timing jitter near a wrap
point is not counted as repeated slips. No sample or symbol is lost or
repeated by a slip.

Matched filters
---------------

A profile holds four pulses ``g_p[t]``, ``t = 0 .. 19``, as signed 16-bit
taps (Q1.15). For symbol ``i`` and offset ``o`` the filter output is

.. code-block:: text

   acc = sum over t = 0..19 of g_p[t] * z[4i + o + t]     (I and Q alike)
   x   = sat(rnd(acc, 16), 18)

Filter-line samples ``z`` with negative index read as zero. The offsets are
``o = 0`` (on time), ``o = -1`` (early), ``o = +1`` (late) and ``o = +2``
(mid symbol). Job ``n`` computes, for symbol ``i = n - 5``:

* the on-time output of every pulse in the detection mask, the PED mask, the
  FDD pulse and the monitor pulse,
* early and late outputs of every pulse in the TED mask, the FDD pulse and
  the monitor pulse (at most three pulses, enforced at commit),
* the mid output of the FDD pulse.

Outputs that are not computed are zero. The outputs of symbol ``i`` are kept
for job ``n + 1`` as the previous-symbol outputs. For job 5 the
previous-symbol outputs are zero.

Trellis and profiles
--------------------

A profile describes one mode with a tilted-phase trellis of ``S`` states
(``S <= 16``) and ``M`` branches per state (``M = 2^bps``, ``bps`` = bits per
symbol, 1 or 2). Entry ``(e, j)`` of the branch table, for ending state
``e < S`` and predecessor ``j < M``, gives the start state ``s(e, j)``, the
symbol ``u(e, j)`` and one angle index ``a_p(e, j)`` per pulse on a grid of
``pi/8``. Every ending state has exactly ``M`` predecessors, and for some
``K <= 4`` every state reaches every state in exactly ``K`` symbols (the
profile generator checks this).

The pseudo-symbol of pulse ``p`` on branch ``(e, j)`` at symbol ``i`` is
``exp(j pi/8 * A_p)`` with

.. code-block:: text

   A_p = (a_p(e, j) + T(i)) mod 16
   T(i) = (-(i mod 16) * tilt_step) mod 16

``tilt_step = 8 h (M - 1)`` comes from the profile header (4 for GMSK, 6 for
quaternary h = 1/4, 12 for quaternary h = 1/2). The time-varying tilt makes
all paths of the trellis merge, which bounds the spread of path metrics.

Data symbols are ``u`` in ``0 .. M-1``. The CPM symbol is
``alpha = 2u - (M - 1)``.

Projections
~~~~~~~~~~~

The projection of a complex value ``v`` on grid angle ``A`` is
``Re{exp(-j pi/8 * A) v}``:

.. code-block:: text

   proj(v, A) = rnd(vi*C[A] + vq*S[A], 14)          for A = 0..7
   proj(v, A) = -proj(v, A - 8)                      for A = 8..15

with ``C = 16384, 15137, 11585, 6270, 0, -6270, -11585, -15137`` and
``S = 0, 6270, 11585, 15137, 16384, 15137, 11585, 6270``. The imaginary part
``Im{exp(-j pi/8 * A) v}`` is ``proj(v, (A + 4) mod 16)``.

Branch metrics (coherent build)
-------------------------------

For symbol ``i`` and every branch ``(e, j)``:

.. code-block:: text

   lam(e, j) = sum over p in detection mask of proj(ontime_p(i), A_p(e, j))
   bm(e, j)  = clamp(rnd(lam, bm_shift), -3276, 3276)

``bm_shift`` (0 to 15) is a channel field.

Viterbi engine
--------------

Each channel keeps, per state, a 16-bit path metric ``PM``, a survivor of 32
symbols (64 bits) and the predecessor index ``J`` of the last winning
branch. All are zero when the context starts (job 5 reads zeros). For symbol
``i`` and every ending state ``e < S``:

.. code-block:: text

   cand(j) = wrap(PM(s(e, j)) + bm(e, j), 16)       j = 0 .. M-1
   w       = the lowest j whose cand(j) is not beaten by any other
   PM'(e)  = cand(w)
   SV'(e)  = (SV(s(e, w)) << 2 | u(e, w)) mod 2^64
   J'(e)   = w

``a`` beats ``b`` when ``wrap(a - b, 16) > 0``. States ``e >= S`` keep zero.
The best state ``B`` is the lowest ``e < S`` whose ``PM'(e)`` is not beaten
by any other state's. Symbol ``i`` releases the decision of symbol
``i - 31``: bits 63:62 of ``SV'(B)``. Decisions of negative symbols are
discarded, so the first is symbol 0 at job 36.

Modulo comparison is exact while every pair of values compared differs by
less than 2^15. The profile tables satisfy the merge condition: for some
``K <= 4``, every state reaches every state, itself included, in exactly
``K`` symbols. The spread of a channel's path metrics after any ACS is then
at most ``K * 2 * 3276 = 26208``, and candidates differ by at most
``26208 + 2 * 3276 = 32760 < 32768``. This is proved formally at reduced
width and asserted in every simulation.

Best path at depth one
~~~~~~~~~~~~~~~~~~~~~~

The best path's branch at depth one ends in ``D = s(B, J'(B))``, the start
state of the best state's new winning branch, and it is entry
``(D, J(D))`` with ``J(D)`` taken before this symbol's update. Its angles are
``A_p = (a_p(D, J(D)) + T(i - 1)) mod 16`` and its symbol is bits 3:2 of
``SV'(B)``. These angles direct the TED, the PED and the monitor TED for
symbol ``i - 1``.

Error detectors
---------------

Job ``n >= 6`` forms four errors. The TED, PED and monitor TED use the
previous-symbol outputs (symbol ``n - 6``) and the depth-one angles ``A_p``.
For pulse ``p``, ``dl_p = late_p - early_p`` (19 bits).

.. code-block:: text

   e_ted = sat(sum over p in TED mask of proj(dl_p, A_p), 24)
   e_ped = sat(sum over p in PED mask of proj(ontime_p, (A_p + 4) mod 16), 24)

The FDD uses the FDD pulse ``f`` of symbol ``n - 5`` (fresh) and of symbol
``n - 6`` (previous):

.. code-block:: text

   x0 = mid_f(prev),     d0 = early_f(fresh) - late_f(prev)
   x1 = ontime_f(fresh), d1 = late_f(fresh) - early_f(fresh)
   e_fdd = sat(rnd(x0i*d0q - x0q*d0i + x1i*d1q - x1q*d1i, 16), 24)

A positive ``e_fdd`` means that the residual carrier frequency is positive.

The monitor TED is a noncoherent single-pulse TED on the monitor pulse
``m`` with its own phase reference ``Q`` (20-bit I and Q, initial zero)
along the best path:

.. code-block:: text

   dyi = proj(dl_m, A_m),       dyq = proj(dl_m, (A_m + 4) mod 16)
   yi  = proj(ontime_m, A_m),   yq  = proj(ontime_m, (A_m + 4) mod 16)
   e_mon = sat(rnd(Qi*dyi + Qq*dyq, 16), 24)
   Qi' = sat(Qi + rnd(yi - Qi, 3), 20)
   Qq' = sat(Qq + rnd(yq - Qq, 3), 20)

``Q`` is updated after ``e_mon`` is formed, which is the forgetting factor
``a = 0.875``. Jobs ``n < 6`` leave ``Q`` unchanged.

Lock statistics
~~~~~~~~~~~~~~~

Two further values of job ``n >= 6`` judge lock. Unlike the errors, whose
window sums are also small on noise or on a slipping phase, each has a
positive mean only while the receiver is locked and a mean of zero or below
otherwise.

The reference coherence ``c_ref`` correlates the monitor pulse's on-time
output along the best path with the monitor reference ``Q`` before its
update. It is positive while the residual carrier frequency is small enough
that ``Q`` follows the signal, the timing is near its lock point and the
decisions are right. It is used in both builds.

.. code-block:: text

   vi    = rnd(Qi*yi + Qq*yq, 16)
   vq    = rnd(Qi*yq - Qq*yi, 16)
   c_ref = sat(vi - ((K * |vq|) >>> 3), 24)
   e_vq  = sat(vq, 24)

``vq`` always fits in 24 bits, so the saturation only sets the width of
``e_vq``, which the noncoherent build passes to the frequency loop. Because ``Q``
before its update lags the signal by ``1 / (1 - a) = 8`` symbols on average,
``e_vq`` has a mean of about ``|Q| |y| sin(2 pi df / (1 - a))`` for a small
residual ``df`` in cycles per symbol, positive for a positive residual as for
``e_fdd``. It is steep near zero and free of the FDD's pattern noise, but it
is decision directed and turns over near 0.01 cycles per symbol, so it can
only hold a frequency that the FDD has already found.

The phase coherence ``c_phase`` compares the in-phase and quadrature parts
of the decision-directed correlation on the PED pulses. It is positive while
the carrier phase is within 45 degrees of the decided path. In the
noncoherent build it is zero.

.. code-block:: text

   ci      = sum over p in PED mask of proj(ontime_p, A_p)
   cq      = sum over p in PED mask of proj(ontime_p, (A_p + 4) mod 16)
   c_phase = sat(|ci| - ((K * |cq|) >>> 3), 24)

``ci`` and ``cq`` are exact 21-bit sums. Jobs ``n < 6`` form neither value.

``K`` is the coherence weight of the profile (header bits 16:12, unsigned
with 3 fraction bits). The best path of a trellis whose branches from one
state are ``2 pi h`` apart re-aligns with the received phase every symbol,
so on noise its phase error is spread over only ``+-pi h`` and the plain
difference of magnitudes is biased positive. Weighting the quadrature part
by about ``cot(pi h / 2)`` removes that bias. The generator writes ``K = 8``
(1.0) for ``h = 1/2`` and ``K = 16`` (2.0) for ``h = 1/4``. The latter is
below ``cot(pi/8) = 2.414`` because the phase jitter of a locked loop at
Es/N0 10 to 12 dB already makes both statistics negative at a weight of 2.5.

Lock monitor
------------

Each channel has a lock state: frequency acquisition (0), frequency
refinement (3), timing and phase acquisition (1) and tracking (2). It starts
in frequency acquisition. The monitor keeps four window sums ``Sr, St, Sc,
Sm`` of ``c_ref``, ``e_ted``, ``c_phase`` and ``e_mon`` (40 bits,
saturating), a window count, a hold-off count, the schedule step ``k``
(3 bits), the step count (37 bits, the jobs counted in the present step),
the false-lock run ``r`` (2 bits), the refinement run ``q`` (4 bits), the
floor run ``f`` (2 bits) and the loss run ``b`` (2 bits). When a context
starts, the hold-off is 9 and the sums, the counts, ``k``, ``r``, ``q``,
``f`` and ``b`` are zero. Every applied commit that does not start a
context sets the hold-off to 9 and clears the sums, the window count, ``r``,
``q``, ``f`` and ``b``. It keeps the lock state and the step count, and it
keeps ``k`` limited to the new ``steps`` (``k = min(k, steps)``). A refused
commit changes no lock-monitor state.

For job ``n`` the monitor reads the lock state ``L`` and the step ``k``
before the update, and the loop filters of job ``n`` use both. Then:

1. If the probe is running, nothing below happens.
2. If the hold-off is non-zero it is decremented and the errors are ignored.
   This applies to every job, including jobs ``n < 6``.
3. Otherwise, for jobs ``n >= 6``, the four values are added to the sums
   and the window count is incremented. If ``L`` is 0, the step count is
   incremented too, unless the schedule is complete, and when it is then
   at least the length of step ``k`` and ``k < steps``, the step advances
   (``k + 1``) and the step count is cleared. In other states the step and
   its count do not change. When ``k = steps``
   the step count stops at the length of that step, which completes the
   schedule.
4. When the window count reaches the window length ``W`` the window is
   judged with the step and step count after item 3, and the sums and
   window count are cleared.

The length of step ``k`` is ``max(1, step_length) * 2^(k * length_shift)``
counted jobs, at most ``65,535 * 2^21``, which the step count holds. The
schedule is complete when ``k >= steps`` and the step count is at least the
length of step ``k``. ``steps``, ``step_length`` and ``length_shift`` are
fields of ``FREQ_SCHEDULE``. The reset value of the register, zero, gives a
schedule of one step of one job, which is complete after the first counted
job.

A window is judged with five conditions. The thresholds are the channel's
32-bit registers. ``freq_threshold``, ``phase_threshold``, ``false_high``,
``false_low`` and ``ref_floor`` are signed and are sign-extended to 40 bits,
``timing_threshold`` is unsigned and is zero-extended, and every comparison
is made on 40-bit signed values. A frequency or phase threshold of
``0x80000000`` makes its condition true for any sum of ``-2^31`` or more,
which waives the condition. The quaternary loop files judge lock on both
statistics and waive only the phase threshold of the noncoherent build,
where the condition is true anyway.

================  ===========================================================
condition         rule
================  ===========================================================
frequency good    ``Sr >= freq_threshold``
phase good        ``Sc >= phase_threshold`` in the coherent build, always
                  true in the noncoherent build
timing good       ``|St| < timing_threshold``
false lock        ``Sm >= false_high`` or ``Sm <= false_low``, and timing
                  good
below floor       ``Sr <= ref_floor``
================  ===========================================================

The false-lock band is signed, because the monitor sum of a channel locked
at the true point has a bias of its own that depends on the pulses of the
TED and the monitor, and a timing false lock sits on one known side of it.
``false_high = T`` and ``false_low = -T`` give the magnitude rule
``|Sm| >= T`` for every ``T`` up to ``2^31 - 1`` and every sum with
``|Sm| < 2^31 - 1``. The pair ``false_high = 0x7FFFFFFF``,
``false_low = 0x80000000`` shows false lock only for sums at or beyond
those limits, which needs a window of at least 256 jobs with errors near
their saturation. When ``false_high <= false_low`` every timing-good window
shows false lock.

The first row of the following table that matches the state and the
conditions decides the result. ``R`` is ``reseed_windows`` (``LOCK_WINDOW``
bits 17:16), read as 1 when it is 0. ``Q`` is ``refine_windows``
(``LOCK_WINDOW`` bits 23:20), and the two rows that use it apply only when
it is not 0. ``F`` is ``floor_windows`` (``LOCK_WINDOW`` bits 19:18), and
the two rows that use it apply only when it is not 0. ``B`` is
``loss_windows`` (``LOCK_WINDOW`` bits 25:24), read as 1 when it is 0. The
conditions read ``r``, ``q``, ``f`` and ``b`` as they were before the
window. A window is bad when it is not frequency good, not timing good or
not phase good.

=========  ========================================  =========================
state      condition                                 result
=========  ========================================  =========================
0          schedule complete                         state 3
3          ``q >= Q - 1``                            re-seed, state 0
3          false lock                                re-seed, state 3
3          frequency good                            state 1
3          below floor and ``f + 1 >= F``            re-seed, state 3
1          false lock                                re-seed, state 1
1          below floor and ``f + 1 >= F``            re-seed, state 3
1          not frequency good                        state 0
1          timing good and phase good                state 2, lock event
1          ``q >= Q - 1``                            re-seed, state 0
1          not phase good                            state 3
2          false lock and ``r + 1 >= R``             re-seed, loss event,
                                                     state 1
2          not frequency good and ``b + 1 >= B``     loss event, state 0
2          bad and ``b + 1 >= B``                    loss event, state 1
=========  ========================================  =========================

Any other combination leaves the state unchanged. A window judged in state
2 that leaves the channel in state 2 sets ``r`` to ``r + 1`` when it shows
false lock and to ``max(0, r - 1)`` when it does not, so a false lock that
shows in most windows still reaches ``R``, while a locked channel whose
monitor sum leaves the band in a rare window does not. Every other judged
window sets ``r`` to zero. The loss run ``b`` follows the same rule on bad
windows. A window judged in state 2 that leaves the channel in state 2 sets
``b`` to ``b + 1`` when it is bad and to ``max(0, b - 1)`` when it is not,
and every other judged window sets ``b`` to zero. A loss that makes every window bad is therefore reported
after ``B`` windows, a locked channel whose sums fall out of range in a rare
window keeps tracking, and with ``B = 1`` every bad window ends tracking as
before. Where the run ends, the window that
completes it chooses the state. A loss whose last window has a reference
coherence below the frequency threshold goes to state 0, and any other loss
goes to state 1 and keeps the schedule complete, so only a loss that the
frequency statistic shows restarts the frequency gain schedule. ``R``
applies in tracking only. In states 3 and
1 the channel has not passed the lock conditions yet, a false-lock window
there most likely comes from a timing false lock, and a re-seed costs only a
pull-in. A window judged in state 3 or 1 that leaves the channel in state
3 or 1 sets ``q`` to ``min(15, q + 1)``, and every other judged window sets
``q`` to zero, so ``q`` counts the windows since the channel left state 0,
including those in which it passed between states 3 and 1. The floor run
``f`` is counted over the same windows. A window judged in state 3 or 1
that leaves the channel in state 3 or 1 without a re-seed sets ``f`` to
``min(3, f + 1)`` when it is below the floor and to ``max(0, f - 1)`` when
it is not, and every other judged window sets ``f`` to zero. ``f`` counts
whatever ``F`` is, and the rows compare ``f + 1`` with ``F`` without
overflow, so ``F = 0`` only turns the rows off. Every applied commit clears
it, so a new ``F`` starts from zero. A transition
from state 1, 2 or 3 into state 0 clears ``k`` and the step count, so a
channel that falls back to frequency acquisition runs the whole schedule
again from the acquisition gain. It keeps the frequency word.

A channel in state 1
whose phase loop has not pulled in returns to state 3, so the FDD refines
the estimate again before it is held. State 0 lasts until the first window
end at which the schedule is complete, and it never re-seeds, because its
windows run the FDD at the acquisition gains and their TED sums carry
little information. With ``FREQ_SCHEDULE`` zero it lasts exactly one
window. With ``Q`` not 0, a channel that has not locked within ``Q``
judged windows after leaving state 0 is re-seeded and returns to state 0.
This ends the waits of states 3 and 1: a carrier step after the schedule
that the tracking gain cannot pull in, an acquisition that left the word
outside the range of the tracking gain, and a timing false lock whose
monitor sum stays inside the band. The re-seed moves the timing off such a
false point, because the timing loop keeps its acquisition gain in state 0,
and it counts a false lock and raises the false-lock event like every
re-seed, which is how software sees the fall-back. Q windows take at most
``Q (W + 9)`` jobs. ``Q W`` should exceed the longest stay in states 3 and 1
of a channel that locks normally, because such a channel whose stay is
longer falls back and acquires again instead of locking. The 4-bit field
holds at most 15, which is below the longest stays measured in four modes
(see Loop settings).
With ``Q`` at 0 such a channel can wait in state 3 or 1 until a commit that
starts a context or a soft reset.

The floor ends the commonest of those waits much sooner. A channel at a
timing false lock often decides most symbols wrongly against a correct
carrier, and its ``c_ref`` then lies below what noise at the usual powers
and most slipping carriers give (see Quaternary 3RC).
With ``F`` not 0, a run of windows below the floor judged in states 3 and
1, counted up and down as ``f``, re-seeds the channel when it reaches
``F``, and the channel continues in state 3 with the frequency word and the
schedule kept. It is reported as every re-seed is. With no commit in
between, a channel whose windows are all below the floor is re-seeded by
the end of the ``F``-th window judged in states 3 and 1, at most
``F (W + 9)`` jobs after it left state 0 or was last re-seeded. In state 1
the floor row comes before the return to state 0, which would clear
``f``. A false point whose ``c_ref`` alternates from window to window
between frequency good and below the floor still passes through state 0,
where ``q`` and ``f`` are cleared, unless ``F`` is 1.

The floor is an absolute level, like the thresholds, and it holds for the
input level that the loop settings assume. ``c_ref`` scales with the signal
power, so at a higher input level a slipping carrier can reach a floor
chosen for the nominal level, and the noise-only ``c_ref`` grows with the
noise power. A channel that crosses the floor without a false lock only
loses a timing pull-in, because the frequency word, the schedule and the
phase loop are kept, and a noise-only channel that is re-seeded by the
floor still never reaches tracking. The loop settings give the floor of
each mode with the noise power at which noise crosses it. No
window is judged on ``Sr`` in state 0, because ``c_ref`` depends on the
decisions and hence on the carrier phase, which no loop tracks in that state.
A re-seed adds the
re-seed jump to the timing output of job ``n``, counts a false lock and sets
the hold-off to 9. The jump is applied by the front end of job ``n + 3``.
The early output of symbol ``n + 3`` still reads the filter-line sample
``4n + 11`` from before the jump, so the first symbol that the jump moves
entirely is ``n + 4``, whose errors are formed by job ``n + 10``. The
hold-off therefore covers jobs ``n + 1`` to ``n + 9`` and the next window
starts with job ``n + 10``. The window length must be at least 16, which
exceeds this delay. Re-seeds happen at most once every ``W + 9`` jobs.

Because every transition happens at the end of a window, a loss of lock
that lasts from job ``n`` onward makes every window from the first that
starts after ``n`` bad and is reported by the end of the ``B``-th of them,
at most ``(B + 1) W + 9`` jobs later, where the 9 is the
hold-off of a commit or re-seed just before ``n``. A timing false lock in
tracking that passes every other condition is reported by the end of the
``R``-th window that starts after ``n``, at most ``(R + 1) W + 9`` jobs
later. These bounds assume no commit after ``n``, because an applied commit
clears the runs and restarts them.

S-curve probe
~~~~~~~~~~~~~

A commit with the probe enabled starts a probe with the new configuration.
From the first job of that configuration, the probe adds the selected error
(TED, PED, FDD or monitor TED) of every job ``n >= 6`` to a 48-bit sum until
it has added ``probe_length`` errors. While it runs, the monitor is frozen
(no window updates, no step count, no state change, no re-seed) and the
selected loop makes no update. A probe of the monitor TED freezes no loop.
A soft reset starts no probe, whatever ``PROBE.enable`` holds. A probe that
does not select the FDD leaves the frequency loop running at the gain of its
present step, so that step lasts longer by the length of the probe. A probe starts with a commit,
which clears ``r``, ``q``, ``f`` and ``b``. When it completes, the sum is held for software, the probe-done
event is raised and the loops and monitor resume.

Loop filters
------------

Gains are pairs of a 16-bit unsigned mantissa ``G`` and a shift ``s``. An
update is ``gain(e) = sat(rnd(e * G, s), 32)``. The timing and phase loops
use their acquisition gains in lock states 0, 3 and 1 and their tracking
gains in state 2. The frequency loop uses its tracking gain in states 3, 1
and 2. In state 0 it uses the mantissa of its acquisition gain with the
shift ``min(31, s_acq + k * step_shift)``, where ``k`` is the schedule step
read by the job and ``step_shift`` a field of ``FREQ_SCHEDULE``. The
frequency gain therefore starts at the acquisition gain and falls by a
factor of ``2^step_shift`` with each step, and the phase loop starts only
once the last step has run for its whole length. Its error ``e_freq``
depends on the lock state and the build:

=========  ==================  ==================
state      coherent build      noncoherent build
=========  ==================  ==================
0, 3       ``e_fdd``           ``e_fdd``
1, 2       no update           ``e_vq``
=========  ==================  ==================

Each channel keeps
the frequency word ``nu`` (initial value ``freq_init``), the phase ``theta``
(initial 0) and the phase integrator ``I`` (initial 0). Job ``n``
computes its loop outputs as follows. A job without errors (``n < 6``) makes
no update and outputs ``delta = 0``.

.. code-block:: text

   delta(n) = clamp(gain_timing(e_ted), -65536, 65536) + (reseed ? jump : 0)
   nu(n)    = nu(n-1) + gain_freq(e_freq)                      mod 2^32
   second order:  I(n)     = sat(I(n-1) + gain_phase_int(e_ped), 32)
   first order:   I(n)     = I(n-1)
   both:          theta(n) = theta(n-1) + gain_phase(e_ped) + I(n)  mod 2^32

In the coherent build the FDD estimate is held once frequency lock is
declared. In the noncoherent build the same tracking gain that refines the
FDD estimate in state 3 holds the frequency on ``e_vq`` in states 1 and 2.
``e_vq`` has a slope ``k_vq`` about ten times that of the FDD for GMSK, so
the loop is correspondingly wider there (the loop files give ``k_vq`` and the
resulting bandwidth). The phase loop updates only in states 3, 1 and 2,
and only in the coherent build, so its integrator absorbs the residual that
the FDD leaves before the estimate is held. Every job whose lock state ``L``
is 0 clears the integrator (``I(n) = 0``) and holds ``theta``, so that a
channel falling back to frequency acquisition does not carry a stale
frequency residual into the next pull-in. The phase loop is second order in
states 3 and 1. In state 2 it is second order when ``phase_second_order``
is set, and otherwise first order, which holds the integrator but still adds
it every job, so the residual that it absorbed during acquisition stays
removed. A loop selected by a running probe makes no update, and a frozen
timing loop outputs ``delta = 0``. A probe of the FDD also freezes the phase
loop, because the phase loop would otherwise absorb the frequency offset
that the probe measures.

The outputs ``(delta(n), nu(n), theta(n))`` are applied by the front end of
job ``n + 3``. For jobs ``n < 3`` the front end uses ``delta = 0``,
``nu = freq_init`` and ``theta = 0``. ``freq_init`` is read from the active
configuration of the job that uses it: the front end of jobs 0 to 2, and
the frequency word's initial value at job 0.

Acquisition
-----------

A channel acquires by walking through its lock states. In frequency
acquisition (state 0) the FDD runs at its acquisition gain, stepped down by
the frequency gain schedule, for at least one window, with the timing loop
at its acquisition gain and the phase loop off. In
frequency refinement (state 3) the FDD continues at its tracking gain while
the second-order phase loop pulls in at its acquisition gain, so the phase
integrator takes up the residual that the FDD leaves. The first window with
a good reference coherence moves the channel to state 1, where the coherent
build holds the FDD word, and a window that is also timing good and phase
good declares tracking and raises the lock event. The noncoherent build
walks the same states without a phase loop. Its FDD refines the estimate at
the tracking gain in state 3, and from state 1 on the frequency loop runs on
``e_vq``, which holds the residual near zero.

This sequence replaces one in which frequency lock was declared on the window
sum of the FDD error and the phase loop started only once the word was held.
In the double-precision model the FDD word at ``B_nu T_s = 5e-3`` jitters by
0.037 cycles per symbol rms at Es/N0 10 dB and by 0.035 without noise, so the
FDD's own pattern noise dominates. At ``5e-4`` it jitters by 0.011. The
second-order phase loop at ``B T_s = 0.04`` pulled in from a residual of 0.01
cycles per symbol in 8 of 8 runs, from 0.02 in 4 of 8, from 0.03 in 1 of 8 and
from larger residuals in none. The held word was often outside that range,
and because the window sums of the PED and TED errors average out while the
phase slips, the old monitor declared tracking at a BER near 0.3 in 11 of its
16 misses in 40 runs. Running the phase loop while the FDD refines removes
the first cause, and judging lock on ``c_ref`` and ``c_phase`` removes the
second. These figures come from tuning runs of the double-precision model
that are not kept as make targets.

The noncoherent build cannot rely on the FDD once the channel has found the
frequency. Its word still jitters by about 0.005 cycles per symbol rms at
``B_nu T_s = 1e-4``, while the references with ``a = 0.875`` keep ``c_ref``
positive only below a residual of about 0.009, so with the FDD in every state
only 27 of 100 tuning runs locked. ``e_vq`` holds the residual within about
0.001 in tracking. It cannot take over in state 3, because it turns over
near 0.01 cycles per symbol and is slightly negative from 0.05 to 0.3, so a
channel that entered state 3 with a large residual would drift and never
leave it (64 of 100 tuning runs locked that way). The jitter, the residuals
and both counts are from tuning runs of the double-precision model that are
not kept as make targets.

In the quaternary modes the FDD's own pattern noise at the acquisition gain
is far beyond the pull-in of the phase loop (0.092 cycles per symbol rms for
3RC at ``B_nu T_s = 5e-3``), while a loop narrow enough for the phase loop
to take over pulls in too slowly from a quarter of the symbol rate. The
frequency gain schedule of state 0 bridges the two. The first step runs at
the acquisition gain and pulls the word in from the initial offset. Each
later step narrows the loop by ``2^step_shift``, and its pull-in covers the
jitter that the step before it leaves. The hand-off to state 3 and the
phase loop comes at the first window end after the last step has run for
its whole length. ``length_shift`` lets each step last longer than the one
before, in proportion to the time constant of its loop when it equals
``step_shift``. Every loss back to state 0 starts the schedule again from
the acquisition gain, so a locked channel that loses lock through a low
``c_ref`` spends the whole schedule before it can lock again. The loss run
``B`` keeps a rare low window from doing so. With
``FREQ_SCHEDULE`` zero state 0 is one window at the acquisition gain, as the
GMSK loop files use it.

From a carrier offset of a quarter of the symbol rate the FDD word reaches
its noise floor about 160 symbols after the context starts (a tuning run of
the double-precision model that is not kept as a make target), so with
``FREQ_SCHEDULE`` zero the window must be at least 160 symbols long for
state 0 to converge. The loop files use
256 symbols or more.

Pull-in range
~~~~~~~~~~~~~

The FDD S-curve at 4 samples per symbol was measured open loop without noise
over 3,000 GMSK symbols. It is positive from 0 to 1.25 times the symbol rate
with no false zero, peaks at 0.25 and falls below 0.1 % of its peak at 1.0.
The pull-in range is therefore set by the time the FDD needs on the flank of
its S-curve. A GMSK channel at Es/N0 10 dB acquires within 4,000 symbols from
offsets up to 0.55 times the symbol rate, more slowly up to about 0.8, and
never from 1.0 or beyond. The S-curve and the table come from tuning runs of
the double-precision model that are not kept as make targets. The pull-in
check at 0.5 and 1.0 times the symbol rate is repeated by ``make unit-signal``
(see Measured results).

==========================  ===============  ==============================
offset, symbol rate         S-curve / k_p,   locked within 4,000 symbols
                            cycles per
                            symbol
==========================  ===============  ==============================
0.10                        0.099            20 of 20
0.25                        0.147            19 of 20
0.40                        0.098            20 of 20
0.50                        0.055            20 of 20
0.55                        0.037            20 of 20
0.60                        0.024            18 of 20
0.65                        0.015            6 of 20
0.70                        0.008            0 of 20
0.80                        0.002            0 of 20, 18 of 20 within 20,000
1.00                        0.0001           0 of 20 within 20,000
1.25                        0.0000           0 of 20 within 20,000
==========================  ===============  ==============================

Lock definition and target
~~~~~~~~~~~~~~~~~~~~~~~~~~

A run reaches lock when its first lock event comes by job 4,000 and the
channel is still in tracking at the end of the run of 6,000 symbols. Its
decisions are right when the bit error rate from the lock event to the end of
the run is below 1e-2, counted against the transmitted symbols at the best
alignment within 2 symbols plus the number of timing slips. The acquisition
target is met when at least 38 of 40 seeded GMSK runs at Es/N0 10 dB reach
lock with right decisions, with a carrier offset of a quarter of the symbol
rate, ``B_nu T_s = 5e-3``, 4 samples per symbol and the loop file's settings.
Each seed sets the sign of the offset, a timing offset uniform within half a
symbol and a uniform carrier phase.

The settings were tuned in the double-precision model on seeds 9000 to 9999
only. The target is measured on seeds 4001 to 4040, and the pull-in check on
seeds 4101 to 4110 at 0.5 times the symbol rate (each run must reach lock)
and 4201 to 4210 at 1.0 (no run may report lock within 20,000 symbols).

Loop settings
~~~~~~~~~~~~~

The generated loop files hold these settings. Bandwidths are ``B T_s`` for
acquisition and tracking. Thresholds are register values for the window
``W``, in the units of the sums above, and the double-precision model forms
the same statistics in the same units, so they apply to both models
unchanged. A waived threshold is ``0x80000000``. A first-order gain is
``4 B T_s / k_p``, where ``k_p`` is the slope of the detector's S-curve at
its zero crossing. The second-order phase loop has a damping factor of
``1/sqrt(2)``, and its proportional and integral gains follow from its
bandwidth and the PED slope. ``make coefficients`` computes the slopes and
gains.

=========  ============  ====  ==========  ==========  ==========  ==========  ===========  ===========
mode       build         W     timing      frequency   phase       frequency   phase        timing
                                                                   threshold   threshold    threshold
=========  ============  ====  ==========  ==========  ==========  ==========  ===========  ===========
GMSK       coherent      256   1.4e-2,     5e-3,       3e-2,       89,600      640,000      258,206
                               1e-3        5e-4        1e-2
GMSK       noncoherent   256   5e-3, 1e-3  5e-3, 5e-4  none        12,800      waived       8,405
2RC        coherent      256   1.4e-2,     5e-3,       3e-2,       19,200      307,200      356,251
                               1e-3        2e-4        1e-2
2RC        noncoherent   1792  1e-2, 1e-3  1e-3, 2e-4  none        179,200     waived       5,344
3RC        coherent      4096  2e-2, 1e-3  2e-5, 2e-5  4e-2,       32,768      38,912,000   12,039,066
                                                       1e-2
3RC        noncoherent   4096  5e-3, 1e-3  2e-5, 2e-5  none        8,192       waived       470,448
=========  ============  ====  ==========  ==========  ==========  ==========  ===========  ===========

In the noncoherent build the tracking frequency bandwidth is that of the FDD
in state 3. The same gain gives the ``e_vq`` loop of states 1 and 2 a
bandwidth of 4.9e-3 for GMSK, 2.2e-3 for 2RC and 2.2e-4 for 3RC
(``make coefficients``). The
false-lock band is ``(327,680, -327,680)`` for coherent 3RC (80 per symbol),
``(184,320, -245,760)`` for noncoherent 3RC (45 and -60 per symbol), whose
monitor uses pulse 1, and ``(71,680, -50,176)`` for noncoherent 2RC (40 and
-28 per symbol). The other modes give the pair ``0x7FFFFFFF``,
``0x80000000``. ``reseed_windows`` is 3 in noncoherent 2RC and 3RC and 1
elsewhere. ``refine_windows`` is 15 in every mode, against longest stays
in states 3 and 1 of channels that locked on seeds 9000 to 9999 of 16 and
15 windows for coherent and noncoherent GMSK and 18 for coherent 2RC in
runs of 6,000 symbols, and of 7 for noncoherent 2RC and 18 for both builds
of 3RC in runs of 20 windows. With the limit, 999 of 1,000 coherent GMSK
channels (1,000 without it), 807 coherent 2RC (814), 977 coherent 3RC (979)
and 964 noncoherent 3RC channels (968) locked within the same runs, and the
other two modes were unchanged (``make signal-refine-stays``). Coherent 2RC runs the frequency gain schedule
``0x012C0031`` (one step after the first, ``step_shift`` 3, steps of 300
jobs), and every other mode has ``FREQ_SCHEDULE`` zero. The re-seed jump is one input sample
(``0x10000``), except in noncoherent 2RC, where it is half a symbol. 3RC
uses ``2e-2`` for its second-order phase acquisition gains and ``4e-2`` for
the first-order one. The GMSK thresholds are about a quarter of the
locked mean of ``c_ref`` and four tenths of that of ``c_phase`` (1,280 and
6,040 per symbol closed loop at 10 dB), while a slipping carrier gives about
-400 and -360. The 2RC thresholds, 75 and 1,200 per symbol, lie between the locked
values (411 and 2,807 per symbol at 12 dB) and those of a slipping carrier
(-69 and 383). These GMSK and 2RC sums come from tuning runs of the
double-precision model that are not kept as make targets.
The 3RC settings are explained below. The noncoherent GMSK
frequency threshold is 50 per symbol against a locked mean of about 1,250,
because the locked window sums have a heavy lower tail (0.1 % of the windows
in tracking fall below 144 per symbol) and every false loss sends the
channel back to state 0. From an offset of the symbol rate none of 20 runs
reported lock within 20,000 symbols, even with a threshold of zero. The
locked mean, its tail and the 20 runs are from a tuning run of the
double-precision model that is not kept as a make target. The timing
thresholds allow a mean timing error of 0.1 symbol, except in noncoherent 2RC
(0.0043 symbol). A sample-rate offset ``d`` leaves the first-order tracking
timing loop a mean error of ``d / (4 B T_s)`` symbol. At ``B T_s = 1e-3``
the mean error reaches the threshold of 0.1 symbol at about 400 ppm
(0.1 x 4 B T_s), and that of noncoherent 2RC at about 17 ppm, so these are
the offsets that the loop files hold in tracking. Beyond that, a channel
reports a loss and a lock every few windows while its decisions stay right.

The floor of 3RC is -90 per symbol in both builds (``REF_FLOOR``
``0xFFFA6000`` for the window of 4,096 symbols) with ``floor_windows`` 1.
Noise alone first crosses it at a noise power between those of Es/N0 2 dB and
0 dB (see Quaternary 3RC, ``make signal-lock-rules``). GMSK and 2RC have no
false point that the floor could tell apart and leave it off (``0x80000000``,
``floor_windows`` 0). ``loss_windows`` is 2 in coherent 2RC and 1 elsewhere.
GMSK and 3RC channels in tracking showed few or no false losses
(``make signal-lock-rules``), and in noncoherent 2RC a run of two windows
missed some real losses (see Loss of lock, ``make signal-tuning-rules``).

Timing false lock in noncoherent 2RC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The noncoherent TED of 2RC on pulse 0 alone has a second stable zero where
the channel samples about 0.37 symbol late. The decisions there have a bit
error rate near 0.35, yet ``c_ref`` is higher than at the true zero, and the
monitor TED on the same pulse is zero there as well, so no lock condition can
detect it. A channel whose timing starts between about 0.15 and 0.48 symbol
late settles on it. At Es/N0 20 dB, 56 of 200 runs did so, and 1 of them
left it within 6,000 symbols (a tuning run of the double-precision model that
is not kept as a make target). The coherent TED has no such zero.

The noncoherent build therefore runs its TED on pulses 0 to 2 (loop file key
``ted_mask_nc``), while the monitor stays on pulse 0. Both are zero at the
true lock point, but the false zero of the three-pulse TED lies about 0.02
symbol from that of the monitor, where the monitor is steep, and the monitor
sum averages about -26 per symbol there at Es/N0 20 dB. The false-lock band
is 40 and -28 per symbol. The pull-in range of the true zero reaches from
about 0.52 symbol early to 0.15 symbol late. The re-seed jump delays the timing by half a
symbol, the largest jump allowed, which moves a channel from the false zero
to about 0.13 symbol early. From the true zero it lands half a symbol early,
just inside the far end of the same range, so a false alarm costs a pull-in
and a loss event but not the lock point. The zeros, the monitor sum and the
pull-in range are from tuning runs of the double-precision model that are not
kept as make targets. The loop file gives the jump for
each number of samples per symbol (``reseed_jump_nc_sps4`` and so on).

During a pull-in both detectors see the same timing error, and the monitor
sum is about four times the TED sum (the ratio of their slopes), or more when
the pull-in is fast. The timing threshold of 0.0043 symbol, 3.0 per symbol,
is about a ninth of the lower edge of the false-lock band, so a window that is timing good
during a pull-in does not also show false lock, and the window after a jump
does not re-seed again. The timing acquisition bandwidth is 1e-2, so a jump
is pulled in within about a hundred symbols.

The false-lock band is a compromise. The monitor sum at the false zero
varies from window to window (-3 to -50 per symbol at 20 dB), because the
monitor is steep there, while the locked sum at Es/N0 10 dB has heavy tails
on both sides that a longer window shortens only slowly (mean -1.8, standard
deviation 7.9, 1st and 99th percentiles -19.2 and 15.2, extremes -89.4 and
62.7 per symbol over 3,790 windows on seeds 9000 to 9199). A timing point
0.33 symbol early gives +21 to +47. The failures of the former symmetric
threshold of 26 began with a re-seed in state 3 or 1 on a locked window of
-27 to -33 per symbol, after which the jump landed near the false zero, and
in tracking on single windows in either tail. The lower edge therefore moved
to -28, the upper edge to 40, and a channel in tracking is re-seeded only
when the run ``r`` reaches 3. ``lock_point_2rc_nc`` runs 6,000
symbols, so the window cannot be longer than about 1,800 symbols. A re-seed
from the true zero lands at the edge of the two pull-in ranges, and a quarter
to a half of such channels settle on the false zero or slip a symbol, so
every false alarm in tracking is costly. Any jump shorter than half a symbol lands
inside the range of the false zero. The window sums and failures of this
paragraph are from tuning runs of the double-precision model that are not
kept as make targets.

The noncoherent 2RC settings were chosen on seeds 9000 to 9099 and 9120 to
9999. The check ``lock_point_2rc_nc``
runs seeds 4301 to 4320 at Es/N0 20 dB with
the carrier exact and the frequency loop off, each with a timing offset
uniform within half a symbol and a uniform carrier phase. At least 19 runs
must end within 0.1 symbol of the true lock point with a bit error rate below
1e-2 over the last 2,000 of 6,000 symbols, and at least one run must
re-seed (``make unit-signal``).

Frequency acquisition in noncoherent 2RC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FDD word of 2RC jitters by 0.036 cycles per symbol rms at ``B T_s =
5e-3`` and by 0.006 at 2e-4 at any Es/N0, because of the FDD's pattern noise.
With the three pulses of ``detect_mask`` the decisions fail once the residual
exceeds 0.003 cycles per symbol, and above 0.01 the ``e_vq`` S-curve is
nearly flat, because the decided path and the per-state references follow
the rotating carrier. ``c_ref`` then stays at 170 to 250 per symbol, against
about 360 for a locked channel at Es/N0 10 dB, so no frequency threshold can
separate the two. With the former settings a channel whose FDD handed
``e_vq`` a residual above about 0.01 stayed there and reported tracking at a
bit error rate near 0.3. These figures are from tuning runs of the
double-precision model that are not kept as make targets.

The noncoherent build therefore detects 2RC on all four pulses (loop file
key ``detect_mask_nc``). The decisions then hold up to a residual of about
0.005, ``e_vq`` is about ten times larger there, and ``c_ref`` of a rotating
carrier falls to 60 to 80 per symbol (a tuning run of the double-precision
model that is not kept as a make target). The frequency threshold of 100 per
symbol keeps a channel in state 3, where the FDD refines the word, until the
references follow the signal, and it sends a channel whose ``e_vq`` loop
rests on a residual back to state 0. The FDD bandwidths of 1e-3 and 2e-4
keep the word that state 3 hands on within the pull-in range of ``e_vq``.

The check ``acquire_2rc_nc`` runs seeds 4401 to 4420 at Es/N0 20 dB from a
carrier offset of 1e-3 cycles per symbol, with a timing offset uniform within
one symbol and a uniform carrier phase, for ``max(6 W, 5000)`` symbols. At
least 19 runs must end in tracking with a bit error rate below 2e-3 from the
lock event on. The check ``hold_2rc_nc`` uses the receiver of the quaternary
BER test (all pulses with taps detected, TED on pulses 0 to 2, the tracking
timing gain in every state, no frequency loop) on seeds 4501 to 4512 at
10 dB and 4513 to 4524 at 12 dB, 36,000 symbols each, with a timing offset
within 0.2 symbol and a phase within 0.3 rad. No channel may exceed a bit
error rate of 0.05 from symbol 3,000 on, end outside tracking, or be
re-seeded or lose lock.

Quaternary 3RC
~~~~~~~~~~~~~~

The FDD error of 3RC is dominated by its own pattern noise. With the window
held open in state 0, its word jitters by the following amounts (cycles per
symbol rms at Es/N0 20 dB, within 10 % of that at 12 dB and without noise,
in a tuning run of the double-precision model that is not kept as a make
target).

==================  =====  =====  =====  =====  =====  ======
``B_nu T_s``        5e-3   1e-3   2e-4   1e-4   5e-5   2e-5
jitter              0.092  0.041  0.018  0.012  0.009  0.0055
==================  =====  =====  =====  =====  =====  ======

The second-order phase loop pulls in only from residuals of a few thousandths
of a cycle per symbol, and while the phase slips the coherent TED moves the
timing at random. 3RC therefore leaves the frequency acquisition to the phase
loop. The FDD runs at ``2e-5`` in every state, the phase loop acquires at a
second-order bandwidth of ``2e-2`` and the timing loop at ``2e-2``, which
brings the timing back soon after the phase holds. Under the conditions of
the mode-change test (20 dB, 1e-3 cycles per symbol) the former settings
locked none of 20 runs. With the phase loop and thresholds given here, an
FDD at ``1e-4``, ``5e-5`` and ``2e-5`` in both states locked 4, 36 and 40 of
40 runs. From zero offset, timing acquisition bandwidths of ``5e-3``,
``1.4e-2`` and ``2e-2`` locked 62, 75 and 77 of 80 runs, and ``3e-2`` let
some channels report tracking with wrong decisions at 12 dB. These runs
compared settings that the loop file no longer holds, in tuning runs of the
double-precision model that are not kept as make targets.

A run below counts when the channel is in tracking at the end of six windows
(24,576 symbols) and its bit error rate since its last lock event is below
1e-2. Each seed draws the sign of the offset, a timing offset within half a
symbol and a carrier phase.

=======================  ============  ============  ============  ============
offset, cycles per       coherent,     coherent,     noncoherent,  noncoherent,
symbol                   20 dB         12 dB         20 dB         12 dB
=======================  ============  ============  ============  ============
0                        77 of 80      79 of 80      68 of 80      66 of 80
1e-3                     78 of 80      78 of 80      74 of 80      62 of 80
3e-3                     78 of 80      77 of 80      70 of 80      63 of 80
1e-2                     72 of 80      72 of 80      61 of 80      45 of 80
2e-2                     50 of 80      47 of 80
3e-2                     27 of 80      23 of 80
=======================  ============  ============  ============  ============

At 10 dB from 1e-3 cycles per symbol, 71 of 80 coherent runs counted.
Coherent 3RC acquires within six windows from carrier offsets up to 1e-2
cycles per symbol in at least 9 of 10 runs at 12 and 20 dB, and noncoherent
3RC up to 3e-3 in at least 3 of 4. Neither has the pull-in range of GMSK.
The table and these counts are from an earlier tree, and
``make signal-tuning-3rc`` remeasures them on seeds 9700 to 9779.

The lock statistics separate lock from noise, from a slipping carrier and
from a timing false lock. Mean window sums per symbol in the coherent build
with the loop file's pulse selection are the following, and the noncoherent
``c_ref`` is within 15 % of them. The standard deviation over a window is
12 to 13 for ``c_ref`` and 80 to 100 for ``c_phase`` in lock, and about a
quarter of the magnitude of ``c_ref`` on noise. The table and these
deviations are from tuning runs of the double-precision model that are not
kept as make targets.

==========================================  ====================  ====================
channel                                     ``c_ref``             ``c_phase``
==========================================  ====================  ====================
noise only, at the power of 10, 12, 20 dB   -7.8, -4.8, -0.8      2,210, 1,760, 700
locked, 10, 12, 20 dB                       65, 79, 108           10,970, 11,400,
                                                                  12,250
carrier slipping by 5e-4 to 0.1 cycles      -56 to 4, windows up  7,470 to 8,110,
per symbol, 10 to 20 dB                     to 53                 windows up to 8,450
timing false lock, 12 dB                    -140 to 75            about 7,900
==========================================  ====================  ====================

The frequency threshold is 8 per symbol in the coherent build and 2 in the
noncoherent build, whose locked ``c_ref`` has a heavier lower tail (windows
down to 4.8 per symbol at 10 dB, in a tuning run of the double-precision model
that is not kept as a make target). The phase threshold is 9,500 per symbol.
Because ``c_ref`` has a negative mean on noise of any power, a noise-only
channel does not become frequency good in two windows running, and ``c_phase``
of noise stays below its threshold up to a noise power of about twice the
signal power (-3 dB, in a tuning run of the double-precision model that is not
kept as a make target). No noise-only run of 200,000 symbols reached tracking
(5 coherent and 10 noncoherent runs at each of the powers of 0, 10, 12 and 20
dB, ``make signal-tuning-3rc``).

The top-level BER test runs the TED on pulses 0 to 2, whose zero lies away
from that of the pulse-1 monitor, so a locked channel there has a monitor
sum of 29, 40 and 41 per symbol at 10, 12 and 20 dB in the coherent build and
17, 28 and 41 in the noncoherent build (standard deviation 7 to 10). With a
false-lock threshold of 36.6 per symbol, 60 coherent runs at 12 dB reported
96 losses. The coherent threshold of 80 per symbol leaves the timing false
lock, whose monitor sum is 38 to 65, to ``c_phase``. The noncoherent build
has no ``c_phase``. Its former threshold of 60 per symbol lay at the
monitor sum of a timing false lock at 10 dB (57 to 62 in the run examined),
so such a false lock was re-seeded only at times. The band of 45 and -60 per
symbol with ``reseed_windows`` 3 catches it, while the locked sum of the
BER-test receiver (mean 27.6 and 17.0, 99th percentile 50.8 and 42.9 per
symbol at 12 and 10 dB) stays inside it in all but rare windows, which the
run ``r`` absorbs. The receiver of the false-lock target (TED on pulses 0
and 1) has a locked mean of -19.2 per symbol and a timing false lock at 23
to 54 per symbol, below the locked sum of the BER-test receiver, so no one
band serves both. Those false locks wait in state 3, where ``R`` does not
act, with a ``c_ref`` of -90 to -125 per symbol. An upper edge of 22 per
symbol catches them (79 of 80 tuning runs) but left 145 of 200 BER-test
runs in tracking with 60 losses. In the BER test's configuration,
40 coherent runs of 200,000 symbols at each of 10 and 12 dB reported no loss
in 3,600 windows in tracking, with monitor sums of at most 75 per symbol. 80
noncoherent runs at each point reported 2 losses in 7,126 windows, both at
12 dB on a monitor sum above 60, and 1 of 120 shorter noncoherent runs
(36,000 symbols) never reported tracking. The TED sum of a locked channel
stayed below 51 per symbol against a timing threshold of 2,939. Under the
conditions of the false-lock target, 197 of 200 runs locked correctly with a
false-lock threshold of either 150,000 or 327,680. The figures of this
paragraph are from tuning runs of the double-precision model that are not
kept as make targets.

The floor ends the waits of those false locks. Under the conditions of the
false-lock target, a floor of -90 per symbol over one window raised the
noncoherent build from 151 to 157 of 160 tuning runs and left the coherent
build at 159, with 42 and 3 floor re-seeds. Floors of -80 and -100 per symbol
gave 157 and 156 noncoherent runs, and a run of two windows at -80 or -90 gave
153 and 152 (``make signal-tuning-rules``). The runs that locked correctly had
state-3 windows down to -126 per symbol, in the runs examined during a timing
pull-in or at a false point that the channel later left by itself, where a
re-seed costs no more than a pull-in.

The floor lies below the other channels of the table at the input level
that the loop files assume. A carrier slipping by 3e-2 or 0.1 cycles per
symbol gave state-3 windows down to -101 per symbol at 10 dB. In 1,440
acquisition runs of each build, counted as in the table above at 10, 12
and 20 dB from offsets of 0, 1e-3, 3e-3, 1e-2, 3e-2 and 0.1 cycles per
symbol (80 runs at each point), the floor re-seeded 7 times in the coherent
build and 21 times in the noncoherent build, and the number of runs that
counted changed by at most one at any point. Noise-only ``c_ref`` grows
with the noise power and reaches the floor at about the power of Es/N0
0 dB.

======================  ====================  ====================  ====================
noise power, Es/N0      mean ``c_ref``,       lowest window,        floor re-seeds,
                        coherent,             coherent,             coherent,
                        noncoherent           noncoherent           noncoherent
======================  ====================  ====================  ====================
0 dB                    -76, -69              -128, -108            32, 13 of 180
2 dB                    -50, -43              -76, -72              none
10 dB                   -7.8, -7.2            -11.6, -12.0          none
12 dB                   -5.1, -4.5            -8.3, -7.5            none
20 dB                   -0.8, -0.7            -1.2, -1.1            none
======================  ====================  ====================  ====================

These are per symbol over the windows judged in state 3 of four runs of
200,000 symbols at each power, with the floor on. A re-seeded noise-only
channel stays in state 3, and no run reported a lock event.

The floor and loss figures of this section and of Loss of lock were
measured by ``make signal-lock-rules`` on seeds 9320 to 9479 (false-lock
conditions), 9520 to 9523 (noise only), 9700 to 9779 (acquisition) and 9800
to 9839 (tracking), and the other floors and floor runs by
``make signal-tuning-rules`` on seeds 9320 to 9479. With the floor,
``make target-false-lock`` locks 20 of
20 coherent runs as before and 19 of 20 noncoherent runs (9117 late),
against 18 of 20 with the floor off (9105 not locked, 9117 late).

The 3RC settings were chosen in the double-precision model on seeds 9000 to
9079, 9120 to 9319, 9320 to 9479, 9500 to 9523 (noise only), 9700 to 9779
and 9800 to 9839.

Quaternary acquisition from a quarter of the symbol rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quaternary modes are measured under the conditions of the acquisition
target at the Es/N0 of the false-lock target, 12 dB. Each of 40 runs (seeds
4001 to 4040) starts from a carrier offset of a quarter of the symbol rate
with a random sign, a timing offset uniform within half a symbol and a
uniform carrier phase, at 4 samples per symbol, and reaches lock when its
first lock event comes by job 4,000 and its decisions are right as the lock
definition states. Lock times are the jobs of the first lock event. The
double-precision model gave the following, with the loop files' settings (a
tuning run of the double-precision model that is not kept as a make target).

================  =========  =====================================  ==================
mode, build       locked by  lock event, min, median, 90th          locked by 20,000
                  4,000      percentile, max                        symbols
================  =========  =====================================  ==================
2RC coherent      26 of 40   1,288, 2,312, 4,360, 5,896             35 of 40 by 6,000
2RC noncoherent   0 of 40    5,384 in 16 runs by 6,000              40 of 40, median
                                                                    7,176
3RC coherent      0 of 40    none                                   none
3RC noncoherent   0 of 40    none                                   none
================  =========  =====================================  ==================

No quaternary mode meets the 38 of 40 of the acquisition target. The causes
are the following.

- 3RC. The FDD's pattern noise averages like white noise of about 0.9 cycles
  per symbol in one symbol. After a schedule of four steps from
  ``B_nu T_s = 5e-3`` lasting about 5,000 symbols the word at the hand-off
  was still 0.016 cycles per symbol rms from the offset, while the phase
  loop and the ``e_vq`` loop pull in from a few thousandths. Reaching 0.003
  would take about 90,000 symbols of averaging. With that schedule and a
  window of 1,024, 25 of 40 coherent and 17 of 40 noncoherent runs locked
  within 20,000 symbols (medians 11,272 and 9,233), and a shorter window
  doubles the noise of the lock statistics. The same schedule lowered
  acquisition from 1e-3 cycles per symbol at 20 dB from 40 to 29 of 40
  coherent and from 37 to 25 noncoherent runs, so 3RC keeps its FDD at
  ``2e-5`` with no schedule.
- Noncoherent 2RC. The earliest lock event is at ``3 W + 9 = 5,385`` jobs.
  A window of 768 gave 591 losses and 13 hang-ups in 100 hold runs at
  10 dB, because the timing limit of 0.0043 symbol and the frequency
  threshold are too tight for a shorter window, and even then only 17 of 40
  runs locked by job 4,000.
- Coherent 2RC. The FDD word at the hand-off is 0.017 cycles per symbol rms
  from the offset, at the edge of the phase loop's pull-in, and the
  coherence sums of a window of 256 separate less well, so some channels
  declare tracking with wrong decisions. A search of 130 settings of the
  window, schedule, thresholds and bandwidths found none above 78 % on the
  tuning seeds.

The settings were tuned on seeds 9000 to 9999 and measured on 4001 to
4040. The table and the figures of the causes are from tuning runs of the
double-precision model that are not kept as make targets.
The same conditions are measured on the RTL by
``make target-acquisition-quaternary``, whose results are in the README.

Measured results
~~~~~~~~~~~~~~~~

The first twelve rows were measured by ``make unit-signal`` (checks
``acquire_gmsk``, ``acquire_gmsk_nc``, ``pull_in_gmsk``,
``lock_point_2rc_nc``, ``acquire_2rc_nc``, ``hold_2rc_nc``, ``acquire_3rc``,
``acquire_3rc_nc``, ``noise_3rc``, ``noise_3rc_nc``, ``hold_3rc``,
``hold_3rc_nc`` and ``hold_2rc``). The first eleven are the same with the
floor and loss runs of the loop files as with both rules off. With
``B = 1`` the channels of ``hold_2rc`` reported 12 losses in 596 windows (a
tuning run of the double-precision model that is not kept as a make target).
The other rows are from tuning runs of the double-precision model that are
not kept as make targets.

=============================================  ==================  ===========
run                                            result              seeds
=============================================  ==================  ===========
GMSK coherent, target conditions               39 of 40 (38        4001 to
                                               needed), 4033 late  4040
GMSK noncoherent, target conditions            40 of 40, latest    4001 to
                                               at job 3,080        4040
GMSK pull-in check                             10 of 10 at 0.5,    4101 to
                                               none of 10 at 1.0   4110, 4201
                                                                   to 4210
2RC noncoherent lock point check               19 of 20 (19        4301 to
                                               needed), 3          4320
                                               re-seeds, 4310
                                               missed
2RC noncoherent acquisition check              20 of 20 (19        4401 to
                                               needed)             4420
2RC noncoherent hold check                     no hang-up, no      4501 to
                                               re-seed and no      4524
                                               loss in 408
                                               windows (none
                                               allowed)
3RC coherent, Es/N0 20 dB, 1e-3 cycles per     19 of 20 (19        4401 to
symbol, tracking within six windows and at     needed), 4412 not   4420
the end, BER after lock below 2e-3             locked
3RC noncoherent, the same                      18 of 20 (17        4401 to
                                               needed), 4412 and   4420
                                               4415 not locked
3RC noise only, 200,000 symbols at the powers  no lock event in    4451,
of 0, 10 and 20 dB, both builds                12 runs             4452
3RC coherent, BER test configuration, 10 and   12 of 12 tracking   4471 to
12 dB, 36,000 symbols                          at the end, no      4476
                                               loss in 60 windows
3RC noncoherent, the same                      12 of 12, no loss   4471 to
                                               in 54 windows       4476
2RC coherent, loop file settings, Es/N0 10 dB  no loss in 752      4601 to
from 1e-3 cycles per symbol, 36,000 symbols    windows (at most    4606
                                               one in 100)
GMSK coherent, target conditions               199 of 200          9200 to
                                                                   9399
GMSK noncoherent, target conditions            975 of 1,000        9000 to
                                                                   9999
2RC coherent, Es/N0 12 dB, otherwise as the    20 of 40            9040 to
target                                                             9079
2RC noncoherent, lock point check conditions   93 of 100           9500 to
                                                                   9599
2RC noncoherent, Es/N0 20 dB, 11 offsets       38 to 40 of 40 at   9000 to
from 1e-3 to 0.5 times the symbol rate, lock   each offset         9039
by symbol 15,000
the same from 0.75 and 1.0 times the symbol    20 and 10 of 20     9080 to
rate                                                               9099
the same at Es/N0 12 dB, offsets from 1e-3 to  39 to 40 of 40 at   9040 to
0.25 times the symbol rate                     each offset         9079
2RC noncoherent, receiver of the quaternary    2 of 80 hang up,    9920 to
BER test, Es/N0 10 dB, 36,000 symbols          5 re-seeds and 9    9999
                                               losses in 1,343
                                               windows
the same at Es/N0 12 dB                        none of 40 hangs    9960 to
                                               up, 1 re-seed in    9999
                                               679 windows
=============================================  ==================  ===========

Of the 25 noncoherent tuning misses, 17 locked in time and then reported one
loss of lock while the frequency was still right (in the runs examined, on a
window with a low ``c_ref``), 7 locked late and 1 never locked (a tuning run
of the double-precision model that is not kept as a make target).

The 2RC coherent misses locked late (11) or not within 6,000 symbols (9).
On seeds 9120 to 9239 the loop file's settings locked 59 of 120 runs. Windows
from 256 to 512 symbols, FDD tracking bandwidths from 2e-4 to 5e-4, phase
acquisition bandwidths from 2e-2 to 4e-2, frequency thresholds from 0 to 250
per symbol and phase thresholds from 600 to 1,800 per symbol locked at most
73 of them (window 256, frequency threshold 75). That setting locked 99 of
200 on seeds 9700 to 9899, against 104 for the loop file's settings, so the
settings were kept. At Es/N0 10 dB noncoherent 2RC
decides at a bit error rate of about 1.4e-2 at its true lock point, above
the 1e-2 of the lock definition, so its acquisition rows are given at 12 and
20 dB. With a limit of 3e-2 instead, 36 of 40 runs at 10 dB locked from a
quarter of the symbol rate (seeds 9120 to 9159). The figures of this
paragraph are from tuning runs of the double-precision model that are not
kept as make targets.

Loss of lock
~~~~~~~~~~~~

A loss that persists is reported within ``(B + 1) W + 9`` jobs. The GMSK
figures of this section were measured with ``B = 1``, which the GMSK loop file
keeps. In GMSK tracking at Es/N0 10 dB a frequency step of 0.004 to 1.0 cycles
per symbol was reported within that bound in every run (20 runs at each of
0.004, 0.005, 0.01, 0.02, 0.05, 0.15, 0.25, 0.3, 0.4, 0.45, 0.75 and 1.0),
except at 0.5, where a binary signal with ``h = 1/2`` shifted by half the
symbol rate resembles itself (8 of 20). Steps of 0.002 or less are taken up by
the second-order phase loop without a loss, and a step of 0.003 was reported
in 8 of 20 runs. These frequency-step figures are from an earlier tree, and
``make signal-tuning-steps`` remeasures them on seeds 9800 to 9819. A phase
step is reported only near 90 degrees, the point between the two phases that
the GMSK trellis cannot tell apart (19 of 20 runs at 90, 15 of 20 at 80 and
100, 4 and 5 of 20 at 70 and 110, at most 2 of 20 from 50 to 130, none at 30,
40 or from 140 to 180, in a tuning run of the double-precision model that is
not kept as a make target). Other phase steps are taken up by the phase loop
within a window, so no phase step is reported in every run. These phase-step
figures are of the coherent build. The noncoherent build has no carrier phase
to lose. Its per-state references take up a phase step within about eight
symbols (a tuning run of the double-precision model that is not kept as a make
target), so a phase step is never reported as a loss there and its decisions
stay right.

A locked channel whose sums leave their range in a rare window keeps
tracking when ``B`` is 2. The following channels acquired with the loop
file's settings from a timing offset within 0.2 symbol, a uniform carrier
phase and a carrier offset of 1e-3 cycles per symbol (none in 3RC), and the
table gives the losses in the windows judged in tracking during 40 runs of
36,000 symbols at each point, first with ``B = 1`` and then with the loop
file's ``B``.

=================  ===  ============  ============  ============  ============
mode, build        B    10 dB,        10 dB, with   12 dB,        12 dB, with
                        ``B = 1``     ``B``         ``B = 1``     ``B``
=================  ===  ============  ============  ============  ============
GMSK coherent      1    0 in 5,364    0 in 5,364    0 in 5,370    0 in 5,370
GMSK noncoherent   1    1 in 5,356    1 in 5,356    1 in 5,374    1 in 5,374
2RC coherent       2    106 in 3,491  4 in 4,860    13 in 4,912   1 in 5,039
2RC noncoherent    1    14 in 597     14 in 597     6 in 631      6 in 631
3RC coherent       1    1 in 161      1 in 161      0 in 184      0 in 184
3RC noncoherent    1    0 in 142      0 in 142      0 in 164      0 in 164
=================  ===  ============  ============  ============  ============

A loss in 2RC does not make every window bad, so it can take longer than
``(B + 1) W + 9`` jobs. After a frequency step of 0.1 cycles per symbol in
tracking at 10 dB, some windows stay frequency good and timing good. In the
coherent build the step was reported in 40 of 40 runs, 31 of them within
``3 W + 9`` (777 jobs) and all within 1,352 jobs. With ``B = 1`` the 27 runs
that were in tracking at the step reported it, 23 of them within ``2 W + 9``
and all within 584 jobs. In the noncoherent build, whose ``c_ref`` can stay
above the frequency threshold while the carrier slips (see Frequency
acquisition in noncoherent 2RC), 37 of 39 runs reported the step, 26 of them
within ``3 W + 9`` (5,385 jobs) and all within 10,056 jobs, and the other two
stayed in tracking to the end of the run, about 12,000 symbols after the step,
because their windows alternated between bad and good. With ``B = 1`` all 39
reported it, 32 within ``2 W + 9`` and all within 6,472 jobs, so noncoherent
2RC keeps ``B = 1``. With ``B = 2`` its false losses at 10 and 12 dB fell to
none in 611 and 637 windows. The runs used seeds 9800 to 9839.
``make signal-lock-rules`` repeats them, and ``make signal-tuning-rules``
repeats the noncoherent runs with ``B = 2``.

Noncoherent build
-----------------

The noncoherent build has no PED and no phase loop, and replaces the
coherent branch metric with ``Re{Q*(s) y}``. Per state it keeps a phase
reference ``Q(e)`` and the reference ``Qs(e)`` of its surviving branch's
start state (16-bit I and Q each, zero when the context starts).

.. code-block:: text

   yi(e, j) = sum over p in detection mask of proj(ontime_p, A_p(e, j))
   yq(e, j) = sum over p in detection mask of proj(ontime_p, (A_p(e, j)+4) mod 16)
   ri, rq   = rnd(yi, 4), rnd(yq, 4)        saturated to 16 bits
   lam      = Qi(s)*ri + Qq(s)*rq           with s = s(e, j)
   bm(e, j) = clamp(rnd(lam, 15 + bm_shift), -3276, 3276)
   Q'(e)    = sat(Q(s) + rnd(r - Q(s), 3), 16)       for the winning branch
   Qs'(e)   = Q(s)

A state with ``Q = 0`` gives zero metrics, so for the first symbol
(``Q`` all zero) every branch ties and the lowest predecessor wins. The
TED uses the start-state reference of the depth-one branch:

.. code-block:: text

   e_ted = sat(rnd(Qsi(D)*dyi + Qsq(D)*dyq, 15), 24)

with ``dy`` summed over the TED mask as in the monitor TED. The FDD and the
monitor TED are as in the coherent build. The frequency loop runs on
``e_vq`` in states 1 and 2 (see Loop filters), and there is no phase loop.

Decisions and egress
--------------------

Decisions are packed per channel, least significant first, into 32-bit
words of ``32 / bps`` symbols. A beat carries the word, the number of valid
symbols and the symbol number of its first symbol. Symbol numbers count from
0 at the start of the context. A partial word is sent when a commit that
starts a new context or disables the channel passes admission. A soft reset
discards the partial word.
