Timing error detector
=====================

The timing error detector (``mkb_ted``) closes the sampling-clock loop. It
forms the Gardner error of every symbol of the ingress output on both
polarizations, sums it over the beat, filters the sum with a proportional and
integral (PI) loop filter and drives the signed 24-bit frequency word of the
sampling PLL. A lock flag reports when the error and the integrator have
settled and the strobes sit in the open eye.

``S`` = 2·``LANES`` and ``n`` = log2(``S``) as in the ingress chapter, and
rnd and clamp are defined there. All arithmetic is two's complement and every
right shift is arithmetic.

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
     - Software datapath reset, clears every register below.
   * - ``meta_i``, ``sample_i``
     - ``meta_t``, ``sample_beat_t``
     - in
     - Ingress output.
   * - ``cfg_i``
     - ``ted_cfg_t``
     - in
     - Settings, see `Settings`_.
   * - ``enable_i``
     - logic
     - in
     - Loop enable from acquisition control.
   * - ``freq_word_o``
     - signed [23:0]
     - out
     - Frequency word to the sampling PLL.
   * - ``status_o``
     - ``ted_status_t``
     - out
     - ``locked`` and a copy of the frequency word.

Detector
--------

Even samples of the ingress output are the symbol strobes and odd samples lie
between them, so lane *j* of a beat owns samples 2\ *j* and 2\ *j* + 1. The
ingress delays every rail by at least one sample, so with zero deskew settings
the strobes are the odd ADC samples. For polarization *p*
and lane *j* the Gardner term is

   g(p, j) = I(2j−1)·(I(2j) − I(2j−2)) + Q(2j−1)·(Q(2j) − Q(2j−2)),

where I and Q are the real and imaginary parts of ``sample_i[p]`` and the
indices −1 and −2 refer to the last two samples of the previous valid beat.
For a restart beat those two samples are 0, so its lane 0 term is 0. The
beat error is the sum of all 2·``LANES`` terms,

   e = Σ\ :sub:`p` Σ\ :sub:`j` g(p, j),

a signed value of 22 + n bits. e is positive when the strobes are late, that
is when they lie after the symbol centres.

The eye contrast of the beat compares the power of each strobe with that of
the sample after it,

   c = Σ\ :sub:`p` Σ\ :sub:`j` (I(2j)\ :sup:`2` + Q(2j)\ :sup:`2` − I(2j+1)\ :sup:`2` − Q(2j+1)\ :sup:`2`),

computed as (I(2j) + I(2j+1))·(I(2j) − I(2j+1)) plus the same for Q, a signed
value of 23 + n bits that uses only samples of its own beat. Its expected
term is proportional to cos(2πτ), so it is positive while the strobes lie
within a quarter symbol of the centres and reaches its negative peak when
they lie on the eye edge.

For small offsets the expected term is κ·P·τ, where τ is the strobe offset in
symbol periods and P is the mean of I² + Q² per sample (``agc_target`` of the
ingress once its AGC has settled). κ depends on the pulse. It is about 1.6
for a root-raised-cosine pulse with roll-off 0.2 and no receive filter, the
design point below, and 3.7 with roll-off 0.5. A raised-cosine pulse gives
about 0.6 with roll-off 0.2 and 1.7 with roll-off 0.5. The contrast term at
τ = 0 is about 0.27·P for the root-raised-cosine pulse with roll-off 0.2, and
0.105·P and 0.29·P for the raised-cosine pulse with roll-off 0.2 and 0.5.

Loop filter
-----------

