Carrier phase recovery
======================

The carrier phase recovery (``mkb_cpr``) removes the residual carrier phase
of both polarizations with the forgetting-factor decision-aided maximum
likelihood estimator of Eq. 2 of the forgetting-factor paper (*Study on the
Performance of Decision-Aided Maximum Likelihood Phase Estimation with a
Forgetting Factor*, section 2). For every symbol *k* it forms

.. math::

   V(k) = \sum_{l=k-L}^{k-1} \alpha^{k-l}\, r(l)\, \tilde m^*(l)

over the tentative decisions m̃, normalizes V(k) to a unit phasor V̂(k), and
decides the symbol from z(k) = r(k)·V̂*(k). The window ends at k − 1, so the
decision delay d of the extended Eq. 3 is zero.

A beat passes two passes. The tentative pass forms a feed-forward reference
from the fourth power of the ring symbols over a centred 16-symbol window and
slices the input derotated by it. The second pass forms the terms
t(l) = r(l)·m̃*(l), subtracts the term that leaves the window, runs an
α-weighted parallel prefix scan across the beat, joins it with the state
carried from the previous beat and normalizes every V(k). The state recursion
from beat to beat is look-ahead transformed by M = 2, so its multiply and its
add each get a cycle of their own.

The unit is a fixed-latency pipeline of ``LATENCY`` cycles. It takes a beat
on every clock and never stalls.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 8 48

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
     - Software datapath reset. It clears the same state as ``rst_ni`` and
       empties the pipeline.
   * - ``meta_i``
     - ``meta_t``
     - in
     - Beat metadata. ``valid`` marks a beat and ``restart`` the first beat
       after a discontinuity.
   * - ``sym_i``
     - ``sym_beat_t``
     - in
     - Input symbols after the frequency-offset removal, 1.0 = 256.
   * - ``quadrant_i``
     - ``quadrant_t [2]``
     - in
     - Quadrant Q per polarization from the slip unit. It is sampled with
       the beat at the input.
   * - ``sf_start_i``
     - ``logic [LANES]``
     - in
     - Superframe-start lane mask of the input beat, from the frame unit.
   * - ``framed_i``
     - logic
     - in
     - ``sf_start_i`` is valid (the frame unit is locked).
   * - ``cfg_i``
     - ``cpr_cfg_t``
     - in
     - Settings, see below.
   * - ``joint_allowed_i``
     - logic
     - in
     - Joint mode is allowed by acquisition control. It is sampled with the
       beat at the input.
   * - ``meta_o``
     - ``meta_t``
     - out
     - ``meta_i`` delayed by ``LATENCY`` cycles, every cycle, with
       ``quadrant`` replaced by the Q applied to the beat.
   * - ``z_o``
     - ``sym_beat_t``
     - out
     - Phase-corrected symbols z(k) = r(k)·V̂*(k), 1.0 = 256.
   * - ``decision_o``
     - ``decision_beat_t``
     - out
     - Final decisions m̂(k) as Gray bits.
   * - ``tentative_o``
     - ``decision_beat_t``
     - out
     - Tentative decisions m̃(k) as Gray bits.
   * - ``phasor_o``
     - ``phasor_beat_t``
     - out
     - The phasor V̂(k) that corrected symbol *k*, 1.0 = 1024. In joint mode
       Y carries V̂_J(k)·ê*.
   * - ``status_o``
     - ``cpr_status_t``
     - out
     - Status, see below.

The data outputs of a beat whose ``meta_o.valid`` is low are zero.

Settings and status
-------------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Field
     - Width
     - Meaning
   * - ``cfg_i.alpha``
     - 16
     - Forgetting factor α, unsigned Q1.15. 0x8000 is exactly 1.0. Values
       above 0x8000 are used as 0x8000 and values below 0x2000 as 0x2000.
   * - ``cfg_i.window``
     - 6
     - Window length L. Values below 1 are used as 1 and values above 32
       as 32.
   * - ``cfg_i.joint``
     - 1
     - Joint carrier recovery of both polarizations. It is in force while
       ``joint_allowed_i`` is high.
   * - ``cfg_i.magnitude_floor``
     - 16
     - Below this \|V\|², in units of 2\ :sup:`14` of the V scale, the previous
       phasor is held.
   * - ``cfg_i.relative_leak_shift``
     - 4
     - Leak of the relative-phase average, 2\ :sup:`−s`.
   * - ``status_o.pending``
     - 1
     - A new α, L or joint setting waits for its table or its switch point.
       It is registered once, from the recompute state and ``cfg_i`` as they
       stand before the clock edge.
   * - ``status_o.joint_active``
     - 1
     - The applied joint setting and ``joint_allowed_i``, registered once.
   * - ``status_o.floor_hold``
     - 1
     - A lane of the valid output beat held its phasor.

α, L and ``joint`` take effect only through the double-buffered α-power table
(see `Forgetting factor and window`_). ``magnitude_floor`` acts at once.
``relative_leak_shift`` passes one register, so the average uses a new value
from the clock after it is applied.

Notation
--------

Values are two's complement unless said otherwise. *x* >>> *n* is an
arithmetic shift right, which rounds toward minus infinity.
rnd\ :sub:`n`\ (*x*) is (*x* + 2\ :sup:`n−1`) >>> *n*, rounding half up.
sat\ :sub:`w`\ (*x*) clamps *x* to the range of a signed *w*-bit value. A
complex product *a*·*b** is (a.re·b.re + a.im·b.im, a.im·b.re − a.re·b.im)
and *a*·*b* is (a.re·b.re − a.im·b.im, a.re·b.im + a.im·b.re), each sum
formed exactly before its rounding. Lane 0 of a beat is the oldest symbol.
*N* is ``LANES``.

Input rotation and restart
--------------------------

The input beat is rotated by j\ :sup:`−Q` per polarization, Q taken from
``quadrant_i`` in the cycle the beat is at the input. For r = (a, b) the
result is (a, b), (b, −a), (−a, −b) and (−b, a) for Q = 0, 1, 2 and 3. A
negation saturates, so −(−2048) is 2047. The rotated symbol is r(k) in every
formula below, and Q is written into ``meta_o.quadrant``.

A valid beat is a *restart beat* when ``meta_i.restart`` is set or when the
input beat of the previous cycle was not valid (the first beat after a gap,
a reset or a software reset). A restart beat clears every cross-beat state
for itself and all later beats: the tentative look-ahead window, the unwrap
counts, the term history, the carried state V, the held phasors and the
relative-phase average. The α-power table, the applied α, L and joint
setting and the recompute are not touched by a restart.

Tentative pass
--------------

Fourth power
~~~~~~~~~~~~

