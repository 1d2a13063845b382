Ingress
=======

The ingress (``mkb_ingress``) turns the four 8-bit ADC rails into two
polarizations of 10-bit complex samples for the equalizer and the timing error
detector. Each rail passes an integer delay and a cubic Farrow interpolator
that remove the skew between rails, then a leaky DC mean is subtracted. Per
polarization, an adaptive Gram-Schmidt stage removes the correlation between
I and Q and balances their power, and an automatic gain control (AGC) scales
both rails toward a programmed power. The input power of every beat is also
measured for loss-of-signal detection.

All arithmetic is two's complement. ``S`` = 2·``LANES`` is the number of
samples per rail in a beat and ``n`` = log2(``S``), so ``n`` is 3, 5 and 7 in
the test, small and large builds. Two rounding and clamping operators are used
throughout.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Definition
   * - rnd(v, s)
     - (v + 2\ :sup:`s−1`) >> s with an arithmetic shift, so halves round
       toward plus infinity.
   * - clamp(v, lo, hi)
     - lo if v < lo, hi if v > hi, else v. Every clamp below is applied to the
       exact result of the expression inside it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 26 8 44

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - logic
     - in
     - Clock and asynchronous active-low reset.
   * - ``srst_i``
     - logic
     - in
     - Software datapath reset, synchronous.
   * - ``adc_valid_i``
     - logic
     - in
     - A beat is present on the rails.
   * - ``adc_xi_i`` ... ``adc_yq_i``
     - ``adc_rail_t``
     - in
     - ``S`` samples per rail, sample 0 the oldest.
   * - ``cfg_i``
     - ``ingress_cfg_t``
     - in
     - Settings, see `Settings`_.
   * - ``cmd_i``
     - ``acq_cmd_t``
     - in
     - ``dc_freeze``, ``iq_freeze``, ``agc_freeze`` and ``ingress_restart``
       are used.
   * - ``meta_o``
     - ``meta_t``
     - out
     - Beat metadata. Only ``valid``, ``restart``, ``stop`` and ``tag`` are
       set, every other field is 0.
   * - ``sample_o``
     - ``sample_beat_t``
     - out
     - ``sample_o[0]`` is X and ``sample_o[1]`` is Y. The real part comes from
       the I rail and the imaginary part from the Q rail.
   * - ``status_o``
     - ``ingress_status_t``
     - out
     - Loss of signal and input power, see `Status`_.

Beats, tags and gaps
--------------------

A beat is accepted in a cycle where ``adc_valid_i`` is high and neither
``rst_ni`` nor ``srst_i`` is active. The tag counter is cleared by either
reset. An accepted beat takes the counter value as its tag and the counter
then advances by ``LANES`` (modulo 2\ :sup:`32`). A gap does not touch the
counter.

An accepted beat carries ``restart`` = 1 when no beat was accepted in the
previous cycle, so the first beat after a reset and the first beat after a
gap are both restarts. The first cycle without an accepted beat after a cycle
with one produces an idle beat with ``valid`` = 0 and ``stop`` = 1. Every
other cycle without an accepted beat produces an all-zero metadata word. While
``srst_i`` is high the metadata of every pipeline stage is cleared at each
clock edge and the DC means, loop registers and status return to their reset
values, so a software reset removes the beats and stop marks in flight and
creates no stop mark of its own.

Metadata moves through the pipeline every cycle, invalid beats included, and
leaves after ``LATENCY`` = 14 clocks. A beat presented in cycle *c* appears on
``meta_o`` and ``sample_o`` in cycle *c* + 14. ``sample_o`` is defined only
in cycles where ``meta_o.valid`` is high.

A restart clears the deskew history of every rail (see below). The DC mean,
the Gram-Schmidt coefficients and the AGC gain keep their values across a
gap.

Deskew
------

The samples of one rail form a stream *x*\ [*j*], where *j* counts samples
across beats. Samples before the most recent restart, and before the first
beat after a reset, are taken as 0. For each output sample *j* the integer
delay ``D`` = min(``int_delay``, 16) picks four input samples

   x\ :sub:`k` = x[j − D − k],  k = 0 … 3,

and the Farrow interpolator evaluates the cubic Lagrange polynomial through
them at a delay of 1 + μ samples behind x\ :sub:`0`, with μ = ``frac``/256.
A rail therefore delays its samples by D + 1 + μ samples. The one sample that
every rail has in common lets the interpolator use its middle interval without
looking ahead. With μ = 0 the output is exactly x\ :sub:`1`, scaled by 16.

The Farrow sub-filters are integers (the Lagrange matrix times 6).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Term
     - Definition
   * - V3
     - −x\ :sub:`0` + 3·x\ :sub:`1` − 3·x\ :sub:`2` + x\ :sub:`3`
   * - V2
     - 3·x\ :sub:`0` − 6·x\ :sub:`1` + 3·x\ :sub:`2`
   * - V1
     - −2·x\ :sub:`0` − 3·x\ :sub:`1` + 6·x\ :sub:`2` − x\ :sub:`3`

