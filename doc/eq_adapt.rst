Equalizer adaptation
====================

The adaptation unit (``mkb_eq_adapt``) computes the taps of the MIMO
equalizer. For every beat it forms an error for ``GRAD_LANES`` evenly spaced
symbols per polarization, multiplies each error by the conjugate of the
equalizer input samples that produced the symbol, and sums these products over
a 64-symbol block. Once per block the taps are
updated with a step size and a leakage in wide accumulators, rounded to
10 bits and loaded into the equalizer's shadow bank, which the equalizer
swaps in at its next block boundary.

The error is the constant-modulus (CMA) error, the radius-directed (RDE)
error in 16-QAM, or the decision-directed (DD) error. CMA and RDE are formed
from the equalizer output. The DD error is formed from the carrier recovery
output and turned back to the equalizer output through every rotation between
the two. The singularity guard is not built yet, and ``singular_event`` stays
low.

Conventions
-----------

The filter, its sample numbering, the centre offset *c* and the history rule
are those of the MIMO equalizer chapter. Tap *n* of the filter from input *b*
to output *a* is h\ :sub:`ab`\ [*n*] and x\ :sub:`b`\ (*i*) is sample *i* of
input *b*. All arithmetic is on two's complement integers. ⌊ ⌋ is the floor
(an arithmetic right shift for a division by a power of two), and sat\
:sub:`w` limits a value to the signed *w*-bit range.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - 1.0 is
   * - Equalizer output y
     - 12
     - 256
   * - Equalizer input x
     - 10
     - 256
   * - Squared modulus m, radii
     - 16 unsigned
     - 256
   * - Error e
     - 16
     - 1,024
   * - Gradient g
     - ``GRAD_W``
     - 2\ :sup:`18`
   * - Tap accumulator
     - 32
     - 2\ :sup:`30`
   * - Coefficient
     - 10
     - 256
   * - Step size μ
     - 16 unsigned
     - 2\ :sup:`20`

``GRAD_W`` is 33 in the test and small builds and 31 in the large build.

Symbols and blocks
------------------

The errors come in two streams of beats: the equalizer stream at
``eq_out_meta_i`` for CMA and RDE, and the CPR stream at ``cpr_meta_i`` for
DD. Of the ``LANES`` symbols of a beat, lanes *j*·S for
*j* = 0 … ``GRAD_LANES`` − 1 are used, S being ``LANES``/``GRAD_LANES`` (1 in
the test and small builds, 4 in the large build). A block is 64/``LANES``
consecutive valid beats (16, 4 or 1). Positions are counted on the valid
beats of each stream exactly as in the equalizer: a restart beat is at
position 0 and each later valid beat advances the position modulo the block
length. Every unit between the equalizer and the CPR has a fixed latency, so
both streams divide the symbols into the equalizer's blocks, and each block
of errors was filtered by one coefficient set.

Only one stream enters the gradient. Its beat is taken six clocks after it
was on ``eq_out_meta_i`` or eight clocks after it was on ``cpr_meta_i``. In
clock *t* the CPR stream is taken if ``cmd_i.adapt_mode`` was ``ADAPT_DD`` in
clock *t* − 1, and the equalizer stream otherwise. In a clock in which this
choice differs from the clock before, and in the P − 1 clocks after it, the
beat of the new stream is read into the delay line's history but does not
enter the gradient, because the history held until then belongs to the other
stream. P is ⌈(NTAPS − 1 − *c*) / (2·``LANES``)⌉, 2 in the test build and 1
in the small and large builds. A block's gradient is used only when its last
beat enters the gradient in the same run of beats as its first, so a gap or a
change of stream drops the block that it interrupts.

Error
-----

For each used symbol y of each polarization

   m = ⌊(y\ :sub:`re`\ :sup:`2` + y\ :sub:`im`\ :sup:`2`) / 256⌋

   d = m − R

   e = sat\ :sub:`16`\ (⌊y · d / 64⌋), per component

where d is a 17-bit signed value and y·d is exact. In CMA, R is
``cfg_i.cma_radius`` (256 for QPSK and 338 for 16-QAM at unit mean power).
In RDE, R is the radius of the ring nearest in squared modulus:

.. list-table::
   :header-rows: 1

   * - Condition
     - R
   * - m < t\ :sub:`1`
     - ``rde_radius_inner``
   * - t\ :sub:`1` ≤ m < t\ :sub:`2`
     - ``rde_radius_middle``
   * - t\ :sub:`2` ≤ m
     - ``rde_radius_outer``

with t\ :sub:`1` = ⌊(inner + middle) / 2⌋ and t\ :sub:`2` =
⌊(middle + outer) / 2⌋. The 16-QAM rings at unit mean power are 51, 256 and
461. RDE is used when ``cmd_i.adapt_mode`` is ``ADAPT_RDE`` and
``modulation_i`` is 16-QAM. In every other case the equalizer stream carries
the CMA error.

The mode and the radii are those presented in the clock in which the beat is
on ``eq_out_meta_i``.

The DD error of a used symbol is formed from the CPR outputs of its lane and
polarization:

   m̂ = the point of the decision: each component is ±181 in QPSK, and ±81
   (outer flag clear) or ±243 (outer flag set) in 16-QAM, negative when the
   sign flag is set

   ε = z − m̂

   w = ⌊(ε · V̂ + 128) / 256⌋, per component

   w' = w · j\ :sup:`Q`

   e = sat\ :sub:`16`\ (⌊w' · p / 1,024⌋), per component

z is ``cpr_z_i`` (1.0 = 256), V̂ is ``cpr_phasor_i`` (1.0 = 1,024) and Q is
the polarization's quadrant in ``cpr_meta_i.quadrant``. Multiplying by
j\ :sup:`Q` turns (a, b) into (a, b), (−b, a), (−a, −b) or (b, −a) for Q = 0,
1, 2 or 3, without saturation. p is the NCO phasor of the lane, recomputed as
the frequency-offset unit derotated it: the phasor table entry of the Shared
arithmetic chapter with ``PHASE_W`` = ``NCO_PHASOR_W`` (10), addressed by
the top ten bits of (``nco_phase`` + *l*·``nco_step``) mod 2\ :sup:`20`, *l*
being the lane.
Complex products are exact before each rounding. The modulation is the one
presented with the CPR beat. The CPR forms z = r·V̂* from r = u·j\ :sup:`−Q`,
and the frequency-offset unit forms u = y·p*, so w'·p is the error at the
equalizer output, up to the rounding and the small departure of \|V̂\| and
\|p\| from 1. The quadrant must be included: without it the gradient is
negated for Q = 2 and turned by 90 degrees for Q = 1 or 3.

Gradient
--------

Symbol *k* of a used lane meets the equalizer input samples that produced
it. For each pair (*a*, *b*) and tap *n*

   g\ :sub:`ab`\ [*n*] = Σ e\ :sub:`a`\ (*k*) ·
   conj(x\ :sub:`b`\ (2\ *k* + *c* − *n*))

summed over the used symbols of the block's beats. The real part of each
product is e\ :sub:`re`·x\ :sub:`re` + e\ :sub:`im`·x\ :sub:`im` and the
imaginary part e\ :sub:`im`·x\ :sub:`re` − e\ :sub:`re`·x\ :sub:`im`. The
samples follow the equalizer's history rule, so samples before the most recent
restart beat are zero. The sum is exact and fits ``GRAD_W`` bits.

The unit keeps the equalizer input in a delay line of 128 beats, two banks of
64 beats behind the 1R1W RAM wrapper (20,480, 81,920 and 327,680 bits in the
test, small and large builds). Every valid input beat at ``eq_in_meta_i`` is
written at address (tag / ``LANES``) mod 128, and the samples for a beat of
either stream are read at the address of that beat's tag, so errors and
samples are matched by tag and not by a counted delay. The RAM is written two
clocks after the beat is on ``eq_in_meta_i`` and read when the beat is taken
by the gradient. The beat must be in the RAM by then and not yet overwritten,
so with contiguous beats an input beat must reach ``eq_in_meta_i`` between 123 clocks before and
4 clocks after its beat reaches ``eq_out_meta_i``, and between 121 clocks
before and 6 clocks after it reaches ``cpr_meta_i``. An assertion checks it.
At the top level the CPR stream follows the input by 9 + 7 + the CPR's
latency, 91, 98 and 106 clocks in the test, small and large builds with the
CPR latency of 75, 82 and 90 clocks.

Tap update
----------

Each of the 8·NTAPS real tap accumulators *A* (real and imaginary parts of the
four filters) holds a coefficient with 22 more fraction bits. At the end of a
block, in this order:

   Δ = sat\ :sub:`32`\ (⌊μ · g / 256⌋)

   *A* ← sat\ :sub:`32`\ (*A* − Δ − L(*A*))

where L(*A*) = ⌊\ *A* / 2\ :sup:`s`\ ⌋ for *s* = ``cfg_i.leak_shift`` from 1
to 31 and L(*A*) = 0 for *s* = 0 (no leakage). This is
h ← h − μ'·g − 2\ :sup:`−s`·h with μ' = μ·2\ :sup:`−20` per symbol and the
gradient in units of 1.0. The product μ·g is formed in two parts (μ times the
high and the low 16 bits of g) and added in the next stage, so the loop itself
holds only the shift, one three-input add and the saturation. The
coefficient loaded into the shadow bank is

   h = min(511, ⌊(\ *A* + 2\ :sup:`21`) / 2\ :sup:`22`\ ⌋)

``cfg_i.mu``, ``cfg_i.leak_shift`` and ``cmd_i.adapt_freeze`` are those
presented in the clock in which the block's last beat is on
``eq_out_meta_i`` or ``cpr_meta_i``, for the stream that the block came
from. A block whose freeze bit was set leaves the accumulators
unchanged. After reset every accumulator holds the centre spike: 2\ :sup:`30`
in the real part of h\ :sub:`xx` and h\ :sub:`yy` at the centre tap and zero
elsewhere, which rounds to the equalizer's reset bank.

Commands
--------

``cmd_i`` and ``cfg_i.bypass`` are registered, and the reseed, row swap and
bypass act on their rising edges. A rising edge presented in clock *t* writes
the accumulators at the end of clock *t* + 1.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect on the accumulators
   * - ``adapt_reseed`` rises
     - Half-band seed.
   * - ``adapt_swap_rows`` rises
     - Rows X and Y exchange: h\ :sub:`xx` ↔ h\ :sub:`yx` and
       h\ :sub:`xy` ↔ h\ :sub:`yy`, every tap, real and imaginary parts.
   * - ``cfg_i.bypass`` rises
     - Centre spike.
   * - ``cfg_i.bypass`` high
     - No block update and no row swap. A reseed still writes the centre
       spike.
   * - ``adapt_freeze`` high with a block's last beat
     - That block does not update.

When several writes fall in one clock the first row of this list wins, and a
block update that meets a reseed, a row swap or bypass is dropped:

#. bypass rising, or a reseed rising while bypass is high, gives the centre
   spike, and bypass high otherwise holds the accumulators;
#. a reseed rising gives the half-band seed;
#. a row swap rising exchanges the rows;
#. a block update applies if its freeze bit is clear.

The half-band seed is a low-pass filter with its cutoff at half the symbol
rate, placed in the real parts of h\ :sub:`xx` and h\ :sub:`yy`. At distance
*d* from the centre tap the coefficient is

.. list-table::
   :header-rows: 1

   * - *d*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Coefficient
     - 181
     - 115
     - 0
     - −38
     - 0
     - 23
     - 0
     - −16

which is 181 at the centre and round(362 / (π·\ *d*)) with the sign of
(−1)\ :sup:`(d−1)/2` at odd *d*, and the accumulators hold these values
times 2\ :sup:`22`. The small build uses distances up to 4. The seed's gain
is √2 below half the symbol rate and falls to 0 at the sampling Nyquist
frequency, so a unit-power equalizer input gives about unit output power.

The reseed does not start from the centre spike because the spike passes the
noise between the signal band and the sampling Nyquist frequency at full
gain. The equalizer input has almost no signal power there, so the gradient
moves those components of the taps at roughly the input SNR times more
slowly than the in-band ones, and the delay of the update caps the step size
by the in-band ones. From the spike the taps kept most of that noise through
acquisition and the first superframes of lock, and 16-QAM at 18 dB came out of
the carrier recovery 0.7 dB lower than from the half-band seed. The half-band seed starts with that band removed, and
only the in-band response, which adapts quickly, is left to learn.

Every write of the accumulators, whatever its source, is followed two clocks
later by one clock of ``coef_load_o`` with ``coef_o`` holding the rounded
accumulators. ``coef_o`` holds its value between loads.

Update delay
------------

The delay is fixed per build and stream. For a block whose last beat is on
``eq_out_meta_i`` in clock *t* (CMA and RDE), the accumulators are written at
the end of clock *t* + 14 + log\ :sub:`2` ``GRAD_LANES`` and
``coef_load_o`` is high in clock *t* + *P* with *P* = 16 + log\ :sub:`2`
``GRAD_LANES``. For a block whose last beat is on ``cpr_meta_i`` in clock *t*
(DD), both are two clocks later, *P*\ :sub:`DD` = 18 + log\ :sub:`2`
``GRAD_LANES``.

At the top level, with a block of *B* beats, the equalizer's 9 clocks and a
distance *D* from the equalizer input to the stream's port (9 clocks for the
equalizer stream, 9 + 7 + the CPR latency for the CPR stream), the first
block filtered with the taps computed from block *j* is block
*j* + 1 + ⌈(\ *D* + *P*) / *B*\ ⌉. The CPR latency in the table is that of
its current pipeline.

