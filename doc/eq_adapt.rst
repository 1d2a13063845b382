Equalizer adaptation
====================

The adaptation unit (``mkb_eq_adapt``) computes the taps of the MIMO
equalizer. For every beat it forms an error for the last ``GRAD_LANES``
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
the two. A singularity guard checks every loaded bank and re-seeds the Y row
from the X row when both outputs have converged onto one polarization.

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
DD. Of the ``LANES`` symbols of a beat, lanes ``LANES`` − ``GRAD_LANES`` + *j*
for *j* = 0 … ``GRAD_LANES`` − 1 are used: every lane in the test and small
builds, and lanes 48 to 63 in the large build. Taking adjacent lanes at the end
of the beat keeps their sample windows inside the beat, which the delay line
below relies on. A block is 64/``LANES``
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
``eq_out_meta_i.modulation`` is 16-QAM. In every other case the equalizer stream carries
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
Complex products are exact before each rounding. The modulation is
``cpr_meta_i.modulation`` of the CPR beat. The CPR forms z = r·V̂* from r = u·j\ :sup:`−Q`,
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
64 beats behind the 1R1W RAM wrapper. Only the samples that a window reads are
kept. The windows of a beat start at sample F = 2·(``LANES`` − ``GRAD_LANES``)
+ *c* − (NTAPS − 1) of the beat. Where F ≥ 0, samples F to 2·``LANES`` − 1 are
stored and no sample of an earlier beat is needed. Where F < 0, the whole beat
is stored and the last −F samples of the beats before it are kept as history,
which the restart rule clears. Every valid input beat at ``eq_in_meta_i`` is
written at address (tag / ``LANES``) mod 128, and the samples for a beat of
either stream are read at the address of that beat's tag, so errors and
samples are matched by tag and not by a counted delay.

.. list-table::
   :header-rows: 1

   * - Build
     - F
     - Samples kept per beat and polarization
     - Word (bits)
     - Register-file macros (64 × 64)
   * - test
     - −13
     - 8
     - 320
     - 10
   * - small
     - −8
     - 32
     - 1,280
     - 40
   * - large
     - 83
     - 45
     - 1,800
     - 58

Each bank holds one word per beat in ⌈word / 64⌉ macros side by side. The
large build needed 160 macros while every sample of the beat was stored. The RAM is written two
clocks after the beat is on ``eq_in_meta_i`` and read when the beat is taken
by the gradient. The beat must be in the RAM by then and not yet overwritten,
so with contiguous beats an input beat must reach ``eq_in_meta_i`` between 123 clocks before and
4 clocks after its beat reaches ``eq_out_meta_i``, and between 121 clocks
before and 6 clocks after it reaches ``cpr_meta_i``. An assertion checks it.
At the top level the CPR stream follows the input by 9 + 7 + the CPR's
latency, 93, 100 and 108 clocks in the test, small and large builds with the
CPR latency of 77, 84 and 92 clocks.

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
gradient in units of 1.0. The product μ·g is formed in four parts (each byte
of μ times the high and the low 16 bits of g) and added in the next stage.
Only the part of the low byte and the low bits of g is truncated, because
every other part is a multiple of 256. The loop itself
holds only the shift, one three-input add and the saturation. The
coefficient loaded into the shadow bank is

   h = min(511, ⌊(\ *A* + 2\ :sup:`21`) / 2\ :sup:`22`\ ⌋)

μ is ``cfg_i.mu`` for a block of the equalizer stream (CMA and RDE) and
``cfg_i.mu_dd`` for a block of the CPR stream (DD). The step size,
``cfg_i.leak_shift`` and ``cmd_i.adapt_freeze`` are those presented in the
clock in which the block's last beat is on ``eq_out_meta_i`` or
``cpr_meta_i``, for the stream that the block came from. A block whose freeze bit was set leaves the accumulators
unchanged. After reset every accumulator holds the centre spike: 2\ :sup:`30`
in the real part of h\ :sub:`xx` and h\ :sub:`yy` at the centre tap and zero
elsewhere, which rounds to the equalizer's reset bank.

Commands
--------

``cmd_i`` and ``cfg_i.bypass`` are registered, and the reseed, shifted seed,
row swap and bypass act on their rising edges. A rising edge presented in clock *t* writes
the accumulators at the end of clock *t* + 1.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect on the accumulators
   * - ``adapt_reseed`` rises
     - Half-band seed.
   * - ``adapt_shift_seed`` rises
     - Shifted seed in the chosen orientation turned by ``cmd_i.seed_orientation`` (see
       `Shifted seed`_ and `Seed orientation`_).
   * - ``adapt_swap_rows`` rises
     - Rows X and Y exchange: h\ :sub:`xx` ↔ h\ :sub:`yx` and
       h\ :sub:`xy` ↔ h\ :sub:`yy`, every tap, real and imaginary parts.
   * - ``cfg_i.bypass`` rises
     - Centre spike.
   * - ``cfg_i.bypass`` high
     - No block update and no row swap. A reseed or shifted seed still
       writes the centre spike.
   * - ``adapt_freeze`` high with a block's last beat
     - That block does not update.
   * - Guard request pending at a block update
     - Y row re-seeded from the X row in place of that block's update.
   * - Any write but a block update
     - Blocks in flight and blocks of the earlier bank dropped (see
       `Blocks after a rewrite`_).

