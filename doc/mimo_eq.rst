MIMO equalizer
==============

The equalizer (``mkb_mimo_eq``) is a 2×2 butterfly of complex FIR filters.
Its input holds two samples per symbol on each polarization and its output
one symbol per symbol time, ``LANES`` symbols per polarization per beat. Each
output symbol is formed from ``NTAPS`` consecutive samples of both inputs.
The coefficients come from the adaptation unit, which writes a shadow bank
that is copied into the active bank on a 64-symbol block boundary, so every
block is filtered by one coefficient set.

Filter
------

Polarization 0 is X and polarization 1 is Y. Sample *s* of the input beat
with tag *T* is sample 2\ *T* + *s* of its polarization, and output lane *l*
of the same beat is symbol *k* = *T* + *l*. Tap *n* of the filter from input
*b* to output *a* is h\ :sub:`ab`\ [*n*], held in ``coef_bank_t`` as filter
2\ *a* + *b* (0 xx, 1 xy, 2 yx, 3 yy). The output is

   y\ :sub:`a`\ (*k*) = Σ\ :sub:`b` Σ\ :sub:`n` h\ :sub:`ab`\ [*n*] ·
   x\ :sub:`b`\ (2\ *k* + *c* − *n*),   *n* = 0 … NTAPS − 1

with the centre offset *c* = ((NTAPS − 1)/2) mod 2. The newest sample used by
a lane therefore lies in its own beat, so the filter needs no samples from
later beats. The centre tap (NTAPS − 1)/2 falls on an even sample, which is
the symbol-centre sample, and the centre-spike bank passes symbol *k* − *D* to
output *k*.

.. list-table::
   :header-rows: 1

   * - Build
     - NTAPS
     - *c*
     - Centre tap
     - Sample under the centre tap
     - *D*
     - History samples
   * - test
     - 15
     - 1
     - 7
     - 2\ *k* − 6
     - 3
     - 13
   * - small
     - 9
     - 0
     - 4
     - 2\ *k* − 4
     - 2
     - 8
   * - large
     - 15
     - 1
     - 7
     - 2\ *k* − 6
     - 3
     - 13

The filter keeps NTAPS − 1 − *c* history samples per polarization from the
valid beats before the current one. A valid beat with the restart mark starts
a new history. Every sample before the first sample of the most recent
restart beat is taken as zero, so output symbol *k* of a run that starts at
tag *T*\ :sub:`r` sees zeros wherever 2(\ *k* − *T*\ :sub:`r`) + *c* − *n* is
negative. In the test build this touches lanes of the first two beats after a
restart, in the small and large builds lanes of the first beat. Valid beats
between restarts are contiguous, so no other gap can occur in the history.
Invalid beats leave the history unchanged, and the symbols that leave with an
invalid beat have no defined value.

Arithmetic
----------

Samples are in units of ``SAMPLE_ONE`` (256), coefficients in units of
``COEF_ONE`` (256) and output symbols in units of ``SYM_ONE`` (256). The sum

   A = Σ\ :sub:`b` Σ\ :sub:`n` h · x

is exact. Each complex product is hr·xr − hi·xi for the real part and
hr·xi + hi·xr for the imaginary part, and no intermediate value is rounded or
wraps. Each component of the output is then

   y = sat(⌊(A + 128) / 256⌋)

where sat limits the value to the 12-bit range −2,048 to 2,047. Rounding is
half up, so −0.5 LSB rounds to 0.

The arithmetic takes 16·NTAPS real multipliers per lane (960 in the test
build, 2,304 in the small build and 15,360 in the large build). A complex
product takes two stages, the first for the four real products and the
second for their sum and difference. The 2·NTAPS complex products of an output
component and the rounding constant enter a pipelined binary adder tree with
one add per stage, 26 bits wide.

Coefficient banks
-----------------

The active bank filters the data. The shadow bank is written by the adaptation
unit and is otherwise invisible. After reset both banks hold the centre spike:
h\ :sub:`xx` and h\ :sub:`yy` are 256 + 0j at the centre tap and every other
coefficient is zero, so the equalizer passes each polarization straight
through, delayed by *D* symbols.

