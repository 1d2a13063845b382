Frequency offset
================

The frequency-offset unit (``mkb_foe``) removes the carrier frequency offset
from the equalizer output. It is feed-forward: a differential fourth-power
estimator measures the offset on the unit's input, the angle of its average
sets the step of a parallel numerically controlled oscillator (NCO), and both
polarizations are turned back by the NCO phasor. There is no loop through the
derotated output, so the estimate cannot lock to a false point, and its
unambiguous range is ±1/8 of the symbol rate.

The input follows the signal model of "Performance of Decision-Aided
Maximum-Likelihood Carrier Phase Estimation with Frequency Offset"
(Section 2),

   r(k) = m(k) · exp(j(2π·f·k + θ(k))) + n(k)

where *f* is the offset as a fraction of the symbol rate, θ the laser phase
noise and *n* the additive noise. The output is
r(k) · exp(−j·2π·φ(k) / 2\ :sup:`20`), φ(k) being the NCO phase of symbol *k*.
A positive offset gives a positive step.

``K`` is log2 of the number of pairs that the estimator takes from a beat
(see `Pairs`_), so it is 3, 4 and 6 in the test, small and large builds.
Every right shift is arithmetic, so ⌊x / 2\ :sup:`s`\ ⌋ rounds toward minus
infinity, and round(x, s) = ⌊(x + 2\ :sup:`s−1`) / 2\ :sup:`s`\ ⌋
rounds to nearest with ties up.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 24 8 46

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
     - Software datapath reset, see `Reset and restart`_.
   * - ``meta_i``, ``sym_i``
     - ``meta_t``, ``sym_beat_t``
     - in
     - Equalizer output.
   * - ``cfg_i``
     - ``foe_cfg_t``
     - in
     - Settings, see `Settings`_.
   * - ``freeze_i``
     - logic
     - in
     - Holds the step, from acquisition control.
   * - ``average_restart_i``
     - logic
     - in
     - Restarts the average, from acquisition control on entry to the FOE
       state, see `Reset and restart`_.
   * - ``meta_o``, ``sym_o``
     - ``meta_t``, ``sym_beat_t``
     - out
     - Derotated beat with the NCO phase and step in its metadata.
   * - ``status_o``
     - ``foe_status_t``
     - out
     - ``step``, the step register.

Timing
------

The unit is a fixed pipeline of ``LATENCY`` = 7 clocks. The metadata and the
symbols presented in clock *c* leave in clock *c* + 7, on every clock and for
invalid beats too, so a stop mark always reaches the output. The metadata
leaves unchanged except for ``nco_phase`` and ``nco_step``, which the unit
writes. The symbols of an invalid beat have no defined value at the output.

A beat presented in clock *c* sits in the input register in clock
*e* = *c* + 1, which is called its entry clock below. The NCO uses the step
register and the phase accumulator as they are in the entry clock. The
estimator's result for the beat reaches the step register 31 + ``K`` clocks
after the entry clock, so the step used for the beat presented in clock *c*
includes every beat presented up to clock *c* − (31 + ``K``), that is 34, 35
and 37 clocks earlier in the test, small and large builds.

Estimator
---------

Pairs
~~~~~

In the test build, every symbol r(k) of a polarization forms a pair with the
symbol before it, r(k − 1). For lane 0 that is lane ``LANES`` − 1 of the beat
in the previous clock. The pair of lane 0 is valid only when the beat is
valid, is not a restart beat (see `Reset and restart`_) and the beat in the
previous clock was valid. The pairs of the other lanes are valid whenever the
beat is valid.

In the small and large builds the pairs form a chain over the first half of
the beat. Lane *k* + 1 forms a pair with lane *k* for *k* = 0 …
``LANES``/2 − 1, so there are ``LANES``/2 pairs per polarization over lanes 0
to ``LANES``/2, and each is valid whenever the beat is valid. Only these
lanes are tested against the rings, while the derotation still turns every
lane. Half the pairs keep the unit within the multiplier budget (see
`Resources`_). Consecutive pairs share a symbol, as they do with every pair,
so the additive noise of that symbol turns their two terms by opposite angles
and mostly cancels in the sum. The cost in accuracy is given under
`Behaviour`_.