For every symbol r = (a, b):

* p = a² + b² (unsigned).
* The symbol is a *ring symbol* in QPSK always. In 16-QAM it is a ring
  symbol when p < 34,340 (inner ring, \|r\| = √2·d) or p > 98,304 (outer ring,
  \|r\| = 3√2·d), with 1.0·1.0 = 65,536. The inner limit is the square of the
  amplitude halfway between the inner and middle rings. The outer limit
  (\|r\| = 1.22) sits above the halfway amplitude (1.17) because a middle-ring
  symbol taken for an outer one turns the fourth-power sum by 106 degrees,
  while a lost outer symbol only weakens it. With the halfway limit the unit
  testbench saw quarter-turn slips of the tentative reference at 20 dB.
* q = sat\ :sub:`16`\ (rnd\ :sub:`8`\ (a² − b²), rnd\ :sub:`8`\ (2ab)).
* f = (sat\ :sub:`20`\ (rnd\ :sub:`6`\ (q.re² − q.im²)),
  sat\ :sub:`20`\ (rnd\ :sub:`6`\ (2·q.re·q.im))) for a ring symbol of a
  valid beat, and 0 otherwise.

Window sums
~~~~~~~~~~~

A beat has N/4 sub-blocks of four symbols. Sub-block *s* covers lanes 4s to
4s + 3, and its window sum is S(s) = Σ f(l) over the 16 symbols from lane
4s − 6 to lane 4s + 9, lanes outside the beat being taken from the
neighbouring beats (negative lanes from earlier beats, lanes ≥ N from later
beats). A symbol of another beat is left out (counts as 0) when a restart
beat lies between it and the sub-block's beat: an earlier beat's symbol when
the sub-block's beat or a beat after the earlier one up to it is a restart
beat, and a later beat's symbol when that later beat or a beat before it
after the sub-block's beat is a restart beat. The sums are exact (24 bits).
To see the later symbols the beat waits ⌈6/N⌉ cycles (2 at 4 lanes, 1 at 16
and 64 lanes).

Joint combination
~~~~~~~~~~~~~~~~~

In joint mode the X channel uses

  S_J(s) = sat\ :sub:`24`\ (S_X(s) + rnd\ :sub:`10`\ (S_Y(s)·ê⁴))

per component, where ê⁴ is the phasor table entry at phase (4·ψ) mod 4096,
ψ being the 12-bit relative phase of the beat (see `Joint mode`_). The Y
channel always uses S_Y. Per-polarization mode uses S_X and S_Y.

Angle and unwrap
~~~~~~~~~~~~~~~~

Each channel's sum goes through the vectoring CORDIC (``mkb_cordic``,
``IN_W`` = 24, ``ANGLE_W`` = 16), which gives a = angle(S) in units of
2\ :sup:`−16` turn. The fourth power of every ring point is negative real,
so the reference angle is θ = ((a + 2\ :sup:`15`) mod 2\ :sup:`16`) >> 2, an
unsigned 14-bit value in units of 2\ :sup:`−16` turn (a quarter turn is
2\ :sup:`14`).

A sub-block is *empty* in a channel when both components of the sum that the
CORDIC receives are 0: the exact S_X(s) or S_Y(s), or S_J(s) after its
rounding and saturation. In 16-QAM this happens when the window holds no ring
symbol. The angle of an empty sub-block is not used, and its θ(s) is θ(s − 1)
of the same channel, the θ that the previous sub-block took (itself held when
that one was empty). Sub-block 0 of a beat takes θ(s − 1) from the last
sub-block of the previous beat. At a restart beat θ(s − 1) of sub-block 0 is
0, so the empty sub-blocks of a channel ahead of its first non-empty one after
a restart have θ = 0.

Consecutive sub-blocks s − 1 and s of a channel give the step

* +1 when θ(s) − θ(s − 1) < −2\ :sup:`13`,
* −1 when θ(s) − θ(s − 1) > 2\ :sup:`13`,
* 0 otherwise.

The step is also 0 for the channel's first non-empty sub-block at or after
sub-block 0 of a restart beat, which can lie in a later beat. An empty
sub-block has step 0, since its θ equals θ(s − 1).

The quarter-turn count is c(s) = (C + Σ steps of sub-blocks 0 to s)
mod 4, where C is the count carried in from the previous beat, and C then
becomes c of the last sub-block. C is 0 at a restart beat (before its steps
are added). Each channel has its own count and θ. In joint mode the X
channel's count and θ are the joint ones, from S_J, and both run on without
a jump when the mode changes, so an empty S_J holds the θ of the previous
sub-block whether that one was joint or not.

The reference phase of sub-block *s* is φ = c·2\ :sup:`14` + θ (16 bits) and
its 12-bit phase is φ\ :sub:`12` = ((φ + 8) >> 4) mod 4096. In joint mode
the Y channel uses (φ\ :sub:`12,X` − ψ − 1024·T) mod 4096 instead of its
own, T being the quarter-turn count of `Joint mode`_. The
phasor ``P`` of sub-block *s* is the phasor table entry (``mkb_phasor_rom``)
at φ\ :sub:`12`.

Tentative decision
~~~~~~~~~~~~~~~~~~

Each symbol of the sub-block is derotated, y = (rnd\ :sub:`10`\ (r·P*).re,
rnd\ :sub:`10`\ (r·P*).im), without saturation, and sliced (see `Slicer`_).
The tentative decision m̃ is output on ``tentative_o``.

Slicer
~~~~~~

A component *x* gives neg = (x < 0) and \|x\| = −x or x. In QPSK the point is
(±181, ±181) with the signs of the components, and the decision bits are
``i_neg``, ``q_neg`` with the outer bits 0. In 16-QAM each component is
outer when \|x\| ≥ 162, and its value is ±243 (outer) or ±81 (inner).

Terms and window exit
---------------------

The term of symbol *l* is formed exactly and rounded once:

  t(l) = (rnd\ :sub:`6`\ (r(l)·m̃*(l)).re, rnd\ :sub:`6`\ (r(l)·m̃*(l)).im)

with m̃ at its constellation values. t is 16 bits per component (1.0·1.0 is
1,024). A term history holds the terms of the last 32 symbols of each
polarization in flops (2,048 bits in all).

A *window restart* happens at lane 0 of a restart beat and at the switch
lane of a table switch (see `Forgetting factor and window`_). Let n(l) be the
number of symbols from the latest window restart at or before symbol *l* to
*l* (0 at the restart symbol itself), which saturates at 63. The leaving term
is t(l − L) when n(l) ≥ L and 0 otherwise, L being the window of the table
that symbol *l* uses.