When several writes fall in one clock the first row of this list wins, and a
block update that meets a reseed, a shifted seed, a row swap or bypass is
dropped:

#. bypass rising, or a reseed or shifted seed rising while bypass is high,
   gives the centre spike, and bypass high otherwise holds the accumulators;
#. a reseed rising gives the half-band seed;
#. a shifted seed rising gives the shifted seed in its orientation;
#. a row swap rising exchanges the rows;
#. a block update whose freeze bit is clear re-seeds the Y row if a guard
   request is pending and applies the update otherwise.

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

Blocks after a rewrite
----------------------

A block's gradient belongs to the bank that filtered it. Every write of the
accumulators other than a block update (a seed, the centre spike, a row swap
or a guard re-seed) is a rewrite, and the blocks still in flight at a rewrite
and those the equalizer still filters with an earlier bank are dropped, as if
their freeze bit were set:

#. A rewrite at the end of clock *w* drops every block whose last beat was
   on ``eq_out_meta_i`` or ``cpr_meta_i`` in clock *w* or earlier and whose
   update has not been written by then.
#. From clock *w* + 1 the unit settles. A block whose last beat is on either
   port in a clock in which the unit settles is dropped. Settling ends in the
   first clock from *w* + 3 + L\ :sub:`EQ` on in which ``bank_swap_i`` is
   high, and a block whose last beat comes in that clock or later is kept.
   L\ :sub:`EQ` is the equalizer's latency, 9 clocks in every
   build. A rewrite while the unit settles starts the count again.

The load of a rewrite at the end of clock *w* is in clock *w* + 2, so the
first swap from clock *w* + 3 + L\ :sub:`EQ` on at the equalizer output is
the first that can carry the rewritten bank or a later one, and a swap always
starts a block. Dropping is needed because the large build has about 30
blocks between a block's output and the use of its update. Applied to a fresh
seed, the updates of a bank whose rows had both converged onto one
polarization are nearly equal in both rows, so they pull both rows of the
seed towards that polarization. The CPR stream lags the
equalizer output by the CPR's latency, so a DD block can still come from an
earlier bank after settling ends. Acquisition control follows every rewrite
it commands with CMA, which leaves hundreds of blocks before DD.

A dropped block still enters ``error_power``, and a guard request waits
through it as through a frozen block.

Shifted seed
------------

A carrier offset *f*, in cycles per symbol, moves the signal band by *f*. The
half-band seed is centred on zero frequency, so with an offset it passes noise
over a band about *f* wide at one edge and cuts the signal at the other, and
at the large build the taps keep part of that noise well into lock (design
overview, Carrier offset and the equalizer seed). The unit therefore
estimates the offset from the equalizer input while acquisition control is in
TIMING, and CMA starts from the half-band seed moved to that offset.

In every clock with ``cmd_i.seed_estimate`` high, a valid beat at
``eq_in_meta_i`` adds its lag-one products to a sum *S*:

   *S* ← *S* + Σ\ :sub:`b` Σ\ :sub:`i=1..7` x\ :sub:`b`\ (*s*\ :sub:`0` + *i*) ·
   conj(x\ :sub:`b`\ (*s*\ :sub:`0` + *i* − 1))

where *b* runs over both polarizations and *s*\ :sub:`0` = 2·``LANES`` − 8 is
the first sample of the beat's last four lanes. The pairs stay inside the
beat, so no history is kept and a restart beat needs no special case. At two
samples per symbol the angle of *S* is θ = π·\ *f*, which has no ambiguity
inside the sampled band. Four lanes are enough because TIMING lasts hundreds
of beats at every build.

Each part of *S* is 36 bits wide and a beat adds at most 14·2\ :sup:`19` to
it. Before a beat is added, both parts are halved (⌊\ *S* / 2⌋) when either
lies outside −2\ :sup:`34` … 2\ :sup:`34` − 1, which keeps the angle and rules
out an overflow. A full-scale tone, whose samples have a magnitude of 511,
adds at most 14·511\ :sup:`2` per beat and reaches that bound after about
4,700 beats. Only samples at ±511 ± 511j, whose products reach
2·511\ :sup:`2`, get there in about 2,350.
``cmd_i.seed_restart`` clears *S*. The beat presented in the same clock is
then the first term of the new sum, and without a valid beat *S* is zero.