With e the error of a valid beat, k\ :sub:`p` = ``kp_shift`` and k\ :sub:`i`
= ``ki_shift``,

   | prop = (e·2\ :sup:`8 + a`) >> k\ :sub:`p`
   | inc = (e·2\ :sup:`16 + 2a`) >> k\ :sub:`i`
   | R ← clamp(R' + inc + s·2\ :sup:`23`, −2\ :sup:`31`, 2\ :sup:`31` − 1)
   | w ← clamp(prop + (R >> 8) + u, −2\ :sup:`23`, 2\ :sup:`23` − 1)

where R is the 32-bit integrator in units of 2\ :sup:`−8` of a word step and
w drives ``freq_word_o``. a is 1 while the loop acquires and 0 in tracking,
s is the slip step and u the hang-up pulse, all three defined in
`Acquisition`_. R' is 0 for a restart beat and the current R otherwise, so a
restart clears the integrator before the beat's own increment, and s is 0
for a restart beat. The word of the restart beat is its own proportional and
integral terms, with u = 0. In a gap R and w keep their values.

While ``enable_i`` is low, R, w and the lock state of the next section are
cleared at every clock edge, and an update happens at an edge only when
``enable_i`` is high in the cycle it ends. ``srst_i`` and ``rst_ni``
clear them as well. The word is held at 0 until acquisition control raises
``enable_i``.

A positive word raises the sampling frequency, which moves later strobes
earlier, so a late strobe (e > 0) gives a positive proportional term.

Acquisition
-----------

The loop acquires while ``locked`` is low and fewer than 1,024 valid beats
have passed since the enable or the last restart beat. The restart beat
counts as the first of them. A beat takes the acquisition gains (a = 1) when
the loop acquires in the cycle it reaches the loop filter, which doubles the
proportional gain and quadruples the integral gain. The count is not
restarted when lock is lost, so a loop that loses lock in tracking keeps the
tracking gains.

Acquisition control lowers ``enable_i`` in its LOS state and for exactly one
clock after any of its timeouts taken while ``locked`` was low (acquisition
chapter, rules in every state, rule 4). Either clears the loop, and the first
valid beat with ``enable_i`` high again starts the 1,024 beats of acquisition
afresh. The ingress loops restart in LOS too (ingress chapter, Restart), so
the acquisition after a loss of signal sees samples corrected from the reset
values, as after a reset, and not from values left by the input before it. A
loop that fails its acquisition all the same can hold a word outside the
tracking loop's pull-in range, and it is then restarted at every timeout that
finds it out of lock. A timeout taken while
``locked`` is high keeps ``enable_i`` high, so a loop in lock keeps its lock
through it.

A slip past the eye edge changes the sign of the filtered error F of the
next section while the filtered contrast C is negative. The slip step s is
set by a valid beat that is not a restart and not the first valid beat since
the enable, in a cycle where the loop acquires, when C is negative after the
beat's update and F has changed sign since the previous valid beat. s is +1
when F turned negative (the strobes slipped late) and −1 when it turned
non-negative. It is applied once, at the integrator update of the next valid
beat, and dropped if that beat is a restart. The step of 2\ :sup:`23` is
2\ :sup:`15` word steps (7.6 ppm) and moves the word towards the clock offset
that caused the slip, so an offset beyond the range held by the proportional
path costs a few slips instead of a slow build-up of the integrator. The
first beat is left out because F starts from 0 and has no earlier sign. No
slip step is set either while the hang-up hold below is set before the
beat, or by a beat that starts a hang-up pulse.

Strobes that start near the eye edge, or that the clock offset drives
there, sit where the detector has little gain. The loop alone would take
many hundreds of beats to leave, while the integrator winds up and then
overshoots the offset. The strobes are therefore moved by about half a
symbol with a pulse on the word, which bypasses the integrator. A beat is
near the edge when, after its update, C is at or below the contrast floor of
`Lock detection`_, −(2\ :sup:`f`·``lock_error_limit`` >> 2), and
\|F\| < −C, that is C + F < 0 and C − F < 0. For the pulse shapes of the
detector section, whose F and C have about the same peak, that is within about an
eighth of a symbol of the edge. The rules are:

- A hang-up count is cleared by a valid beat that is a restart, that is not
  near the edge, that arrives while the loop does not acquire or while the
  hold is set, or that starts a pulse. Every other valid beat increments it.
- A valid beat that would increment the count from 15 (the sixteenth such
  beat in a row) starts a pulse instead and sets the hold.
- The pulse is u = −2\ :sup:`22` when F of the starting beat is negative and
  +2\ :sup:`22` otherwise, on the words of the next 2\ :sup:`10 − n` valid
  beats (128, 32 and 8 at 4, 16 and 64 lanes), and u = 0 on every other
  beat. The strobes move by 2\ :sup:`22 + 10 − n`·``LANES``·2\ :sup:`−32`
  = 0.5 symbol, later when F is negative and earlier otherwise. The
  sampling PLL is asked for 977 ppm over 512 symbols, within the range of
  the word.
- The hold is cleared by a valid beat that comes after the last beat of the
  pulse and has C > 0 after its update. Every beat that has the hold set
  after it counts as out of limits in `Lock detection`_, so lock comes at
  least one window after the hold ends.
- A restart beat clears the count, the pulse and the hold, and carries no
  pulse itself.

The gear shift shortens acquisition with a pulse of low detector gain. The
loop delay bounds the tracking bandwidth per beat (see `Pipeline and loop
timing`_), and with a
raised-cosine pulse of roll-off 0.2 (κ ≈ 0.6) the tracking loop settles
2.7 times slower than at the design point and slips above 12 ppm in the
large build. The wider gains give up phase margin only while the loop
acquires, and the tracking gains keep the margins of the stability table.
A fixed rule is used so that no setting is added. The slip step is a simple
frequency aid that needs only the signs of F and C, in place of a frequency
detector with its multipliers.

With the acquisition gains the small and large builds are unstable for a
detector gain above about 1.7 times the design point (κ ≈ 2.6). A pulse such
as the root-raised-cosine pulse with roll-off 0.5 (κ ≈ 3.7) is therefore
expected not to lock while the loop acquires, and to lock with the tracking
gains once the 1,024 beats have passed, later than the TIMING budget. This
follows from the margins below and has not been simulated with the RTL.

Lock detection
--------------

A filtered error F (32-bit signed) is updated by every valid beat,

   F ← F' − (F' >> f) + (e >> n),  f = 11 − n,