.. list-table::
   :header-rows: 1

   * - Build
     - *B*
     - Stream
     - *D* + *P* (clocks)
     - First block with the new taps
     - Symbols from the end of block *j*
   * - test
     - 16
     - equalizer
     - 9 + 18
     - *j* + 3
     - 128
   * - test
     - 16
     - CPR (latency 75)
     - 91 + 20
     - *j* + 8
     - 448
   * - small
     - 4
     - equalizer
     - 9 + 20
     - *j* + 9
     - 512
   * - small
     - 4
     - CPR (latency 82)
     - 98 + 22
     - *j* + 31
     - 1,920
   * - large
     - 1
     - equalizer
     - 9 + 20
     - *j* + 30
     - 1,856
   * - large
     - 1
     - CPR (latency 90)
     - 106 + 22
     - *j* + 129
     - 8,192

The step size must respect this delay. A block update with *G* used symbols
and *d* blocks in flight is stable only while *G*·μ'·λ < 2·sin(π / (4\ *d* + 2)),
where μ' = μ·2\ :sup:`−20` and λ is the largest eigenvalue of the input
correlation, about 0.9 at the ingress's power target. In DD, *d* is 7 in the
test build, 30 in the small build and 128 in the large build (the table
above), with *G* of 64, 64 and 16. The default μ of 1,024 in the test build
and 512 in the small and large builds keeps every build below 0.6 of this
limit. CMA and RDE have shorter delays and the same default.