The angle and the seed are formed from *S* as follows:

   *M* = the bitwise OR of the two parts *v* of *S*, or of −\ *v* − 1 where
   *v* < 0, and *k* = max(0, *b* − 15) with *b* the bit length of *M*

   θ = the angle of (⌊\ *S*\ :sub:`re` / 2\ :sup:`k`\ ⌋,
   ⌊\ *S*\ :sub:`im` / 2\ :sup:`k`\ ⌋) from ``mkb_cordic`` with ``IN_W`` = 16
   and ``ANGLE_W`` = 14 (Shared arithmetic chapter), and θ = 0 when *S* is zero

   φ\ :sub:`d` = ⌊(θ·\ *d* + 2) / 4⌋ mod 4,096, for each distance *d* = 1 …
   ``CENTRE_TAP``

   p\ :sub:`d` = the phasor table entry at the 12-bit phase φ\ :sub:`d`
   (1.0 = 1,024)

   tap *c* + *d*: ⌊(h\ :sub:`d`·Re p\ :sub:`d` + 512) / 1,024⌋ and
   ⌊(h\ :sub:`d`·Im p\ :sub:`d` + 512) / 1,024⌋

   tap *c* − *d*: ⌊(h\ :sub:`d`·Re p\ :sub:`d` + 512) / 1,024⌋ and
   ⌊(−h\ :sub:`d`·Im p\ :sub:`d` + 512) / 1,024⌋

where *c* is the centre tap and h\ :sub:`d` the half-band coefficient at
distance *d*. The centre tap keeps 181. These coefficients, times
2\ :sup:`22`, form the real and imaginary parts of h\ :sub:`xx` and
h\ :sub:`yy`, and h\ :sub:`xy` and h\ :sub:`yx` are zero. Tap *n* thus holds
the half-band coefficient times exp(j·θ·(*n* − *c*)), rounded to the
coefficient grid, and its pass band is centred on *f*. θ = 0 gives exactly the
half-band seed.

The shifted seed is held in a register that follows *S* by 21 clocks, and a
beat at ``eq_in_meta_i`` in clock *t* is part of *S* from clock *t* + 8. A
rising ``adapt_shift_seed`` presented in clock *t* therefore writes the seed
formed from the beats presented up to clock *t* − 28. Acquisition control
raises the command in the first clock of CMA, so the last 27 beats of TIMING
are left out of the estimate. After either reset *S* is zero and the register
holds the half-band seed until it reads a sum formed after the reset.

Seed orientation
----------------

The shifted seed is written in one of three orientations (acquisition
chapter, Seed orientation). The unit chooses one from the equalizer input
over TIMING, and ``cmd_i.seed_orientation`` turns it on by zero, one or two
steps in the order diagonal, real, complex, wrapping round. The command is
registered together with ``adapt_shift_seed``, so the turn presented with the
rising command is the one applied.

For a unitary channel whose transmitted polarizations are independent and of
equal power, the first row of a seed gives the output *u* = *a*·X +
*b*·Y with \|\ *a*\|\ :sup:`2` + \|\ *b*\|\ :sup:`2` = 1, and

   E\|\ *u*\|\ :sup:`4` = *m*\ :sub:`4` − 2·\|\ *a*\|\ :sup:`2`\ ·\|\ *b*\|\ :sup:`2`\ ·(*m*\ :sub:`4` − 2)

where *m*\ :sub:`4` is the fourth moment of one polarization's sample at unit
power. QPSK and 16-QAM have *m*\ :sub:`4` < 2. At two samples per symbol the
pulse mixes neighbouring symbols, which scales *m*\ :sub:`4` − 2 by the same
factor in every row, and additive noise adds the same term to every row.
The row that separates the polarizations best therefore has the smallest
fourth moment. The carrier phase and offset leave \|\ *u*\|\  unchanged.

Polarization-dependent loss makes the channel non-unitary, and the rows of
the three orientations then differ in power, by up to about a quarter at
2.5 dB. The fourth moment grows with the square of that power, so a weak row
can have the smallest sum although it mixes the polarizations most. The rows
are therefore compared by the fourth moment over the squared power,
E\|\ *u*\|\ :sup:`4` / (E\|\ *u*\|\ :sup:`2`)\ :sup:`2`, which depends
only on the split \|\ *a*\|\ :sup:`2` / (\|\ *a*\|\ :sup:`2` +
\|\ *b*\|\ :sup:`2`).

In every clock with ``cmd_i.seed_estimate`` high, a valid beat adds to three
sums *F*\ :sub:`k`, one for the first row of each orientation, over the
samples *s* of its last *L*\ :sub:`F` lanes, 2·``LANES`` − 2·\ *L*\ :sub:`F` …
2·``LANES`` − 1. *L*\ :sub:`F` is 4 at the test and small builds, the lanes of
the lag-one sum, and 16 at the large build (see below):

.. list-table::
   :header-rows: 1

   * - *k*
     - Row
     - *P*\ :sub:`k`\ (*s*) in LSB²
   * - ``SEED_DIAGONAL``
     - x
     - 2·\|x(*s*)\|\ :sup:`2`
   * - ``SEED_REAL``
     - (x − y)/√2
     - \|x(*s*) − y(*s*)\|\ :sup:`2`
   * - ``SEED_COMPLEX``
     - (x − j·y)/√2
     - (Re x + Im y)\ :sup:`2` + (Im x − Re y)\ :sup:`2`

