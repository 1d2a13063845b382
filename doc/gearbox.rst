Gearbox and skid buffer
=======================

The gearbox (``mkb_gearbox``) removes the preamble and pilot symbols from the
demapper output, packs the LLRs of the remaining symbols into full output
beats of 8·LANES LLRs and closes every superframe that it starts, normally or
with an abort. The skid buffer (``mkb_skid``) holds up to eight of these beats
and one closing beat, and drives the AXI4-Stream port. The two compaction
stages of the gearbox are cleared by the software reset. Its output stage and
the skid buffer are reset by ``rst_ni`` alone, so a software reset never
withdraws a beat that the FEC has been offered.

Packing
-------

The gearbox moves LLRs in units of four. A QPSK payload symbol time gives one
unit (X b0, X b1, Y b0, Y b1), and a 16-QAM symbol time gives two (X b0 to b3,
then Y b0 to b3). An output beat holds 2·LANES units, unit *i* in bits
[24\ *i* + 23 : 24\ *i*] of ``m_axis_tdata_o`` with the first LLR of a unit
lowest, so the oldest LLR is LLR 0. LLR values pass unchanged, and LLRs 2 and
3 of a QPSK symbol are ignored.

A superframe carries 3,968 payload symbols, which fill a whole number of
beats in every build, so no beat holds LLRs of two superframes.

.. list-table::
   :header-rows: 1

   * - Format
     - Units per payload symbol
     - Beats per superframe
     - 4 lanes
     - 16 lanes
     - 64 lanes
   * - QPSK
     - 1
     - 1,984 / LANES
     - 496
     - 124
     - 31
   * - 16-QAM
     - 2
     - 3,968 / LANES
     - 992
     - 248
     - 62

``m_axis_tuser_o`` carries the symbol tag of the first unit of the beat in
bits [31:0], the abort flag in bit 32 and the lock-lost flag in bit 33. The
last beat of a superframe has ``m_axis_tlast_o`` set. A closing beat has
``tlast`` and the abort flag set, zero data and a zero tag.

Input contract
--------------

A lane of a valid beat is payload when the beat is framed and the lane is
neither preamble nor pilot. The gearbox relies on the following, which the
upstream units provide and assertions check:

* The tag of every valid beat is a multiple of LANES, so the tag of lane *l*
  is the beat tag with *l* in its low bits.
* At most one lane has ``sf_start`` set, and no lane at or above it is
  payload. The preamble is 64 symbols long, at least one beat, so every
  payload lane of a beat that holds a superframe start belongs to the
  superframe before it.
* An end mark (``stop``) comes only with ``valid`` low.
* ``meta.modulation`` of a valid beat differs from that of the valid beat
  before it only when that beat held a superframe start or was not framed
  (interface chapter, Modulation change). The beat that holds a start carries
  the modulation of the superframe before it, and every payload lane of a
  superframe carries one modulation.

``locked_i`` is sampled together with the beat at the gearbox input, and the
modulation of the beat decides its units per lane and, in the beat that
completes a superframe, the number of beats in it. At the top level ``locked_i`` is high while the frame unit
reports lock and acquisition control is in LOCKED, and ``meta.lock_lost`` of
every beat entering the gearbox is set while acquisition control is not in
LOCKED.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - 1
     - Payload mask, the number of non-payload lanes below each lane (a
       parallel prefix over the lanes), the number of payload lanes, and the
       LLRs of each lane arranged as one or two units.
   * - 2
     - Compaction. Each payload lane moves down by its count of non-payload
       lanes below it, in log2(LANES) levels that each move by one bit of the
       count, lowest bit first. Lanes keep their order and never collide.
       The lanes are then split into units.
   * - 3
     - Output stage: the new units are placed after the units already held in
       the packing register, by a shifter of log2(2·LANES) levels, and a full
       beat goes to the skid buffer in the same cycle.

``LATENCY`` is 3. The units of a beat presented at the gearbox input in cycle
*t* are placed in cycle *t* + 2, and an output beat that they complete is
presented on the stream in cycle *t* + 3 if the skid buffer is empty. The
compaction stages hold no state across beats.

Output stage
------------

The output stage is IDLE, OPEN (a superframe is being sent) or DROP (the
superframe was aborted by an overflow and its remaining payload is counted
but not sent). It holds the packing register with *fill* units (0 to
2·LANES − 1), the number of beats completed in the superframe, the lock-lost
flag of the superframe and the tag of the first held unit.