with F' = 0 for a restart beat and the current F otherwise, so F is 2\ :sup:`f`
times a leaky mean of the per-term error over about 2,048 Gardner terms in
every build (f is 8, 6 and 4). A filtered contrast C is formed from c the same
way,

   C ← C' − (C' >> f) + (c >> n),

with the same rule for C'. F and C are cleared with R.

Lock is judged on windows of at most W = max(``lock_window``, 1) valid
beats. A window starts with the first beat after a reset or a software
reset, with a restart beat, with the first beat while ``enable_i`` is high
after it was low, and with the beat after the end of the previous window.
Its start value R\ :sub:`start` is the integrator before its first beat (0
for a window that starts at a restart, a reset or after enable). A beat is
out of limits if, after its update,

- \|F\| ≥ 2\ :sup:`f`·``lock_error_limit``, or
- C ≤ −(2\ :sup:`f`·``lock_error_limit`` >> 2), or
- \|R − R\ :sub:`start`\| ≥ 2\ :sup:`12`·``lock_drift_limit`` (the limit
  is in units of 16 word steps).

A window ends with its W-th beat or with a beat out of limits, whichever
comes first. A window that ends with a beat out of limits clears ``locked``.
A window of W beats sets ``locked``, except the window that starts at a
reset, a software reset, a restart or the enable, which clears it. A restart
beat clears ``locked`` when it reaches the lock stage, unless it also ends a
window, and a low ``enable_i``, ``srst_i`` and ``rst_ni`` clear it at once.
Lock is therefore declared exactly W beats after the last beat out of limits,
and never waits for a window that started before the loop settled.

The integrator is checked at every beat and not only at the window ends,
because a loop that still rings can leave its start value and return to it
within one window. The first window is never taken, because the loop can
pass slowly through the limits while it still settles. Both rules keep
``locked`` from rising before the loop has settled, so that acquisition
control does not leave TIMING early.

While the loop slips cycles the strobes pass the eye edge once per slip, and
C swings around zero with the slip rate. The filter attenuates a swing at
ω rad/beat by 1/√(1 + (2\ :sup:`f`·ω)\ :sup:`2`), and a clock offset ε that
is not pulled in slips at up to ω = 2π·``LANES``·ε, so the attenuation is the
same in every build for the same offset in ppm (0.46 at 300 ppm). C then
reaches about −0.46 times its locked value, −1,560 LSB² per term for the
raised-cosine pulse with roll-off 0.2 at P = 32,768, which is below the floor
of −512 at the default limit. A slower slip goes deeper. The error F alone
misses fast slips, because its S-curve peak of about κ·P/(2π) per term
(3,100 LSB² for κ = 0.6) is attenuated the same way and stays below the
limit. The contrast floor sits below zero because C can dip slightly below
zero in lock with noise on a fast I/Q loop (``iq_step_shift`` 4 at 13 dB SNR
per rail). The contrast costs two 11 × 11 multipliers per lane and
polarization and two more sum trees, each over both products of every lane.

