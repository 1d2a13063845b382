Cycle-slip correction
=====================

The slip unit (``mkb_slip``) keeps the quadrant Q of each polarization that
the carrier recovery applies at its input, and corrects every symbol that
leaves it. It compares the decision of every pilot with the known pilot
symbol. Two consecutive pilots of one polarization with the same non-zero
quadrant error declare a cycle slip, and Q of that polarization moves by
that error from the confirming pilot's lane on. The preamble result of the
frame unit sets Q directly.

Q goes back to the carrier recovery input through ``quadrant_o``, and every
beat records the Q that was in force when it entered the carrier recovery.
The slip unit rotates each symbol by the difference between its own current
Q and that recorded Q, so a symbol leaves corrected however many beats were
in flight when Q changed. The carrier recovery's window is not disturbed,
because a common rotation of its input and its tentative decisions leaves
their product unchanged.

The unit is a fixed-latency pipeline of ``LATENCY`` = 3 cycles in every
build. The metadata passes unchanged every cycle, invalid beats included, and
``meta_o.quadrant`` keeps the Q recorded at the carrier recovery input.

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
     - Beat from the frame unit, annotated with ``framed``, ``sf_pos``,
       ``sf_start`` and ``pilot``.
   * - ``preamble_quadrant_valid_i``, ``preamble_quadrant_i``
     - logic, ``quadrant_t [2]``
     - in
     - Preamble result of the frame unit, valid together with the beat that
       holds the superframe start.
   * - ``cfg_i``
     - ``slip_cfg_t``
     - in
     - ``enable`` allows pilot-based slip correction.
   * - ``quadrant_o``
     - ``quadrant_t [2]``
     - out
     - Q per polarization, index 0 for X, to the carrier recovery input.
   * - ``meta_o``, ``z_o``, ``decision_o``
     - ``meta_t``, ``sym_beat_t``, ``decision_beat_t``
     - out
     - The corrected beat, ``LATENCY`` cycles after the input.
   * - ``status_o``
     - ``slip_status_t``
     - out
     - Status of the beat on ``meta_o``, see `Status`_.

Pilot error
-----------

The quadrant index of a decision or a pilot symbol is the one defined in the
frame chapter (0 for (+, +), then one more per turn by j). Pilot *j* (0 to
127) of polarization *p* has index P\ :sub:`p`\ (j) from PRBS bits 128 + 2j
(``i_neg``) and 129 + 2j (``q_neg``).

A valid beat with ``pilot[i]`` set holds pilot *j* in lane *i*, where
*j* = ((``sf_pos`` + *i*) mod 4,160 − 64) / 32. The absolute quadrant of the
pilot decision is

   a = (index of ``decision_i[p][i]`` + ``meta_i.quadrant[p]``) mod 4

and the error of the corrected decision, with Q the slip unit's quadrant in
force for that lane, is

   e = (a − P\ :sub:`p`\ (j) − Q) mod 4.

The lanes of a beat are split into segments of 32 lanes (one segment when
``LANES`` is 32 or less). A segment holds at most one pilot, so a beat holds
one pilot per polarization in the test and small builds and up to two in the
large build.

Slip decision
-------------

Each polarization keeps Q and a pending error E (0 means none). The pilots of
a beat are taken in lane order, and for each:

1. e is formed with the Q in force, which includes a change made by an
   earlier pilot of the same beat.
2. If ``cfg_i.enable`` is set, e ≠ 0 and e = E, a slip is confirmed: Q
   becomes (Q + e) mod 4 from this pilot's lane on, this pilot is counted
   with no bit errors, and E becomes 0.
3. Otherwise E becomes e and the pilot's bit errors are counted from e.

After the pilots, E becomes 0 when the beat is valid and not framed. When
``preamble_quadrant_valid_i`` is set, Q becomes ``preamble_quadrant_i`` from
the superframe-start lane on (the lowest set lane of ``meta_i.sf_start``) and
E becomes 0. A superframe start comes after every pilot of its beat, so the
preamble always has the last word. A preamble result that changes Q is not
counted as a slip.

A slip that happens just before pilot *j* gives the error at pilot *j* and is
confirmed at pilot *j* + 1, 33 symbols after the slip. A slip just after a
pilot is confirmed 63 symbols later. Every symbol from the confirming pilot on
leaves corrected, so a slip between pilots is corrected within two pilot
periods. A slip inside a preamble is handled as the frame chapter describes
for ``check_threshold``. Pilots on either side of a preamble count as
consecutive only when the preamble gives no result.

After reset Q and E are 0 on both polarizations.

Correction
----------

Every lane *i* of polarization *p* is turned by

   t = (Q\ :sub:`lane` − ``meta_i.quadrant[p]``) mod 4

where Q\ :sub:`lane` is the Q in force for that lane after the rules above.
The symbol is multiplied by j\ :sup:`−t`. For z = (a, b) the output is (a, b),
(b, −a), (−a, −b) and (−b, a) for t = 0, 1, 2 and 3, and a negation
saturates, so −(−2048) is 2047. The decision is turned by the same amount on
its Gray bits, without slicing again:

.. list-table::
   :header-rows: 1

   * - t
     - ``i_neg``
     - ``i_outer``
     - ``q_neg``
     - ``q_outer``
   * - 0
     - i_neg
     - i_outer
     - q_neg
     - q_outer
   * - 1
     - q_neg
     - q_outer
     - not i_neg
     - i_outer
   * - 2
     - not i_neg
     - i_outer
     - not q_neg
     - q_outer
   * - 3
     - not q_neg
     - q_outer
     - i_neg
     - i_outer

Where a component of z is exactly zero the turned decision may differ from a
new slice of the turned z. The demapper takes the sign of a zero LLR from the
decision, so its output still agrees with the decision.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - ``status_o`` field
     - Meaning
   * - ``slip_event[p]``
     - A slip was confirmed in this beat on polarization *p*. At most one
       per beat and polarization.
   * - ``pilot_seen[p]``
     - The beat holds at least one pilot. Same value on both polarizations.
   * - ``pilot_count``
     - Pilots in the beat, 0 to 2. Two only at 64 lanes, one per 32-lane
       segment.
   * - ``pilot_bit_errors[p]``
     - Sign-bit errors of the corrected pilot decisions of this beat, 0 to
       4. An error of 1 or 3 is one bit and an error of 2 two bits. The outer
       flags of 16-QAM are not compared.

A slip counter is kept outside the unit by counting ``slip_event``.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - Absolute pilot quadrants, pilot index, reference lookup, lane masks.
   * - 1
     - Slip decision, Q and E updated at the end of the cycle, turns per
       lane.
   * - 2
     - Rotation, output registers loaded at the end of the cycle.

``quadrant_o`` changes at the end of cycle 1 of the beat that caused the
change. The beat entering the carrier recovery in the next cycle is the first
to carry the new Q.

Assertions
----------

The unit checks that a preamble result comes only with a framed superframe
start, that pilots come only in framed beats, that a segment never holds two
pilots, that Q is always known, and that every output tag is the input tag
of ``LATENCY`` cycles before.

Verification
------------

The frame and slip units are tested together, as the Verification section of
the frame chapter describes.

Target (d) is measured at the top level by ``make test-top-slip-target-qpsk``
and ``make test-top-slip-target-qam16``, with the impairments of target (b)
(laser linewidth 6.35·10\ :sup:`−5` and carrier offset 5·10\ :sup:`−3` of the
symbol rate) at the SNR where the erfc curve of the modulation gives a BER of
10\ :sup:`−3`. Each run injects 1,000 quarter-turn slips of the carrier phase,
each way at random. A carrier slip turns both polarizations, and each
polarization of each slip counts as one event.

One slip falls in every segment of 12 pilot periods, at a random offset that
keeps its check window inside the segment. A slip costs one pilot bit error
per polarization, so a window of 256 pilots collects about 43 bits from the
slips, below the lock-loss limit of 100. An event is corrected within two pilot periods when at
most 5 % of the payload bits of its polarization are wrong over the four
pilot periods that start two pilot periods after the slip. An uncorrected
quarter turn leaves about half of the bits wrong in either format, and at a
BER of 10\ :sup:`−2` a corrected window reaches 5 % with a probability below
10\ :sup:`−5`. A confirmation that comes late by fewer than about 12 symbols
is not seen by this rule. Every miss is listed with the errors of each pilot
period of its window.

.. list-table::
   :header-rows: 1

   * - Modulation
     - SNR
     - Seed
     - Events corrected
     - Misses, errors from the first period
     - Misses, errors after a correction
     - Misses, not in the output
   * - QPSK
     - 9.80 dB
     - 1
     - 1,989 of 2,000 (99.5 %)
     - 11
     - 0
     - 0
   * - 16-QAM
     - 16.54 dB
     - 1
     - 1,997 of 2,000 (99.9 %)
     - 1
     - 2
     - 0

These figures are from the test build, where every unit stayed bit exact
against its model through both runs. A miss of the first kind is a
confirmation that came one pilot late, after a pilot decision error. In a miss
of the second kind the slip was corrected and the window was later hit by an
error burst. Seed 2 (``SEED=2``) corrected 1,994 of 2,000 events in each
format. On seed 1 the small build corrected 1,987 and 1,996 and the large
build 1,989 and 1,996 of 2,000 (QPSK and 16-QAM), against the limit of 99 %,
in ``make test-top-builds``.

A run of seed 2 on an earlier design lost the lock once. Slips at positions 35
and 28 of two consecutive preambles split each preamble between two quadrants
(35 and 29 matches, then 36 and 28 on Y), below the reset check threshold of
40, so both checks missed and the reset ``miss_limit`` of 2 dropped the lock.
The output of the next 22 slips was lost while the receiver locked again two
superframes later.