Every clock the stage takes the beat *B* leaving stage 2, with *n* payload
units, the skid buffer's ``full`` and ``reserve_free`` flags as registered at
the start of the cycle, and the software reset *S*. In this order:

1. In OPEN and DROP the *n* units are placed after the *fill* held units. The
   beat is *complete* when *fill* + *n* ≥ 2·LANES, and *final* when it is
   complete and the beat count is one less than the beats per superframe.
2. *start* is a valid *B* with a superframe start, and *S* low.
3. In OPEN, a closing beat is pushed if *S* is high, *B* is an end mark, *B*
   is valid and not framed, *start* holds and the beat is not final, or the
   beat is complete and the buffer is full. Otherwise a complete beat is
   pushed, with ``tlast`` if it is final.
4. A complete beat leaves the packing register whether it was pushed or not,
   and the beat count rises by one.
5. The next state is IDLE after *S*, an end mark, a valid beat that is not
   framed, or a final beat, and DROP after any other closing beat. A *start*
   then overrides this. It opens a superframe (OPEN with *fill* and the beat
   count at 0) when *B* is framed, ``locked_i`` was high with *B*,
   ``reserve_free`` is high and no closing beat was pushed in this cycle.
   Otherwise the next state is IDLE, and a framed and locked start that was
   refused is reported with ``sf_dropped``.
6. The packing register is emptied whenever the state becomes IDLE.

The lock-lost flag of a superframe is set by ``meta.lock_lost`` on any of its
valid beats, from its start beat on, and is sent with every beat pushed from
that cycle on, the closing beat included. The tag of a pushed beat is the tag
of its first unit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Status pulse
     - Meaning
   * - ``overflow_event``
     - One output beat was dropped because of an overflow: the complete beat
       that met a full buffer in OPEN, and every later complete beat of the
       superframe in DROP. The register file keeps the sticky overflow bit
       and counts the pulses, which is the number of dropped beats.
   * - ``abort_event``
     - A closing beat was queued.
   * - ``sf_dropped``
     - A framed and locked superframe start was refused because the reserved
       entry still held a closing beat, or a closing beat was queued in the
       same cycle. Nothing of that superframe is sent.

Skid buffer
-----------

The skid buffer has nine entries in a ring. Ordinary beats may occupy up to
eight of them (``SKID_DEPTH``), and the ninth is reserved for one closing
beat, which leaves in order with the rest. ``full_o`` is high when eight
ordinary beats are stored, and ``reserve_free_o`` when no closing beat is
stored. Both come from registers, so a beat that leaves in a cycle frees its
entry for the next cycle. A push and a pop can happen in the same cycle.

``m_axis_tvalid_o`` is high while any beat is stored and is driven from the
occupancy registers, never from ``m_axis_tready_i``. The oldest beat is
presented until its handshake, with data, ``tlast`` and ``tuser`` unchanged.

The read and write pointers count from 0 to 8 and wrap. The four-bit codes 9
to 15 are never reached, which assertions check on both pointers, and a read
at such a code would select entry 0, so every read of the ring is defined.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Gearbox to skid buffer
     - Width
     - Meaning
   * - ``push_o``
     - 1
     - A beat is written this cycle. Never with ``full`` high for an ordinary
       beat, never with ``reserve_free`` low for a closing beat.
   * - ``push_close_o``
     - 1
     - The beat is a closing beat and takes the reserved entry.
   * - ``push_data_o``, ``push_last_o``, ``push_user_o``
     - 48·LANES, 1, 34
     - The beat as it will appear on the stream.
   * - ``skid_full_i``, ``skid_reserve_free_i``
     - 1, 1
     - Occupancy flags of the skid buffer, from its registers.