Pipeline and loop timing
------------------------

A beat is on ``sample_i`` in cycle *c*. Its error is complete after two
stages (differences, then the products with the sum of I and Q), n adder
levels and one final add. The adder levels sum the low 11 bits and the
upper bits of the terms in two separate trees, and the final add joins
them, which keeps every adder narrow at 64 lanes. Prop and
inc take one stage, R and F one, and the word register is written at the edge
that ends cycle *c* + 5 + n, so ``freq_word_o`` changes in cycle *c* + 6 + n.
The contrast takes as long. Its two products of a lane are registered
apart, and the 4·``LANES`` products are summed in n + 1 adder levels, split
into low and high trees at bit 11 in the same way. The two sums are joined
on the way into the first stage of the loop, which only scales the contrast.
The lock decision of a window whose last beat was on the input in cycle *c*
shows on ``status_o.locked`` in cycle *c* + 9 + n.

The ingress adds 14 clocks, and the PLL model applies the word sampled at a
rising edge to the ADC beats presented from eight clocks later. The error of
a beat presented to the ADC in cycle *c* therefore sets the sample rate of
the beats presented from cycle *c* + 28 + n on. With one beat per clock the
total loop delay is D = 28 + n beats (31, 33 and 35).

A beat sampled at a relative rate offset ε moves the strobes of every later
beat by −``LANES``·ε symbol periods, and one word step is ε = 2\ :sup:`−32`.
Linearized around lock, with τ\ :sub:`b` the strobe offset of beat *b*,

   | τ\ :sub:`b+1` = τ\ :sub:`b` − ``LANES``·2\ :sup:`−32`·w\ :sub:`b−D`
   | e\ :sub:`b` = 2·``LANES``·κ·P·τ\ :sub:`b`

and the open-loop gain is

   L(z) = G\ :sub:`p`·(1 + 2\ :sup:`k_p − k_i`/(1 − z\ :sup:`−1`))·z\ :sup:`−D`/(z − 1),
   G\ :sub:`p` = 2·``LANES``\ :sup:`2`·κ·P·2\ :sup:`−24 − k_p`.

The detector sum and the phase step both grow with ``LANES``. The small and
large builds use the same loop per beat, the widest that keeps a phase margin
above 45° with their delay. The test build has four times fewer symbols per
beat, so it takes half that gain per beat, which lowers its jitter and still
pulls in a wider clock offset in ppm. The margins below are for the design
point κ = 1.6 and P = 32,768, computed from L(z) on the unit circle.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Build
     - test (4 lanes)
     - small (16 lanes)
     - large (64 lanes)
   * - Loop delay D
     - 31 beats
     - 33 beats
     - 35 beats
   * - ``kp_shift``, ``ki_shift``
     - 4, 13
     - 7, 15
     - 11, 19
   * - G\ :sub:`p`
     - 0.0063
     - 0.0125
     - 0.0125
   * - Crossover
     - 0.0065 rad/beat
     - 0.013 rad/beat
     - 0.013 rad/beat
   * - Phase margin
     - 62°
     - 48°
     - 47°
   * - Gain margin
     - 17.8 dB
     - 10.9 dB
     - 10.4 dB

