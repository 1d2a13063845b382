Frame synchronization
=====================

The frame unit (``mkb_frame``) finds the superframe in the output of the
carrier recovery. It correlates the hard decisions of both polarizations
against both preambles at every lane offset, resolves the absolute quadrant of
each polarization, detects swapped polarizations, and locks when a preamble is
found at the same position in two consecutive superframes. Once locked it
counts superframe positions, marks the superframe start, preamble and pilot
lanes in every beat, checks the preamble of every superframe and predicts
where superframes start at the carrier recovery input.

The unit is a fixed-latency pipeline of ``LATENCY`` cycles. Symbols
(``z_i``) and decisions (``decision_i``) pass through unchanged, and the
metadata passes every cycle, invalid beats included. The latency is long
enough for the whole preamble to be correlated before its first beat leaves,
so the lock, the quadrant result and the annotations start exactly with the
beat that holds the superframe start.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 20 8 44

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
     - Software datapath reset. It clears the same state as ``rst_ni``.
   * - ``meta_i``, ``z_i``, ``decision_i``
     - ``meta_t``, ``sym_beat_t``, ``decision_beat_t``
     - in
     - Beat from the carrier recovery output. ``meta_i.quadrant`` is the Q
       that was applied at the carrier recovery input.
   * - ``cpr_in_meta_i``
     - ``meta_t``
     - in
     - Metadata of the beat at the carrier recovery input in this cycle.
       Only ``valid`` and ``tag`` are used.
   * - ``eq_meta_i``
     - ``meta_t``
     - in
     - Metadata of the beat at the equalizer output in this cycle. Only
       ``valid`` and ``tag`` are used.
   * - ``modulation_i``
     - ``modulation_e``
     - in
     - The applied ``MODULATION`` setting.
   * - ``cfg_i``
     - ``frame_cfg_t``
     - in
     - Settings, see `Settings and status`_.
   * - ``search_i``
     - logic
     - in
     - Search enable from acquisition control. Low holds the unit idle and
       unlocked.
   * - ``meta_o``, ``z_o``, ``decision_o``
     - ``meta_t``, ``sym_beat_t``, ``decision_beat_t``
     - out
     - The input beat delayed by ``LATENCY`` cycles, with ``framed``,
       ``sf_pos``, ``sf_start``, ``preamble`` and ``pilot`` of the metadata
       replaced (see `Annotation`_).
   * - ``cpr_sf_start_o``
     - ``logic [LANES]``
     - out
     - Superframe-start lane mask of the beat at the carrier recovery input
       in this cycle.
   * - ``cpr_framed_o``
     - logic
     - out
     - ``cpr_sf_start_o`` is in use (the unit is locked).
   * - ``eq_modulation_o``
     - ``modulation_e``
     - out
     - Modulation of the beat at the equalizer output in this cycle, which
       the top level writes into its ``meta.modulation``.
   * - ``preamble_quadrant_valid_o``
     - logic
     - out
     - High for one cycle, together with ``meta_o`` of a beat that holds a
       superframe start, when that superframe's preamble gives a quadrant
       result.
   * - ``preamble_quadrant_o``
     - ``quadrant_t [2]``
     - out
     - Absolute quadrant per polarization, index 0 for X. It holds the
       latest result.
   * - ``status_o``
     - ``frame_status_t``
     - out
     - Status, see `Settings and status`_.

Reference sequences
-------------------

The preamble and pilot symbols follow the interface chapter (Frame). The
PRBS15 output bits 0 to 383 of each polarization are computed at elaboration
by the function ``prbs_sequence`` of the package ``mkb_frame_pkg`` (constants
``PRBS_X`` and ``PRBS_Y``). No table is stored
in the source. The 128 preamble bits are, bit 0 in the least significant
position:

.. list-table::
   :header-rows: 1

   * - Polarization
     - Seed
     - Bits 127 to 0
   * - X
     - 0x5F3E
     - 0x223F87AA0A67E77574B34E44E8F16143
   * - Y
     - 0x707D
     - 0xF43AB059BF225478CF5EEB2964637084

