Monitor
=======

The monitor (``mkb_monitor``) measures the signal quality of each
polarization at the carrier recovery output. Over a window of 2\ :sup:`K`
valid symbols it sums the squared error against the decided constellation
points and the power of those points. When a window closes, one shared serial
arithmetic unit turns the two sums of each polarization into the noise
variance, the EVM, the SNR and the LLR scale used by the demapper. The new set
is published at once with a one-cycle update pulse.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and asynchronous active-low reset.
   * - ``srst_i``
     - in
     - Software reset, see below.
   * - ``cfg_i.window_log2``
     - in
     - K, the window length as a power of two in symbols.
   * - ``modulation_i``
     - in
     - QPSK or 16-QAM, selects the constellation of the decided points.
   * - ``cpr_meta_i``, ``cpr_z_i``, ``cpr_decision_i``
     - in
     - Carrier recovery output. Only ``valid`` and ``restart`` of the
       metadata are used.
   * - ``cpr_phasor_i``, ``slip_meta_i``, ``slip_z_i``, ``slip_decision_i``,
       ``slip_status_i``
     - in
     - Not used.
   * - ``status_o``
     - out
     - Results and the update pulse.

Window
------

K is ``cfg_i.window_log2``. Legal values run from log2(``LANES``) to 15, and
the register file refuses smaller values with PSLVERR. A smaller K reaching the
port is treated as log2(``LANES``). A window therefore holds
2\ :sup:`K` / ``LANES`` valid beats, and every symbol of every lane of a valid
beat is counted, preamble and pilot symbols included. Beats whose ``valid`` is
clear are ignored.

A valid beat opens a new window when ``restart`` is set or when it is the
first valid beat after a reset or after the previous window closed. The
window closes with its 2\ :sup:`K` / ``LANES``-th valid beat. A restart beat
discards the partial window before it. A change of K takes effect on the next
beat. The open window then closes with its next valid beat if that beat
reaches or passes the new length.

Sums
----

For each symbol of a polarization the decided point *m* is taken from the
decision bits (``i_neg``, ``i_outer``, ``q_neg``, ``q_outer``). In 16-QAM each
component is ±81 (inner) or ±243 (outer), and in QPSK it is ±181 with the
outer flags ignored. With *z* the 12-bit symbol, the error is
*e* = *z* − *m* (13-bit signed per component) and the window sums are

   *E* = Σ (*e*\ :sub:`re`\ ² + *e*\ :sub:`im`\ ²),

   *P* = Σ \|\ *m*\ \|²,

taken exactly over all symbols of the window. \|\ *m*\ \|² comes from a
constant table: 65,522 in QPSK, and 13,122, 65,610 and 118,098 in 16-QAM for
points with no, one and two outer components. *E* is below 2\ :sup:`39` and
*P* below 2\ :sup:`32`, and both are kept in 40-bit accumulators. The mean
symbol power is thus measured on the decided points, so the results are
relative to the power of the constellation actually decided.

Results
-------

Every result is computed from *E* and *P* of its polarization by the serial
unit. Its division *Q*\ (*A*, *B*, *W*) of two unsigned operands into a
*W*-bit quotient is defined as follows.

1. *A* and *B* are shifted right together, one bit at a time, while *B* is
   at least 2\ :sup:`31`. Call the shift *s*.
2. If *B* is then 0 or *A* ≥ *B*, the result is 2\ :sup:`W` − 1.
3. Otherwise the result is ⌊ *A*·2\ :sup:`W` / *B* ⌋, formed by restoring
   division with one quotient bit per clock.

Its square root *R*\ (*X*) of a 32-bit operand is ⌊ √\ *X* ⌋ (16 bits), formed
by restoring square root with one result bit per clock.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Result
     - Format
     - Definition
   * - ``noise_var``
     - Q0.16
     - *V* = *Q*\ (*E*, *P*, 32), and ``noise_var`` is *V* / 2\ :sup:`16`
       truncated. It is σ² = *E*/*P* and saturates at 0xFFFF.
   * - ``evm``
     - Q0.16
     - *R*\ (*V*), the rms error relative to the rms reference, √(*E*/*P*).
       It saturates at 0xFFFF.
   * - ``snr``
     - Q8.8
     - *N* = *Q*\ (*P*, *E*·2\ :sup:`8`, 16), the linear ratio *P*/*E*. It
       saturates at 0xFFFF (255.996) and is 0xFFFF for an error-free window.
   * - ``llr_scale``
     - Q8.8
     - *N*, replaced by 1 when *N* is 0. It is 1/σ² in the format the
       demapper expects.
   * - ``phase_var``, ``residual_offset``
     - 
     - Not measured, always 0.

The demapper therefore never sees a scale of 0. From reset until the first
window completes, ``llr_scale_x`` and ``llr_scale_y`` read 0x0A00 (10.0) and
the other results read 0.

Sequence and timing
-------------------

The error of a beat is registered one cycle after the beat enters, the squares
a cycle later and their sum a cycle after that. The lane sums take
log2(``LANES``) further cycles, one adder level each, before they reach the
accumulators. Each accumulator adds into its low 32 bits and carries into
the upper bits one cycle later, so the window sums are ready
4 + log2(``LANES``) cycles after the last beat of the window entered.

The serial unit then works through X and then Y, in the order ``noise_var``
division, square root, ``snr`` division. A division takes *s* + *W* + 4
cycles, or *s* + 4 when it saturates in step 2, and the square root 18
cycles. One cycle after the last step the results of both polarizations are
written together, and ``update`` is set for one cycle with the new values. A
window that closes while the sequence runs is dropped, and its successor is
measured as usual. With K at its minimum the sequence is longer than a window,
so only some windows are reported.

Software reset
--------------

``srst_i`` clears the open window, the beats already in the pipeline and any
sequence in progress without writing its results. The published results,
including the LLR scales, keep their last values, so the demapper keeps
working with the last measurement. The first valid beat after the reset opens
a new window.

Register view
-------------

The register file shows the results in ``MON_EVM``, ``MON_SNR``,
``MON_NOISE_VAR``, ``MON_PHASE_VAR``, ``MON_OFFSET`` and ``MON_LLR_SCALE``,
sets ``MONITOR_UPDATE`` on every update pulse and drives K from
``MONITOR_WINDOW``. Pilot bit errors are counted by the register file from the
slip status (``CNT_PILOT_ERRORS_X`` and ``CNT_PILOT_ERRORS_Y``), so the
monitor does not count them.