The small and large builds stay stable in tracking for a detector gain up to
about 3.3 times the design point, which covers the pulses listed above. One
step of ``kp_shift`` changes the loop gain by 6 dB. The acquisition gains of
`Acquisition`_ double G\ :sub:`p` and quadruple the integral gain. The next
table gives the margins for each pulse of the detector section with the
tracking gains and with the acquisition gains, from L(z) at P = 32,768. A
negative margin marks an unstable loop.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Phase and gain margin
     - test (4 lanes)
     - small (16 lanes)
     - large (64 lanes)
   * - κ = 0.6, tracking
     - 50°, 26.3 dB
     - 45°, 19.5 dB
     - 44°, 18.9 dB
   * - κ = 1.6, tracking
     - 62°, 17.8 dB
     - 48°, 10.9 dB
     - 47°, 10.4 dB
   * - κ = 1.7, tracking
     - 62°, 17.3 dB
     - 48°, 10.4 dB
     - 46°, 9.9 dB
   * - κ = 3.7, tracking
     - 56°, 10.5 dB
     - 26°, 3.7 dB
     - 23°, 3.1 dB
   * - κ = 0.6, acquiring
     - 45°, 20.0 dB
     - 34°, 12.7 dB
     - 32°, 12.1 dB
   * - κ = 1.6, acquiring
     - 50°, 11.5 dB
     - 23°, 4.2 dB
     - 20°, 3.6 dB
   * - κ = 1.7, acquiring
     - 49°, 11.0 dB
     - 21°, 3.7 dB
     - 18°, 3.1 dB
   * - κ = 3.7, acquiring
     - 30°, 4.2 dB
     - −30°, −3.1 dB
     - −37°, −3.7 dB

The loop was simulated closed through the PLL model, with the RTL of both
units at their reset settings (``iq_step_shift`` 9), on raised-cosine QPSK
with roll-off 0.2. The offset runs have no noise and start 0.3 symbol from the
centre, and the jitter run has white noise of 6 LSB per rail (13 dB SNR). The
jitter is taken over the second half of the run and compared with the
linearized loop, fed with the detector statistics of that signal, plus three
standard deviations of the estimate. A step of 0.02 symbol in the strobe
phase of the clean loop checks the delay D: the word must first move 20 + n
beats after the stepped beat and the sampling rate 28 + n beats after it.

.. list-table::
   :header-rows: 1

   * - Result
     - test (4 lanes)
     - small (16 lanes)
     - large (64 lanes)
   * - Largest strobe offset after settling, 0 ppm and 20 ppm
     - 0.0147 and 0.0148 symbol after 1,600 beats
     - 0.0049 and 0.0072 symbol after 950 beats
     - 0.0165 and 0.0103 symbol after 950 beats
   * - Word at 20 ppm
     - 19.95 ppm
     - 19.95 ppm
     - 20.00 ppm
   * - Word and sampling rate moved by the strobe step
     - 23 and 31 beats
     - 25 and 33 beats
     - 27 and 35 beats
   * - Jitter RMS at 13 dB
     - 0.0066 symbol
     - 0.0058 symbol
     - 0.0041 symbol
   * - Linearized prediction and limit
     - 0.0109 and 0.0194 symbol
     - 0.0068 and 0.0112 symbol
     - 0.0032 and 0.0055 symbol
   * - Standard deviation of the beat error in LSB², from the integrator steps and in the prediction
     - 3.54·10\ :sup:`4` and 3.63·10\ :sup:`4`
     - 5.85·10\ :sup:`4` and 6.03·10\ :sup:`4`
     - 1.10·10\ :sup:`5` and 1.12·10\ :sup:`5`
   * - Make target
     - ``make test-ingress``
     - ``make test-ingress-16``
     - ``make ingress-large``

Every build meets its jitter limit. The prediction draws one noise value for
every ADC sample, as the testbench does, so a strobe carries the same noise
in the two Gardner terms that share it. The spread of its beat error lies
within 4 % of the spread measured from the integrator steps in every build.
The test build reads well below its prediction, because the prediction
counts the detector's self-noise as white, though the sum over the lanes of
a beat keeps only the terms at its two ends and its spectrum vanishes at low
frequencies. The large build reads 28 % above its prediction and within its
limit, although the spread of its beat error agrees with the prediction.
That excess has not been traced.

Carrier offset
--------------