Error power
-----------

``status_o.error_power`` is the mean squared error of the last complete
block. With ε = ⌊e / 16⌋ per component,

   P = Σ (ε\ :sub:`re`\ :sup:`2` + ε\ :sub:`im`\ :sup:`2`)

over the used symbols of the block on both polarizations, and
``error_power`` = min(65,535, ⌊P / (2·``GRAD_PER_BLOCK``)⌋), 4,096 being 1.0.
``GRAD_PER_BLOCK`` is 64 in the test and small builds and 16 in the large
build. The value changes in clock *t* + 11 + log\ :sub:`2`\ (4·GRAD_LANES)
for a block whose last beat is on ``eq_out_meta_i`` in clock *t*, two clocks
later for a block of the CPR stream, and is 0 after reset. It is computed for every block, frozen or not.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``bank_swap``
     - ``bank_swap_i`` delayed by one clock: the equalizer output carries the
       first beat filtered by a new bank.
   * - ``singular_event``
     - Always 0, the singularity guard is not built.
   * - ``error_power``
     - Mean squared error of the last complete block.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field of ``adapt_cfg_t``
     - Use
   * - ``mu``
     - Step size μ, 2\ :sup:`20` is 1.0 per symbol.
   * - ``leak_shift``
     - Leakage 2\ :sup:`−s`, 0 turns it off.
   * - ``cma_radius``
     - R of CMA, 256 is 1.0.
   * - ``rde_radius_inner``, ``rde_radius_middle``, ``rde_radius_outer``
     - Ring radii of RDE, in ascending order.
   * - ``singular_threshold``
     - Not used yet.
   * - ``bypass``
     - Identity taps and no adaptation while high. Acquisition control counts
       its blocks at the equalizer output and not from loads, so it goes on
       to lock in bypass.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Clock after the beat is on ``eq_out_meta_i``
     - CMA and RDE error
   * - 1
     - used symbols, mode and radii registered
   * - 2, 3
     - squares, squared modulus m
   * - 4
     - ring selection
   * - 5
     - d
   * - 6
     - y·d, beat taken by the gradient, delay-line read
   * - 7
     - e saturated