In QPSK every valid pair is used. In 16-QAM both symbols of a pair must lie on
the inner or the outer ring, whose points are at 45 degrees and so behave like
QPSK under the fourth power. The power of a symbol in units of 2\ :sup:`−12`
is P = ⌊(re² + im²) / 16⌋, and the symbol lies on a ring when
``ring_inner_low`` ≤ P ≤ ``ring_inner_high`` or
``ring_outer_low`` ≤ P ≤ ``ring_outer_high`` (inclusive, thresholds
zero-extended).

Fourth power
~~~~~~~~~~~~

For a used pair with r(k) = (a, b) and r(k − 1) = (c, e), all integers at
``SYM_ONE`` = 256, the term t = (r(k) · r*(k − 1))\ :sup:`4` is formed in
three rounded steps. The widths below hold every input without overflow.
The hardware forms d from three products, with the rounding constant of x
and y folded into the first, as d\ :sub:`re` = c(a + b) − b(c − e) and
d\ :sub:`im` = c(a + b) − a(c + e). It forms t from three squares, the real
part as u² − v² and the imaginary part as ((u + v)² − u² − v²) / 2. Both
equal the formulas below exactly.

.. list-table::
   :header-rows: 1
   :widths: 14 50 16 20

   * - Quantity
     - Formula
     - Unit of 1.0
     - Range
   * - d
     - d\ :sub:`re` = ac + be,  d\ :sub:`im` = bc − ae
     - 2\ :sup:`16`
     - 25 bits
   * - x, y
     - clamp(round(d\ :sub:`re`, 7)), clamp(round(d\ :sub:`im`, 7)),
       clamp to ±2047
     - 2\ :sup:`9`
     - ±2047
   * - u, v
     - u = round((x + y)(x − y), 9),  v = round(xy, 8)
     - 2\ :sup:`9`
     - ±8184, ±16368
   * - t
     - t\ :sub:`re` = round((u + v)(u − v), 10),
       t\ :sub:`im` = round(uv, 9)
     - 2\ :sup:`8`
     - ±261,632

(u, v) is d² and t is d⁴, so u, v and t need no clamp. The beat sum
S = Σ t over the used pairs of both polarizations has 19 + ``K`` bits.

A term takes eight clocks. They hold, in order, the operand sums, the
products of d, x and y, the factors of u, u and v, the sum u + v, the three
squares, and t. The selection of the pair on the rings is delayed to meet
the term, and the beat sum adds one level of its tree per clock.

Average
~~~~~~~

The average A (real and imaginary part, 32 bits each) is a leaky sum with the
leak 2\ :sup:`−s`, s = ``leak_shift``. Its input is the beat sum scaled by
2\ :sup:`G − s` and rounded,

   T = ⌊(S · 2\ :sup:`G` + h) / 2\ :sup:`s`\ ⌋,  h = 2\ :sup:`s−1` for s > 0,
   h = 0 for s = 0

with G = 12 − ``K`` (9, 8 and 6), which keeps the average at the scale of
S · 2\ :sup:`G` and inside 31 bits for every s. For each valid beat, in order,

   A ← T                                      on a restart beat

   A ← A − round(A, s) + T                    otherwise (A − A + T for s = 0)

An invalid beat leaves A unchanged. The leak is rounded to nearest because a
truncated leak biases both parts of A alike and turns its angle toward
45 degrees. In hardware round(A, s) is ⌊A / 2\ :sup:`s`\ ⌋ plus bit s − 1 of
A, so the loop holds one shift and one adder with a carry input.

Angle and step
~~~~~~~~~~~~~~

After each update the CORDIC of the shared arithmetic chapter
(IN_W = 28, ANGLE_W = 18) takes x = ⌊A\ :sub:`re` / 16⌋ and
y = ⌊A\ :sub:`im` / 16⌋. Its angle, read as a signed 18-bit fraction of a
turn, is 4·f in units of 2\ :sup:`−18` turn, and is therefore f in units of
2\ :sup:`−20` turn, the NCO unit. Sign-extended to 20 bits it is the estimate.
When x and y are both zero there is no estimate and the step holds.

The estimate needs separated polarizations. An output that carries both
transmitted polarizations, y = α·x\ :sub:`1` + β·x\ :sub:`2`, has the mean
fourth power α\ :sup:`4`·E[x\ :sub:`1`\ :sup:`4`] +
β\ :sup:`4`·E[x\ :sub:`2`\ :sup:`4`], because the cross terms of two
independent QPSK-like streams average to zero. At an equal split
(\|α\| = \|β\|) the two terms have the same size, and where the phases of
α\ :sup:`4` and β\ :sup:`4` differ by about half a turn they cancel. A is
then a sum of cross terms and noise with no steady angle, so the step
wanders while the phases drift with the adapting taps, and a lock on such
outputs slips often and is lost. The seed orientation of the first attempt
is therefore chosen to separate the polarizations, and a failed attempt is
followed by one from another orientation (acquisition chapter, Seed
orientation).