With s the signal without offset, the Gardner term of a carrier that turns
by 2πf per symbol is cos(πf) times the term of s, less
sin(πf)·Im{s*(2j−1)·(s(2j) + s(2j−2))}. Summed over the strobes, the second
part is the imaginary part of a Hermitian form in the symbols, which is real,
so within a beat only the pairs of symbols across its two ends are left and
the part does not reach the loop. The offset only
lowers the detector slope by cos(πf), which in the linearized loop raises the
jitter by less than 1/cos(πf) in every build. ``make ted-offset-jitter``
measures 16-QAM at offsets of 0, ±1/20, ±1/10 and ±1/8 of the symbol rate,
with no noise and at 18 dB (symbol power over the noise power of one rail),
two seeds per point, in the timing-loop bench at the reset settings. Each run
must hold lock over the measured span, and at 18 dB the jitter at each offset
must stay within 1/cos(πf) of the jitter without offset plus three standard
errors of the ratio.

.. list-table::
   :header-rows: 1

   * - Jitter RMS, symbol
     - 0
     - +1/20
     - −1/20
     - +1/10
     - −1/10
     - +1/8
     - −1/8
   * - test, 18 dB
     - 0.0061
     - 0.0071
     - 0.0071
     - 0.0065
     - 0.0065
     - 0.0072
     - 0.0076
   * - small, 18 dB
     - 0.0056
     - 0.0049
     - 0.0051
     - 0.0052
     - 0.0054
     - 0.0052
     - 0.0052
   * - large, 18 dB
     - 0.0026
     - 0.0023
     - 0.0024
     - 0.0024
     - 0.0026
     - 0.0028
     - 0.0030
   * - test, no noise
     - 0.00041
     - 0.00042
     - 0.00042
     - 0.00041
     - 0.00041
     - 0.00040
     - 0.00040
   * - small, no noise
     - 0.00024
     - 0.00025
     - 0.00025
     - 0.00024
     - 0.00024
     - 0.00024
     - 0.00023
   * - large, no noise
     - 0.00010
     - 0.00009
     - 0.00009
     - 0.00009
     - 0.00009
     - 0.00009
     - 0.00009

Every check passes. Without noise the jitter does not change with the
offset in any build. At 18 dB the ratio to the jitter without offset lies
between 0.86 and 1.16 at the small and large builds and between 1.05 and
1.24 at the test build, within the allowance of the check. The large build
has the lowest jitter at every offset, lower than the test build without
offset, where the 16-QAM front-end cases show no excess of bit errors, so
the timing loop does not account for the excess that the large build shows
at offsets of 1/10 and 1/8.

Pull-in
-------

A clock offset ε turns the strobe phase by ``LANES``·ε symbol per beat, while
the proportional path corrects at most G\ :sub:`p`/(2π) symbol per beat at the
peak of the S-curve. The loop therefore holds an offset of

   ε\ :sub:`L` = G\ :sub:`p`/(2π·``LANES``)

without a slip from the proportional path alone, and the integrator then
takes over. Beyond ε\ :sub:`L` the loop slips while the integrator builds up
the word, and every slip during acquisition adds the slip step. It locks once
the integrator has caught up. For the testbench pulse (raised cosine with
roll-off 0.2, κ ≈ 0.6) G\ :sub:`p` is 0.375 times its design-point value.
With the acquisition gains ε\ :sub:`L` is then 188 ppm in the test build,
94 ppm in the small build and 24 ppm in the large build, and half of that
with the tracking gains.

The loop must pull in ±50 ppm in every build, which covers two free-running
references of ±20 ppm with margin. ``make ted-pull-in`` measures the pull-in
with the timing-loop testbench on every build: no noise, an initial strobe
offset of 0.3 symbol, 8,000 beats in the test and small builds and 4,000 in
the large build, and both signs of every offset. An offset counts as pulled
in when ``locked`` holds from the first three quarters of the run to its end.
The target fails if an offset up to ±50 ppm is not pulled in, or if the lock
flag stays set across a slip. The table gives the slips and the beat from
which ``locked`` held, for the positive and the negative offset.