What the FEC sees
-----------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Behaviour
   * - Normal
     - Output starts with the first superframe that begins while framed and
       locked. Every superframe ends with a ``tlast`` beat. In 16-QAM the
       gearbox fills 62 beats for every 65 input beats, in QPSK 31.
   * - Stall
     - Up to eight beats wait in the buffer. The rate slack and the buffer
       absorb short stalls without loss.
   * - Overflow
     - The first complete beat that finds eight ordinary beats stored is
       dropped with the rest of its superframe's payload, and a closing beat
       goes into the reserved entry. The FEC sees the superframe's beats up to
       the overflow followed by the closing beat.
   * - Overflow with the reserved entry busy
     - After an abort the output restarts only at a superframe start that
       finds the reserved entry empty. A start before that is refused and
       counted (``sf_dropped``), and its superframe sends nothing, not even
       a closing beat. At most one closing beat is ever outstanding, so no
       superframe loses its end.
   * - Software reset inside a superframe
     - The rest of the superframe is discarded and a closing beat is queued.
       Beats already in the buffer still leave, and ``tvalid`` is never
       withdrawn. Tags restart at 0 behind the reset.
   * - Software reset between superframes
     - Nothing is queued. A refused or aborted superframe needs no further
       closing beat, so a reset while the reserved entry is busy queues
       nothing either.
   * - End mark (gap)
     - The end mark that follows the last valid beat before a gap closes an
       open superframe with a closing beat. Data is discarded until a
       superframe starts while framed and locked.
   * - Framing lost
     - A valid beat that is not framed closes an open superframe the same
       way.
   * - Lock lost inside a superframe
     - The superframe continues, and its beats from the first beat carrying
       ``meta.lock_lost`` on have the lock-lost flag.
   * - Not locked at a start
     - The superframe is not sent and nothing is reported.
   * - Hardware reset
     - Everything is cleared and ``m_axis_tvalid_o`` is low from the reset
       on.

Storage
-------

The skid buffer and the packing register are flops in every build, a stated
exception to the rule that arrays above 4,096 bits use RAM macros. The buffer
writes one beat and presents another in the same cycle, from an entry that
changes with every handshake, and a macro's registered read would need a
prefetch stage ahead of the stream port. Its nine entries of up to 3,107 bits
would also leave most of every macro's depth unused. The packing register is
written at a unit offset that changes every cycle, and the macros have no
write mask. One structure serves every build, so the proof at four lanes
covers the shipped design.

.. list-table::
   :header-rows: 1

   * - Build
     - Skid buffer, 9 × (48·LANES + 35) bits
     - Packing register, 48·LANES bits
   * - 4 lanes
     - 2,043
     - 192
   * - 16 lanes
     - 7,227
     - 768
   * - 64 lanes
     - 27,963
     - 3,072

Verification
------------

The unit testbench runs the gearbox with the skid buffer at 4 and 16 lanes
against a behavioural model written from this chapter, which keeps the
packing register as a queue of units and the buffer as a queue of beats. It
compares the stream and the status pulses cycle for cycle, with random
LLRs, random and long ``tready`` stalls, stalls across a superframe end,
overflows, the busy reserved entry with ``tready`` rising for one clock at
seven offsets around the next start, software resets inside, between and
after superframes, end marks, lost framing and lock, QPSK, and a hardware
reset in mid-traffic. Apart from the model it checks the stream protocol,
closing beats, the tag order within and across superframes, the beat count
of every finished superframe, and that every accepted superframe is closed
exactly once. ``make test-gearbox`` runs it at 4 lanes and
``make test-gearbox-16`` at 16 lanes.

The formal proofs run at four lanes and are unbounded (k-induction), each
with a cover run that reaches the cases they are about:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Properties
   * - Skid buffer (``make formal-skid``)
     - ``tvalid`` and the payload are held until the handshake. ``tvalid``
       is high exactly while beats are stored, and ``full`` and
       ``reserve_free`` match the stored beats. Any pushed beat is presented
       when every earlier beat has left, and it leaves within nine cycles
       with ``tready`` high.
   * - Compaction (``make formal-compact``)
     - The units leaving stage 2 are exactly the payload units of the beat
       that entered two cycles before, in order, with the right lane indices
       and control, for any masks.
   * - Output stage (``make formal-output_stage``)
     - Every pushed unit is at the position its number within the superframe
       gives, so units are in order with none lost or duplicated. ``tlast``
       comes exactly with the last beat of a superframe, the tag of a beat
       is that of its first unit and rises from beat to beat. Beats are
       pushed only inside an accepted superframe, a superframe is closed
       before the next one is accepted and at any superframe start, end
       mark, lost framing or software reset, and pushes respect ``full``
       and ``reserve_free``.

The stimulus numbers the units of every superframe and writes the number
and tag of one freely chosen unit into its LLRs. The design never inspects
LLR values, so following one arbitrary unit covers them all. The output
stage proof runs at the full superframe length and takes the compaction
contract as an assumption, and the compaction proof establishes it. The
output stage proof assumes no tag wrap, so the tag order holds modulo
2\ :sup:`32`. The same properties also run as concurrent assertions on
random traffic with a short superframe in simulation
(``make test-gearbox-props``).