The seeds were chosen by ``rtl/back/gen_prbs_seeds.py``, which searches every
seed of the generator. A seed qualifies when its preamble has 16 symbols in
each quadrant and its pilots at most 36 in any quadrant. Among these the
script takes the pair with the lowest off-peak count, for each preamble
against its own superframe and for each preamble against the other
polarization's superframe. An off-peak count here is the correlator's best
count over the four hypotheses at a candidate start *d* symbols from the true
start, for every *d* from −63 to 63 (0 only for the crossed pair). Preamble
and pilot symbols that fall into the window are taken as sent, and each
payload symbol is counted at its expected 1/4. ``make test-frame`` runs the
script and fails if the package holds other seeds.

.. list-table::
   :header-rows: 1

   * - Figure
     - X
     - Y
   * - Preamble symbols per quadrant 0 to 3
     - 16, 16, 16, 16
     - 16, 16, 16, 16
   * - Pilot symbols per quadrant 0 to 3
     - 33, 29, 30, 36
     - 27, 35, 33, 33
   * - Highest off-peak count against its own preamble
     - 22.75
     - 21.50
   * - Highest count against the other preamble, both assignments
     - 23.75
     - 23.75

The peak is 64 and a window of random payload gives 16 on average, so every
off-peak count stays far below a ``detect_threshold`` of 48. A constant input
matches at most 16 symbols of either preamble.

Quadrants
---------

A QPSK point or a decision is reduced to its quadrant index from its two sign
bits (``i_neg``, ``q_neg``). The index rises by one for every turn by j.

.. list-table::
   :header-rows: 1

   * - Index
     - ``i_neg``
     - ``q_neg``
     - Point
   * - 0
     - 0
     - 0
     - (+, +)
   * - 1
     - 1
     - 0
     - (−, +)
   * - 2
     - 1
     - 1
     - (−, −)
   * - 3
     - 0
     - 1
     - (+, −)

The reference index P\ :sub:`X`\ (n) of preamble symbol *n* (0 to 63) takes
bit 2n as ``i_neg`` and bit 2n+1 as ``q_neg``, likewise P\ :sub:`Y`\ (n).
The sign bits give the quadrant of a 16-QAM decision as well, so the unit
works the same way in both formats.

The carrier recovery multiplies its input by j\ :sup:`−Q`. The frame unit
undoes that rotation on the decisions of every beat with the Q recorded in
that beat, which gives the *absolute quadrant*

   a\ :sub:`p`\ (s) = (index of ``decision_i[p][lane]`` +
   ``meta_i.quadrant[p]``) mod 4

for the symbol with tag *s* on polarization *p*. The carrier recovery's phase
estimate does not change when Q changes, so a(s) does not depend on the Q in
force, and a preamble keeps its result even when Q changes inside it.

Correlation
-----------

Every lane of every beat is a candidate superframe start. For a candidate
start *s* (the tag of that lane), a combination *c* of a polarization *p* and
a preamble *R* (X/PX, X/PY, Y/PX, Y/PY) and a hypothesis *k* from 0 to 3, the
match count is

   n\ :sub:`k`\ (c) = number of n in 0..63 with a\ :sub:`p`\ (s+n) =
   (P\ :sub:`R`\ (n) + k) mod 4.

Hypothesis *k* means that the symbols arrive as the transmitted ones times
j\ :sup:`k`\ with Q = 0 at the carrier recovery input. The four counts add to
64. The best count m(c) is the largest of the four and its hypothesis k(c) is
the lowest *k* that reaches it.

With D = m(X/PX) + m(Y/PY) and S = m(X/PY) + m(Y/PX), and the thresholds of
``cfg_i``, a candidate gives:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Condition
   * - direct
     - m(X/PX) ≥ ``detect_threshold`` and m(Y/PY) ≥ ``detect_threshold``
       and D ≥ S
   * - swap
     - m(X/PY) ≥ ``detect_threshold`` and m(Y/PX) ≥ ``detect_threshold``
       and S > D
   * - check pass
     - m(X/PX) ≥ ``check_threshold`` and m(Y/PY) ≥ ``check_threshold``

A direct result gives the quadrant Q\ :sub:`X` = k(X/PX) and
Q\ :sub:`Y` = k(Y/PY). This is the Q that makes the carrier recovery output
match the transmitted symbols, so the slip unit takes it as it is.

