Monitor
=======

The monitor (``mkb_monitor``) measures the signal quality of each
polarization at the carrier recovery output. It takes the beats at the frame
unit output, where they carry the frame unit's superframe marks, and delays
the phasors of the carrier recovery output by the frame unit latency to meet
them. Over a window of 2\ :sup:`K`
valid symbols it sums the squared error against the decided constellation
points and the power of those points. When a window closes, one shared serial
arithmetic unit turns the two sums of each polarization into the noise
variance, the EVM, the SNR and the LLR scale used by the demapper.

Over the same window a phase unit per polarization (``mkb_monitor_phase``)
measures the residual phase-error variance, the phase drift per symbol left
by the frequency-offset unit, and estimates of the phase-noise variance
σ\ :sub:`p`\ ² and the additive-noise variance σ\ :sub:`n`\ ². From these it
derives the memory length L and the forgetting factor α that suit the
channel. All results of a window are published together with a one-cycle
update pulse. The monitor never changes the carrier recovery settings itself.
Software reads the implied L and α and writes them if it chooses.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and asynchronous active-low reset.
   * - ``srst_i``
     - in
     - Software reset, see below.
   * - ``cfg_i.window_log2``
     - in
     - K, the window length as a power of two in symbols.
   * - ``cfg_i.snr_low``, ``cfg_i.phase_var_high``
     - in
     - Thresholds of the two monitor events.
   * - ``cpr_window_i``
     - in
     - The programmed carrier recovery memory length L, which selects the
       row of the α table.
   * - ``frame_meta_i``, ``frame_z_i``, ``frame_decision_i``
     - in
     - Frame unit output, the carrier recovery output delayed by
       ``FRAME_LATENCY`` cycles. Of the metadata ``valid``, ``restart`` and
       the ``pilot`` and ``preamble`` marks of lanes 0 and 1 are used.
   * - ``cpr_phasor_i``
     - in
     - The unit phasor V̂ of every symbol at the carrier recovery output.
       Lanes 0 and 1 are used, delayed by ``FRAME_LATENCY`` cycles.
   * - ``cpr_meta_i``
     - in
     - Carrier recovery output. Only ``valid`` and ``tag``, by an assertion
       on the delay of the frame unit.
   * - ``slip_status_i``
     - in
     - ``slip_event`` of each polarization, the slips that the slip unit
       confirms.
   * - ``slip_meta_i``
     - in
     - Only ``valid`` and ``tag``, by an assertion on the delay of the slip
       reports.
   * - ``slip_z_i``, ``slip_decision_i``
     - in
     - Not used.
   * - ``status_o``
     - out
     - Results and the update pulse.

Window
------

K is ``cfg_i.window_log2``, and its range is given in the register map
chapter. A K below log2(``LANES``) reaching the port is treated as
log2(``LANES``). A window therefore holds
2\ :sup:`K` / ``LANES`` valid beats, and every symbol of every lane of a valid
beat is counted, preamble and pilot symbols included. Beats whose ``valid`` is
clear are ignored.

A valid beat opens a new window when ``restart`` is set or when it is the
first valid beat after a reset or after the previous window closed. The
window closes with its 2\ :sup:`K` / ``LANES``-th valid beat. A restart beat
discards the partial window before it. A change of K takes effect on the next
beat. The open window then closes with its next valid beat if that beat
reaches or passes the new length.

A window is *measured* when the results of the previous measured window have
been published by the time its last beat arrives. Only measured windows give
results, and every update publishes the results of exactly one window, those
of the sums and of the phase statistics alike. A window that closes earlier is
dropped by the whole monitor. Windows of at least 512 beats are all
measured, and shorter windows as often as the sequences allow (see
`Sequence and timing`_).

Sums
----

For each symbol of a polarization the decided point *m* is taken from the
decision bits (``i_neg``, ``i_outer``, ``q_neg``, ``q_outer``). In 16-QAM each
component is ±81 (inner) or ±243 (outer), and in QPSK it is ±181 with the
outer flags ignored. With *z* the 12-bit symbol, the error is
*e* = *z* − *m* (13-bit signed per component) and the window sums are

   *E* = Σ (*e*\ :sub:`re`\ ² + *e*\ :sub:`im`\ ²),

   *P* = Σ \|\ *m*\ \|²,