.. list-table::
   :header-rows: 1

   * - Offset
     - test (4 lanes)
     - small (16 lanes)
     - large (64 lanes)
   * - ±10 ppm
     - 0 slips, beat 2,058 / 0 slips, beat 2,227
     - 0 slips, beat 1,080 / 0 slips, beat 1,204
     - 0 slips, beat 714 / 0 slips, beat 1,001
   * - ±20 ppm
     - 0 slips, beat 1,969 / 0 slips, beat 1,932
     - 0 slips, beat 1,224 / 0 slips, beat 1,254
     - 0 slips, beat 681 / 2 slips, beat 765
   * - ±30 ppm
     - 0 slips, beat 1,916 / 0 slips, beat 1,990
     - 0 slips, beat 1,077 / 0 slips, beat 1,215
     - 0 slips, beat 1,031 / 1 slip, beat 1,224
   * - ±40 ppm
     - 0 slips, beat 1,839 / 0 slips, beat 2,058
     - 0 slips, beat 1,000 / 0 slips, beat 1,216
     - 0 slips, beat 862 / 1 slip, beat 1,237
   * - ±50 ppm
     - 0 slips, beat 2,167 / 0 slips, beat 2,123
     - 0 slips, beat 1,077 / 0 slips, beat 1,279
     - 2 slips, beat 1,100 / 1 slip, beat 1,020
   * - ±60 ppm
     - 0 slips, beat 2,051 / 0 slips, beat 2,195
     - 0 slips, beat 976 / 0 slips, beat 1,089
     - 4 slips, beat 1,232 / 3 slips, beat 1,347
   * - ±80 ppm
     -
     -
     - 5 slips, beat 1,466 / 8 slips, beat 1,977
   * - ±100 ppm
     - 0 slips, beat 1,791 / 0 slips, beat 2,186
     - 0 slips, beat 1,206 / 1 slip, beat 1,362
     - 31 slips, not locked / 40 slips, not locked
   * - ±150 ppm
     -
     - 0 slips, beat 1,188 / 1 slip, beat 1,458
     -
   * - ±200 ppm
     - 0 slips, beat 1,753 / 0 slips, beat 1,972
     - 3 slips, beat 1,730 / 1 slip, beat 1,402
     -
   * - ±300 ppm
     - 0 slips, beat 1,877 / 2 slips, beat 2,740
     - 44 slips, not locked / 50 slips, not locked
     -
   * - ±400 ppm
     - 0 slips, beat 3,645 / 1 slip, beat 3,737
     -
     -
   * - ±1,000 ppm
     - 31 slips, not locked / 32 slips, not locked
     -
     -

Beats are counted from the start of the run, and the enable is at beat 200.
Every build pulls in ±50 ppm. The table comes from runs whose testbench drew
I and Q alike, a fault of the testbench since mended. With I and Q drawn
independently and the acquisition schedule of the ingress I/Q loops, the
test build pulls in +400 and −200 ppm within the 6,000 beats of the sweep,
the small build ±200 ppm and the large build ±80 ppm, and the per-offset
figures of the table have not been collected again. In every run ``locked``
was low within one lock window and one filter time constant after each slip.

Acquisition time
----------------

Acquisition control leaves TIMING at the first ``locked``, so the TIMING
duration is the time from ``enable_i`` until the last beat out of limits,
plus one window and the lock pipeline of 9 + n clocks. A loop that never
leaves the limits locks after two windows, because the window opened by the
enable is never taken.

``make ted-acquire`` measures the duration with the timing-loop testbench on
every build, from the enable to the first ``locked``. Each pulse gets 24 runs
without noise, with an initial strobe phase drawn uniformly over the symbol
and a clock offset drawn uniformly within ±50 ppm. The raised-cosine pulses
with roll-off 0.5 (κ ≈ 1.7, near the design point) and 0.2 (κ ≈ 0.6) are
both checked against the TIMING budget of the acquisition chapter. The
target also fails if ``locked`` drops after it was first set, if the loop
slips after it, or if a locked beat has its strobes beyond the bound that
the contrast floor sets.

.. list-table::
   :header-rows: 1

   * - Beats from enable to lock
     - test, roll-off 0.5
     - test, roll-off 0.2
     - small, roll-off 0.5
     - small, roll-off 0.2
     - large, roll-off 0.5
     - large, roll-off 0.2
   * - Median
     - 1,596
     - 1,866
     - 801
     - 912
     - 534
     - 702
   * - 90th percentile
     - 1,963
     - 2,002
     - 855
     - 1,021
     - 573
     - 968
   * - Longest
     - 2,050
     - 2,050
     - 1,026
     - 1,052
     - 607
     - 1,039
   * - Budget
     - 2,624
     - 2,624
     - 1,462
     - 1,462
     - 1,206
     - 1,206