A candidate is evaluated only when its window is continuous: the beat that
holds it and the following beats up to the one that holds symbol s+63 of
its last lane (``WINDOW_BEATS`` beats in all) are valid, and none but the
first has ``restart`` set. A candidate in a window that is not continuous
gives no result of any kind and fails a check.

A direct or swap result needs both polarizations above the threshold, so a
correlation peak on one polarization alone is never taken.

Search and lock
---------------

The controller takes one beat per cycle, invalid beats included, with the
results of all its lanes, and uses ``search_i`` of the same cycle. Its states
are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Behaviour
   * - IDLE
     - Entered while ``search_i`` is low. Nothing is searched. When
       ``search_i`` is high the next state is SEARCH, and the beat of that
       cycle is not searched.
   * - SEARCH
     - Every valid beat is searched (see below).
   * - CONFIRM
     - A candidate at lane *l* is waiting for the next superframe. The
       position counter advances with every valid beat. The beat that holds
       the position one superframe (4,160 symbols) after the candidate is the
       confirm beat. A direct result at lane *l* of that beat takes the lock
       with that beat, otherwise that beat is searched.
   * - LOCKED
     - Every valid beat is framed and the position counter advances. Each
       beat that holds a superframe start is checked (see below).
   * - SWAPPED
     - A swap was found. The unit stays here until ``search_i`` is low.

Searching a beat: if any lane gives a swap result, the next state is
SWAPPED. Otherwise, if any lane gives a direct result, the lowest such lane
*l* becomes the candidate and the next state is CONFIRM. Otherwise the next
state is SEARCH.

In CONFIRM and LOCKED a valid beat with ``restart`` set ends the lock or the
candidate, is not framed, and is searched.

Checking in LOCKED: a check pass at the lock lane sends the quadrant result
and clears the miss count. Otherwise the check is a miss, ``preamble_miss``
pulses and the miss count rises. When the count reaches ``miss_limit`` (a
limit of 0 acts as 1) the lock is dropped after that beat, which is still
framed, and the next state is SEARCH. That beat is not searched.

The superframe start that takes the lock sends its quadrant result, and so
does every passed check. ``search_i`` low sends the unit to IDLE from any
state in the same cycle. The state then stays in IDLE for as long as
``search_i`` is low, and a rising ``search_i`` starts a new search.

Position counter
~~~~~~~~~~~~~~~~

A superframe is a whole number of beats in every build, so the lock lane *l*
is the superframe-start lane of every later superframe. The counter holds the
position of lane 0 of the next valid beat, from 0 to 4,159. A candidate at
lane *l* sets it to ``LANES`` − *l* for the beat after the candidate, and
every valid beat adds ``LANES`` modulo 4,160. A beat holds a superframe start
when its position is 0 or above 4,160 − ``LANES``.

Annotation
----------

A framed beat with lane-0 position *P* gets, for every lane *i*, the position
x = P + i (0 to 4,222, not reduced) and

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``framed``
     - 1
   * - ``sf_pos``
     - P
   * - ``sf_start[i]``
     - x = 0 or x = 4,160
   * - ``preamble[i]``
     - x < 64 or x ≥ 4,160
   * - ``pilot[i]``
     - not ``preamble[i]``, and x mod 32 = 0

Every lane is marked from its own position, so the lanes of the previous
superframe in a beat that holds a superframe start keep their pilot mark. A
beat that is not framed, valid or not, gets ``framed``, ``sf_pos`` and the
three masks at 0. All other metadata fields pass unchanged.

Superframe start at the carrier recovery input
----------------------------------------------

Tags of consecutive valid beats differ by exactly ``LANES``, so the mask of
the next valid beat at the carrier recovery input is computed from the tag of
the current one and held in a register until that beat arrives. The outputs
are registers, gated only by ``cpr_in_meta_i.valid``, and do not depend on the
carrier recovery latency.

The unit keeps an expected start tag N, a pending mask and a flag that says
the predictions are on. When the lock is taken from a candidate with start tag
T (tag of the candidate beat plus *l*), N is set to T + 2·4,160, the
superframe after the one that takes the lock, the pending mask is cleared and
the predictions are off. In every following cycle while locked that has a
valid beat of tag t at the input, with the 16-bit difference
d = (N − t − ``LANES``) mod 2\ :sup:`16` read as signed:

* if N was raised in the previous cycle, the pending mask is cleared and
  nothing else happens,
* else if 0 ≤ d < ``LANES``, the pending mask becomes lane d alone, the
  predictions turn on, and N rises by 4,160 in the next cycle,
* else if d < 0, the start has already passed the input (the carrier recovery
  latency was longer than the rest of the superframe). The pending mask is
  cleared and N rises by 4,160 in the next cycle.
* else the pending mask is cleared.

A cycle without a valid beat keeps the pending mask. ``cpr_framed_o`` is high
while the unit is locked and the predictions are on, and then
``cpr_sf_start_o`` shows the pending mask in every cycle with a valid beat at
the input. Both are low from the cycle after the controller leaves LOCKED. A
beat that is skipped after N was raised can never hold a start once the
predictions are on, because the next start is a superframe away.

Assertions check that consecutive valid tags at the input differ by
``LANES`` and that the full 32-bit difference stays within ±2\ :sup:`15`.

Superframe start at the equalizer output
----------------------------------------

A second predictor of the same design works on ``eq_meta_i``, the beat at the
equalizer output, with an expected start tag of its own. It follows the rules
above exactly, N being set to T + 2·4,160 when the lock is taken, and it gives
the start mask of the beat at the equalizer output. Being ahead of the
carrier recovery input by the latency of the frequency-offset unit, it can
find a start already passed where the other predictor does not, and then
predicts from the next superframe on.

The predicted starts decide the modulation of the beats. The register M
that ``eq_modulation_o`` shows is reset to QPSK and by the software reset to
the setting. At the end of a clock it takes ``modulation_i`` when the
controller is not in LOCKED, the software reset is set, or the predicted
start mask of the valid beat at the equalizer output is not zero, and holds
otherwise. The interface chapter (Modulation change) gives the consequences.
An assertion checks that M changes while the controller is in LOCKED only in
the clock after a predicted start.

Settings and status
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - ``cfg_i`` field
     - Bits
     - Meaning
   * - ``detect_threshold``
     - 7
     - Least best count for a direct or swap result. Above 64 nothing is
       detected. The reset value of 48 lies well above the off-peak counts
       of `Reference sequences`_.
   * - ``check_threshold``
     - 7
     - Least best count of a check pass. 33 is recommended, see below.
   * - ``miss_limit``
     - 4
     - Consecutive misses that drop the lock. 0 acts as 1.

The settings are read in the cycle they are used and need no shadowing for a
change to be safe.

A slip at preamble position *x* leaves *x* preamble symbols at the old
quadrant and 64 − *x* at the new one. With ``check_threshold`` at 33 or less,
a slip at *x* ≤ 31 gives the new quadrant from the superframe start on, and
a slip at *x* ≥ 32 is confirmed by pilots 0 and 1 at position 96, at most 64
symbols later. With a higher threshold *T*, a slip at 64 − *T* < *x* < *T*
leaves both counts below *T*, and the check misses. The pilots still confirm
the slip at position 96, which is more than two pilot periods after it when
*x* < 32. The miss counts toward ``miss_limit``. At the reset value of
``FRAME_THRESHOLD`` (*T* = 33, ``miss_limit`` 2) only a slip at *x* = 32
misses the check, and such slips in two consecutive preambles drop the lock.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``status_o`` field
     - Meaning
   * - ``locked``
     - Level. High when the beat on ``meta_o`` is framed or the controller
       was in LOCKED after that beat.
   * - ``swap_detected``
     - Level. High while the state is SWAPPED. Acquisition control swaps the
       equalizer rows and lowers ``search_i``, which clears it.
   * - ``preamble_miss``
     - Pulse with the beat of a missed check.
   * - ``sf_boundary``
     - Pulse with every framed beat that holds a superframe start, the one
       that takes the lock included.
   * - ``quadrant``
     - Same as ``preamble_quadrant_o``.

Every status bit and ``preamble_quadrant_valid_o`` refers to the beat on
``meta_o`` in the same cycle. A change of ``search_i`` reaches the controller
in the cycle it occurs and the status two cycles later.