taken exactly over all symbols of the window. \|\ *m*\ \|² comes from a
constant table: 65,522 in QPSK, and 13,122, 65,610 and 118,098 in 16-QAM for
points with no, one and two outer components. *E* is below 2\ :sup:`39` and
*P* below 2\ :sup:`32`, and both are kept in 40-bit accumulators. The mean
symbol power is thus measured on the decided points, so the results are
relative to the power of the constellation actually decided.

Results
-------

Every result is computed from *E* and *P* of its polarization by the serial
unit. Its division *Q*\ (*A*, *B*, *W*) of two unsigned operands into a
*W*-bit quotient is defined as follows.

1. *A* and *B* are shifted right together, one bit at a time, while *B* is
   at least 2\ :sup:`31`. Call the shift *s*.
2. If *B* is then 0 or *A* ≥ *B*, the result is 2\ :sup:`W` − 1.
3. Otherwise the result is ⌊ *A*·2\ :sup:`W` / *B* ⌋, formed by restoring
   division with one quotient bit per clock.

Its square root *R*\ (*X*) of a 32-bit operand is ⌊ √\ *X* ⌋ (16 bits), formed
by restoring square root with one result bit per clock.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Result
     - Format
     - Definition
   * - ``noise_var``
     - Q0.16
     - *V* = *Q*\ (*E*, *P*, 32), and ``noise_var`` is *V* / 2\ :sup:`16`
       truncated. It is σ² = *E*/*P* and saturates at 0xFFFF.
   * - ``evm``
     - Q0.16
     - *R*\ (*V*), the rms error relative to the rms reference, √(*E*/*P*).
       It saturates at 0xFFFF.
   * - ``snr``
     - Q8.8
     - *N* = *Q*\ (*P*, *E*·2\ :sup:`8`, 16), the linear ratio *P*/*E*. It
       saturates at 0xFFFF (255.996) and is 0xFFFF for an error-free window.
   * - ``llr_scale``
     - Q8.8
     - *N*, replaced by 1 when *N* is 0. It is 1/σ² in the format the
       demapper expects.
   * - ``phase_var``, ``residual_offset``, ``sigma_p``, ``sigma_n``,
       ``length``, ``alpha``
     - 
     - See the phase statistics below.

The demapper therefore never sees a scale of 0. From reset until the first
window completes, ``llr_scale_x`` and ``llr_scale_y`` read 0x0A00 (10.0) and
the other results read 0.

Phase statistics
----------------

Every valid beat gives each phase unit one set of samples from lanes 0 and 1
of its polarization. With *z* the symbol, V̂ its phasor and *m* the decided
point, the carrier phase of a symbol is ψ = arg(*z*·V̂·*m*\ :sup:`*`),
which equals the phase of the carrier recovery input against the decision.
The residual phase is φ = arg(*z*·*m*\ :sup:`*`). Angles come from a CORDIC
in units of 2\ :sup:`−16` turn. The CORDIC of ψ takes both components of
*z*·V̂·*m*\ :sup:`*` shifted right by two bits (arithmetic), which moves ψ
by less than five steps for a symbol near its decided point. The unit keeps
ψ of lane 0 for the last 256/``LANES`` beats, so it has the value of 256
symbols earlier. An angle whose CORDIC input is 0 in both components (for φ
exactly when *z* is 0, as with an input of zeros) has no meaning, and no
sample is formed from it. Such a ψ of lane 0 enters the history with a mark.

The *sample lane* is lane 0, or lane 1 when ``pilot[0]`` or ``preamble[0]``
is set. The marks are those of the frame unit annotation, which marks only
framed beats. While the frame unit is not locked no lane is marked, so lane 0
is the sample lane of every beat, and pilot and preamble symbols count as
data symbols. The four samples of a beat are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Sample
     - Definition
   * - φ
     - φ of the sample lane. It is left out when ``pilot`` or ``preamble``
       is set in both lanes, or when its CORDIC input is 0.
   * - *a*
     - The radial error of the sample lane scaled by its point class,
       ⌊*u*·*G* / 2\ :sup:`13`⌋ with
       *u* = ⌊(Re(*z*·*m*\ :sup:`*`) − \|\ *m*\ \|²) / 64⌋, in the units of
       *z* and of the decided points. *G* is given below. It is never left
       out.
   * - δ\ :sub:`1`
     - ψ of lane 1 minus ψ of lane 0, wrapped to half a turn, a lag of one
       symbol.
   * - δ\ :sub:`257`
     - ψ of lane 1 minus ψ of lane 0 from 256/``LANES`` beats earlier,
       wrapped, a lag of 257 symbols.

*u* and every sample are clamped to ±3/8 turn (±24,576). The gain *G*
is 2\ :sup:`13`·(*P̄* / \|\ *m*\ \|²)\ :sup:`1/2` rounded, where *P̄* is the mean
power of the constellation (65,522 in QPSK and 65,610 in 16-QAM):

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Decided point
     - \|\ *m*\ \|² / *P̄*
     - *G*
   * - QPSK, every point
     - 1
     - 8,192
   * - 16-QAM, no outer component
     - 1/5
     - 18,318
   * - 16-QAM, one outer component
     - 1
     - 8,192
   * - 16-QAM, two outer components
     - 9/5
     - 6,106

δ\ :sub:`1` and δ\ :sub:`257` are left out together. They are left out while
the history is not full, for the first 256/``LANES`` valid beats after a
reset, a software reset or a restart beat, around every slip that the
slip unit reports (see `Slips`_), and when ψ of lane 0 or lane 1, or the ψ
of 256 symbols earlier, had a CORDIC input of 0.

For each sample the unit sums the sample and its square over the window and
counts the samples it keeps. With *S*, *Q* and *N* the sum, the sum of
squares and the count, the mean is *μ* = ±⌊4\|\ *S*\ \| / *N*⌋ with the sign
of *S* (two fraction bits) and the variance is
*v* = min(⌊16\ *Q* / *N*⌋, 2\ :sup:`32` − 1) − *μ*\ ², limited to 0. Both
quotients come from a serial divider with one bit per clock, and the squares
from a serial multiplier with one bit per clock. The results are:

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Result
     - Format
     - Definition
   * - ``phase_var``
     - 2\ :sup:`−20` rad²
     - (*v*\ :sub:`φ` · 40,426) >> 26, the variance of φ. 40,426 is (2π)² in
       Q6.10. Saturates at 0xFFFF.
   * - ``sigma_p``
     - 2\ :sup:`−24` rad²
     - *d* = max(0, *v*\ :sub:`257` − *v*\ :sub:`1`) >> 8, then
       (*d* · 40,426) >> 22. Saturates at 0xFFFF (3.9·10\ :sup:`−3` rad²).
   * - ``sigma_n``
     - Q0.16
     - *v*\ :sub:`a` >> 7, relative to the mean power of the constellation.
       Saturates at 0xFFFF.
   * - ``drift``
     - 2\ :sup:`−20` cycle per symbol
     - (*μ*\ :sub:`257` − *μ*\ :sub:`1`) >> 6 (arithmetic), saturated to
       16 bits. ``residual_offset`` is the mean of the X and Y drifts, rounded
       toward −∞.

A result whose count is 0 keeps its previous value: ``phase_var`` when no φ
was kept, and ``sigma_p``, ``drift``, ``length`` and ``alpha`` when no
increment was kept. This happens only in a window that ends within 256
symbols of a reset, a restart or a slip report, that holds nothing but
pilot and preamble symbols in lanes 0 and 1, or whose angles all had a
CORDIC input of 0.

A Wiener phase with increments of variance σ\ :sub:`p`\ ² and a drift ω per
symbol gives δ\ :sub:`257` a variance of 257σ\ :sub:`p`\ ² and δ\ :sub:`1`
one of σ\ :sub:`p`\ ², plus the same white term from the additive noise and
from decision errors in both. The difference therefore leaves 256σ\ :sub:`p`\ ²
and the difference of the means 256ω. The radial error is free of phase to
first order. With *w* the additive noise of *z* and σ\ :sub:`n`\ ² relative
to *P̄*, Re(*w*·*m*\ :sup:`*`) has variance
σ\ :sub:`n`\ ²·*P̄*·\|\ *m*\ \|²/2, and *G* turns this into
σ\ :sub:`n`\ ²·*P̄*\ ²/2 for every point. *a* therefore has variance
σ\ :sub:`n`\ ²·*P̄*\ ² / 2\ :sup:`13`, and ``sigma_n`` reads
σ\ :sub:`n`\ ²·(*P̄* / 2\ :sup:`16`)², within 0.3 % of σ\ :sub:`n`\ ². The
drift unit matches the frequency word of the NCO (2\ :sup:`20` steps a turn).

The superframe of 4,160 symbols is a multiple of the lane count at every
build, and the pilot period of 32 symbols is a multiple of it at the test and
small builds and of half of it at the large build. Every pilot, a corner point
in 16-QAM, therefore falls into one lane, or into two lanes 32 apart at the
large build, so lanes 0 and 1 never both hold a pilot. While the frame unit
is locked, φ is taken from data symbols only, and ``phase_var`` is the phase
variance of the data symbols, whatever lane the pilots fall into. Only beats
in which lanes 0 and 1 both hold preamble symbols, or the last preamble
symbol and the first pilot (a superframe that starts at lane 1), give no φ.
Because the preamble is at least as long as a beat, every superframe holds
such a beat at every build and for every start lane, 64 symbols in 4,160 or
fewer. The radial error
needs no such care, because *G* makes its variance the same for every point.
σ\ :sub:`p`\ ² and the drift do not depend on where the pilots fall. Pilots
are 32 symbols apart, so lane 0 holds one 256 symbols earlier exactly when it
holds one now, and the white terms of δ\ :sub:`1` and δ\ :sub:`257` still
cancel.

The drift is measured only while 257 symbols of drift plus four standard
deviations of δ\ :sub:`257` stay within the clamp, that is while
257·2π\|ω\| + 4·(257σ\ :sub:`p`\ ² + 2ε)\ :sup:`1/2` < 3π/4, where ε is
the phase variance that the additive noise gives one symbol (below).
Quadrant changes of the frame unit do not move ψ, because they turn the
carrier recovery input and its decisions together.

Slips
-----

A quarter-turn slip of the carrier recovery turns its decisions, and ψ steps
by a quarter turn from the slip on. The correction that follows turns the
carrier recovery input and the decisions together and leaves the step in ψ,
so every δ\ :sub:`257` whose two symbols lie on either side of the step is
off by a quarter turn. A slip that the pilots confirm starts at most 63
symbols before the confirming pilot (slip chapter), so the monitor leaves out
the increments of the beats around each report, as follows.

``slip_status_i.slip_event`` of a polarization refers to the beat that was
at the monitor input ``SLIP_DELAY`` = 3 cycles earlier, the latency of the
slip unit. The samples of a beat reach the sample register 23 cycles after
the beat is at the input, and then pass a look-back delay of
``LINE`` = 128/``LANES`` cycles, the sample register included, before they
are summed. The report is delayed by 20 cycles, to the cycle in which its
beat is in the sample register. In that cycle the increments of every beat in
the delay are left out, and so are those of the next 256/``LANES`` valid
beats to enter it.

.. list-table::
   :header-rows: 1

   * - Build
     - ``LINE``
     - Beats left out
   * - test
     - 32
     - *e* − 31 to *e* + 64
   * - small
     - 8
     - *e* − 7 to *e* + 16
   * - large
     - 2
     - *e* − 1 to *e* + 4

The last column holds, for a valid beat in every cycle, the beats left out
around a report on beat *e*. They span at least the 128 symbols up to the
reported beat and the 256 symbols after it. Gaps of invalid beats shorten the part before the report. Slips
that the preamble result corrects, and slips while slip correction is
disabled, are not reported and still disturb σ\ :sub:`p`\ ² and the drift.
φ and the radial error are not affected by slips, because they turn *z* and
*m* together.

Implied memory length and forgetting factor
-------------------------------------------

The ratio *r* = σ\ :sub:`n`\ ²/σ\ :sub:`p`\ ² is formed as
*R* = *Q*\ (``sigma_n``, ``sigma_p`` · 2\ :sup:`16`, 32), which is
⌊256\ *r*\ ⌋ and 2\ :sup:`32` − 1 when ``sigma_p`` is 0.

L is the optimum memory length of *Performance of Decision-Aided
Maximum-Likelihood Carrier Phase Estimation with Frequency Offset*
(section 2), ⌈0.25·(1 + 24\ *r*)\ :sup:`1/2` − 0.75⌉, limited to 1 to 32.
The bracket rounds up. L is
found by comparing *R* with the constants ⌊256·(*l* + 1)(2\ *l* + 1)/3⌋ for
*l* = 1 to 31, one a clock, and L is one more than the number of constants
that *R* exceeds.

α minimizes Eq. 3 of *Study on the Performance of Decision-Aided Maximum
Likelihood Phase Estimation with a Forgetting Factor* (section 2) at the
programmed L. It is read from a constant table with one row per L and 64
ratio cells. With *p* the position of the leading one of *R*, the cell is
4(*p* − 6) plus the two bits of *R* below the leading one, so a cell spans a
quarter of an octave of *r* from 1/4 to 2\ :sup:`14`. Ratios below 5/16 use
cell 0 and ratios of 14,336 or more use cell 63. Each entry is the α on the
grid *k*/256 (*k* = 64 to 256) that minimizes Eq. 3 at the arithmetic middle of its cell,
the larger α on a tie, and ``alpha`` is that value in Q1.15 (0x8000 is 1.0).
The table is generated by ``rtl/ctrl/gen_monitor_tables.py``.