Each *P*\ :sub:`k` is twice the row's power, at most 2\ :sup:`21` − 1, and

   *F*\ :sub:`k` ← *F*\ :sub:`k` + Σ\ :sub:`s` ⌊\ *P*\ :sub:`k`\ (*s*) / 2\ :sup:`8`\ ⌋\ :sup:`2`

   *W*\ :sub:`k` ← *W*\ :sub:`k` + Σ\ :sub:`s` ⌊\ *P*\ :sub:`k`\ (*s*) / 2\ :sup:`8`\ ⌋

The shifted power has 13 bits and its square 26, so a beat adds less than
2\ :sup:`29` to *F* at four lanes and 2\ :sup:`31` at sixteen, and less than
2\ :sup:`16` and 2\ :sup:`18` to *W*. The sums are unsigned, *F* 40 bits and
*W* 32 bits wide. Before a beat is added, all six are halved (⌊\ *F* / 2⌋,
⌊\ *W* / 2⌋) when an *F* is 2\ :sup:`38` or more or a *W* is 2\ :sup:`30`
or more. Halving all six doubles every ratio *F* / *W*\ :sup:`2` alike, so it
keeps their order, and it rules out an overflow. At the default AGC target
*F* grows by about 2\ :sup:`20` per beat at four lanes and 2\ :sup:`22` at
sixteen, so TIMING seldom halves it.
``cmd_i.seed_restart`` and a software reset clear the sums as they clear *S*.

The ratios are compared without a divide, after one common shift of the
three *F* and one of the three *W*:

   *f*\ :sub:`k` = ⌊\ *F*\ :sub:`k` / 2\ :sup:`a`\ ⌋, with *a* = max(0, *b*\ :sub:`F` − 16)

   *w*\ :sub:`k` = ⌊\ *W*\ :sub:`k` / 2\ :sup:`c`\ ⌋, with *c* = max(0, *b*\ :sub:`W` − 12)

   *q*\ :sub:`k` = ⌊\ *w*\ :sub:`k`\ :sup:`2` / 2\ :sup:`8`\ ⌋

where *b*\ :sub:`F` and *b*\ :sub:`W` are the bit lengths of the bitwise OR
of the three *F* and of the three *W*. Row *i* is below row *j* when
*f*\ :sub:`i`·\ *q*\ :sub:`j` < *f*\ :sub:`j`·\ *q*\ :sub:`i`, both products
exact in 32 bits. The chosen orientation is the one below both others, and
of the earlier in the order diagonal, real, complex on a tie, so all-zero
sums choose the diagonal seed.

A beat at ``eq_in_meta_i`` in clock *t* is part of the sums from clock
*t* + 9 and of the choice from clock *t* + 15 (*t* + 11 and *t* + 17 at the
large build), so a rising ``adapt_shift_seed`` presented in clock *t* writes
the orientation chosen from the beats presented up to clock *t* − 14 (*t* −
16). The path is one register per step: the samples, the rows, their squared
parts, the shifted power, its square, log\ :sub:`2`\ (2·\ *L*\ :sub:`F`) adder
levels, the sums, the common shifts, *f* and *w*, *q*, the six products, the
three comparisons and the choice. It holds 6·2·\ *L*\ :sub:`F` products of
11 by 11 bits and 3·2·\ *L*\ :sub:`F` of 13 by 13 bits, 48 and 24 at the test
and small builds and 192 and 96 at the large build, three of 12 by 12 bits
and six of 16 by 16 bits.

The large build takes sixteen lanes because its TIMING holds only about 600
to 800 beats. With four lanes there, channel 38 of the slip-rate run (16-QAM
at 18 dB, splits of 0.101, 0.441 and 0.795 in the three orientations) chose
the real orientation. Read every 50 clocks, the ratio of the real row's
growth to the diagonal row's had a spread of 9 % from one reading to the
next, and 50 clocks before the end of TIMING the two sums stood within 0.4 %
of each other, while the formula above puts the means of these rows only a
few percent apart. A float simulation of the sums over the same 740 beats,
with a Jones matrix of the same splits and additive noise but without the
front end and the timing loop's acquisition, chose the diagonal orientation
in 397 of 400 runs, so the block's input during TIMING spreads the sums more
than that simulation. Sixteen lanes hold four times the samples and halve
the spread, and with them channel 38 chose the diagonal orientation
(acquisition chapter, Test). At the test and small builds TIMING holds more
beats, and four lanes chose the diagonal orientation for channel 38 there.

``SEED_DIAGONAL`` writes the seed above. The two turned orientations start
from the half-band coefficients divided by √2 and rounded to the nearest
integer:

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
   * - h\ :sub:`d` / √2
     - 128
     - 81
     - 0
     - −27
     - 0
     - 16
     - 0
     - −11

These are moved to the offset by the same phasors and rounding as the
diagonal seed, which gives the turned taps *g*. The centre tap keeps 128.

.. list-table::
   :header-rows: 1

   * - Orientation
     - h\ :sub:`xx`, h\ :sub:`yy`
     - h\ :sub:`xy`
     - h\ :sub:`yx`
   * - ``SEED_REAL``
     - *g*
     - −\ *g*
     - *g*
   * - ``SEED_COMPLEX``
     - *g*
     - −j·\ *g* (Im *g*, −Re *g*)
     - −j·\ *g* (Im *g*, −Re *g*)

