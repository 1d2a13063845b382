Soft demapper
=============

The soft demapper (``mkb_demap``) turns each phase-corrected symbol *z* into
max-log LLRs for Gray QPSK or Gray 16-QAM, scaled by the inverse noise
variance of its polarization, rounded and saturated to 6 bits. It handles
both polarizations of every lane in parallel, one beat per clock, and its
pipeline has a fixed latency of four clocks. The beat metadata passes through
the same four registers every clock, invalid beats included, so the end mark
of a gap reaches the gearbox.

Bit metrics
-----------

Each component *c* of *z* (``re`` or ``im``, 12-bit two's complement with
1.0 = 256) gives one bit metric *G* per bit, a 13-bit signed integer.

.. list-table::
   :header-rows: 1
   :widths: 18 14 18 50

   * - Format
     - LLR
     - Component
     - Metric *G*
   * - QPSK
     - 0 (b0)
     - ``re``
     - *G* = *c*
   * - QPSK
     - 1 (b1)
     - ``im``
     - *G* = *c*
   * - QPSK
     - 2, 3
     - 
     - unused, the LLR is 0
   * - 16-QAM
     - 0 (b0), 2 (b2)
     - ``re``, ``im``
     - *G* = 2\ *c* − 162 if *c* > 162, *G* = 2\ *c* + 162 if *c* < −162,
       else *G* = *c*
   * - 16-QAM
     - 1 (b1), 3 (b3)
     - ``re``, ``im``
     - *G* = 162 − \|\ *c*\ \|

These are the exact max-log forms for the constellation points in the
datapath's units (QPSK at ±181, 16-QAM at ±81 and ±243, threshold 162). For
each bit the difference between the smallest squared distance to a point with
the bit set and the smallest squared distance to a point with the bit clear is
4·\ *a*·\ *G*/65,536 in symbol units, with *a* = 181 for QPSK and *a* = 81 for
16-QAM. A positive metric favours bit 0.

Scaling and rounding
--------------------

The scale *S* of a polarization is an unsigned 16-bit number in Q8.8 format.
It is ``cfg_i.scale_x`` and ``cfg_i.scale_y`` when ``cfg_i.scale_override``
is set, and ``scale_x_i`` and ``scale_y_i`` from the monitor otherwise. *S*/256
is 1/σ², σ² being the complex noise variance E\|\ *n*\ \|² relative to unit
mean symbol power. One LLR step is then one unit of natural logarithm, and the
largest scale (255.996) corresponds to an SNR of 24 dB.

For each polarization the gain is

   *K* = ⌊ *S*·\ *a* / 256 ⌋ (16-bit unsigned, since *a* < 256),

and for each bit

   *P* = *G*·\ *K* (30-bit signed),

   *R* = ⌊ (*P* + 2\ :sup:`13` − [*P* < 0]) / 2\ :sup:`14` ⌋,

which is *P*/2\ :sup:`14` rounded to nearest with halves away from zero
([*P* < 0] is 1 for a negative product). *R* is then saturated symmetrically
to −31..31, and an *R* of 0 is replaced by +1 when the decision bit is 0 and
by −1 when it is 1. The decision bit of LLR *k* is bit *k* of
``decision_i`` in 16-QAM, and ``i_neg`` (LLR 0) or ``q_neg`` (LLR 1) in QPSK.
The result is the 6-bit LLR, so every LLR lies in −31..−1 or 1..31.

The LLR approximates 4·\ *a*·\ *G*·\ *S*/2\ :sup:`24`, which is the max-log
LLR (*d*\ :sub:`1`\ ² − *d*\ :sub:`0`\ ²)/σ². A nonzero *R* has the sign of
*G*, and *G* changes sign only at the slicer thresholds (0 and ±162), where it
is zero. Every LLR sign therefore agrees with a final decision sliced from the
same *z*, whichever way the slicer breaks ties, and an assertion checks this on
every valid beat.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Bit metrics *G*, scale selection and gain *K* (one 16 × 8 multiply per
       polarization)
   * - 2
     - Products *P* (one 13 × 17 multiply per LLR, 8·LANES in all)
   * - 3
     - Rounding add
   * - 4
     - Saturation, zero replacement and the QPSK zeros

``LATENCY`` is 4: a beat presented at the inputs in cycle *t* appears at
``meta_o`` and ``llr_o`` in cycle *t* + 4. The scale inputs, the override
setting are sampled in the same cycle as the beat they apply to, so a change
takes effect from the beat presented with it. The modulation is
``meta_i.modulation`` of the beat, the one the carrier recovery sliced it
with, so a beat is demapped in the format of its own decisions and its LLR
signs agree with them. The software reset clears the metadata pipeline, and the LLR registers carry no
reset because the metadata valid bit qualifies them.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 16 8 54

   * - Port
     - Type
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - 1
     - in
     - Clock and asynchronous reset
   * - ``srst_i``
     - 1
     - in
     - Software datapath reset, clears the metadata pipeline
   * - ``meta_i``, ``meta_o``
     - ``meta_t``
     - in, out
     - Beat metadata, delayed by ``LATENCY`` and otherwise unchanged
   * - ``z_i``
     - ``sym_beat_t``
     - in
     - Phase-corrected symbols, [polarization][lane]
   * - ``decision_i``
     - ``decision_beat_t``
     - in
     - Final decisions of the same symbols
   * - ``cfg_i``
     - ``demap_cfg_t``
     - in
     - Scale override and the programmed scales
   * - ``scale_x_i``, ``scale_y_i``
     - 16
     - in
     - Monitor scales, Q8.8
   * - ``llr_o``
     - ``llr_beat_t``
     - out
     - LLRs, [polarization][lane][bit], bit 0 first

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Field of ``demap_cfg_t``
     - Width
     - Meaning
   * - ``scale_override``
     - 1
     - Use the programmed scales instead of the monitor's
   * - ``scale_x``, ``scale_y``
     - 16
     - Programmed scale per polarization, Q8.8 of 1/σ²

The demapper has no status.

Verification
------------

Every top-level test compares the tag and every LLR of each valid output beat
with a C++ model written from this chapter (``dv/model/demap_model.cpp``),
fed with the unit's input beat, modulation, settings and monitor scales four
clocks earlier. ``make test-model`` checks the model alone on 80,000 random
symbols in both formats, with random scales and override. Every LLR must be
nonzero with the sign of the slicer's decision, and below saturation it must
lie within the truncation of the gain plus 1.5 steps of
4·\ *a*·\ *G*·\ *S*/2\ :sup:`24`.