Accuracy
--------

For Gaussian samples the estimates scatter about the channel values with the
standard deviations below, over one window of *n* beats. σ\ :sub:`p`\ ² and
the drift are those of the phase at the carrier recovery input, which holds
the laser's phase noise together with the variation of the frequency-offset
step. For σ\ :sub:`n`\ ²
that value is the additive noise at the monitor's input, after the equalizer,
on the scale of the decided points, which is somewhat larger than the
channel's own noise. Here ε = σ\ :sub:`n`\ ²/2 for QPSK and
(17/18)·σ\ :sub:`n`\ ² for 16-QAM, the mean of σ\ :sub:`n`\ ²/(2\|\ *m*\ \|²),
and ρ\ :sub:`j` = σ\ :sub:`p`\ ²·max(0, 257 − *j*·``LANES``) for *j* ≥ 1 is the
covariance of δ\ :sub:`257` in beats *j* apart.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Estimate
     - Standard deviation
   * - σ\ :sub:`p`\ ²
     - (2/*n*)\ :sup:`1/2`·(ρ\ :sub:`0`\ ² + 2Σρ\ :sub:`j`\ ² +
       (σ\ :sub:`p`\ ² + 2ε)²)\ :sup:`1/2` / 256, with
       ρ\ :sub:`0` = 257σ\ :sub:`p`\ ² + 2ε
   * - σ\ :sub:`n`\ ²
     - σ\ :sub:`n`\ ²·(2/*n*)\ :sup:`1/2`
   * - drift, rad per symbol
     - ((ρ\ :sub:`0` + 2Σρ\ :sub:`j` + σ\ :sub:`p`\ ² + 2ε)/*n*)\ :sup:`1/2` / 256

The tests accept an estimate within four of these deviations, divided by the
square root of the number of independent windows and polarizations averaged,
plus one LSB. With K = 15 at four lanes, σ\ :sub:`p`\ ² = 10\ :sup:`−3` and
20 dB in QPSK the deviation of σ\ :sub:`p`\ ² is about 10 % of its value,
because increments 257 symbols long overlap. Decision errors, the clamp and
the second-order terms of the angle are left out, and the expressions hold
only while they are small.

Decision errors shorten the radial error, so σ\ :sub:`n`\ ² reads low. For
Gaussian noise the mean of the estimate follows from the probability and the
first two error moments of each decided level given the sent level, taken per
component. In 16-QAM it is 2.5 % below σ\ :sub:`n`\ ² at 15 dB and 0.002 %
below at 20 dB, and in QPSK less than 0.02 % below at 12 dB and above. The
unit testbench takes this mean as the expected σ\ :sub:`n`\ ².

The increments left out around slips (see `Slips`_) leave these
deviations nearly unchanged, because they are a few percent of a window even
at one slip in 8,000 symbols. The float model of the carrier recovery slips
about 20 times in 2\ :sup:`17` symbols of 16-QAM at 15 dB. With every 32nd
symbol taken as a pilot and the same rule, its σ\ :sub:`p`\ ² estimate there
is 9.8·10\ :sup:`−4` at a channel value of 10\ :sup:`−3` and
1.16·10\ :sup:`−4` at 10\ :sup:`−4` (``make test-float-monitor``), where
without the rule it read 1.27·10\ :sup:`−3` and 4.6·10\ :sup:`−4`.

Threshold events
----------------

One clock after each update, ``status_o.snr_low`` is set if ``snr_x`` or
``snr_y`` is below ``cfg_i.snr_low``, and ``status_o.phase_var_high`` if
``phase_var_x`` or ``phase_var_y`` is above ``cfg_i.phase_var_high``. Each is
a one-clock pulse.

Sequence and timing
-------------------

Every cycle below counts from the beat at the monitor input, which is
``FRAME_LATENCY`` cycles after the beat left the carrier recovery.
``FRAME_LATENCY`` is the frame unit's ``LATENCY`` (Frame synchronization,
Latency and pipeline). The phasor delay is a register pipeline of
``FRAME_LATENCY`` stages with the phasors of lanes 0 and 1 of both
polarizations. Assertions check that every
valid beat at the input has the tag of the carrier recovery output
``FRAME_LATENCY`` cycles earlier, that only framed beats carry marks, and that
the slip unit output lags the input by ``SLIP_DELAY`` cycles.

The modulation of a beat, which selects the constellation of its decided
points, is taken from ``cpr_meta_i.modulation`` and delayed by
``FRAME_LATENCY`` stages beside the phasors, so that it meets the beat at the
frame unit output from a register of its own. An assertion checks it against
``frame_meta_i.modulation``. The error of a beat is registered one cycle after the beat enters, and
the sum of its two squares a cycle later. The lane sums of the error powers
take log2(``LANES``) adder levels, one a cycle, in two trees (the low 12 bits
and the upper 13 bits of each power), and one more cycle for the add that
joins them, which keeps every adder narrow at 64 lanes. The reference powers
are summed in one tree over the same number of cycles. Each accumulator is
kept in a low and a middle part of 16 bits and a high part of 8 bits, and
each part takes the carry of the part below one cycle later. The carries
still in flight are added when the sums are read, so the window sums are
ready 4 + log2(``LANES``) cycles after the last beat of the window entered.

The serial unit then works through X and then Y, in the order ``noise_var``
division, square root, ``snr`` division. A division takes *s* + *W* + 4
cycles, or *s* + 4 when it saturates in step 2, and the square root 18
cycles. Because *P* is below 2\ :sup:`32`, *s* is at most 1 in the
``noise_var`` division, and because *E*·2\ :sup:`8` is below 2\ :sup:`47`,
at most 16 in the ``snr`` division. The sequence starts the cycle after the
sums are ready and has finished both polarizations by cycle
187 + log2(``LANES``) at the latest. It then waits until both phase units
have finished the same window, the results of both polarizations are written
together, and ``update`` is set for one cycle with the new values.

A phase unit registers its inputs, and a beat reaches its sample register 23
cycles after it enters: one for the input register, four for the products,
17 for the CORDIC and one for the sample register. The samples then pass the
rest of the look-back delay (see `Slips`_), which the last beat of a window
leaves in cycle 22 + ``LINE``, and the sums of the window are complete two
cycles later. Each sum of squares is kept in parts of 16, 16 and 12 bits, and
each part takes the carry of the part below one cycle later. The carries
still in flight are added when the sum is read. The result sequence of the
unit (``mkb_monitor_phase_results``) loads the sums in cycle 24 + ``LINE``
and starts its steps in the next cycle. A step that uses a serial unit
starts it in its first cycle and is left in the cycle after the unit is
done, so it takes two cycles more than the bits the unit works through.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles
   * - Mean of a sample, 17 quotient bits
     - 19
   * - Mean square of a sample, 34 quotient bits
     - 36
   * - Square of the mean, 17 multiplier bits
     - 19
   * - σ\ :sub:`p`\ ² scaling, 32 multiplier bits
     - 34
   * - ``phase_var`` scaling, 32 multiplier bits
     - 34
   * - Ratio division
     - *s* + 36, or 4 when ``sigma_p`` is 0
   * - L search
     - L
   * - Write
     - 1

The first three steps are taken for each of the four samples in turn, 296
cycles in all. A sample whose count is 0 leaves its two divisions after one
cycle each. The L search takes one cycle for each constant that *R* exceeds
and one more, and it runs whether or not an increment was kept. When every
sample has a count above 0, the write step is therefore reached in cycle
425 + ``LINE`` + *s* + L, and the unit signals its update one cycle later.
The monitor registers that signal, and ``update`` follows two cycles after
it, so the results of a window are out

   *D* = 428 + ``LINE`` + *s* + L

cycles after its last beat entered, with *s* + L the larger of the two
polarizations. Each sample whose count is 0 makes the delay 53 cycles
shorter. The divisor of the ratio division is ``sigma_p``·2\ :sup:`16`,
so *s* is 1 only when ``sigma_p`` is at least 0x8000. *R* is then below
131,072, which is below the constant for *l* = 27 (131,413), so L is at most
27. *s* + L is therefore at most 32, and *D* is at most
460 + 128/``LANES`` cycles, reached with *s* = 0 and L = 32. The sequence of
the sums finishes long before, so it never sets the delay.
At the test build the top-level monitor tests (``make test-top-monitor-qpsk``
and ``make test-top-monitor-qam16`` with seeds 1 to 4, and
``make test-top-monitor-offset``) published 68 windows, each exactly 460 + L
cycles after its last beat, from 463 to 485 cycles (L up to 25). They reached
neither *s* = 1 nor L = 32, and they check every delay against the largest
*D* of the build.

.. list-table::
   :header-rows: 1

   * - Build
     - ``LANES``
     - ``LINE``
     - Largest *D*
   * - test
     - 4
     - 32
     - 492
   * - small
     - 16
     - 8
     - 468
   * - large
     - 64
     - 2
     - 462

A window is measured when its last beat enters in or after the update cycle
of the previous measured window. That beat enters at least as many cycles
after the previous measured window closed as the window holds beats, so every
window of at least the largest *D* in beats is measured. Every window is
therefore measured when it holds at least 512 beats, which takes K of at
least 11, 13 and 15 on the test, small and large builds. A shorter window is
measured only when the previous results are out. At the large build with the reset value K = 12 (64 beats), one window in
seven or eight is measured, so a result can describe symbols about 1,000
cycles before the read. Software that needs a window after an event (a lock,
for example) must wait for a second ``MONITOR`` update after it.

Software reset
--------------

``srst_i`` clears the open window, the beats already in the pipeline, the
phase history, the look-back delay, a pending slip exclusion and any
sequence in progress without writing its results. The published results,
including the LLR scales, keep their last values, so the demapper keeps
working with the last measurement. The first valid beat after the reset opens
a new window.

Register view
-------------

The register file shows the results in ``MON_EVM``, ``MON_SNR``,
``MON_NOISE_VAR``, ``MON_PHASE_VAR``, ``MON_OFFSET``, ``MON_LLR_SCALE``,
``MON_SIGMA_P``, ``MON_SIGMA_N``, ``MON_IMPLIED_L`` and ``MON_IMPLIED_ALPHA``,
sets ``MONITOR_UPDATE`` on every update pulse and ``SNR_LOW`` and
``PHASE_VAR_HIGH`` on the two events, and drives K from ``MONITOR_WINDOW`` and
the thresholds from ``MONITOR_LIMITS``. Pilot bit errors are counted by the register file from the
slip status (``CNT_PILOT_ERRORS_X`` and ``CNT_PILOT_ERRORS_Y``), so the
monitor does not count them.