Up to the rounding, both turned banks hold the Y row that the singularity
guard would form from their X row, as the diagonal seed does. A reseed
pulse still writes the diagonal half-band seed, because only the shifted
seed at the entry to CMA starts an adaptation.

The chosen orientation would undo the collapse that ``make test-top-singular``
needs for its case without the guard. Its channel (a rotation of 0.6 rad with
6 dB of loss on Y) chooses the diagonal orientation at the test and large
builds (seed 1). Compared without the power it chose the real orientation,
whose rows separate the polarizations, and the outputs correlated at only
0.035, 0.031 and 0.027 in FRAME at the test, small and large builds. The case
therefore keeps that channel over TIMING and turns it to a rotation of 45° at
every shifted seed, with a phase of 90° after the real orientation and of 0°
after the other two. The splits of the acquisition chapter (Seed orientation) then give one
half for the first row of the seed written, and the second row, being
orthogonal to it, also takes half of transmitted X. Transmitted Y reaches each
row at a quarter of that power, so CMA takes both outputs to X from any of the
three orientations. The results are in the design review (finding 2).

Singularity guard
-----------------

When both outputs converge onto one polarization the rows of the tap matrix
become proportional and its determinant collapses. The guard judges every bank
loaded into the equalizer by the determinant of the DC response, normalized
by the energies of the two rows, and requests a re-seed of the Y row when it
is small. Nothing is divided: the ratio is compared with the threshold by
cross-multiplication.

For a bank loaded in clock *t* with ``cfg_i.singular_enable`` set in that
clock, with the threshold T = ``cfg_i.singular_threshold`` of that clock:

   H\ :sub:`ab` = Σ\ :sub:`n` h\ :sub:`ab`\ [*n*], real and imaginary parts
   summed separately over the 10-bit coefficients

   M = the bitwise OR over the eight parts v of v, or of −v − 1 where v < 0

   k = max(0, *b* − 6), *b* being the bit length of M

   G\ :sub:`ab` = ⌊H\ :sub:`ab` / 2\ :sup:`k`\ ⌋, per part, so that
   every part lies in −64 … 63

   D = G\ :sub:`xx`·G\ :sub:`yy` − G\ :sub:`xy`·G\ :sub:`yx`

   E\ :sub:`x` = \|G\ :sub:`xx`\|\ :sup:`2` + \|G\ :sub:`xy`\|\ :sup:`2`,
   E\ :sub:`y` = \|G\ :sub:`yx`\|\ :sup:`2` + \|G\ :sub:`yy`\|\ :sup:`2`

   the bank is singular when \|D\|\ :sup:`2` < ⌊T·E\ :sub:`x`·E\ :sub:`y` /
   2\ :sup:`16`\ ⌋

So T is the least ratio \|D\|\ :sup:`2` / (E\ :sub:`x`·E\ :sub:`y`) in
units of 2\ :sup:`−16`, between 0 for independent rows and 1 for orthogonal
ones. The common shift keeps the ratio, and the 7-bit parts resolve it to about
2\ :sup:`−10`. A bank with a zero row is never singular. The judgement is
known in clock *t* + 9 + ⌈log\ :sub:`2` NTAPS⌉ (13 for 9 and 15 taps), and a
singular judgement raises a request in that clock.

A rewrite of the accumulators at the end of clock *w* (see `Blocks after a
rewrite`_) drops every request and every judgement not yet known, and the
banks loaded in clocks *w* and *w* + 1 are not judged, because they still hold
taps written before the rewrite. Bypass held high also drops a request. A
request is kept through frozen blocks and acts at the next block update whose
freeze bit is clear, including one in the clock in which the request is
raised. The re-seed therefore always takes the
place of a whole block's update and never falls inside a block. It writes

   h\ :sub:`yx`\ [*n*] = −conj(h\ :sub:`xy`\ [NTAPS − 1 − *n*]),
   h\ :sub:`yy`\ [*n*] = conj(h\ :sub:`xx`\ [NTAPS − 1 − *n*])

into the accumulators, each negated part as −*A* − 1, and leaves the X row.
−*A* − 1 rounds to exactly the negated coefficient, so the loaded Y row is the
exact time-reversed and conjugated X row except where an X coefficient part
is −512 or 511. The DC determinant of the loaded bank is then
\|H\ :sub:`xx`\|\ :sup:`2` + \|H\ :sub:`xy`\|\ :sup:`2`, the DC energy of
the X row, which is not zero while X carries a signal, so the guard does not
fire again on that bank. ``status_o.singular_event`` is high for one clock with
the ``coef_load_o`` that carries the re-seeded bank.