.. list-table::
   :header-rows: 1

   * - Clock after the beat is on ``cpr_meta_i``
     - DD error
   * - 1
     - symbols, decision points, phasors registered
   * - 2
     - ε, NCO phase of the lane
   * - 3, 4
     - ε·V̂ real and complex products, NCO phasor table
   * - 5
     - rounding of w
   * - 6
     - quadrant
   * - 7, 8
     - w'·p real and complex products, beat taken by the gradient,
       delay-line read
   * - 9
     - e saturated

.. list-table::
   :header-rows: 1

   * - Clock after the beat is taken
     - Gradient and update
   * - 1
     - RAM data, error of the taken stream
   * - 2
     - error registered, sample windows behind their history
   * - 3, 4
     - real products, complex products
   * - 5 to 4 + log\ :sub:`2` GRAD_LANES
     - adder tree over the used lanes
   * - 5 + log\ :sub:`2` GRAD_LANES
     - block sum complete
   * - next 3
     - μ·g in two parts, their sum, saturation to Δ
   * - next
     - accumulator write
   * - next
     - rounding, ``coef_load_o``

The gradient takes 16·NTAPS·GRAD_LANES real multipliers (960 in the test
build, 2,304 in the small build and 3,840 in the large build), the step size
two per real accumulator, the CMA and RDE error 8·GRAD_LANES and the DD error
16·GRAD_LANES, with one phasor table per used lane.

Reset
-----

``rst_ni`` and ``srst_i`` have the same effect. The accumulators return to the
centre spike, ``coef_o`` to the reset bank without a load, the block
positions to 0, the stream choice to the equalizer stream and
``error_power`` to 0, and the registered commands clear, so a command held
high through a reset rises again after it. Blocks, updates and
loads in flight are dropped: ``srst_i`` in clock *s* cancels every
accumulator write due at the end of clock *s* or later and every load or
``error_power`` change due in clock *s* + 1 or later.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 20 8 48

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``, ``srst_i``
     - logic
     - in
     - Clock, asynchronous reset, software datapath reset.
   * - ``eq_in_meta_i``, ``eq_in_sample_i``
     - ``meta_t``, ``sample_beat_t``
     - in
     - Equalizer input beat, written into the delay line.
   * - ``eq_out_meta_i``, ``eq_out_sym_i``
     - ``meta_t``, ``sym_beat_t``
     - in
     - Equalizer output beat.
   * - ``cpr_meta_i``, ``cpr_z_i``, ``cpr_decision_i``, ``cpr_phasor_i``
     - 
     - in
     - Carrier recovery output for the DD error.
   * - ``bank_swap_i``
     - logic
     - in
     - Swap mark from the equalizer.
   * - ``cfg_i``, ``modulation_i``
     - ``adapt_cfg_t``, ``modulation_e``
     - in
     - Settings.
   * - ``cmd_i``
     - ``acq_cmd_t``
     - in
     - Mode, freeze, reseed and row swap from acquisition control.
   * - ``coef_load_o``, ``coef_o``
     - logic, ``coef_bank_t``
     - out
     - Shadow bank write to the equalizer.
   * - ``status_o``
     - ``adapt_status_t``
     - out
     - Status.

Verification
------------

