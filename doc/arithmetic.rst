Shared arithmetic
=================

Two pipelined modules serve every unit that turns a complex value into an
angle or an angle into a phasor. ``mkb_cordic`` is a vectoring CORDIC and
``mkb_phasor_rom`` is a quarter-wave cosine and sine table. Angles are
unsigned fractions of a turn in both. An angle of *W* bits counts 2\ :sup:`W`
steps per turn, 0 is the positive real axis and angles grow counter-clockwise.
Both accept a new input on every clock and have a fixed latency.

Vectoring CORDIC
----------------

``mkb_cordic`` returns the angle of the vector (x, y), that is
atan2(y, x) / 2π as a fraction of a turn. One iteration is done per
pipeline stage, so each stage holds one add in each of x, y and the angle.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Parameter
     - Range
     - Meaning
   * - ``IN_W``
     - 2 to 28
     - Width of the signed inputs.
   * - ``ANGLE_W``
     - 4 to 24
     - Width of the output angle. 2\ :sup:`ANGLE_W` is one turn.
   * - ``LATENCY``
     - ANGLE_W + 1
     - Clocks from input to output. The default is the true latency and an
       elaboration check refuses any other value, so an instantiating unit
       can read it as a parameter.

.. list-table::
   :header-rows: 1
   :widths: 18 22 8 52

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - 1
     - in
     - Clock and asynchronous active-low reset of the valid pipeline.
   * - ``valid_i``
     - 1
     - in
     - An input vector is present.
   * - ``x_i``, ``y_i``
     - IN_W, signed
     - in
     - Real and imaginary part of the vector.
   * - ``valid_o``
     - 1
     - out
     - ``valid_i`` delayed by ``LATENCY`` clocks.
   * - ``angle_o``
     - ANGLE_W
     - out
     - Angle of the vector that came in ``LATENCY`` clocks earlier. It has no
       defined value while ``valid_o`` is low.

The data registers have no reset. Only the valid pipeline is reset.

Arithmetic
~~~~~~~~~~

The datapath carries x and y in D = IN_W + 4 bits, two bits for the growth
of the magnitude and two fraction bits, and the angle z in Z = ANGLE_W + 4
bits modulo 2\ :sup:`Z`. All shifts of x and y are arithmetic, that is they
round toward minus infinity. The steps are:

1. Pre-rotation into the right half plane. If x < 0 and y ≥ 0, then
   (x, y) ← (y, −x) and z ← 2\ :sup:`Z−2`. If x < 0 and y < 0, then
   (x, y) ← (−y, x) and z ← 3·2\ :sup:`Z−2`. Otherwise z ← 0.
2. x ← 4x, y ← 4y and z ← z + 8. The 8 is half an output LSB, which rounds
   the final truncation to nearest.
3. For i = 0 to ANGLE_W − 1, with x and y updated together from their old
   values:

   - if y ≥ 0: x ← x + (y >> i), y ← y − (x >> i), z ← z + a\ :sub:`i`
   - if y < 0: x ← x − (y >> i), y ← y + (x >> i), z ← z − a\ :sub:`i`

4. angle_o = z >> 4, the upper ANGLE_W bits of z.

The arctangent steps come from a 32-bit table,

   A\ :sub:`i` = round(2\ :sup:`32` · atan(2\ :sup:`−i`) / 2π),
   i = 0 … 31

   a\ :sub:`i` = (A\ :sub:`i` + 2\ :sup:`31−Z`) >> (32 − Z)

where round is to nearest. No A\ :sub:`i` lies near a tie. For
example A\ :sub:`0` = 0x20000000 (an eighth of a turn) and
A\ :sub:`1` = 0x12E4051E.

The pre-rotation takes the first pipeline stage and each iteration one more,
which gives the latency of ANGLE_W + 1 clocks. The last iteration computes
only z. The magnitude, which x approaches as 1.6468 times the input
magnitude (the CORDIC gain) times 4, is not brought out. x and y never
overflow D bits, because the largest magnitude is
√2 · 2\ :sup:`IN_W−1` · 1.6468 · 4 < 2\ :sup:`IN_W+3`.

The zero vector gives a defined angle (every iteration takes the y ≥ 0
branch), but it has no meaning, and users must not act on it.

Accuracy
~~~~~~~~

