Design overview
===============

Menkib-DSP recovers the data of a dual-polarization QPSK or 16-QAM signal
from four ADC rails at two samples per symbol. It processes ``LANES`` symbols
per clock on both polarizations and delivers 6-bit LLRs to the FEC over
AXI4-Stream. One clock serves the datapath and the APB port.

.. code-block:: text

   ADC rails ─► ingress ─► MIMO equalizer ─► frequency offset ─► CPR ─► frame ─► slip ─► demapper ─► gearbox ─► skid ─► AXI4-Stream
                  │              ▲                                 │       │        │
                  ▼              │                                 ▼       ▼        ▼
                 TED       adaptation ◄────────────────────────────┘   acquisition control, monitor, capture
                  │
                  ▼
            PLL frequency word                    APB4 ─► register file ─► settings of every unit

Builds
------

The three builds share one RTL tree. The build file lists set the package
parameters through defines.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - LANES
     - NTAPS
     - GRAD_LANES
   * - test
     - ``rtl/mkb_test.f``
     - 4
     - 15
     - 4
   * - small
     - ``rtl/mkb_small.f``
     - 16
     - 9
     - 16
   * - large
     - ``rtl/mkb_large.f``
     - 64
     - 15
     - 16

Beats
-----

A beat is one clock's worth of data. Upstream of the equalizer it holds
2·LANES samples per rail, and downstream it holds LANES complex symbols per
polarization, lane 0 the oldest. Every beat carries a metadata word
(``meta_t``) with its valid bit and the 32-bit symbol tag of lane 0. Units add
fields as the beat passes: the NCO phase and step, the quadrant in force at
the CPR input, and after frame lock the superframe position of lane 0 and the
superframe-start, preamble and pilot lane masks.

Nothing stalls upstream of the skid buffer. Every unit is a fixed-latency
pipeline that forwards the metadata on every clock, invalid beats included,
so beats stay in order by construction and the tag shows it.

A gap in ``adc_valid_i`` is a discontinuity. The ingress puts a stop mark
(``stop`` with ``valid`` low) on the first clock of the gap and a restart mark
on the next valid beat. Every cross-beat structure restarts from a restart
mark, and the output stage closes an open superframe when the stop mark
reaches it.

Resets
------

``rst_ni`` clears every unit. The software datapath reset, a bit of the
control register, clears every datapath unit up to the gearbox's output stage
and leaves the register file, the APB port, the output stage and the skid
buffer running. While either reset is active the ADC samples are discarded.
The output stage treats a software reset like an overflow and closes an open
superframe with a tlast-and-abort beat, and ``m_axis_tvalid_o`` is never
withdrawn before its handshake.

Verification
------------

The top-level testbench drives the four ADC rails from a seeded C++ channel
model and checks the sign of every LLR against the transmitted payload. Each
unit from the ingress to the output stage is also compared bit for bit with
a C++ model written from its own chapter, on every beat of every top-level
test. The comparison is bound into the unit and feeds the model with that
unit's observed inputs, so a difference is reported at the unit that made it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Model inputs taken from the unit
     - Compared
   * - Ingress
     - ADC rails and ``adc_valid_i``, ``dc_freeze``, ``iq_freeze`` and
       ``agc_freeze``. The settings are those the testbench wrote over APB.
     - Every output beat with its metadata, and ``los``, ``power_x``,
       ``power_y`` and the settings input in every clock
   * - MIMO equalizer and adaptation
     - Equalizer input, carrier recovery output, adaptation settings,
       modulation and acquisition commands
     - Every output beat and ``bank_swap_o``, every coefficient load,
       ``error_power``
   * - Frequency offset
     - Equalizer output, settings, modulation, ``freeze_i``
     - Derotated symbols, ``nco_phase`` and ``nco_step``, the step register
   * - Carrier recovery
     - Input beat, quadrant, settings, superframe marks
     - z, decisions, tentative decisions, phasors
   * - Frame and slip
     - Input beat and settings
     - Symbols, decisions, metadata, quadrant and status
   * - Demapper
     - Input beat and settings
     - LLRs
   * - Gearbox, skid buffer and stream
     - Input beat and ``m_axis_tready_i``
     - Every push and every handshake

The equalizer and adaptation models run as a closed loop. The model equalizer
takes its coefficient loads from the model adaptation, which in turn sees the
model equalizer's output, so a fault in either unit shows at the equalizer
output and at the coefficient port. Only the carrier recovery output that the
decision-directed error uses is taken from the RTL, and that output is itself
compared with its model.

