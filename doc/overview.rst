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
   * - Timing error detector
     - Ingress output beats, ``enable_i`` and ``srst_i``. The settings are
       those the testbench wrote over APB.
     - ``freq_word_o``, ``status_o.freq_word``, ``status_o.locked`` and the
       settings input in every clock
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
The timing loop moves those instants through the frequency word at the PLL
port, and that word is compared in every clock. The loop's model takes the
ingress output of the RTL, which is itself compared with the ingress model.

A change of the deskew settings while a beat is in the deskew stages has no
defined result (see the ingress chapter). The ingress comparison fails and
stops there, because its model cannot follow.

A top-level test prints an event trace when its make target is given
``TRACE=1``. It lists acquisition state changes, timing lock, swap detection,
row swaps with the first equalizer beat filtered by the swapped rows, and every
strong frame search or lock check with its lane and its four match counts,
each with its clock. ``TRACE=2`` adds the pilot errors at every superframe
boundary and the error power, FOE step and frequency word every 16 blocks, and
``TRACE=3`` adds every frame search.
