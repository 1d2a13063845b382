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
