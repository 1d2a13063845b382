Menkib-DSP
==========

The specification is kept as one chapter per file.

- Design overview (``overview.rst``)
- Interface (``interface.rst``)
- Register map (``registers.rst``)
- Ingress (``ingress.rst``)
- Timing error detector (``ted.rst``)
- MIMO equalizer (``mimo_eq.rst``)
- Equalizer adaptation (``eq_adapt.rst``)
- Frequency offset (``foe.rst``)
- Shared arithmetic (``arithmetic.rst``)
- Carrier phase recovery (``cpr.rst``)
- Frame synchronization (``frame.rst``)
- Cycle-slip correction (``slip.rst``)
- Soft demapper (``demap.rst``)
- Gearbox and skid buffer (``gearbox.rst``)
- Acquisition control (``acq.rst``)
- Monitor (``monitor.rst``)
- Capture buffer (``capture.rst``)
- Implementation (``implementation.rst``)
- Design review (``design_review.rst``)