Latency and pipeline
--------------------

``WINDOW_BEATS`` = (``LANES`` + 62) div ``LANES`` + 1 beats hold the
preamble of a candidate in any lane, and ``LATENCY`` = ``WINDOW_BEATS`` + 7.

.. list-table::
   :header-rows: 1

   * - Build
     - LANES
     - WINDOW_BEATS
     - LATENCY
   * - test
     - 4
     - 17
     - 24
   * - small
     - 16
     - 5
     - 12
   * - large
     - 64
     - 2
     - 9

A beat that enters in cycle 0 goes through these stages:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Work
   * - 0
     - Absolute quadrants enter the window register.
   * - ``WINDOW_BEATS``
     - Stage A: the beat is the oldest of the window. For every lane,
       combination and *k* from 0 to 2, four popcounts of 16 symbols each.
   * - +1
     - Stage B: n\ :sub:`0` to n\ :sub:`2` summed, n\ :sub:`3` =
       64 − n\ :sub:`0` − n\ :sub:`1` − n\ :sub:`2`.
   * - +2
     - Stage C: best count and hypothesis per lane and combination.
   * - +3
     - Stage D: direct, swap and check results per lane.
   * - +4
     - Summary: any swap, lowest direct lane, results at the lock lane.
   * - +5
     - Controller.
   * - +6
     - Annotation, output registers loaded at the end of the cycle.

The correlator holds 48·``LANES`` popcounts of 16 bits. The symbols and
decisions are delayed in a register pipeline of ``LATENCY`` stages, about
8 Kbit in the test build and 35 Kbit in the large build.

The pipeline is flops in every build, a stated exception to the rule that
arrays above 4,096 bits use RAM macros. It is 8 to 23 beats deep, while the
1R1W register-file macro holds 64 words of 64 bits, so most of every macro
would stay empty. At 64 lanes a beat of symbols and decisions has 3,584 bits
and would take 56 macros of 229 µm² each (12,800 µm²), against about
8,400 µm² for the flops of eight stages, which also need no address counter.

Assertions
----------

The unit checks, among others: that the lock is taken exactly 4,160 tags
after its candidate, that the position counter stays below 4,160, that
``sf_start`` and ``cpr_sf_start_o`` have at most one lane set, that no lane
is both preamble and pilot, that a quadrant result and ``sf_boundary`` come
only with a superframe start, that locked and swapped never meet, and that
no three counts of one candidate add up to more than 64.

Verification
------------

The unit testbench in ``dv/unit/frame`` drives the frame and slip units
together. A C++ channel sends the frame of the interface chapter with
random payload, an absolute quadrant per polarization, injected slips, decision
errors and swapped polarizations through a stand-in for the carrier recovery
with a latency of 5 to 40 cycles, which applies the slip unit's Q and records
it in the beat. Every output of both units is compared in every cycle with a
cycle model written from this chapter and the slip chapter. The outputs are
also checked against the channel itself: the superframe position of every
framed beat and of every predicted start at the carrier recovery input, every
quadrant result against the channel's absolute quadrant, and every corrected
decision against the transmitted symbol, which gives the correction time of
each slip.

The scenarios cover lock in QPSK and 16-QAM, pilots in the first and the last
lane, slips one symbol before a pilot, slips on X, on Y and on both, slips
with a symbol error rate of 2·10\ :sup:`−3`, a quadrant change that reaches the
carrier recovery input inside the next preamble, a tie inside the preamble,
swapped polarizations, preamble misses with loss and return of the lock,
gaps, the software reset, ``search_i`` toggling, slip correction disabled and
a wrap of the 32-bit tag. ``make test-frame`` runs them on the test build and
``make test-frame-builds`` on the small and large builds.

All 18 scenarios pass on the test, small and large builds. Without symbol
errors every injected slip was corrected within two pilot periods, at worst
64 symbols after the slip (a slip inside a preamble with a tie) and 33 for a
slip one symbol before a pilot. With a symbol error rate of 2·10\ :sup:`−3`,
467, 465 and 466 of 468 slips were corrected within two pilot periods on the
test, small and large builds, against a target of 99%.