The error against atan2 has four parts: the rounding of the arctangent steps
(at most ANGLE_W / 32 LSB), the angle left after the last iteration
(atan(2\ :sup:`1−ANGLE_W`) rad, about 0.32 LSB), the output rounding
(0.5 LSB) and the truncation of x and y (at most
ANGLE_W · √2 / (4·\|v\|) rad for a magnitude \|v\| in input LSBs). For
inputs of at least 2\ :sup:`IN_W−2` in magnitude the worst error seen in the
unit test (``make test-arith``) lies between 0.91 and 1.05 LSB at the widths
tested.

Phasor table
------------

``mkb_phasor_rom`` returns the phasor of a phase of ``PHASE_W`` bits,

   re = round(1024 · cos(2π·p / 2\ :sup:`PHASE_W`)),
   im = round(1024 · sin(2π·p / 2\ :sup:`PHASE_W`))

in units of ``PHASOR_ONE`` (1024), rounded to nearest. No value lies on a
rounding tie, so the result is unique, and both parts lie in −1024 to 1024.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Parameter
     - Range
     - Meaning
   * - ``PHASE_W``
     - 4 to 12
     - Width of the phase input. 2\ :sup:`PHASE_W` is one turn.
   * - ``LATENCY``
     - 2
     - Clocks from phase to phasor. An elaboration check refuses any other
       value.

.. list-table::
   :header-rows: 1
   :widths: 18 22 8 52

   * - Port
     - Width
     - Dir
     - Description
   * - ``clk_i``
     - 1
     - in
     - Clock. The module holds no control state and has no reset.
   * - ``phase_i``
     - PHASE_W
     - in
     - Phase p, an unsigned fraction of a turn.
   * - ``phasor_o``
     - ``phasor_t``
     - out
     - Phasor of the phase presented two clocks earlier.

Table and folding
~~~~~~~~~~~~~~~~~

One table of 513 entries covers the first octant for a 12-bit phase,
including its end at 45 degrees:

   T[i] = (round(1024 · cos(2π·i / 4096)), round(1024 · sin(2π·i / 4096))),
   i = 0 … 512

Each entry holds two unsigned 11-bit values. A phase p of P = ``PHASE_W``
bits is split into the quadrant q = p[P−1:P−2], the octant bit
o = p[P−3] and the offset f = p[P−4:0]. The table index is

   k = f if o = 0, and k = 2\ :sup:`P−3` − f if o = 1

and the entry read is (c, s) = T[k · 2\ :sup:`12−P`]. When o = 1, c and s
are swapped. The quadrant then turns the pair by q quarter turns:

.. list-table::
   :header-rows: 1

   * - q
     - re
     - im
   * - 0
     - c
     - s
   * - 1
     - −s
     - c
   * - 2
     - −c
     - −s
   * - 3
     - s
     - −c

Because rounding to nearest is symmetric in sign, the folded result equals
the direct formula above for every phase, so a model may use either. The
first stage folds the phase, reads the table and swaps, and the second
applies the quadrant. Units that need a finer phase than 12 bits truncate it
before the table.

Generated tables
----------------

The arctangent table (package ``mkb_cordic_atan_pkg``) and the octant table
(package ``mkb_phasor_table_pkg``) are the only generated files. The script
``rtl/common/gen_arith_tables.py`` writes both with double-precision
arithmetic and stops if any value lies within 10\ :sup:`−6` of a rounding
tie. ``make arith-tables-check`` regenerates them into the build folder and
compares them with the committed files.

Verification
------------

The unit test ``make test-arith`` (``dv/unit/arith``) drives both modules from a
C++ harness. Its CORDIC model is written from the steps above and computes
its own arctangent table from the formula, and its phasor check uses
``std::cos`` and ``std::sin`` directly. Every result is also checked for its
latency and, for the CORDIC, against atan2 within the error bound of the
accuracy section.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Module
     - Stimulus
     - Result
   * - ``mkb_cordic``, (IN_W, ANGLE_W) = (8, 8), (12, 10), (18, 16),
       (24, 16), (28, 18), (28, 24)
     - 21 directed vectors (axes, corners, full scale, the most negative
       value, zero) and 175,000 random vectors of random magnitude with
       ``valid_i`` low one clock in eight
     - bit exact with the model, worst error against atan2 0.91 to 1.05 LSB
       for \|v\| ≥ 2\ :sup:`IN_W−2`
   * - ``mkb_phasor_rom``, PHASE_W = 4 to 12
     - every phase, several times over
     - bit exact with the rounded cosine and sine