The scan input is

  x(l) = rnd\ :sub:`13`\ (A\ :sub:`1`·t(l) − A\ :sub:`L+1`·t(l − L))

per component, with A\ :sub:`n` from the table (A\ :sub:`1` = α). Values from
here on carry F = 2 fraction bits below the term scale, so x, y, P and V are
signed 24-bit numbers in units of 2\ :sup:`−2` of a term LSB. At
α = 1 (A\ :sub:`n` = 2\ :sup:`15`) every product is exact and x(l) = 4·(t(l)
− t(l − L)).

Scan
----

The scan forms, per lane *j* of a beat, the inclusive weighted prefix

  y(j) = Σ α^(j−i)·x(i), over lanes i ≤ j of the current segment.

A *segment* starts at each window restart lane. It is computed as a
segmented Brent-Kung prefix over the N lanes with these combines. A combine
at distance d = 2\ :sup:`s` joins a right node (y\ :sub:`R`, f\ :sub:`R`) with
the left node (y\ :sub:`L`, f\ :sub:`L`) that ends d lanes earlier:

  y = y\ :sub:`R` when f\ :sub:`R` is set, else
  y\ :sub:`R` + rnd\ :sub:`15`\ (A\ :sub:`d`·y\ :sub:`L`), and f = f\ :sub:`L`
  or f\ :sub:`R`.

f is the segment flag, set at the window restart lanes. The combines are, for
s = 0 to log₂N − 1, every lane j with (j + 1) mod 2\ :sup:`s+1` = 0 combined
with lane j − 2\ :sup:`s` (up-sweep), then for s = log₂N − 2 down to 0 every
lane j with (j + 1) mod 2\ :sup:`s+1` = 2\ :sup:`s` and j > 2\ :sup:`s`
combined with lane j − 2\ :sup:`s` (down-sweep). Combines of one level use
the values of the level before. A\ :sub:`d` comes from the table of lane j.

Carried state and join
----------------------

V\ :sub:`b` is the carried state at the start of beat *b*, the window sum for
its lane 0 before any window restart in the beat. F\ :sub:`b` is set when
beat *b* has a window restart lane. The per-symbol estimate of lane *j* of
beat *b* is

  V(j) = [f(j) ? 0 : y(j − 1)] + [any restart lane ≤ j ? 0 :
  rnd\ :sub:`15`\ (A\ :sub:`j`·V\ :sub:`b`)]

with y(−1) = 0 and A\ :sub:`0` = 2\ :sup:`15`. The state recursion is
look-ahead transformed by M = 2:

  V\ :sub:`b+1` = y(N − 1) + [F\ :sub:`b` ? 0 : rnd\ :sub:`15`\ (A\ :sub:`N`·
  y\ :sub:`b−1`\ (N − 1))] + [F\ :sub:`b` or F\ :sub:`b−1` ? 0 :
  rnd\ :sub:`15`\ (A\ :sub:`2N`·V\ :sub:`b−1`)]

where y\ :sub:`b−1`\ (N − 1) is the last scan value of the previous beat and
the three parts are added exactly. The first two parts do not depend on the
state and are formed ahead of the loop, so the loop holds one multiply and
one add in separate cycles. A\ :sub:`N` and A\ :sub:`2N` come from the table
of lane 0 of beat *b*. The recursion steps on every cycle, invalid beats
included. Every valid beat after an invalid one is a restart beat, so the
pairing of beat *b* with beat *b* − 2 never carries anything across a gap.

Relation to Eq. 2
~~~~~~~~~~~~~~~~~

At α = 1 every product is exact, and V(k) is exactly 4·Σ t(l) over
l = max(k − L, w) to k − 1, w being the latest window restart at or before
*k*. For α < 1 the table entries and the rounded products make V(k) differ
from 4·Σ α^(k−l)·t(l) by a small amount, bounded in `Accuracy`_. Nothing in
the window outside [max(k − L, w), k − 1] enters V(k) except through these
rounding residues.

Normalization and floor hold
----------------------------

Each V = (re, im) is normalized as follows.

1. m = \|re\| OR \|im\| (bitwise, unsigned 24 bits). *e* is the index of the
   highest set bit of m (0 when m = 0).
2. V\ :sub:`n` = V >>> (e − 14) when e ≥ 14, else V << (14 − e), per
   component (16 bits).
3. n² = V\ :sub:`n`.re² + V\ :sub:`n`.im², an unsigned 32-bit value in
   [2\ :sup:`28`, 2\ :sup:`31`] when V ≠ 0.
4. (g, k) = rsqrt(n²) by ``mkb_rsqrt`` with ``IN_W`` = 32, ``OUT_W`` = 16
   (see `Reciprocal square root`_).
5. V̂ = (rnd\ :sub:`20−k`\ (V\ :sub:`n`.re·g), rnd\ :sub:`20−k`\ (V\ :sub:`n`.im·g)).

The lane *holds* when V = 0 or when re² + im² < ``magnitude_floor``·2\ :sup:`14`
(exact). A held lane takes the output phasor of the previous symbol of the
same chain, and lane 0 takes the last output phasor of the previous valid
beat. After a restart beat lane 0 takes (1024, 0) instead. A table switch
does not reset the held phasor, so the symbols at a window restart keep the
phasor of the symbol before.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``mkb_rsqrt`` takes an unsigned x ≠ 0 of ``IN_W`` bits (even) and returns a
mantissa g of ``OUT_W`` = 16 bits and a shift k such that
1/√x ≈ g·2\ :sup:`k − IN_W/2 − 14`.

1. k = ⌊z/2⌋, z being the number of leading zeros of x, and
   x\ :sub:`m` = x << 2k.
2. U = x\ :sub:`m` >> (IN_W − 16) (16 bits) and i = x\ :sub:`m` >> (IN_W − 6)
   (6 bits, 16 to 63).
3. The seed is y₀ = (isqrt(⌊2\ :sup:`37` / (2i + 1)⌋) + 1) >> 1, isqrt being
   the integer square root rounded down, which is round(2\ :sup:`14`/√((i + ½)/64)).
4. q = rnd\ :sub:`15`\ (y₀²), p = U·q, h = rnd\ :sub:`14`\ (3·2\ :sup:`29` − p).
5. g = min(rnd\ :sub:`16`\ (y₀·h), 2\ :sup:`16` − 1), and 0 when the
   product is negative.

For x = 0 the outputs are g = 0 and k = ``IN_W``/2, and the CPR never uses
them. The relative error of g is below 2\ :sup:`−11`.

Joint mode
----------

Joint mode is in force for a lane when the applied joint setting of the
lane's table is set and ``joint_allowed_i`` was high when the beat entered.
The tentative pass uses the mode of lane 4s for sub-block *s*.