Together these comparisons check the chain bit for bit from the ADC rails to
the LLRs. The ingress model takes the ADC beats at the unit's input, which the
channel model has already sampled at the instants of the sampling PLL model.
The timing error detector and its loop only move those instants, so they have
no C++ model. They are compared with the Python model of the ingress
testbench and checked at the top level through the lock and the bit error
rate.

A change of the deskew settings while a beat is in the deskew stages has no
defined result (see the ingress chapter). The ingress comparison fails and
stops there, because its model cannot follow.

Float chain model
~~~~~~~~~~~~~~~~~

Target (b) measures the penalty of the fixed-point design against a
floating-point model of the whole chain (``dv/float/float_chain.py``). The
block's run at each SNR records its ADC samples from the first beat, and the
model processes the same samples once, in order and in double precision. Each
unit runs the algorithm and the reset values of its chapter for the build
that made the record, without bit widths, rounding or saturation, and each
feedback keeps the delay of its chapter. The model reads no state of the
block. The first table gives the values of the test build.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Model
     - Delay kept
   * - Ingress
     - Leaky DC mean, sign-based correlation and balance loops and the AGC
     - DC mean 4 beats, c 14 beats, g and a 13 beats
   * - Timing
     - Gardner error summed over the beat, PI loop with the acquisition gains
       for 1,024 beats and the slip step, and a cubic Lagrange interpolator in
       place of the sampling PLL
     - 31 beats from the error of a beat to the first beat that it moves
   * - Equalizer and adaptation
     - 15 T/2-spaced taps from the half-band seed, CMA, RDE and DD errors of
       the adaptation chapter over the gradient lanes, a step of
       2\ :sup:`−10` per symbol in every mode and no leakage
     - The update from block *j* first filters block *j* + 3 (CMA and RDE)
       or *j* + 8 (DD)
   * - Frequency offset
     - Differential fourth power over the ring pairs of both polarizations,
       average with a leak of 2\ :sup:`−12` per beat, NCO
     - The step of a beat is the estimate of 33 beats before
   * - Carrier recovery
     - Tentative pass over a 16-symbol window and the forgetting-factor
       estimate (α = 0x7333, L = 10) per polarization
     - The window ends at symbol *k* − 1
   * - Frame, slip and demapper
     - Quadrant from every preamble with 33 matches on both polarizations,
       the pilot rule of the slip unit, and the bits of the nearest point,
       which are the signs of the max-log LLRs
     - None

The DD error of a block is used when the block then at the equalizer output
is in DD, because the carrier recovery output reaches the adaptation 82
clocks after the equalizer output (six blocks in the test build). The record
is processed in steps no longer than the shortest delay in force, so no value
is used before the chain could have formed it.

Acquisition follows a fixed schedule in place of acquisition control. The
state lengths are those of the acquisition chapter. LOS lasts until loss of
signal clears after its two good windows (136 beats in the test build),
TIMING lasts two lock windows, the shortest the lock rule allows, and FRAME
one and a half superframes, the mean time to a frame lock.

.. list-table::
   :header-rows: 1

   * - State
     - Length
     - Start, test build
   * - LOS (loops frozen, timing loop off)
     - 136, 42 and 20 beats
     - beat 0
   * - TIMING
     - 2,048, 1,024 and 512 beats
     - beat 136
   * - CMA
     - 64 blocks
     - block 137
   * - FOE (frequency-offset step follows the estimate from here on)
     - 256 blocks
     - block 201
   * - RDE and FRAME (CMA in QPSK)
     - 162 blocks (98 in QPSK)
     - block 457
   * - DD
     - 64 blocks
     - block 619 (555 in QPSK)
   * - LOCKED, DD
     - to the end
     - block 683 (619 in QPSK)

Bits are counted from the row sampled when the block delivered its first
superframe, or from one superframe after the model enters LOCKED where that is
later. The model still differs from
the block as follows.

- Its interpolator works on samples that the block's own timing loop has
  already placed, so the ADC instants are the block's and the model's loop
  only follows what the block leaves.
- The ingress loops run on the ADC samples ahead of the interpolator, while
  the block samples at the instants of its PLL before its ingress.
- There is no deskew, singularity guard, weak-beat rule, timing lock
  detector or frame search. Target (b) has no skew, no polarization rotation
  and no gap.
- The adaptation drops no block when it changes from the equalizer stream
  to the carrier recovery stream.

A top-level test prints an event trace when its make target is given
``TRACE=1``. It lists acquisition state changes, timing lock, swap detection,
row swaps with the first equalizer beat filtered by the swapped rows, and every
strong frame search or lock check with its lane and its four match counts,
each with its clock. ``TRACE=2`` adds the pilot errors at every superframe
boundary and the error power, FOE step and frequency word every 16 blocks, and
``TRACE=3`` adds every frame search.
