Implementation
==============

The design is synthesized to the ASAP7 slow corner (regular threshold cells)
at 575 MHz, a period of 1,739 ps, against ``syn/mkb.sdc``. Inputs and outputs
have a maximum delay of 30 % of the period, so a path from a port has 70 % of
the cycle. ``make synth`` runs one build and one top; the results, with the
flow that produced them, are described in ``tools/README.rst``.

Each run gives two slack figures. The worst slack by ideal clocks is taken
before any buffering or sizing, with wires estimated by fan-out alone, so a
net of high fan-out shows a large negative slack that buffering removes. The
layout estimate adds wires, the clock tree and port buffers after repair, and
it is the figure that predicts whether the clock is met.

Results
-------

Cells include registers. Area is in µm². Slack is in ps. Every figure comes
from a run of the target in the last column on the RTL as it stands after the
changes described below, except where noted.

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Cells
     - Registers
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - ``mkb_cpr``, test
     - 222,690
     - 37,700
     - 34,696
     - −187
     - +10
     - ``make synth SYNTH_BUILD=test SYNTH_TOP=mkb_cpr``
   * - ``mkb_cpr``, small
     - 840,247
     - 128,162
     - 128,843
     - −845
     - −32
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_cpr``
   * - ``mkb_cpr``, large
     - not measured
     - not measured
     - not measured
     - not measured
     - not measured
     - ``make synth SYNTH_BUILD=large SYNTH_TOP=mkb_cpr``
   * - ``mkb_foe``, large
     - 726,485
     - 90,810
     - 104,795
     - −325
     - −140
     - ``make synth SYNTH_BUILD=large SYNTH_TOP=mkb_foe``
   * - ``mkb_ted``, large
     - 204,485
     - 34,204
     - 30,567
     - −104
     - +21
     - ``make synth SYNTH_BUILD=large SYNTH_TOP=mkb_ted``
   * - ``mkb_top``, test (1)
     - 1,414,060
     - 203,691
     - 219,680
     - −467
     - −98
     - ``make synth SYNTH_BUILD=test SYNTH_TOP=mkb_top``

(1) The other units were synthesized as they stood during their completion,
so the whole block is given for information only.

The large carrier recovery did not finish. The run was stopped after
25 minutes, still in technology mapping, so the small build stands in for
it. On a shared machine with four threads, a run took 1 to 2 minutes for the
carrier recovery at the test build, 3 to 9 minutes at the small build, 4 to
6 minutes for the large frequency-offset unit and 12 to 16 minutes for the
whole block at the test build.

Registers of the whole block at the test build, by unit, are listed below.
The netlist is flat, so cells other than registers cannot be given per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
   * - ``u_eq_adapt``
     - 82,962
   * - ``u_mimo_eq``
     - 43,871
   * - ``u_cpr``
     - 36,000
   * - ``u_ingress``
     - 16,387
   * - ``u_frame``
     - 7,437
   * - ``u_foe``
     - 6,421
   * - ``u_demap``
     - 2,312
   * - ``u_skid``
     - 2,065
   * - ``u_monitor``
     - 1,854
   * - ``u_ted``
     - 1,343
   * - ``u_regs``
     - 1,265
   * - ``u_slip``
     - 838
   * - ``u_gearbox``
     - 692
   * - ``u_capture``
     - 156
   * - ``u_acq``
     - 86
   * - ``u_rst_sync``
     - 2

Changes for timing
------------------

Two carrier recovery paths broke the rule of one multiply or one add per
stage. Neither change alters a result or a latency, and the unit test passes
with both.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Change
   * - ``mkb_cpr_tentative``
     - The joint combination formed S_Y·ê⁴ as a complex multiply with its
       sum in one stage, and the next stage added the rounding constant and
       S_X in two carry chains.
     - The four products are registered. The next stage adds S_X shifted
       left by 10 to the products and the rounding constant in one sum and
       shifts the result, which equals the former value exactly.
   * - ``mkb_cpr_recursion``
     - The weight α\ :sup:`j` of each joined lane was selected from the
       table bank in the same stage as its 24 × 17 bit multiply.
     - The weight is selected and registered one stage earlier.

The early selection is safe because a table bank is never written while a
beat that uses it is in flight (the guard of ``TABLE_GUARD`` cycles). Before
the changes the layout estimate was +9 ps at the test build and −61 ps at the
small build, and the worst slack by ideal clocks −220 ps and −452 ps.

Failing paths
-------------

The paths below still fail at least one figure.