Each polarization keeps its own terms and window sums V_X and V_Y in both
modes. The relative phase between them has two parts: ψ, the angle of an
average A that is updated from V_X and V_Y at every beat, and a quarter-turn
count T that the tentative pass takes from the two polarizations' own
references. ψ is tracked as follows:

1. At every valid beat, p_X and p_Y are V_X and V_Y of lane 0 normalized as
   above. When neither would hold, c = (rnd\ :sub:`10`\ ((p_X·p_Y*).re),
   rnd\ :sub:`10`\ ((p_X·p_Y*).im)) (13 bits per component).
2. The fold k is the quarter turn of c against a = A >>> 12, A being the
   average as it stood after the beat that entered three cycles earlier.
   With d = c·a* formed exactly, k is 0 when d.re + d.im ≥ 0 and
   d.re − d.im ≥ 0, 1 when only d.re − d.im is negative, 2 when both are
   negative and 3 when only d.re + d.im is negative. k is 0 when the beat
   that entered one or two cycles earlier is a restart beat.
3. A (30 bits per component) is updated to A − (A >>> s) + ((c' << 16) >>> s),
   s being ``relative_leak_shift`` and c' = c·j\ :sup:`−k`, which is (a, b),
   (b, −a), (−a, −b) and (−b, a) for c = (a, b) and k = 0, 1, 2 and 3.
4. A restart beat clears A to 0 in the cycle in which it would update it, so
   a restart beat leaves A at 0.
5. ψ is angle(A >>> 12) from ``mkb_cordic`` (``IN_W`` = 18, ``ANGLE_W`` =
   16) rounded to 12 bits, ((angle + 8) >> 4) mod 4096. When A >>> 12 is 0
   in both components, its angle is not used and the register keeps the ψ
   it holds.

A beat takes the ψ held in the register when it enters, and keeps it for all
its uses. The register is 0 after either reset and can take its first angle
19 cycles later, when the angle pipeline has filled, so beats entering in the
first 19 cycles after a reset use ψ = 0 (see `Reset`_). Whether A >>> 12 is 0
is judged on the same value of A whose angle the register would take.

T is formed in the tentative pass, sub-block by sub-block, from the reference
phases φ\ :sub:`12,X` and φ\ :sub:`12,Y` of the two channels:

1. A sub-block that is not in joint mode sets
   T = ((φ\ :sub:`12,X` − φ\ :sub:`12,Y` − ψ + 512) mod 4096) >> 10.
2. A joint sub-block keeps the T left by the sub-block before it, which for
   sub-block 0 is the T of the last sub-block of the previous valid beat.
3. T is 0 ahead of sub-block 0 of a restart beat, and after either reset.

The T of a beat's joint lanes is the T of its sub-block 0 when that
sub-block is joint, and the T left by its last sub-block otherwise. ê is the
phasor table entry at (ψ + 1024·T) mod 4096 with that T, and for a joint
lane

  V_J = (V_X.re + rnd\ :sub:`10`\ (V_Y·ê).re, V_X.im + rnd\ :sub:`10`\ (V_Y·ê).im)

is normalized and held in the X chain instead of V_X. X is corrected with the
held V̂_J, and Y with rnd\ :sub:`10`\ (V̂_J·ê*) per component, which is never
held and becomes the Y chain's held phasor for the next lane.

The quarter turn of the relative phase is taken only where V_Y does not
depend on it. Outside joint mode each polarization is decided with its own
reference, so T follows a quarter-turn slip of either reference at the next
sub-block, and Y's joint reference starts in the quadrant of its own
reference whenever joint mode comes on. A takes c turned to within 45
degrees of itself and never changes its quadrant, in either mode. In joint
mode Y is decided with X's reference less ψ and T, so c would confirm a
wrong quadrant as readily as the right one, and T is held there. A slip of
the joint count turns V_X and V_Y together, and a change of Q turns a
polarization's input and its decisions together, so neither changes c. A
table switch restarts the windows but leaves A and T alone. The fold is
taken against A and not against fixed axes, so it acts alike at every
relative phase. Without it A follows a quarter-turn step of c over about
2\ :sup:`s` beats, and joint mode entered within that time can hold ψ near
45 degrees from both quadrants, where the decisions of Y confirm it. Taking
the quadrant from A would be too late as well, because a beat takes ψ E
cycles after the update (see `Latency`_), which spans 356 to 6,656 symbols.

Final decision
--------------

z = (sat\ :sub:`12`\ (rnd\ :sub:`10`\ (r·V̂*).re), sat\ :sub:`12`\ (rnd\ :sub:`10`\ (r·V̂*).im))
and m̂ = slice(z) with the slicer above.

Forgetting factor and window
----------------------------

The table of a bank holds A\ :sub:`1` to A\ :sub:`N`, A\ :sub:`L+1` and
A\ :sub:`2N`, unsigned 16-bit values, together with the α, L and joint
setting it was made for. It is computed serially with one multiplier:

  A\ :sub:`1` = α, A\ :sub:`n` = (A\ :sub:`n−1`·α + 2\ :sup:`14`) >> 15 for
  n = 2 to max(2N, L + 1),

two cycles per step. At α = 0x8000 every entry is exactly 0x8000.

There are two banks, the applied one and the idle one. When the clamped
``cfg_i`` α, L or joint differs from the applied bank's, a recompute into the
idle bank starts. A new difference during the recompute, or after it and
before the switch, starts it again with the new values. A setting that
returns to the applied bank's during a recompute also starts it again, with
those values, and the banks switch when it has finished. A setting that
returns to the applied bank's after the recompute has finished and before
the switch ends it without a switch. ``status_o.pending`` is set from the
difference until the switch, or until such an end. The recompute waits, after a
switch, until no beat that used the old bank is still in the pipeline.

When the recompute has finished, the banks switch at the first valid input
beat, with the clamped ``cfg_i`` still equal to the settings of the
finished table, that has

* with ``framed_i`` high, a superframe start (the lowest set lane of
  ``sf_start_i``), or
* with ``framed_i`` low, a 64-symbol block boundary counted from the latest
  restart beat (lane 0 of a beat whose symbol count since the restart is a
  multiple of 64).

A change of ``cfg_i`` that arrives in the cycle of such a beat therefore
prevents the switch. It starts the recompute again with the new values, or
ends it when they equal the applied bank's, and the beat keeps the applied
bank.

The switch lane *j* is a window restart: symbols before it use the old bank,
symbols from it on the new bank, the new L and the new joint setting, the
term history and the carried state are left out for them, and the scan
starts a new segment there. The tentative pass, the quarter-turn counts and
the held phasors are not affected.

After reset and after a software reset the applied bank holds α = 1,
L = 32, per-polarization mode, and a recompute starts at once when the
settings differ.

Latency
-------

The unit is a pipeline of ``LATENCY`` cycles from the input ports to the
output ports (``mkb_cpr.LATENCY``). The stages below count cycles after the
input register, which holds a beat one cycle after it is at the ports. Every
step runs on every cycle, whether the beat is valid or not.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step (stage where it starts)
     - 4 lanes
     - 16 lanes
     - 64 lanes
   * - Fourth power (0), 4 cycles
     - 0
     - 0
     - 0
   * - Window sums, after the look-ahead wait of ⌈6/N⌉ beats, 3 cycles
     - 6
     - 5
     - 5
   * - Joint combination, 2 cycles
     - 9
     - 8
     - 8
   * - CORDIC, 17 cycles
     - 11
     - 10
     - 10
   * - Unwrap and reference phase, 3 cycles
     - 28
     - 27
     - 27
   * - Phasor table, 2 cycles
     - 31
     - 30
     - 30
   * - Tentative derotation and slicer, 3 cycles
     - 33
     - 32
     - 32
   * - Terms, history and scan input, 5 cycles
     - 36
     - 35
     - 35
   * - Scan, 2 cycles per level (2·log₂N − 1 levels)
     - 41
     - 40
     - 40
   * - Carried state and join, 4 cycles
     - 47
     - 54
     - 62
   * - Joint sum V_J, 3 cycles (V(k) taps at its end)
     - 51
     - 58
     - 66
   * - Normalization, 14 cycles
     - 54
     - 61
     - 69
   * - Hold of X, 1 cycle
     - 68
     - 75
     - 83
   * - Y in joint lanes, 2 cycles
     - 69
     - 76
     - 84
   * - Hold of Y, 1 cycle
     - 71
     - 78
     - 86
   * - Final correction and slicer, 3 cycles
     - 72
     - 79
     - 87
   * - Zeroing of invalid beats, 1 cycle
     - 75
     - 82
     - 90
   * - Output register
     - 76
     - 83
     - 91
   * - ``LATENCY`` (cycles, ports to ports)
     - 77
     - 84
     - 92

The relative phase ψ that a beat takes at the input in cycle *t* is computed
from the average A as it stood after the update by the beat that was at the
input in cycle *t* − E, with E = 89, 96 and 104 cycles for 4, 16 and 64
lanes. When that cycle held no update (an invalid beat, or a held phasor)
the average is the one left by the last update before it.

Every output port is driven by a register with no logic behind it. The
outputs of an invalid beat are zeroed ahead of these registers, and
``status_o`` is registered as well, so ``floor_hold`` belongs to the beat on
the outputs. At the large build, with its six parts as black boxes, the unit
meets 575 MHz by 4 ps by the synthesis layout estimate, and its latest
output leaves 131 ps after the clock edge, within the 174 ps that the top
run gives a box output (``make LARGE_RULES=1
build/synth/mkb_cpr-large-boxed/figures.json SYNTH_BUILD=large``, which runs
each part first). The parts meet it by 5 to 24 ps. ``mkb_cpr_phasor`` is
synthesized with its 128 normalizations as black boxes of its own run,
because whole it holds so many registers that the clock tree of the
estimate leaves its outputs 7 ps late (see the implementation chapter).

Reset
-----

``srst_i`` clears the glue of ``mkb_cpr`` in the clock in which it is high:
the input stage, the α-power table, the beat control and flag delays, the
output registers and the status. Each of the six clocked parts
(``mkb_cpr_tentative``, ``mkb_cpr_terms``, ``mkb_cpr_scan``,
``mkb_cpr_recursion``, ``mkb_cpr_relative`` and ``mkb_cpr_phasor``) takes the
clear one clock later, from a register of its own. These registers are set
while ``rst_ni`` is low, so the parts also leave the hardware reset one clock
after the glue. The output register of the held flag of ``mkb_cpr_phasor``
has no asynchronous reset, because such a register leaves too late for the
output budget of that part, and the clear zeroes it at the first clock edge
of a reset. Beats in flight are dropped by the glue, and the outputs are
zero and invalid from the clock after ``srst_i``. The first beat at the input
after ``srst_i`` reaches each part after its clear. Because the relative phase
register of ``mkb_cpr_relative`` is not yet cleared in that clock, the input
stage takes ψ as 0 for that beat. Either reset therefore leaves the unit in the
same state, and the input beat of the clock after the reset is the first one
taken.

Internal taps
-------------

``mkb_cpr`` holds these signals for a bind in the testbench. They all belong
to the beat that is at the normalization input (stage 54, 61 or 69), which
leaves the unit ``LATENCY`` − 1 − that stage cycles later.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Signal
     - Type
     - Content
   * - ``v_tap_valid``
     - logic
     - The beat is valid.
   * - ``v_tap_tag``
     - ``tag_t``
     - Symbol tag of lane 0.
   * - ``v_tap_x``, ``v_tap_y``
     - ``vsum_lanes_t``
     - V(k) of X and Y per lane, 24-bit signed components (``vsum_t``,
       ``re`` in the upper half), 4 units per term LSB.
   * - ``v_tap_joint``
     - ``vsum_lanes_t``
     - V_J(k) per lane, computed in every mode.
   * - ``v_tap_joint_lanes``
     - ``logic [LANES]``
     - Lanes in joint mode.
   * - ``v_tap_restart``
     - ``logic [LANES]``
     - Window restart lanes (restart beat lane 0, table switch lane).

Forgetting-factor switch delay
------------------------------

A recompute takes 2·max(2N, 33) − 1 cycles: a change of the settings seen
at the input in cycle *c* lets a beat at the input from cycle
*c* + 2·max(2N, 33) − 1 on switch. After a switch in cycle *s* a new
recompute cannot start before cycle *s* + 1 + G, G being 53, 60 and 68 cycles
for 4, 16 and 64 lanes. With beats on every cycle, the worst-case delay from a
change of the settings to the switch at the CPR input is

.. list-table::
   :header-rows: 1

   * - Build
     - Recompute
     - Guard G
     - Framed (superframe start)
     - Not framed (block boundary)
   * - 4 lanes
     - 65
     - 53
     - 1,157 cycles
     - 133 cycles
   * - 16 lanes
     - 65
     - 60
     - 384 cycles
     - 128 cycles
   * - 64 lanes
     - 255
     - 68
     - 387 cycles
     - 323 cycles

The framed figure waits one superframe (4,160/N beats) less one beat, the
unframed one a 64-symbol block less one beat. Another change before the
switch starts the recompute again. The new setting reaches the output
``LATENCY`` cycles after the switch.

Accuracy
--------

At α = 1 every V(k) is exact, with no tolerance. For α < 1 three effects
make V(k) differ from 4·Σ α^(k−l)·t(l):

* Each rounding to 2 fraction bits adds at most ½ LSB. A V(k) collects at
  most 2·log₂N + 2 roundings per earlier symbol, each weighted by the decay
  of that symbol, so this part is below ½·(2·log₂N + 4)·(1 + 2/(1 − α\ :sup:`2N`)).
* A table entry differs from α\ :sup:`n` by ε\ :sub:`n`. The weight of a term
  after D symbols is a product of at most 2·log₂N + 3 entries plus one
  A\ :sub:`2N` per two beats, so its error is below
  ε·α\ :sup:`−2N`·(2·log₂N + 3 + D/(2N))·α\ :sup:`D`, ε being the largest
  ε\ :sub:`n` used.
* A term that has left the window is cancelled only to the same accuracy, so
  its residue decays with α like any other term.

Both bounds grow as 1/(1 − α) and lose their meaning for α close to 1 (above
about 0.95). The testbench states its tolerance from them.

Multipliers
-----------

Per lane and polarization the unit uses about 40 real multipliers, 5,057 in
all at 64 lanes (``make multipliers``), where each half of a split product
counts as one: 5 for the fourth power, 4 for the tentative derotation, 4
for the scan input, about 4 in the scan, 2 in the join, 10 in the
normalization (2 squares, 4 in the reciprocal square root, 4 to scale), 4 for
the final correction, and in joint mode 8 for V_J and 2 for the Y phasor.
Per beat there are N/2 CORDICs, two normalizations and eight multipliers for
the relative phase, and the one multiplier of the table recompute. Every
multiplier has a register stage of its own, and the product is rounded or
added in the next stage. The widest (17 by 24 bits in the scan and the join)
is a multiplier with a 16-bit unsigned operand.

Three steps use no general multiplier, and each gives exactly the value of
the formulas above:

* The real part of the fourth power, q.re² − q.im², is the single product
  (q.re + q.im)(q.re − q.im). The sum and the difference are registered
  beside q.
* A constellation level of 16-QAM is the sign and 1 or 3 times the inner
  level 81, and in QPSK the sign times 181. Each part of r·m̃* is therefore
  a signed sum of the components, taken once or three times, which is
  registered and then scaled by the constant 81 or 181.
* q = rnd\ :sub:`15`\ (y₀²) of the reciprocal square root is read from a
  second table at the same index as the seed.

The joint sum splits each component *e* of ê at bit 6 into two signed
parts, e = 64·e\ :sub:`h` + e\ :sub:`l`. The lower part e\ :sub:`l` is
bits 5 to 0 of *e* read as a signed number, in [−32, 31], and the upper
part is e\ :sub:`h` = (*e* >>> 6) + bit 5 of *e*, which lies in [−16, 16]
because every table entry lies in [−1024, 1024]. Both parts are formed in
the register stage after the table, so each product of V_Y and ê is formed
as two products of 24 by 6 bits,
V_Y·e = 64·V_Y·e\ :sub:`h` + V_Y·e\ :sub:`l`. The stage after them adds
1024·V_X, the upper products shifted by 6, the lower products and the
rounding constant 512 in one sum of 34 bits, of which V_J takes bits 10 to
33. This equals V_J of `Joint mode`_ exactly. V_Y is registered before the
products, so that no port of the phasor step drives them.

The scaling of the normalization splits g at its byte in the same way,
V\ :sub:`n`·g = 256·V\ :sub:`n`·g\ :sub:`h` + V\ :sub:`n`·g\ :sub:`l`
with both bytes unsigned, so a stage holds four products of 16 by 8 bits.
The stage after them adds the halves and the rounding constant in one sum
before the shift, which gives V̂ exactly. The Newton step of the reciprocal
square root splits p = U·q at the byte of q and y₀·h at the byte of y₀ in
the same way.

An operand that many multipliers share is held in several equal registers,
each of which feeds a group of them. The fourth powers read two copies of
the input register, one for the squares and one for the cross product. The
parts of ê are registered in one copy per lane and component of V_Y for the
joint sum, and V_Y in one copy for the upper and one for the lower products.
The second reading of ê, for Y, is registered in one copy per four lanes,
ê⁴ in one copy per four sub-blocks, and the mantissa g of each
normalization in one copy per component. The output of each hold of the
phasors and the last stage of the wait of X are held in two copies, one for
the products by the same component of the other operand and one for the
others. The terms select
their weights one stage ahead of the multiply, into registers kept in each
polarization. Every part reads its beat control from a register of its own,
one copy per instance, and the delay line towards the next part reads another
copy, so no glue register drives the pins of two parts. The tentative pass
gives T one clock ahead of its decisions, and the glue adds it to the relative
phase of the beat control on the way into those registers. The symbol delays of the
tentative derotation and of the final correction are RAM macros. Each ends
one stage early, and its read data are registered before the products. None
of this changes a result, and only the register of V_Y ahead of the joint sum
adds a cycle, the third of that step in the latency table.

Verification
------------

The unit testbench (``dv/unit/cpr``, C++ with Verilator, make fragment
``cpr.mk``) drives ``mkb_cpr`` with seeded QPSK and 16-QAM symbols, Wiener
phase noise and AWGN, with the quadrant Q changed at random beats in part of
the runs, and reads the V(k) taps through a wrapper. It checks:

* every V(k) of both polarizations against 4·Σ α^(k−l)·t(l) computed in
  double precision from the rotated inputs it sent and the tentative
  decisions it observed, over the window and restart points that it predicts
  itself from the rules above;
* the window restart lanes and joint lanes of the taps, the table switch
  point and ``status_o.pending`` cycle by cycle against its own model of the
  recompute and switch rules;
* the quadrant recorded in ``meta_o``, ``floor_hold`` on restart beats and
  ``joint_active``;
* the symbol error rate up to a constant quadrant per polarization;
* the phase-error standard deviation against Eq. 3.

At α = 1 the tolerance is zero. For α < 1 it is the bound of `Accuracy`_,
evaluated with the magnitudes of the actual terms. To show that it cannot
hide a wrong window or a wrong power, the testbench also reports how many
V(k) would have failed against a window of L + 1 terms, against weights one
power too high, and against a window that ends at *k*, and fails when fewer
than 90 % would have been caught for the last two. A window of L + 1 is
caught wherever α\ :sup:`L+1`·t exceeds the tolerance, which is always the
case at α = 1 and for α ≥ 0.7 at L = 10.

Results of the last run at 4 lanes (16-QAM, SNR 20 dB,
σ\ :sub:`p`\ ² = 10\ :sup:`−3`, L = 10, independent phase noise per
polarization, 995,000 measured symbols per point after 5,000 settling
symbols, ``make cpr-unit-full``):

.. list-table::
   :header-rows: 1

   * - α
     - Eq. 3 (rad)
     - Measured X (rad)
     - Measured Y (rad)
     - Deviation
   * - 0.5
     - 0.0548
     - 0.0572
     - 0.0570
     - +4.5 %, +4.0 %
   * - 0.7
     - 0.0531
     - 0.0550
     - 0.0551
     - +3.4 %, +3.6 %
   * - 0.9
     - 0.0600
     - 0.0611
     - 0.0612
     - +1.8 %, +2.0 %
   * - 1
     - 0.0660
     - 0.0669
     - 0.0667
     - +1.4 %, +1.1 %

In the same run every V(k) of the 25 cases passed the invariant check
(2,000,000 exact comparisons at α = 1 in the last case alone). For α from
0.25 to 0.9 the largest difference from Eq. 2 was 5.6 units (1.4 term LSB),
at most 0.53 of the tolerance, and at α = 0x7FFF it was 57 units on sums of
about 30,000. Joint mode at relative phases of 0, 45, 90 and 180 degrees
decided both polarizations with symbol error rates from 0 to 5.4·10\ :sup:`−4`
after the switch to joint mode. The default run (``make cpr-unit``) measures
Eq. 3 on 200,000 symbols per point.

Three further cases change α and L so that the new setting reaches the unit
in the cycle where the pending table would switch, unframed, framed, and back
to the applied setting. The testbench finds that cycle with its own model of
the switch rule before the run. A fourth case rewrites α and L three times
with the superframe start in lane 43 mod N, so that at 64 lanes every switch
falls in the upper half of the lane mask, and ends with a rewrite in the
switch cycle. The default run at 4 lanes passes all 30 cases on the current
RTL. At the top level ``make test-top-cpr-rewrite``
holds acquisition in TIMING, where a shadowed write applies at once, and
times a ``CPR_ALPHA`` write from the same rule, replayed at the unit's
input, so that it arrives in the cycle of a pending switch.
In traffic it also writes α and L in separate transfers with HOLD set and a
superframe boundary after each, then commits them. Neither may reach the
unit before the commit. Both must reach it in one cycle, as many cycles after
the first boundary that follows the commit as a write without HOLD takes from
its boundary, and the unit must switch to the pair once, with one window
restart at the V(k) taps.

At the top level ``make test-top-joint-entry-y-slip`` runs the case of
``test-top-joint-r2`` (16-QAM at 18 dB, Y 45 degrees from X, joint mode
programmed from reset) with a slip of the unit's Y reference 192 symbols
before the first joint lane. Y's carrier turns by a quarter turn over 64
symbols, which the unit follows, and jumps back by a quarter turn, which its
fourth-power reference cannot see. The fourth power turns by a full turn over
the ramp. Over 32 symbols the few outer-ring terms of a 16-symbol tentative
window can cancel, and the quarter-turn count then misses the turn on some
seeds. Over 64 symbols every term lies within an eighth of a turn of the
window's middle. The ramp must still be short against the relative-phase
average, which follows c over 2\ :sup:`s` beats (64 symbols at 4 lanes). At
4 lanes a ramp of 128 symbols is followed instead of folded, so ψ turns by a
quarter turn and reaches the beats E cycles later, after joint mode has come
on with T held. The slip is placed when 40 DD blocks are left, because the
ADC runs about 32 beats ahead of the unit's input (2,048 symbols at 64
lanes). The first joint beat was measured to enter the unit three clocks
after the last DD block tick, and the placement allows for it. Output starts
only with a superframe whose start reaches the gearbox after DD (interface
chapter, Output and lock), and DD starts at a superframe boundary, so the
case raises ``ACQ_DD_BLOCKS`` from its reset value until the DD state lasts
one block less than a whole number of superframes (129 blocks at the test and
small builds). LOCKED then comes after a superframe start has entered the
unit and before it reaches the gearbox, and the slip lies in that
superframe, which is sent. The case fails
when the first joint lane comes more than a block from its place, when the
unit shows no quarter-turn step of Y at the placed slip, when the slip unit
does not confirm that slip within two pilot periods of the jump, or when the
BER outside the slip windows exceeds 1.05·10\ :sup:`−3` (design overview,
Bit errors and carrier slips). The placed slip belongs to the stimulus, so
its window is left out of the bits and it is not counted as a carrier slip. The slip unit corrects the
symbols in flight, and Y's quadrant at the unit's input follows later. From a
pilot period after that change, the relative phase of V_X and V_Y, each
turned by its quadrant at the input, is averaged over each pilot period and
must stay within an eighth of a turn of its level before the ramp, apart from
runs of at most two pilot periods. A quadrant error of ψ and T shows there as
a quarter-turn offset. A natural slip stepped before the ramp leaves the
relative phase a quarter turn off until its own correction reaches the unit's
input, which can come after the ramp, so the level takes that correction
from the symbol of the step. ``test-top-joint-r2`` applies the same slip windows.

.. list-table::
   :header-rows: 1

   * - Run
     - Current rule
     - Relative phase averaged as it came
   * - Joint entry, test build, seeds 1 to 4
     - all pass, BER 5.1·10\ :sup:`−4` to 8.4·10\ :sup:`−4`
     - seeds 1 and 3 fail (3.2·10\ :sup:`−2`, 3.9·10\ :sup:`−2`)
   * - Joint entry, small build, seeds 1 to 4
     - seeds 1 and 4 fail (1.23·10\ :sup:`−3`, 1.05·10\ :sup:`−3`)
     - all fail (3.4·10\ :sup:`−3` to 3.1·10\ :sup:`−2`)
   * - ``test-top-joint-r2``, small build, seeds 1 to 160
     - seeds 6 and 11 fail (1.25·10\ :sup:`−3`, 1.08·10\ :sup:`−3`)
     - seeds 1, 11, 38 and 121 fail (2.4·10\ :sup:`−2` to 1.07·10\ :sup:`−3`)

Every run was bit exact at every tap. With the current rule the 160
``joint-r2`` runs confirmed 14 slips in 12 runs, none of them undone by a
later slip of the same polarization, against 39 in 11 runs with the earlier
rule. Each of the two failing runs holds one slip of both polarizations at
one beat, a slip of the joint count, and seed 11 fails alike with both
rules. Seed 1 of the joint entry case at the small build holds a Y slip of
the unit 723 symbols before the placed one, and the errors of seed 4 have
not been traced.

The figures below are from the RTL with the frequency-offset term one clock
longer, with the slip windows. ``joint-r2`` at the small build passes seeds 1
to 160. Seeds 6 and 84 each hold one slip of the joint count, confirmed on X
and Y at one pilot, and read 1.24·10\ :sup:`−3` and 1.10·10\ :sup:`−3` on
all bits and 4.9·10\ :sup:`−4` and 4.6·10\ :sup:`−4` outside the windows.
At the test build seeds 1 to 4 pass.

The joint entry rows of the table above were run with a 32-symbol ramp, which
the unit's Y reference did not follow on test-build seeds 2 and 4 and
small-build seeds 1 and 5, so no slip arose there. With the 64-symbol ramp
the case was run as ``make test-top-joint-entry-y-slip SEED=n``, with
``TOP_FILELIST`` and ``TOP_BUILD`` set for the small and large builds. On
every seed the unit showed the quarter-turn step of Y at the placed slip and
the first joint lane came 188 to 190 symbols after it.

.. list-table::
   :header-rows: 1

   * - Build
     - Seeds
     - Result
     - Placed slip confirmed after the jump
     - BER outside the slip windows
     - Largest offset after the correction
   * - Test
     - 1 to 8
     - seed 6 fails
     - 32 to 63 symbols
     - 3.7·10\ :sup:`−4` to 4.7·10\ :sup:`−4`
     - 5.1 degrees, seed 6 left aside
   * - Small
     - 1 to 8
     - all pass
     - 35 to 60 symbols
     - 4.0·10\ :sup:`−4` to 6.2·10\ :sup:`−4`
     - 5.0 degrees
   * - Large
     - 1 to 4
     - all pass
     - 9 to 63 symbols
     - 6.1·10\ :sup:`−4` to 7.9·10\ :sup:`−4`
     - 4.1 degrees

Seed 6 at the test build holds a slip of the unit's own Y reference that the
slip unit confirms at symbol 53,791, before the ramp. Y's quadrant at the
unit's input follows it only in the pilot period from symbol 54,210, so the
level taken over the 256 symbols before the ramp is a quarter turn from the
level that the relative phase keeps before that slip and after the placed
one. The check therefore reports a quadrant error from the correction of the
placed slip to the end of the run, although the relative phase is back at its
earlier level and the BER outside the windows is 3.9·10\ :sup:`−4`. Seed 6
at the small build holds one slip of the joint count at superframe 21,
confirmed on X and Y at one pilot and left out by its windows. With the
measured relative phase turned by a quarter turn from the first joint lane
on, as a quadrant error of ψ would turn it, every test-build seed from 1 to 8
fails the relative phase check.

The default run also passed all 25 cases at 16 lanes (``CPR_LANES=16``),
with the same Eq. 3 figures to three digits, because V(k) does not depend on
the lane count except through rounding.

The grid, joint and Eq. 3 cases set their length in symbols. They measure
7,400, 9,000 and 195,000 symbols, which start 1,000, 4,000 and 5,000 symbols
after the table switch that applies the setting under test. The testbench
finds that switch before the run with its own model of the switch rule, so
the settling covers the recompute of every build (255 cycles, or 16,320
symbols, at 64 lanes).

At 64 lanes (``make cpr-unit CPR_LANES=64``) the default run compared every
output and tap beat of the 30 cases with the model and found no difference,
and 29 cases pass every check. The joint cases decide both polarizations
with symbol error rates from 0 to 8.8·10\ :sup:`−4` after the switch to
joint mode.

.. list-table::
   :header-rows: 1

   * - α
     - Eq. 3 (rad)
     - Measured X (rad)
     - Measured Y (rad)
     - Deviation
   * - 0.5
     - 0.0548
     - 0.0576
     - 0.0571
     - +5.2 %, +4.2 %
   * - 0.7
     - 0.0531
     - 0.0550
     - 0.0550
     - +3.4 %, +3.6 %
   * - 0.9
     - 0.0600
     - 0.0611
     - 0.0614
     - +1.8 %, +2.3 %
   * - 1
     - 0.0660
     - 0.0665
     - 0.0663
     - +0.8 %, +0.5 %

The grid case at α = 0.9, L = 1 fails. Its largest error is 0.014 of the
tolerance, but a weight one power too high would have been caught in only
49 % of its V(k), against 90 %. With L = 1 that weight changes V(k) by
4·α·(1 − α)·t, about 0.36·\|t\|, while the part of the tolerance that
covers the table entries grows with 2·log₂N + 4 and comes to about 0.35
times the mean \|t\| at 64 lanes. Only the larger terms therefore show the
wrong power. At 4 lanes that part is half as large, and the same case
catches every such weight. The run lengths do not change this result.

Slip rate
~~~~~~~~~

The top-level run ``make test-top-slip-rate`` measures how often the unit
slips by a quarter turn in the 16-QAM front-end case without skew or offset
(18 dB, σ\ :sub:`p`\ ² = 2π·6.35·10\ :sup:`−5` = 4.0·10\ :sup:`−4`, α = 0.9,
L = 10), over 700 locked superframes on each of seeds 1 and 2. The
testbench records V(k) and the input symbols of the unit, and the float
model of the same estimator, with the ring limits of the tentative pass given
above, runs on the same input symbols. A slip is counted where the error of V(k) against the
channel's carrier phase, averaged over 32 symbols, moves by more than three
quarters of a quarter turn from its level. The requirements set no slip rate
and the reference papers give no expression for one. The block must
therefore not slip more often than the float model, and it fails when its
count lies in the upper 1 % tail of the binomial distribution that equal
rates give for the sum of both counts.

.. list-table::
   :header-rows: 1

   * - Run
     - Superframes
     - Block slips
     - Float model slips
   * - Seeds 1 and 2, 700 superframes each
     - 1,400
     - 41 (0.029 per superframe, 95 % interval 0.021 to 0.040)
     - 48 (0.034, 0.025 to 0.046)
   * - Large build, seeds 1 and 2, 700 superframes each
     - 1,400
     - 33 (0.024, 0.016 to 0.033)
     - 35 (0.025, 0.017 to 0.035)
   * - Seeds 1 to 4, 500 superframes each
     - 2,000
     - 52 (0.026 per superframe, 95 % interval 0.019 to 0.034)
     - 49 (0.025, 0.018 to 0.032)

The first row is from the current design at the test build, with a tail
probability of 0.80 against the limit of 0.01, and the large-build row
(``TOP_FILELIST=rtl/mkb_large.f``) from the current design too, with 0.64. The second is from a design before the
acquisition steps of the ingress loops and has not been run again. The two
slip at the same symbols in most cases, and the slip unit counted 51 slips
in the second run. With the outer ring limit at the halfway amplitude
the float model slips three times as often (151 in the second run).