Every run of every build locks within its budget. The longest runs of the
test build lock two windows after the enable, because the window opened by
the enable is never taken, so they never left the limits after it. The
tightest margin is that of the large build with roll-off 0.2, whose slowest
run locks 167 beats inside the budget. The figures are from runs with I and
Q drawn independently and the acquisition schedule of the ingress I/Q
loops. In every
run of every build ``locked`` held from the first lock to the end of the
run, and the loop did not slip after it.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 24 8 14 14 14 26

   * - Field of ``ted_cfg_t``
     - Bits
     - test
     - small
     - large
     - Meaning
   * - ``kp_shift``
     - 4
     - 4
     - 7
     - 11
     - Proportional gain 2\ :sup:`8−kp` word steps per unit of e.
   * - ``ki_shift``
     - 5
     - 13
     - 15
     - 19
     - Integral gain 2\ :sup:`8−ki` word steps per unit of e.
   * - ``lock_error_limit``
     - 16
     - 2048
     - 2048
     - 2048
     - Limit of \|F\|/2\ :sup:`f`, per-term error in LSB². A quarter of
       it, negated, is the floor of C/2\ :sup:`f`.
   * - ``lock_drift_limit``
     - 16
     - 16384
     - 8192
     - 2048
     - Limit of the integrator movement in a window, units of 16 word
       steps.
   * - ``lock_window``
     - 16
     - 1024
     - 512
     - 256
     - Window length in beats.

The settings are read in the cycle where they are used.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Field of ``ted_status_t``
     - Bits
     - Meaning
   * - ``locked``
     - 1
     - Timing lock, see `Lock detection`_.
   * - ``freq_word``
     - 24
     - Equal to ``freq_word_o``.

Verification
------------

The ingress testbench drives this unit together with the ingress and
compares every frequency word and lock flag, clock by clock, with its Python
model (see the ingress chapter, Verification). ``make ted-pull-in``,
``make ted-acquire`` and ``make ted-offset-jitter`` close the loop through the
PLL model, as described under `Pull-in`_, `Acquisition time`_ and `Carrier
offset`_.

At the top level a C++ model written from this chapter
(``dv/model/ted_model.cpp``) runs clock for clock beside the unit in every
test. It takes the unit's input beats, ``enable_i`` and ``srst_i``, and the
settings that the testbench wrote over APB. In every clock ``freq_word_o``,
``status_o.freq_word`` and ``status_o.locked`` must equal the model's, and
the settings input must equal the written settings. The first differing
clock is reported with the model's integrator, F and C. The acquisition
constants of the model (the 1,024 beats, the two gain shifts, the slip step,
the 16 beats near the edge and the size and length of the hang-up pulse) are
kept together in ``TedAcquisition``. The test reports the number of hang-up
pulses that the model took.

The chapter gives no clock for three of its rules, and the model takes them
as the unit does. The slip step is judged in the clock after the beat's
update, so in a gapless stream it acts on the second beat after the one that
set it. The hang-up count, pulse and hold are judged in that same clock,
with the acquiring state and the hold of that clock, and the pulse is added
to the word written at its end. Lock windows are counted two clocks after
the update, with ``enable_i`` of that clock, so the two beats that passed the
update stage while ``enable_i`` was still low count in the window that the
enable opens. A software reset, like a low ``enable_i``, makes the next beat
the first one after the enable for the slip step.

``make test-top-ted-edge`` runs QPSK traffic at 11 dB with no clock offset
and a whole start symbol, so the strobes sit on the eye edge when the loop is
enabled. The loop must leave the edge with at least one hang-up pulse, which
the model comparison then covers, and the traffic must meet the bit error
limit of the QPSK test.

``make test-model`` checks the model alone. It closes the model's loop
through the PLL model and the ingress delay on noiseless QPSK with a
raised-cosine pulse of roll-off 0.5, at ±50 ppm in every build and the reset
settings, from a strobe offset of 0.3 symbol. Lock must hold from three
quarters of the run to its end, and over that part the strobes must lie
within 0.05 symbol of the centres and the mean word within 2 ppm of the
offset. Three more runs at 0 ppm start on the eye edge, one in every build,
and must also take at least one hang-up pulse.