A guard re-seed written at the end of clock *g* is loaded in clock *g* + 2
without ``singular_event`` when a seed follows it: when in clock *g* + 1
``cmd_i.adapt_reseed`` or ``cmd_i.adapt_shift_seed`` is high while its
registered copy is low, or a seed is written at the end of clock *g* + 1 (a
reseed, a shifted seed or the centre spike of bypass). The seed, written at
most two clocks after the re-seed, replaces the re-seeded bank before it is
judged, and acquisition control, which has left its state with the command,
sees no event from the attempt it ended. No re-seeded bank is loaded after the
load of a seed, because the seed's rewrite drops every request.

Acquisition control answers the event by returning to its CMA state, since
only blind CMA can pull the new Y row onto the other polarization. RDE, DD,
the frequency-offset estimate and the frame search all assume two converged
outputs.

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
     - CPR (latency 77)
     - 93 + 20
     - *j* + 9
     - 512
   * - small
     - 4
     - equalizer
     - 9 + 20
     - *j* + 9
     - 512
   * - small
     - 4
     - CPR (latency 84)
     - 100 + 22
     - *j* + 32
     - 1,984
   * - large
     - 1
     - equalizer
     - 9 + 20
     - *j* + 30
     - 1,856
   * - large
     - 1
     - CPR (latency 92)
     - 108 + 22
     - *j* + 131
     - 8,320

Step size
---------

The step size must respect the update delay. A block update with *G* used
symbols and *d* blocks in flight is stable only while

   *G*·μ'·λ < 2·sin(π / (4\ *d* + 2))

where μ' = μ·2\ :sup:`−20` and λ is the largest eigenvalue of the error's
linear response to the taps, per symbol. *d* is the first block filtered with
the new taps less *j* + 1, from the table above. In DD, λ is the largest
eigenvalue of the input correlation. The signal fills half of the band sampled
at two samples per symbol, so this is twice the power per sample of one input,
about 1.0 at the ingress's power target. The CMA and RDE errors grow with the
cube of the output amplitude, so along the output's own gain their response is
larger by 3·E\|s\|\ :sup:`4` − R at unit power (2.64 in 16-QAM, 2 in QPSK),
and λ is about 2.64 in 16-QAM. Across polarizations the CMA response is only
2 − R (0.68 in 16-QAM), which is why the blind modes separate the
polarizations more slowly than they set the gain.

Each default step is the largest power of two, up to 1,024, that keeps
*G*·μ'·λ below 0.8 of the limit, with λ of 16-QAM. The tap noise grows with
μ' per symbol whatever *G* is, and the cap holds it at the test build's
level.

.. list-table::
   :header-rows: 1

   * - Build
     - *G*
     - *d*, CMA and RDE
     - μ
     - Part of the limit
     - *d*, DD
     - μ\ :sub:`DD`
     - Part of the limit
   * - test
     - 64
     - 2
     - 1,024
     - 0.27
     - 8
     - 1,024
     - 0.34
   * - small
     - 64
     - 8
     - 512
     - 0.45
     - 31
     - 512
     - 0.63
   * - large
     - 16
     - 29
     - 1,024
     - 0.77
     - 130
     - 512
     - 0.65

The large build takes a quarter of the small build's symbols per block and
waits 29 blocks for its CMA and RDE updates against 8, so no stable step gives
it the small build's adaptation per block. With the rule its blind modes take
*G*·μ = 16,384 per block, half the small build's 32,768, where one step for
every mode would have held them at 8,192 because of the DD limit. Widening
``GRAD_LANES`` to 64 would not help, because the limit bounds *G*·μ and not μ.
It would take 15,360 gradient multipliers against 3,840, store the whole beat
in the delay line (160 macros against 58) and add one clock to the delay.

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
     - High with the load of a bank that the singularity guard re-seeded.
   * - ``error_power``
     - Mean squared error of the last complete block.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Field of ``adapt_cfg_t``
     - Use
   * - ``mu``
     - Step size μ of CMA and RDE, 2\ :sup:`20` is 1.0 per symbol.
   * - ``mu_dd``
     - Step size μ\ :sub:`DD` of DD, in the same units.
   * - ``leak_shift``
     - Leakage 2\ :sup:`−s`, 0 turns it off.
   * - ``cma_radius``
     - R of CMA, 256 is 1.0.
   * - ``rde_radius_inner``, ``rde_radius_middle``, ``rde_radius_outer``
     - Ring radii of RDE, in ascending order.
   * - ``singular_threshold``
     - Least normalized DC determinant of a bank, 2\ :sup:`16` is 1.0.
   * - ``singular_enable``
     - Turns the singularity guard on.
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
     - μ·g in four parts, their sum in a low and a high half, the carry of
       the low half and saturation to Δ
   * - next
     - accumulator write
   * - next
     - rounding, ``coef_load_o``

.. list-table::
   :header-rows: 1

   * - Clock after the beat is on ``eq_in_meta_i``
     - Offset estimate
   * - 1
     - samples of the last four lanes registered
   * - 2
     - real products
   * - 3
     - lag-one products
   * - 4 to 7
     - adder trees over the 14 products
   * - 8
     - *S*

.. list-table::
   :header-rows: 1

   * - Clock after *S*
     - Shifted seed
   * - 1
     - bit length of *M*, common shift
   * - 2
     - shifted parts
   * - 3 to 17
     - CORDIC
   * - 18
     - phases φ\ :sub:`d`
   * - 19, 20
     - phasor tables
   * - 21
     - seed register