Two testbenches in ``dv/unit/eq_adapt`` run under Verilator with C++
harnesses and assertions on. Their make targets are in ``eq_adapt.mk`` there.
The models of the equalizer and the adaptation are in ``dv/model`` and are
shared with the top-level testbench, which runs them beside the RTL in every
top-level test (see the design overview).

``test-eq-adapt`` drives the unit alone and compares it every clock with a
C++ model written from this chapter: ``coef_load_o``, every coefficient of
``coef_o``, ``error_power`` and ``bank_swap``. The stimulus is random on a
fixed seed: runs of valid beats separated by gaps of 1 to 80 clocks, input
samples with full-scale outliers, output and CPR symbols near QPSK or 16-QAM
points with outliers up to full scale, random decisions, carrier phasors,
quadrants and NCO phases, changes of mode, modulation, radii, step size and
leakage, freeze, reseed pulses and held reseeds, row swaps, bypass windows
and software resets in mid-traffic. The equalizer stream follows the input by
9 clocks and the CPR stream by 91 (98 and 106 in the small and large
builds). Runs with the equalizer stream 1 to 123
clocks behind and the CPR stream 20 to 121 clocks behind pass as well, and
one clock more trips the delay-line assertion, as intended.

``test-eq-loop`` connects the equalizer and the unit as at the top level. The
input is dual-polarization QPSK at 20 dB SNR with a raised-cosine pulse
(roll-off 0.5), a four-tap T/2-spaced channel (0.08j, 1, 0.2 − 0.1j, −0.08)
and a polarization rotation (θ = 0.5 rad, φ = 0.7 rad), scaled by 0.75. The
adaptation runs CMA with μ = 1,024 and no leakage from the reset bank, with a
software reset at block 100 and a one-block gap at block 150. A row swap
follows at block 340. From block 440 the unit runs DD behind a harness
stand-in for the frequency-offset unit and the carrier recovery. From block
450 the channel is turned by a carrier phase and an NCO phase that change
every 40 blocks, the stand-in undoes them with the NCO phasor and
V̂ = exp(jθ)·j\ :sup:`−Q`, and Q steps through 2, 1, 3, 0 and 2, so z stays
on the grid only if the unit turns its error back through all three. Every
output beat and every bank swap is compared with a C++ model of the
equalizer written from its chapter. The test passes when both outputs reach a
SINR of at least 15 dB on different polarizations over blocks 300 to 339,
again after the row swap with the outputs exchanged, and when over blocks 600
to 639 both z reach 15 dB on the same sources with a DD ``error_power`` below
205 (0.05).

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Last result
   * - ``test-eq-adapt``, 200,000 clocks, seeds 1 to 3
     - test
     - pass, about 11,500 blocks (about 4,200 of them DD) and 5,800 to 6,200
       loads per seed, no mismatch
   * - ``test-eq-adapt``, 100,000 clocks, CPR stream 98 clocks behind
     - small
     - pass, 23,774 blocks (6,732 DD) and 10,165 loads, no mismatch
   * - ``test-eq-adapt``, 50,000 clocks, CPR stream 106 clocks behind
     - large
     - pass, 47,629 blocks (13,435 DD) and 21,365 loads, no mismatch
   * - ``test-eq-loop``
     - test
     - pass, 21.6 and 21.5 dB over blocks 300 to 339 (4.8 and 5.0 dB with
       the reset bank), 15 dB first reached over blocks 30 to 39 and again
       over blocks 130 to 139 after the software reset, 21.5 and 21.5 dB
       after the row swap, z at 21.4 and 21.4 dB with ``error_power`` 29 at
       the end of DD, 10,328 beats and 638 swaps without a mismatch

The loop test runs on the test build only. The DD check relies on the
harness stand-in, not on the real frequency-offset unit and carrier recovery.

Assertions
----------

The unit checks that input tags are lane-aligned, that every read of the delay
line finds its beat written and not yet overwritten, that the first valid beat
of each stream after an invalid one restarts, that the CPR stream's tags step
by ``LANES``, that no beat enters the gradient while the history is rebuilt
after a switch, that a finished gradient comes with a block's last beat, that
every load follows an accumulator write, and that the valid, command and load
bits are never unknown.