With m = ``frac`` (0 to 255) the Horner evaluation is, in this order,

   | t3 = 16·V3
   | t2 = 16·V2 + rnd(m·t3, 8)
   | t1 = 16·V1 + rnd(m·t2, 8)
   | y = 16·x\ :sub:`1` + rnd(m6·t1, 17),  m6 = rnd(2731·m, 5).

m6 is μ/6 in unsigned Q0.17 (2731 is 2\ :sup:`14`/6 rounded). t3, t2 and t1
fit 16-bit signed, m6 fits 15-bit unsigned and the result *y* is a 13-bit
signed value in units of 1/16 ADC LSB (\|y\| stays below 2,600).

DC removal
----------

Each rail keeps a 32-bit signed mean register M, in units of 2\ :sup:`−16` of
*y*, cleared by either reset. For each accepted beat with sum
Y = Σ y\ :sub:`j` over its ``S`` samples, u = Y·2\ :sup:`16−n` is the beat
mean at the scale of M, and with k = ``dc_leak_shift``

   M ← M − (M >> k) + (u >> k)

using arithmetic shifts. A beat makes no update when ``cmd_i.dc_freeze`` is
high in the cycle of the update or when the beat itself is below the
loss-of-signal threshold (see `Loss of signal`_). The corrected sample is

   d = y − rnd(M, 16),

a 14-bit signed value in 1/16 ADC LSB. The mean subtracted from a beat
accepted in cycle *c* contains the updates of every beat accepted in cycle
*c* − (n + 1) or earlier and of no later beat.

Gram-Schmidt and AGC
--------------------