.. list-table::
   :header-rows: 1

   * - Clock after the load
     - Singularity guard
   * - 1 to ⌈log\ :sub:`2` NTAPS⌉
     - adder trees of the DC response
   * - next
     - common shift
   * - next
     - parts of G
   * - next
     - products of 7 × 7 bits
   * - next 2
     - D and the row energies
   * - next
     - squares of D, E\ :sub:`x`·E\ :sub:`y`
   * - next
     - \|D\|\ :sup:`2`, T times the two halves of E\ :sub:`x`·E\ :sub:`y`
   * - next
     - limit
   * - next
     - request

The tap accumulator loop holds the leak shift, a carry-save stage and a
carry-select adder of 33 bits, and the block sum of the gradient a carry-select
adder, because a single ripple chain of that width misses the clock.

The rewrite is decoded once, outside the update part, from the commands,
the guard's judgement and three registers of the update part: the block
due, its freeze bit and the pending guard request. The update part takes
the decoded rewrite back into registers alone (the freeze bits of its blocks
in flight and the pending guard request), so the part has no path from an
input to an output.

The step size, the leak shift and the error are registered in copies: one
per tap of each filter for the first two, and one per input polarization and
group of four taps for the error. The guard reads its own copy of the
coefficient registers, so the registers of ``coef_o`` drive the port alone.
The copies carry the ``keep`` attribute, because synthesis otherwise merges
equal registers back into one of high fan-out.

The coefficient registers take the rounded accumulators in every clock, with
no enable. The accumulators change only in a write or a reset, so
``coef_o`` changes only with ``coef_load_o`` or at a reset.

The gradient takes 16·NTAPS·GRAD_LANES real multipliers (960 in the test
build, 2,304 in the small build and 3,840 in the large build), the step size
four per real accumulator, the CMA and RDE error 8·GRAD_LANES and the DD error
16·GRAD_LANES, with one phasor table per used lane. The guard adds 16
products of 7 × 7 bits, three of at most 16 × 16 bits and two of the threshold.
The offset estimate takes 56 real multipliers of 10 × 10 bits and one CORDIC
of 14 stages, and the shifted seed one phasor table per odd distance and
products by constants.

Reset
-----