``mkb_cpr`` worst paths by ideal clocks.
   At the small build the worst path runs from the write address of a delay
   line in RAM to the address pins of its macros. Synthesis merges the equal
   address counters of two delay lines, and one register drives every
   macro address pin without buffers. The layout estimate buffers it. At the
   test build the worst paths are multiplies of 24 × 16 bits, V(k) and the
   window terms by an α power. They are wider than the 16 × 16 bit budget
   because V(k) has 24 bits. In ``mkb_cpr_terms`` the weight is also selected
   from the table bank in the multiply stage. Selecting it one stage earlier
   moved the small build's estimate from −32 ps to −77 ps, because synthesis
   merged the equal weight registers of the two polarizations and the
   multiply then started from one register of high fan-out, so that change
   was not kept.

``mkb_cpr`` layout estimate at the small build.
   The latest path runs from ``cfg_i.relative_leak_shift`` to the
   relative-phase average A. The setting drives two variable shifts and a
   three-operand add in one stage and has only 70 % of the cycle after the
   port delay. A register on the setting would remove the path, but it
   delays the setting by one cycle against its description ("act at once"),
   so it was not changed.

``mkb_cpr_phasor`` joint sum V_J.
   The relative phasor from its table feeds the 24 × 12 bit multiplies of
   every lane from one register. The multiply fits the budget, and the
   failure by ideal clocks comes from the fan-out.

``mkb_foe`` estimator terms.
   The products of the first stage of ``mkb_foe_term`` are 12 × 12 bits and
   fit the budget. Each bit of the input symbol register feeds about nine
   multipliers, and the layout estimate misses the clock by 140 ps on this
   path in the whole unit, although every module meets it alone. A register
   per term would cut the fan-out but adds one clock to the estimator
   (29 + ``K`` becomes 30 + ``K``), so it was not changed.

``mkb_top`` at the test build.
   By the layout estimate the latest path lies in the equalizer adaptation,
   from the leak shift register to the tap registers of
   ``mkb_eq_adapt_update`` (−98 ps), and no other unit misses the clock. By
   ideal clocks the worst paths are a CORDIC iteration in the tentative
   carrier recovery (−467 ps, one add of 28 bits) and the products of the
   equalizer FIR (−429 ps), both before buffering.

Equalizer adaptation
--------------------

The adaptation unit was synthesized alone after the singularity guard, the
reduced delay line and the changes below. The figures follow the conventions
of the results above.

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - ``mkb_eq_adapt``, test
     - 674,155
     - 85,374
     - 10
     - 103,317
     - −516
     - −52
     - ``make synth SYNTH_BUILD=test SYNTH_TOP=mkb_eq_adapt``
   * - ``mkb_eq_adapt``, large
     - 1,918,936
     - 266,630
     - 58
     - 308,369
     - −914
     - −127
     - ``make synth SYNTH_BUILD=large SYNTH_TOP=mkb_eq_adapt``

The delay line of the large build takes 58 register-file macros, against 160
when it kept every sample, and the test build's 10 macros are unchanged. A run
took 3 minutes at the test build and 8 minutes at the large build, with a
peak of 7.3 GB. A first large run was killed for lack of memory while other
jobs shared the machine.

Before the changes the unit alone at the test build gave 659,949 cells,
83,008 registers, an area of 101,287, −446 ps by ideal clocks and −28 ps by
the layout estimate, on the path from the leak shift register through the
barrel shift and the tap sum into the tap accumulators.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Change
   * - ``mkb_eq_adapt_update``
     - The tap accumulator loop (leak shift, three-operand sum, saturation)
       was mapped to one ripple chain of 33 full adders.
     - The sum is a carry-save stage and a carry-select adder, the saturation
       is taken from the two top bits, and the leak enable is a register of
       its own. The result is unchanged.
   * - ``mkb_eq_adapt_update``
     - The step size came from the shared block pipeline register straight
       into 240 multipliers.
     - The step size is taken one clock earlier and registered in the update
       module, so the latency is unchanged.
   * - ``mkb_eq_adapt_grad``
     - The block sum of each gradient tap was one ripple chain of
       ``GRAD_W`` bits.
     - A carry-select adder of the same result.

After these changes the accumulator loop and the block sum are no longer
among the four worst paths of the estimate. The latest path runs from the
step size register to the μ·g products at both builds (−52 ps at the test
build in the run above, −1 ps in an earlier run of the same update logic,
−127 ps at the large build). The products are 16 × 16 and 17 × 17 bits, at
the budget, and the excess is the fan-out of one 16-bit register to 240
multipliers, which takes about 450 ps with its buffers. Splitting the step
size into two 8-bit halves with one more clock of delay gave −70 ps at the
test build, because the fan-out stays, so it was not kept. Synthesis joins
copies of the register written in the RTL, so copies would have to come from
synthesis itself, or the multiply would need a carry-save pipeline stage and
one clock more of update delay. Neither was done.