The step register is updated in each clock, with this priority:

1. ``srst_i`` clears it.
2. With ``step_override`` set it takes ``step_value``.
3. With an estimate present and ``freeze_i`` low it takes the estimate.
4. Otherwise it holds.

Settings pass through one register, so a change at ``cfg_i`` is seen one
clock later, while ``freeze_i`` acts in the clock it is high. A change of a
setting under traffic reaches a beat at the stage that reads it. Counted from
the beat's entry clock, the registered copy is read by the ring selection
(with the beat's own ``meta.modulation``, carried alongside) in clock *e* + 2, by the rounding of T in
*e* + 8 + ``K``, by the shift of T in *e* + 9 + ``K`` and by the average in
*e* + 10 + ``K``.

NCO and derotation
------------------

The phase accumulator φ\ :sub:`0` has ``NCO_W`` = 20 bits and wraps. In the
entry clock of a valid beat it gives the beat its lane-0 phase and then
advances by ``LANES`` · step, modulo 2\ :sup:`20`. An invalid beat leaves it
unchanged. Lane *j* gets

   φ\ :sub:`j` = (φ\ :sub:`0` + j · step) mod 2\ :sup:`20`

and its phasor p\ :sub:`j` = (c, s) comes from the phasor table of the shared
arithmetic chapter with ``PHASE_W`` = 10, addressed by the top ten bits of
φ\ :sub:`j` (truncated). Each symbol r = (a, b) of both polarizations in lane
*j* becomes r · conj(p\ :sub:`j`),

   re = clamp(⌊(ac + bs + 512) / 1024⌋),  im = clamp(⌊(bc − as + 512) / 1024⌋)

clamped to −2048 … 2047.

The lane phase and the table read take three clocks after the entry clock,
and the derotation three more. The derotation first registers the symbol and
the phasor again, one copy for each of the four products of a lane, so that
no register bit drives more than one product. Each phasor component is split
at bit 6 into its signed upper six bits and its lower six bits, taken as a
positive number. The next stage forms the eight products of 12 × 6 bits and
adds the two of equal weight that belong to the same output component (ac
with bs, bc with −as). The last stage joins the two halves, adds the
rounding constant and clamps. The result equals the formula above exactly.

The beat leaves with ``nco_phase`` = φ\ :sub:`0` and ``nco_step`` = step as
they were in its entry clock (the step as a 20-bit two's complement value).
A unit that must undo the derotation of lane *j* recomputes p\ :sub:`j` from
these two fields exactly as above and multiplies by p\ :sub:`j`.

Reset and restart
-----------------

``rst_ni`` and ``srst_i`` clear the metadata pipeline to ``META_IDLE``, the
average, the step, the phase accumulator and every valid bit. The beat
presented in a clock with ``srst_i`` high is dropped, as are the beats in
flight, and CORDIC results of averages formed before the reset are discarded.
A restart beat restarts the average as above and leaves the step and the
phase accumulator running. The step keeps its old value until the first
estimate after the restart, so a gap does not disturb the NCO.

A restart beat is a valid beat with ``restart`` set in its metadata, or the
first valid beat presented at ``meta_i`` in the clock in which
``average_restart_i`` is high or in any later clock. Acquisition control
raises ``average_restart_i`` for one clock on entry to the FOE state, because
the average still holds terms from timing acquisition and from CMA, when the
polarizations are not yet separated, and its time constant is as long as the
FOE state in the large build. Only the estimator treats that beat as a
restart. Its metadata leaves the unit unchanged, the step and the phase
accumulator keep running, and the estimates of the old average still in the
CORDIC reach the step as usual while ``freeze_i`` is low. A request waits
through invalid beats until a valid beat takes it, and ``rst_ni`` or
``srst_i`` clears a waiting request.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field of ``foe_cfg_t``
     - Bits
     - Meaning
   * - ``leak_shift``
     - 4
     - s, the average's leak 2\ :sup:`−s`. The recommended value is
       14 − log2(``LANES``) (12, 10 and 8), a time constant of 16,384
       symbols in every build.
   * - ``ring_inner_low``, ``ring_inner_high``
     - 16 each
     - Inner-ring window of P. Recommended 0 and 2145 (\|r\|² ≤ 0.524, the
       midpoint in radius to the middle ring).
   * - ``ring_outer_low``, ``ring_outer_high``
     - 16 each
     - Outer-ring window of P. Recommended 5615 and 65535
       (\|r\|² ≥ 1.371).
   * - ``step_override``
     - 1
     - Forces the step to ``step_value``.
   * - ``step_value``
     - 20
     - Forced step, signed, 2\ :sup:`−20` of a turn per symbol.

Behaviour
---------

For a constant offset *f* with \|f\| < 1/8, every term has the expected angle
4·2π·f and the step converges to f · 2\ :sup:`20`. An offset outside that
range is seen modulo 1/4, as f − n/4, because the fourth power cannot tell
them apart. After a restart the estimate is unbiased from the first used
pair, and its noise falls with the number of pairs averaged until the average
reaches its time constant of 2\ :sup:`s` beats. Near ±1/8 the noise of an
early estimate can carry it across the range end, so the first beats may give
the opposite sign until enough pairs are averaged.

The table gives measured figures for the recommended settings, taken while
every build formed a pair at every lane and the estimator was one clock
shorter: 16-QAM at a symbol SNR of 20 dB and QPSK at 12 dB, without phase
noise, three seeds per point, offsets 0, 0.1, 0.124 and −0.124 of the symbol
rate. The settling time is the number of valid beats after the first beat
until the step stays within 10\ :sup:`−3` of the symbol rate, given as the
median (and the worst) of the twelve runs. It includes the estimator delay,
which was 32 to 36 beats. The deviation is the standard deviation of the step over
the second half of a run of about 15 time constants, as a fraction of the
symbol rate, and is the same in every build because the time constant is the
same in symbols.

.. list-table::
   :header-rows: 1

   * - Build
     - s
     - Settling, 16-QAM (beats)
     - Settling, QPSK (beats)
     - Deviation, 16-QAM
     - Deviation, QPSK
   * - test
     - 12
     - 438 (1,894)
     - 253 (685)
     - 1.5·10\ :sup:`−4`
     - 1.5·10\ :sup:`−4`
   * - small
     - 10
     - 95 (500)
     - 76 (196)
     - 1.5·10\ :sup:`−4`
     - 1.5·10\ :sup:`−4`
   * - large
     - 8
     - 50 (151)
     - 46 (70)
     - 1.5·10\ :sup:`−4`
     - 1.5·10\ :sup:`−4`

These figures were measured in simulation of the RTL of that design, which
matched a model written from this chapter bit for bit on every clock,
including runs with gaps, software resets, freeze and override. The
testbench of that run is not in the tree, so no make target repeats it.
``make foe-settling`` uses the test-build row as a reference (see
`Verification`_).

The next table gives the same figures for the current design, from the model
of this chapter on the channel's symbols under the conditions above, twelve
runs per point. The symbols pass a filter matched to the pulse shifted by the
offset, as a converged equalizer passes them, and are rounded to the
equalizer output's scale. Each run first takes one time constant of the
conjugated symbols with the step frozen, which leaves an average at the
opposite offset, and then enters the FOE state with an average restart and
the step released. The settling time counts from that entry and includes the
estimates of the old average that were still in the CORDIC. The test-build
row agrees with the table above within the scatter of twelve runs.

.. list-table::
   :header-rows: 1

   * - Build
     - s
     - Settling, 16-QAM (beats)
     - Settling, QPSK (beats)
     - Deviation, 16-QAM
     - Deviation, QPSK
   * - test
     - 12
     - 324.5 (698)
     - 134.5 (679)
     - 1.2·10\ :sup:`−4`
     - 1.3·10\ :sup:`−4`
   * - small
     - 10
     - 267.5 (533)
     - 171.5 (368)
     - 1.5·10\ :sup:`−4`
     - 2.3·10\ :sup:`−4`
   * - large
     - 8
     - 70 (144)
     - 59.5 (84)
     - 1.6·10\ :sup:`−4`
     - 1.7·10\ :sup:`−4`

Against the test build, the chain over half the beat raises the deviation by
a factor of 1.3 in 16-QAM and 1.8 in QPSK at 16 lanes, and 1.3 and 1.4 at
64 lanes. The noise of the two end symbols of a chain does not cancel. In
QPSK, which uses every pair, it weighs more in the chain of eight pairs at
16 lanes than in that of 32 pairs at 64 lanes. Disjoint pairs of lanes 2\ *i* + 1 and 2\ *i*, which need as
many multipliers, lose the cancellation altogether and gave a deviation of
3.1·10\ :sup:`−4` in QPSK in both builds.

The carrier recovery sees the deviation as an offset that is nearly constant
over its window, and the mean age of the window's terms, (L + 1)/2 symbols at
α = 1, turns it into a phase bias of 2π · σ\ :sub:`f` · (L + 1)/2 for a
deviation σ\ :sub:`f`. Taken as added noise at unit symbol power, the
16-QAM deviation of 1.6·10\ :sup:`−4` in the large build gives a variance of
3.2·10\ :sup:`−5` at L = 10 and 2.9·10\ :sup:`−4` at L = 32, against
1.7·10\ :sup:`−5` and 1.5·10\ :sup:`−4` with every pair. DP-16QAM reaches a
BER of 10\ :sup:`−3` at a symbol SNR of 16.5 dB, a noise variance of
2.2·10\ :sup:`−2`, where the difference costs about 0.003 dB at L = 10 and
0.03 dB at L = 32, within the 0.3 dB of target (b). The deviation was
measured at 20 dB, and the larger noise at 16.5 dB raises it.

The settling limit is one time constant of the average, 16,384 symbols,
which is 4,096 beats in the test build, 1,024 in the small build and 256 in
the large build. The slowest run of every point settles within it. The
closest are 16-QAM in the large build at 144 beats and in the small build at
533 beats, and no run left the band in the second half. The FOE state of
acquisition lasts one and a half time constants (acquisition chapter, FOE
state length), because at the top level the equalizer output is still
separating at the start of the state. The FOE state ends on its count of
384 blocks and not on the estimate, and the estimator keeps
running in the later states, so a step outside the band would reach the
carrier recovery as a residual offset until the average brought it back.

Resources
---------

In the test build each symbol of each polarization uses ten multipliers in
the estimator (two of 12 × 12 bits for \|r\|², three of 12 × 13 bits for d,
two of at most 13 × 13 bits for d², and three squares of 15 and 16 bits
for d⁴) and eight of 12 × 6 bits for the derotation, the
halves of its four products, 36 · ``LANES`` = 144 in all. In the small and
large builds the estimator forms \|r\|² for ``LANES``/2 + 1 symbols and
``LANES``/2 terms of eight multipliers per polarization, so the unit has
26 · ``LANES`` + 4 multipliers, 420 and 1,668. The lane offsets j · step
are multiplications by constants. One CORDIC of 19 stages serves the whole
unit, and each lane has its own phasor table.

Verification
------------

The unit has no testbench of its own. A C++ model written from this chapter
(``dv/model/foe_model.cpp``) runs clock for clock beside the unit in every
top-level test, fed with the unit's input beat, settings, modulation,
``freeze_i``, ``average_restart_i`` and ``srst_i``. On every clock the valid,
restart and stop marks and ``status_o.step`` must match the model, and on
every valid output beat the tag, the derotated symbols, ``nco_phase`` and
``nco_step`` as well.

``make test-model`` checks the model alone. With noiseless QPSK at offsets of
0.01, 0.1 and −0.124 of the symbol rate and the recommended leak, the step
must settle within 10\ :sup:`−3` of the symbol rate in 3,000 beats in all
three builds.
It also checks the average restart in every build. Noiseless QPSK changes
its offset from −0.05 to 0.05 of the symbol rate across a gap of three
invalid beats. A request in the first clock of the gap, or in the clock of
the first beat after it, must give exactly the steps of a ``restart`` mark on
that beat, the output must carry only the marks that were presented, and a
run with neither must give other steps.

``make foe-settling`` produces the second table of `Behaviour`_. It runs
outside the test suite because it takes about 40 minutes of processor time,
and its limits are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Limit
   * - Settling, every build
     - The slowest of the twelve runs within one time constant of the average, 16,384 symbols
       (4,096, 1,024 and 256 beats).
   * - Deviation
     - Root mean square of the twelve runs within 32 % of
       1.5·10\ :sup:`−4` (test build) or 2.1·10\ :sup:`−4` (small and large
       builds). One run covers about 7.5 independent samples of the average,
       so twelve runs scatter by 7.5 %, and two such figures differ by 10.6 %
       rms.
   * - Settling, test build
     - The first table's median lies between the 3rd and 10th of the twelve
       sorted runs (96 % for one distribution), and its worst run is not
       below the five slowest (98 %).