``rst_ni`` and ``srst_i`` have the same effect. The accumulators return to the
centre spike, ``coef_o`` to the reset bank without a load, the block
positions to 0, the stream choice to the equalizer stream and
``error_power`` to 0, guard requests and judgements to none, settling to
ended, the offset sum
to zero and the shifted seed to the half-band seed, and the
registered commands clear, so a command held high through a reset rises again
after it. Blocks, updates and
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
   * - ``cfg_i``
     - ``adapt_cfg_t``
     - in
     - Settings.
   * - ``cmd_i``
     - ``acq_cmd_t``
     - in
     - Mode, freeze, reseed, shifted seed, offset estimate and row swap from
       acquisition control.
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
``coef_o``, ``error_power``, ``bank_swap`` and ``singular_event``. The stimulus is random on a
fixed seed: runs of valid beats separated by gaps of 1 to 80 clocks, input
samples with full-scale outliers, output and CPR symbols near QPSK or 16-QAM
points with outliers up to full scale, random decisions, carrier phasors,
quadrants and NCO phases, changes of mode, modulation, radii, both step sizes and
leakage, freeze, reseed pulses and held reseeds, offset estimates of 200 to
12,000 clocks with restarts and a shifted seed after each, stray and held
shifted-seed commands, row swaps, bypass windows,
guard thresholds from 0 to 65,535 with the guard turned on and off, reseeds
and shifted seeds presented in the clock after a guard re-seed, and
software resets in mid-traffic. The random banks are often singular, so the
guard re-seeds hundreds of times a run. At every ``singular_event`` the
testbench also checks, apart from the model, that a block's last beat was on
``eq_out_meta_i`` P clocks earlier or on ``cpr_meta_i`` P\ :sub:`DD` clocks
earlier, and that the DC determinant of the loaded bank, computed in full
precision, equals the X row's DC energy. The second check is skipped for a
bank whose negated X parts include −512 or 511. Most offset estimates run over
a tone A·exp(j·π·\ *f*·\ *n*) on both inputs, with *f* from −0.45 to 0.45
and amplitudes up to full scale, so that some sums are halved. After such an
estimate, restarted at its start and not disturbed by a reseed, bypass or
software reset, the testbench also checks the loaded bank against the half-band
coefficients times exp(j·π·\ *f*·(*n* − *c*)) computed in floating point,
within 1.5 in each part, in the orientation that the tone's fourth moments
give turned by the command. A quiet tone (amplitude up to 350) carries two
sources at *f*, the second with a phase drawn anew for every beat, mixed by a
unitary matrix that leaves the first row of one orientation, each in turn,
within 0.5 rad of one source. A first row with the split *p* of the two
sources has the normalized fourth moment 1 + 2·\ *p*·(1 − *p*), found in
floating point from the matrix. Every orientation within 0.1 of the smallest
is accepted. A loud tone (one source, amplitudes 490 to 505) has rows of
constant modulus that tie, and any orientation is accepted there. A run must
see each of the three orientations chosen by a quiet tone and each written.
The equalizer stream follows the input by
9 clocks and the CPR stream by 92 (99 and 107 in the small and large
builds), one clock less than the 93, 100 and 108 of the top level (see
`Gradient`_). Runs with the equalizer stream 1 to 123 clocks behind and the
CPR stream 20 to 121 clocks behind, which include the top level's distances,
pass as well, and one clock more trips the delay-line assertion, as intended.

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
205 (0.05). The guard is on with a threshold of 1,024 throughout and must not
fire up to block 647. From block 648 the X input is fed to both inputs and the
leak shift is 4 for 160 blocks, so the rows decay onto one polarization. The
guard must fire in that time, every event must follow a block's last beat by
P clocks, and the loaded bank's DC determinant must equal the X row's DC
energy and be positive. From block 808 the dual-polarization input returns
with no leakage, and over the last 40 of 240 blocks both outputs must again
reach 15 dB on different polarizations.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Last result
   * - ``test-eq-adapt``, 200,000 clocks, seed 1
     - test
     - pass, 11,508 blocks (3,542 DD), 4,888 loads, 3,950 banks judged,
       329 guard re-seeds, 204 determinants checked and 125 skipped at a
       clamp, 1,289 blocks dropped after a rewrite, 77 guard events withheld
       for a seed, 88 shifted seeds, 14 of them checked against a tone
       (written diagonal, real and complex 7, 4 and 3 times, chosen by a
       quiet tone 2, 3 and 5 times, 7 near a tie), 1 halving of the offset
       sum and 10 of the fourth-moment sums, no mismatch
   * - ``test-eq-adapt-small``, 100,000 clocks, CPR stream 99 clocks behind
     - small
     - pass, 23,712 blocks (9,419 DD), 8,379 loads, 6,944 banks judged,
       164 guard re-seeds, 83 determinants checked and 81 skipped at a
       clamp, 2,725 blocks dropped after a rewrite, 29 guard events withheld
       for a seed, 36 shifted seeds, 9 of them checked against a tone (written
       diagonal, real and complex 1, 4 and 4 times, chosen by a quiet tone 3,
       2 and 2 times, 3 near a tie), 4 halvings of the offset sum and 7 of
       the fourth-moment sums, no mismatch
   * - ``test-eq-adapt``, 50,000 clocks, CPR stream 106 clocks behind
     - large
     - pass before the separate DD step size, 47,782 blocks (16,381 DD),
       24,473 loads, 291 guard re-seeds, 135 determinants checked and 156
       skipped at a clamp, no mismatch. With the chosen orientation it is
       bit exact with sixteen lanes in the sums (48,098 blocks, 26,691
       loads, 25 halvings of the fourth-moment sums, no mismatch) but fails
       its check of the stimulus, because 50,000 clocks hold only two tone
       checks (the real orientation chosen twice, written once real and once
       complex) and no halving of the offset sum. It was not run with the
       rows compared at equal power.
   * - ``test-eq-loop``
     - test
     - pass, 21.3 and 21.5 dB over blocks 300 to 339 (5.6 and 4.6 dB with
       the reset bank), 15 dB first reached over blocks 30 to 39 and again
       over blocks 130 to 139 after the software reset, 21.4 and 21.8 dB
       after the row swap, z at 21.3 and 21.6 dB with ``error_power`` 29 at
       the end of DD. No guard event up to block 647, events at blocks 698,
       737 and 785 with X on both inputs and none after, each on a block end
       with the DC determinant equal to the X row's DC energy (25,166, 21,810
       and 23,130). 23.1 and 23.0 dB on different polarizations over blocks
       1,008 to 1,047. 16,728 beats and 1,029 swaps without a mismatch

The loop test runs on the test build only. The DD check relies on the
harness stand-in, not on the real frequency-offset unit and carrier recovery.

Assertions
----------

The unit checks that input tags are lane-aligned, that every read of the delay
line finds its beat written and not yet overwritten, that the first valid beat
of each stream after an invalid one restarts, that the CPR stream's tags step
by ``LANES``, that no beat enters the gradient while the history is rebuilt
after a switch, that a finished gradient comes with a block's last beat, that
a rewrite starts the settling count and drops the blocks in flight, that a
beat reaching a port while the unit settles is frozen, that no block update
follows a rewrite in the next clock, that the decoded rewrite agrees with
the write that the update part selects, that a seed that follows a guard
re-seed withholds its event, that
every load follows an accumulator write, that the guard's copy of the
coefficients equals ``coef_o``, that a guard re-seed replaces a block
update and is loaded, that bypass drops a guard request, that a flush clears
the guard's judgements, that \|D\|\ :sup:`2` never exceeds
E\ :sub:`x`·E\ :sub:`y`, that a restart without a beat leaves the offset sum at
zero, and that the valid, command and load bits are never unknown.