Per polarization, with I = d of the I rail and Q = d of the Q rail, the
correction is

   | Q' = Q − rnd(c·I, 14)
   | I\ :sub:`out` = clamp(rnd(a·I, 14), −512, 511)
   | Q\ :sub:`out` = clamp(rnd(q·Q', 14), −512, 511)
   | q = min(rnd(a·g, 14), 32767)

where c is signed Q2.14 (16 bits), g is unsigned Q2.14 (16 bits) and a and q
are unsigned Q5.10 (15 bits).
I\ :sub:`out` and Q\ :sub:`out` form the ``sample_t`` output. With a = 1.0
one ADC LSB becomes one output LSB.

The three coefficients are the upper 16 bits of 32-bit loop registers.

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 22 30

   * - Coefficient
     - Register
     - Value
     - Reset value
     - Range of the register
   * - c
     - C\ :sub:`acc`, signed
     - C\ :sub:`acc` >> 16
     - 0
     - −2\ :sup:`31` to 2\ :sup:`31` − 1
   * - g
     - G\ :sub:`acc`, unsigned
     - G\ :sub:`acc` >> 16
     - 2\ :sup:`30` (g = 1.0)
     - 0 to 2\ :sup:`32` − 1
   * - a
     - A\ :sub:`acc`, unsigned
     - A\ :sub:`acc` >> 17
     - 2\ :sup:`27` (a = 1.0)
     - 2\ :sup:`17` to 2\ :sup:`32` − 1

The loops measure the output samples of each accepted beat. Over the ``S``
sample pairs (I\ :sub:`out`, Q\ :sub:`out`) of one polarization the beat
forms

   | Csum = Σ (I\ :sub:`out` ≥ 0 ? Q\ :sub:`out` : −Q\ :sub:`out`)
   | Bsum = Σ (\|I\ :sub:`out`\| − \|Q\ :sub:`out`\|)
   | Psum = Σ (I\ :sub:`out`\ :sup:`2` + Q\ :sub:`out`\ :sup:`2`)

and, with s\ :sub:`iq` = ``iq_step_shift``, s\ :sub:`agc` =
``agc_step_shift``, T = ``agc_target`` and a\ :sub:`beat` the value of a that
scaled this beat's I rail,

   | C\ :sub:`acc` ← clamp(C\ :sub:`acc` + ((Csum·2\ :sup:`21−n`) >> s\ :sub:`iq`), range)
   | G\ :sub:`acc` ← clamp(G\ :sub:`acc` + ((Bsum·2\ :sup:`21−n`) >> s\ :sub:`iq`), range)
   | A\ :sub:`acc` ← clamp(A\ :sub:`acc` + ((2·a\ :sub:`beat`·err) >> s\ :sub:`agc`), range)

with err = −T when (Psum >> n) > 2T and err = T − (Psum >> n) otherwise,
arithmetic shifts and the ranges of the table. The clamp of err makes an
overloaded output slew the gain down by at most 2\ :sup:`−s_agc`·T/2\ :sup:`16`
of the value of a that scaled the beat. That value is 10 + n beats old, so a
long overload can still carry the gain well below its target (see
`Settings`_ for the floor). ``cmd_i.iq_freeze`` blocks the C and G updates and
``cmd_i.agc_freeze`` the A update in the cycle the update would happen. A
beat below the loss-of-signal threshold updates none of the three.

The correlation loop uses the sign of I, so it
drives the output correlation E[sign(I)·Q] to zero, which for a signal whose
quadrature part is symmetric and independent of I is the Gram-Schmidt
solution. The balance loop equalizes the mean magnitudes of I and Q, and the
AGC update is proportional to the gain, so its loop gain is T·2\ :sup:`−(15 +
s_agc)` per beat whatever the input level.

The AGC acquires with a faster step. A count of A\ :sub:`acc` updates is
cleared by either reset and by every beat whose A update ``cmd_i.agc_freeze``
blocks, and it counts the other A updates up to 1,024. While the count is
below 1,024, s\ :sub:`agc` in the A update is min(``agc_step_shift``, 6). A
beat below the loss-of-signal threshold neither counts nor clears the count.
Acquisition control freezes and restarts the AGC in its LOS state (see
`Restart`_), so the AGC acquires again from its reset value whenever the
block leaves LOS, together with the timing loop.

The correlation and balance loops acquire with a step that narrows as they
average. A second count, of I/Q updates, is cleared by either reset and by
every beat whose C and G updates ``cmd_i.iq_freeze`` blocks, and it counts the
other I/Q updates up to 2,048. While the count *m* is below 2,048, s\ :sub:`iq`
in both the C and the G update is min(``iq_step_shift``, s\ :sub:`acq`(*m*)),
with s\ :sub:`acq` from the table below. The shift grows by one each time the
count doubles from 256 on. A beat below the loss-of-signal threshold neither
counts nor clears the count, and an update that is clamped counts like any
other. Acquisition control freezes and restarts the I/Q loops in its LOS
state as well, so both loops acquire again from their reset values on every
exit from LOS.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - I/Q updates *m* since the count was cleared
     - Largest s\ :sub:`iq`
   * - 0 to 255
     - 4
   * - 256 to 511
     - 5
   * - 512 to 1,023
     - 6
   * - 1,024 to 2,047
     - 7
   * - 2,048
     - ``iq_step_shift``

Restart
-------

In every clock with ``cmd_i.ingress_restart`` high, the four DC means,
C\ :sub:`acc`, G\ :sub:`acc` and A\ :sub:`acc` take their reset values at
the edge that ends the clock, in place of any update at that edge, and both
update counts are cleared. The beats that follow are corrected as after a
reset (no DC, c = 0, g = 1.0 and a = 1.0) until the first update after the
restart. Acquisition control raises the command in every clock of its LOS
state. Values held from a signal that has gone can be far from those that
the next signal needs. An AGC gain several times too high, for example,
clips the samples of the next signal for the first few hundred beats, which
fall in the timing loop's acquisition. After the restart every acquisition
that follows a loss of signal starts from the state of a reset, for which
the lock budgets are set.

Loop timing
-----------

All three registers update from a beat accepted in cycle *c* at the clock edge
that ends cycle *c* + 19 + n. A beat accepted in cycle *c* is corrected with
the value of c that contains the updates of every beat accepted in cycle
*c* − (11 + n) or earlier and of no later beat, and with the values of g and
a that contain those of every beat accepted in cycle *c* − (10 + n) or
earlier, q being formed from those values of a and g. The value a\ :sub:`beat` used in an update is the a
that scaled the same beat.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Loop delay in beats
     - test
     - small
     - large
   * - DC mean (n + 1)
     - 4
     - 6
     - 8
   * - c (11 + n)
     - 14
     - 16
     - 18
   * - g and a (10 + n)
     - 13
     - 15
     - 17

A new value of a loop setting (``dc_leak_shift``, ``iq_step_shift``,
``agc_step_shift``, ``agc_target``, ``los_threshold``, ``los_window_shift``,
``los_set_windows`` or ``los_clear_windows``) that is on ``cfg_i`` in cycle
*t* is first used by the register updates at the clock edge that ends cycle
*t* + 4. Every update of a DC mean, of C\ :sub:`acc`, G\ :sub:`acc` or
A\ :sub:`acc`, of the weak flag and of the loss-of-signal decision at that
edge or later uses the new value, and every earlier update uses the old
one. The AGC target enters the gain
loop three stages ahead of A\ :sub:`acc` (the power error, the product with
the gain and the clamped step), and the I/Q step is applied as far ahead of
C\ :sub:`acc` and G\ :sub:`acc`. Using the target at the register itself would
put a multiply and an add in one stage, so the other settings are delayed to
the same edge instead. The first beats whose updates use the new value are
these.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Update
     - First beat with the new value, accepted in cycle
   * - Weak flag (``los_threshold``)
     - *t* + 1 − n
   * - ``los`` decision (``los_threshold`` and the window settings)
     - *t* − 1 − n
   * - DC mean (``dc_leak_shift``)
     - *t* − 5 − n
   * - C\ :sub:`acc`, G\ :sub:`acc` and A\ :sub:`acc`
     - *t* − 15 − n

The AGC step cap of an update at the edge that ends cycle *t* follows the
count of A updates as it stood in cycle *t* − 2, and the I/Q step cap
follows the count of I/Q updates as it stood in cycle *t* − 3, where the I/Q
step is applied. With one beat per clock, a beat accepted in cycle *c* therefore
takes the AGC acquisition step when fewer than 1,024 updates came from beats
accepted in cycle *c* − 3 or earlier, and its I/Q step cap follows the number
of updates that came from beats accepted in cycle *c* − 4 or earlier.

For small steps the correlation and balance loops have a gain of about
E\|I\ :sub:`out`\|·2\ :sup:`−(9 + s_iq)` per beat (0.2·2\ :sup:`−s_iq` at the
default target). A first-order loop with a delay of *D* beats stays stable
below a gain of about π/(2\ *D* + 1). This sets the lower limit of
``iq_step_shift`` that the register map chapter gives in its Settings section.
The AGC loop gain stays below this bound at every accepted setting, and its
limits come from the gain floor (see `Settings`_).

Loss of signal
--------------

The input power is measured on the raw ADC samples of each accepted beat. For
polarization X

   power_x = (Σ (xi\ :sub:`j`\ :sup:`2` + xq\ :sub:`j`\ :sup:`2`)) >> n,

the mean of XI² + XQ² per sample in ADC LSB² (0 to 32,768), and likewise for
Y. The beat power is P = power_x + power_y (0 to 65,536). The sum is used
because a polarization rotation moves power between X and Y but keeps their
sum. Near 45 degrees one polarization can cancel to the noise floor over a
whole beat (eight samples at 4 lanes), and a per-polarization test would then
restart acquisition on a healthy signal.

Each beat is judged on its own for the loops. A beat is weak when
P < 2·``los_threshold``, and a weak beat makes no update of the DC means, the
Gram-Schmidt coefficients or the gain, so they hold through an all-zero span
too short to set ``los``, and the output level is right as soon as the signal
returns. A longer span sets ``los``, and acquisition control then restarts
them (see `Restart`_). The weak flag of
a beat accepted in cycle *c* is formed at the edge that ends cycle
*c* + 3 + n, where ``power_x`` and ``power_y`` are registered into
``status_o``.

``los`` is decided on windows of 2\ :sup:`w` accepted beats, w =
``los_window_shift``. The windows follow each other without overlap, and the
first one starts with the first beat accepted after a reset, a software reset
or a gap. A window is low when the sum of P over its beats is below
``los_threshold``·2\ :sup:`w+1`, which is a mean beat power below the weak
limit, and good otherwise. ``los`` is set after ``los_set_windows``
consecutive low windows and cleared after ``los_clear_windows`` consecutive
good windows, and holds between. A single weak beat therefore never reaches
acquisition control. The mean over a window of 256 symbols has a relative
standard deviation of about 3 % for a noise-like input, so an input 1 dB
above the threshold practically never gives a low window.

A reset, a software reset and every cycle without an accepted beat set
``los`` at once, discard the open window and restart both counts. After a
reset or a gap ``los`` therefore falls at the end of the
``los_clear_windows``-th consecutive good window, and ``power_x`` and
``power_y`` keep their last values (0 after a reset). All-zero input gives
loss of signal for any threshold above 0.

The decision is exact as follows. The unit holds a window sum *W* (32 bits),
a beat count *k* (15 bits), a low count *L* and a good count *G* (4 bits
each) and ``los``, and a reset or software reset sets ``los`` and clears the
others. The cycle *c* is decided at the edge that ends cycle *c* + 5 + n,
with the settings in force at that edge.

* If no beat was accepted in cycle *c*, ``los`` ← 1 and *W*, *k*, *L* and
  *G* ← 0.
* Otherwise, with P the power of that beat, if *k* + 1 < 2\ :sup:`w` the
  window stays open: *W* ← *W* + P and *k* ← *k* + 1.
* Otherwise the window closes and *W*, *k* ← 0. If *W* + P <
  ``los_threshold``·2\ :sup:`w+1` then *G* ← 0, *L* ← min(*L* + 1, 15) and
  ``los`` ← 1 when *L* + 1 ≥ ``los_set_windows``. If not, *L* ← 0, *G* ←
  min(*G* + 1, 15) and ``los`` ← 0 when *G* + 1 ≥ ``los_clear_windows``.
  In both cases *L* and *G* are their values before the edge.

A count setting of 0 therefore acts as 1. A smaller ``los_window_shift``
closes an open window that already holds 2\ :sup:`w` or more beats at its
next beat, and that window is compared with the new limit.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Timing of ``status_o``
     - test
     - small
     - large
   * - ``power_x``, ``power_y`` of a beat accepted in cycle *c*
     - *c* + 7
     - *c* + 9
     - *c* + 11
   * - ``los`` from a window closed by, or a gap in, cycle *c*
     - *c* + 9
     - *c* + 11
     - *c* + 13
   * - ``los`` rises at the latest, input below the limit from cycle *c*\ :sub:`0`
     - *c*\ :sub:`0` + 327
     - *c*\ :sub:`0` + 89
     - *c*\ :sub:`0` + 31
   * - ``los`` falls after a gap or reset, first beat in cycle *c*\ :sub:`1`
     - *c*\ :sub:`1` + 136
     - *c*\ :sub:`1` + 42
     - *c*\ :sub:`1` + 20

The last two rows are for the reset values of the settings and beats in every
cycle. In general, when every beat accepted from cycle *c*\ :sub:`0` on has a
power below 2·``los_threshold`` and no gap occurs, ``los`` is 1 from cycle
*c*\ :sub:`0` + (``los_set_windows`` + 1)·2\ :sup:`w` + 4 + n at the latest.
The window open at *c*\ :sub:`0` may still be good, and ``los_set_windows``
full windows follow it. When a gap or reset is followed by good beats in every
cycle from *c*\ :sub:`1`, ``los`` is 0 from exactly cycle *c*\ :sub:`1` +
``los_clear_windows``·2\ :sup:`w` + 5 + n.

The reset values make a window 256 symbols long in every build and suit every
build with the same counts. With ``los_set_windows`` at 4 the input must stay
low for at least 1,024 symbols before acquisition restarts, so a short fade or
an optical transient passes without a new acquisition. With
``los_clear_windows`` at 2 the input must be good for 512 symbols, so a burst
shorter than one window does not start an acquisition that would fall back
into LOS. Together they add at most 1,280 symbols and the pipeline to a lock
after the signal returns.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 30 10 12 48

   * - Field of ``ingress_cfg_t``
     - Bits
     - Default
     - Meaning
   * - ``int_delay_xi`` ... ``int_delay_yq``
     - 5
     - 0
     - Integer delay in samples, values above 16 act as 16.
   * - ``frac_xi`` ... ``frac_yq``
     - 8
     - 0
     - Fractional delay μ, unsigned Q0.8 of a sample.
   * - ``dc_leak_shift``
     - 4
     - 10, 8, 6
     - Leak of the DC mean, 2\ :sup:`−k` per beat.
   * - ``iq_step_shift``
     - 4
     - 9
     - Step of the correlation and balance loops after acquisition.
   * - ``agc_step_shift``
     - 4
     - 8, 6, 6
     - Step of the AGC loop after acquisition.
   * - ``agc_target``
     - 16
     - 32768
     - Mean of I² + Q² per output sample in LSB² (0.5 at ``SAMPLE_ONE``).
   * - ``los_threshold``
     - 16
     - 64
     - Weak beat and low window below this mean input power of both
       polarizations, in ADC LSB² per sample.
   * - ``los_window_shift``
     - 4
     - 6, 4, 2
     - Loss-of-signal window of 2\ :sup:`w` beats, 256 symbols at the
       defaults.
   * - ``los_set_windows``
     - 4
     - 4
     - Consecutive low windows that set ``los``.
   * - ``los_clear_windows``
     - 4
     - 2
     - Consecutive good windows that clear ``los``.

Where three defaults are given they are for the test, small and large
builds. The ranges that the register file accepts are given in the register
map chapter. Every loop updates once per beat, so a build with four times the
lanes takes a shift two smaller to keep the same span in samples. The DC mean
spans about 8,192 samples in each build.

The I/Q shift is 9 in every build. The loops run under the equalizer, which
cannot follow them, so their coefficient noise reaches the symbols as noise.
The time constant of the correlation and balance loops is then about 2,560
beats (see `Loop timing`_ for their gain), which is 10,240, 40,960 and 163,840
symbols in the test, small and large builds. In the test build, 16-QAM at
18 dB lost 0.5 dB at the carrier recovery output with I/Q and AGC shifts of 4
and 6 against 8 and 10.

At the tracking step alone, an I/Q imbalance present at the start would still
be removed after lock in the large build, whose lock budget of
2\ :sup:`17` symbols is 2,048 beats. Both loops therefore acquire with the
schedule of `Gram-Schmidt and AGC`_. At the default target the time constant
at a shift of *s* is about 5·2\ :sup:`s` beats, 80 beats at 4. The first 256
updates are 3.2 time constants, and each later stage, twice as long as the one
before at twice its time constant, adds 1.6. The linearized loops therefore
leave about 0.8 % of the initial imbalance after 512 updates
(e\ :sup:`−4.8`) and 0.03 % at the end of the schedule (e\ :sup:`−8`).
Before the AGC has settled the output is smaller and the loops are slower.
Because every stage averages over about as many updates as it lasts, the
loops come close to a running mean, and their coefficient noise falls from
stage to stage instead of staying at the level of the widest step until the
tracking step takes over. The loop gain at a shift of 4 is 0.0125 per beat at
the default target and 0.018 at the highest, well below the stability limit
of `Loop timing`_ in every build (0.085 at the large build).

The schedule counts updates and is the same in every build, because the
imbalance decays per update. Each update is driven by a mean over the ``S``
samples of one beat, so at a given step the coefficient noise falls with the
lane count, and the test build, with 8 samples per beat, sets the length of
the stages. The schedule ends at 2,048 updates, which is the lock budget of
the large build. The first 512 updates end inside the TIMING state of
acquisition in every build, so the equalizer starts on corrected samples, and
the later stages only narrow the step under it.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - I/Q acquisition
     - test
     - small
     - large
   * - Shifts and their updates
     - 4 to 7, 2,048
     - 4 to 7, 2,048
     - 4 to 7, 2,048
   * - First 512 updates in symbols
     - 2,048
     - 8,192
     - 32,768
   * - Whole schedule in symbols
     - 8,192
     - 32,768
     - 131,072
   * - TIMING budget of acquisition in symbols
     - 10,496
     - 23,392
     - 77,184
   * - Four time constants at the tracking step, in symbols
     - 40,960
     - 163,840
     - 655,360

The last row is the settling without an acquisition step, against a lock
budget of 131,072 symbols.

The jitter requirement of the timing loop applies once the loop has
settled, and the unit testbench measures it over the second half of its run
(from 3,000, 2,000 and 1,500 beats in the test, small and large builds), with
I and Q independent and no imbalance. The I/Q loops acquire in that case as
well. Their coefficient noise adds to the detector's noise only through the
small share of I that c moves into Q, and in the small build the noise case
gave the same jitter, 0.0058 symbol, with the balance loop at its tracking
step and with both loops at a shift of 4 for their first 512 updates. The
table gives the noise case at its own seed with the schedule above. The large
build gave the same 0.0041 symbol with the correlation loop alone acquiring
(shift 4 for 512 updates) and with both I/Q loops held at their reset values,
so its jitter does not come from the I/Q loops.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Strobe jitter in the noise case, symbol
     - test
     - small
     - large
   * - Expected and limit
     - 0.0109, 0.0194
     - 0.0068, 0.0112
     - 0.0032, 0.0055
   * - Measured (``make test-ingress``, ``make test-ingress-16``,
       ``make ingress-large``)
     - 0.0066
     - 0.0058
     - 0.0041

The AGC measures the power of one beat, a mean of only ``S`` samples per
polarization, so its gain ripple grows with its step and falls with the lane
count. The gain scales I and Q together, so the ripple reaches the carrier
recovery as radial noise. It raises the slip rate of 16-QAM, and because the
monitor takes σ\ :sub:`n`\ ² from the radial error alone, it reads there at
twice its share of the noise. The tracking step shift is therefore the
smallest of at least 6 that gives the AGC a time constant of
2,048 samples or more at the default target (2\ :sup:`s_agc`·``S`` ≥
2\ :sup:`11`), which is 8 in the test build and 6 in the small and large
builds. The limit was found in the test build, where a step shift of 6 (512
samples) made two top-level tests fail. The table gives both step shifts on
seed 1, the runs at 6 with the setting written at the start of the test. The
gain spread is the median over blocks of 4,096 beats of the RMS deviation of
a from its block mean, relative to that mean, which the top-level ingress tap
reports.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Test build, tracking ``agc_step_shift``
     - 6
     - 8
   * - AGC gain spread at the default target (``make test-top-monitor-qam16``)
     - 2.2 %
     - 0.87 %
   * - Radial and tangential noise at the carrier recovery input, 16-QAM at
       20 dB, σ\ :sub:`p`\ ² = 10\ :sup:`−3`, polarization X
     - 0.01164, 0.01040
     - 0.01054, 0.01039
   * - σ\ :sub:`n`\ ² of the monitor against that noise (tolerance ±0.00036)
     - 0.01159 against 0.01102
     - 0.01055 against 0.01050
   * - AGC gain spread at the target of 63,734 (``make test-top-target-cpr``)
     - 3.3 %
     - 1.35 %
   * - Carrier recovery slips in that test
     - 189
     - 6
   * - Phase error of V(k) against Eq. 3 (limit 10 %)
     - +7.9 % to +16.3 %
     - +1.7 % to +5.1 %

The timing loop settles only as the output power reaches its target, because
the detector gain follows that power. The acquisition step shift of 6 gives an
AGC time constant of 64 beats at the default target, and the settling of the
timing loop that the timing error detector chapter gives, from an input 13 dB
below the target, holds for it. With 8 from the start, the clean case of
``make test-ingress`` left the strobes 0.062 symbol off after 1,600 beats,
outside its limit of 0.05.

The floor of A\ :sub:`acc` is a safety clamp. With ``agc_step_shift`` at 6
or more and ``agc_target`` at 36 or more, the ranges that the register file
accepts, no update reaches it in any build, for any input, any values of c and
g and any sequence of accepted settings. The acquisition step does not change
this, because min(``agc_step_shift``, 6) is then 6.

The bound rests on two facts. First, an update lowers A\ :sub:`acc` only when
err < 0, and then by at most 2·a\ :sub:`beat`·T·2\ :sup:`−s_agc` + 1, which
is at most r·A\ :sub:`beat` with r = T·2\ :sup:`−(16 + s_agc)` + 2\ :sup:`−17`,
where A\ :sub:`beat` is the value of A\ :sub:`acc` that gave a\ :sub:`beat`.
At the limits r is at most 2\ :sup:`−6` + 2\ :sup:`−17`. Because of the loop
delay, at most *D* − 1 = 9 + n other updates lie between A\ :sub:`beat` and
the update. Let ρ be the larger root of ρ\ :sup:`D−1`·(1 − ρ) = r. If every
earlier update kept at least ρ times the value before it, A\ :sub:`beat` is
at most ρ\ :sup:`−(D−1)` times the value before the update, which therefore
keeps at least ρ of it. By induction every update keeps at least ρ, so an
update leaves at least ρ\ :sup:`D`·A\ :sub:`beat`. The root exists while
r ≤ (*D* − 1)\ :sup:`D−1`/*D*\ :sup:`D`.

Second, err < 0 needs a beat power above T. A beat scaled with a = 1 (the
floor) has I\ :sub:`out` = 0 and \|Q\ :sub:`out`\| ≤ 6 even with c and g at the
ends of their ranges (\|Q'\| ≤ 24,576 and q ≤ 4), so its power is at most 36
LSB². With T ≥ 36, every beat that lowers the gain was scaled with a ≥ 2, so
A\ :sub:`beat` ≥ 2\ :sup:`18` and the update leaves at least
ρ\ :sup:`D`·2\ :sup:`18`, which is above the floor of 2\ :sup:`17` whenever
ρ\ :sup:`D` > 0.5.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Gain floor bound at r = 2\ :sup:`−6` + 2\ :sup:`−17`
     - test
     - small
     - large
   * - Loop delay *D* in updates
     - 13
     - 15
     - 17
   * - Largest r with a root
     - 0.0294
     - 0.0254
     - 0.0223
   * - ρ\ :sup:`D`
     - 0.770
     - 0.727
     - 0.679

A shift of 5 at the highest target gives r = 0.0313, above the limit of every
build, and the floor is then within reach. The equations of this chapter were
run for one polarization with every shift and with targets from 36 to 65,535
(steps of 1,024 in the test and small builds and 2,048 in the large build,
and of 32 near 32,768 and 65,535), by
``dv/unit/ingress/agc_floor_search.py``. Each run starts from the largest gain
or from the gain settled on ±6 ADC LSB per rail and steps the input to
±127 LSB, to ±255 LSB (a DC step that the mean has not followed yet) or to the
bound of d, with square, constant and constant-envelope inputs, in
acquisition and in tracking, and with c and g at 0 and 1.0 or held at their
limits, for 1,500 beats (1,200 in the large build). On four of these cases
the search agreed with the model of the unit testbench to within 1 LSB of a.
The results are given below.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Search of the AGC floor
     - test
     - small
     - large
   * - Lowest target with a shift of 4 that reached the floor
     - 32,767
     - 28,708
     - 26,660
   * - Lowest target with a shift of 5 that reached the floor
     - none
     - 57,380
     - 51,236
   * - Lowest a with a shift of 5, in units of the floor
     - 3
     - 1
     - 1
   * - Lowest a with a shift of 6 or more, in units of the floor
     - 24
     - 23
     - 26

In the test build a shift of 5 did not reach the floor in these runs, but
the bound does not cover it, so that build takes the same limit as the
others. Below a target of 36 the bound fails, because with c and g at their
limits the gain that meets the target can lie at the floor.

The settings are registered at the input of the unit. A change of a loop
setting acts four clocks later, as given in `Loop timing`_. The deskew
settings are taken as static, and the beats in flight when they change may
mix old and new values.

The DC estimate is itself a mean over a finite span of the signal, so it
carries a random offset of about σ/√(2\ :sup:`k`·``S``/2) for a rail of
standard deviation σ at two samples per symbol. A smaller shift follows a
changing offset faster at the cost of that noise.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Field of ``ingress_status_t``
     - Bits
     - Meaning
   * - ``los``
     - 1
     - Loss of signal from the window decision, see `Loss of signal`_.
   * - ``power_x``, ``power_y``
     - 16
     - Mean input power per sample of the last measured beat, ADC LSB².

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation (a beat accepted in cycle *c* is registered by stage *k* at
       the edge that ends cycle *c* + *k*)
   * - 0
     - Input register, metadata and tag.
   * - 1
     - Integer delay from the 19-sample history and the beat.
   * - 2
     - Sub-filters V1, V2, V3.
   * - 3, 4
     - m·t3, then t2.
   * - 5, 6
     - m·t2, then t1.
   * - 7, 8
     - m6·t1, then y. The DC beat sum starts here.
   * - 9
     - DC subtraction.
   * - 10, 11
     - c·I, then Q'.
   * - 12, 13
     - a·I and q·Q', then rounding and clamping into the output register.

Every multiply and every wide add has a stage of its own. The loop registers
update with one shift and one add. The beat sums use one adder level per
stage.

Verification
------------

The unit testbench (``dv/unit/ingress/run_ingress.py``, one build per run
with ``--lanes``) drives the ingress and the timing error detector together
and compares every output beat, status word and frequency word, cycle by
cycle, with a Python model written from this chapter and the timing error
detector chapter. It runs random settings, data, gaps, software resets,
freezes and enables, and directed cases: rail skews of 0 to 16.25 samples
removed by the settings, DC offsets with I/Q imbalance of 12° and 2 dB,
all-zero input between two spans of signal, a span with Y silent and X
carrying the signal (no loss of signal), a one-beat and a 100-beat gap and a
software reset under traffic, and a restart held through a gap, after
which the output must equal that of a unit that saw no beat before the gap,
and must differ with the freezes alone. A second bench closes the timing loop
through a model of the sampling PLL.

At the top level a C++ model written from this chapter runs beside the unit
in every test, on the unit's own inputs, and every output beat and status
word is compared with it bit for bit.

The limits of the directed cases are derived in the testbench, beside each
check, from this chapter and the timing error detector chapter. For the
deskew limit the cubic Lagrange interpolator runs in floating point on the
ADC samples of each rail (raised cosine with roll-off 0.2 at two samples per
symbol), and the rounding of the output adds 1/12 LSB² on every rail with a
fraction. The limit is the SNR of that error less three standard deviations
of its estimate. The residual DC limit is the drift left of the applied
offset plus four standard deviations of a mean over 2\ :sup:`k+1`·S samples
of that signal. The jitter limit is the jitter of the linearized timing loop
with the detector statistics of the test signal, plus three standard
deviations of its estimate over half the run. Those statistics take one
noise value for every ADC sample.

.. list-table::
   :header-rows: 1

   * - Check
     - Test build (``make test-ingress``)
     - Small build (``make test-ingress-16``)
     - Large build (``make ingress-large``)
   * - Deskew SNR, expected and limit
     - 30.70 dB, above 30.42 dB
     - 30.60 dB, above 30.46 dB
     - 30.46 dB, above 30.39 dB
   * - Deskew SNR, measured
     - 30.68 dB
     - 30.61 dB
     - 30.46 dB
   * - Residual DC, X (I, Q), limit and measured
     - 6.33, 6.52 LSB and −1.77, 1.68 LSB
     - 5.80, 5.80 LSB and 2.54, −0.05 LSB
     - 5.80, 5.80 LSB and −1.05, 0.89 LSB
   * - Residual DC, Y (I, Q), limit and measured
     - 6.11, 5.81 LSB and −1.89, 2.36 LSB
     - 5.79, 5.80 LSB and 2.48, −0.01 LSB
     - 5.80, 5.80 LSB and −1.03, 0.90 LSB
   * - Jitter at 13 dB SNR per rail, expected and limit
     - 0.0109, 0.0194 symbol
     - 0.0068, 0.0112 symbol
     - 0.0032, 0.0055 symbol
   * - Jitter, measured
     - 0.0066 symbol
     - 0.0058 symbol
     - 0.0041 symbol
   * - Strobe offset after settling (limit 0.05 symbol), clean and 20 ppm
     - 0.0147, 0.0148 symbol after 1,600 beats
     - 0.0049, 0.0072 symbol after 950 beats
     - 0.0165, 0.0103 symbol after 950 beats

The deskew case skews XI, XQ, YI and YQ by 0, 16.25, 3.5 and 9.75 samples
and delays them by 16.25, 0, 12.75 and 6.5 samples, and the testbench
reports the error power of each rail beside its expected value. The output
equals the model bit for bit, and every rail reads within 0.01 LSB² of its
expected error in every build. XI is not skewed, so its ADC samples fall on
the symbol centres and the midpoints between them, and at the centres the
noiseless QPSK test signal is always ±28.3 LSB, which rounds to ±28. The
rounding error there is a scaled copy of the symbols and adds to the
interpolation error, so XI reads 0.82 LSB² in the large build, where the
rounding taken as independent noise would give 0.68 LSB². XQ needs no
fraction, so its output is the ADC sample itself and carries no rounding of
its own. Every build passes.

Every loop check runs at the reset values of its build, on QPSK whose I and Q
symbols are drawn independently. The I/Q acquisition check
(``make test-ingress-iq-acquire``, test build) applies the imbalance of the
directed case (gain 1.25 and 12° on X, 0.8 and −8° on Y) at the reset values
and measures the output over the last 300 beats of 900, against a correlation
of 0.03 and a Q/I power ratio within 5 %.

.. list-table::
   :header-rows: 1

   * - I/Q acquisition, test build
     - X
     - Y
   * - I/Q correlation (limit 0.03)
     - 0.0120
     - 0.0164
   * - Q/I power ratio (limit 1 ± 0.05)
     - 1.0236
     - 1.0078

The top-level test ``test-top-ingress-range`` takes the unit to the edges of
its range in a QPSK link. It checks every status word against the power of
its beat, counts the weak beats, and checks every output beat for the sign
and order of its I samples against the ADC samples. It sets the highest AGC
target, steps the input up by 12 dB into ADC clipping, changes the DC leak
and I/Q step shifts under traffic, checks that an AGC step shift and an AGC
target below their ranges get PSLVERR, runs the lowest accepted AGC step shift
at the highest target, and places the loss-of-signal threshold at the median beat
power and 10 dB above the input. It expects the output power at the target,
the input power at the output once acquisition control is in LOS, where the
loops are at their reset values, a held gain below the threshold, and lock
and the BER limit after the defaults are restored. No accepted setting takes A\ :sub:`acc` to its floor
(see `Settings`_), and an assertion in the unit checks that no update under
accepted AGC settings would go below it, so the clamp is left out of the
coverage totals.

The top-level test ``test-top-los`` drives noise alone at the threshold,
3 dB above it and 3 dB below it, and then the signal again. It checks every
``los`` value against the window rule of `Loss of signal`_, that no window is
low above the threshold, that ``los`` rises within the stated time below it
and sends acquisition to LOS, and that the block relocks within the BER limit
when the signal returns.