A clock with ``coef_load_i`` high writes ``coef_i`` into the shadow bank at
the end of that clock and marks the bank pending. Later loads overwrite it,
and only the last one before a swap takes effect.

Blocks are counted on the valid beats at ``meta_i``. A restart beat is at
position 0, and every following valid beat advances the position by one,
modulo 64/LANES (16 in the test build, 4 in the small build, 1 in the large
build). A beat at position 0 starts a block. The metadata passes through with
a fixed latency, so the same beats start blocks at the output, and a block is
the 64 symbols from one block start to the next.

When a block-start beat is on ``meta_i`` in clock *t* and a load is pending
from a clock before *t*, the shadow bank is copied into the active bank at the
end of clock *t* and the pending mark clears. The beat of clock *t* and every
later beat are filtered with the new bank. A load in clock *t* itself waits
for the next block start. ``bank_swap_o`` is high in clock *t* + ``LATENCY``,
together with that beat on ``meta_o``. A load that arrives during a gap waits
for the restart beat, which always starts a block. The shadow bank keeps its
contents after a swap.

``block_o`` is high in clock *t* + ``LATENCY`` for every block-start beat on
``meta_i`` in clock *t*, whether a swap happens or not. It is the block tick
of acquisition control, which therefore counts 64-symbol blocks of the
output even while the taps do not load (for example with the adaptation
bypassed).

Pipeline
--------

``meta_o`` in clock *t* + ``LATENCY`` is ``meta_i`` of clock *t*, for every
clock, invalid beats and stop marks included, and ``sym_o`` holds the symbols
of that beat. ``LATENCY`` is a localparam of the module equal to
4 + ⌈log\ :sub:`2`\ (2·NTAPS + 1)⌉, which is 9 clocks in all three builds.

.. list-table::
   :header-rows: 1

   * - Clock after input
     - Stage
   * - 1
     - window of the beat behind its history, bank swap, block position
   * - 2
     - real products
   * - 3
     - complex products
   * - 4 to 8
     - adder tree, five levels
   * - 9
     - shift, saturation, output register

Reset
-----

``rst_ni`` and ``srst_i`` have the same effect, asynchronous and synchronous
respectively. Both banks return to the centre spike, the pending mark clears,
the block position returns to 0 and the metadata pipeline fills with idle
beats, so beats in flight are dropped. The history is not cleared, because the
first valid beat after a reset carries the restart mark.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 18 8 54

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
     - Software datapath reset, synchronous.
   * - ``meta_i``, ``sample_i``
     - ``meta_t``, ``sample_beat_t``
     - in
     - Input beat from the ingress, 2·LANES samples per polarization.
   * - ``coef_load_i``, ``coef_i``
     - logic, ``coef_bank_t``
     - in
     - Shadow bank write from the adaptation unit.
   * - ``bank_swap_o``
     - logic
     - out
     - The beat on ``meta_o`` is the first filtered by a newly swapped bank.
   * - ``block_o``
     - logic
     - out
     - The beat on ``meta_o`` starts a block.
   * - ``meta_o``, ``sym_o``
     - ``meta_t``, ``sym_beat_t``
     - out
     - Output beat, ``LATENCY`` clocks after its input.

Verification
------------

The equalizer is checked by ``make test-eq-loop`` (see the equalizer
adaptation chapter), where it runs in a loop with the adaptation unit. Every output beat,
its metadata, ``bank_swap_o`` and ``block_o`` are compared with a C++ model written from
this chapter, through a software reset and a gap in mid-traffic and several
hundred bank swaps. The test runs on the test build only.

Every top-level test also compares the equalizer with the same model, in a
closed loop with the adaptation model, as the Verification section of the
design overview describes.

The bank rules of this chapter (one bank per block, swaps only at block
starts with a pending load, the reset bank and the output flags) are proved
by k-induction at the size of each build by ``make formal-eq_bank``, as the
design overview describes (Verification, Formal proofs).

Assertions
----------

The module checks that a restart beat is valid, that the first valid beat
after an invalid one carries the restart mark, that the tags of consecutive
valid beats of a run step by ``LANES``, that a swap clears the pending mark,
that ``bank_swap_o`` comes with a valid beat and a block start, that a
restart beat at the output starts a block, and that the load and valid bits
are never unknown.
