Implementation
==============

The design is synthesized to the ASAP7 slow corner (regular threshold cells)
at 575 MHz, a period of 1,739 ps, against ``syn/mkb.sdc``. Every port of a
unit has a budget, the share of the cycle that the unit spends on its side
of the port (see `Ports of the units`_). ``make synth``
runs one build and one top (``SYNTH_BUILD``, ``SYNTH_TOP``), and the large
build with the top by unit (see `Units at the large build`_). ``make
synth-part-MODULE`` runs one module. The flow and its output files are
described in ``tools/README.rst``.

Each run gives two slack figures. The worst slack by ideal clocks is taken
before any buffering or sizing, with wires estimated by fan-out alone, so a
net of high fan-out shows a large negative slack that buffering removes. The
layout estimate adds wires, the clock tree and port buffers after repair, and
it is the figure that predicts whether the clock is met. Synthesis spends
spare time on area, so a path that meets the clock by the estimate mostly
does so by tens of picoseconds, and the estimate of one path can move by
that much between runs of almost the same RTL.

Results
-------

Cells include registers and macros. Area is in µm² and includes the macros.
Slack is in ps. Every figure comes from a run of the target named with it, on
the RTL as it stands after the changes described below, except where noted.

Units at the large build
~~~~~~~~~~~~~~~~~~~~~~~~

The large build is synthesized by unit. The whole small build peaked at
10.8 GB (``make synth SYNTH_BUILD=small``), and the large build holds about
three and a half times its cells, so a flat run of the large top does not fit in the
24 GiB of the machine. Earlier whole runs of the carrier recovery and of the
equalizer at this build ran out of memory or were stopped while still
growing.

``make synth SYNTH_BUILD=large`` runs the whole hierarchy in one make:

#. every unit of ``mkb_top`` alone, but for the ingress, the equalizer, the
   frequency-offset unit and the carrier recovery,
#. ``mkb_ingress_deskew`` and ``mkb_farrow`` alone, then ``mkb_ingress``
   with its four instances of each as black boxes. The other parts of the
   ingress are built in the glue, because the dc and the loops take the
   software reset and the commands straight from the ports of the unit, and
   the loops form q·a after a register,
#. ``mkb_eq_fir`` alone, then ``mkb_mimo_eq`` with its 128 filters as black
   boxes,
#. ``mkb_foe_term``, ``mkb_phasor_rom`` and ``mkb_derotate`` alone, then
   ``mkb_foe`` with its 64 pair terms, 64 phasor tables and the derotation
   products as black boxes,
#. ``mkb_cpr_normalize`` alone, then ``mkb_cpr_phasor`` with its 128
   normalizations as black boxes, then the other five clocked parts of the
   carrier recovery alone, and ``mkb_cpr`` with all six as black boxes.
   ``mkb_cpr_alpha_table`` has outputs that follow its inputs in the same
   clock, so it is built in the glue,
#. ``mkb_top`` with nine units as black boxes: ``mkb_ingress``,
   ``mkb_ted``, ``mkb_mimo_eq``, ``mkb_eq_adapt``, ``mkb_foe``,
   ``mkb_cpr``, ``mkb_slip``, ``mkb_demap`` and ``mkb_monitor``.

The other seven units (``mkb_rst_sync``, ``mkb_regs``, ``mkb_acq``,
``mkb_frame``, ``mkb_gearbox``, ``mkb_skid`` and ``mkb_capture``) are timed
in place: the top run builds them again and times them with their real
neighbours. The reset synchronizer holds two registers on the asynchronous
reset, and each of the others has a path from an input to an output or
logic behind its output registers (see `Ports of the units`_), which a box
cannot model. Their own runs are listed, but their cells and area are
counted in the top.

A run is repeated only when a file that it reads is newer than its result:
a source file of its hierarchy (``syn/rtl_deps.py``), the constraints, the
synthesis script, and for a boxed run the box model and the figures of its
boxes. ``syn/synth_table.py`` checks the same files again and writes the
table below to ``build/synth/large-summary.txt``. After writing it, the
target fails when a result is missing or stale, when a report line cannot
be read, when a run misses the clock by the layout estimate, when the
latest output of a boxed run misses its budget by the estimate, or when a
box has a path from an input to an output. A unit timed in place is judged
on its slack alone. Below the table the script lists every output that
misses its budget by ideal clocks (see `Outputs late against their
budgets`_).

Cells, registers and area of a boxed run leave its boxes out, and the total
counts each run once per instance. Latest output is the latest arrival at an
output port after the clock edge at the registers, and output slack is that
of the latest output against its budget, both from the layout estimate of
the run itself.

.. list-table:: ``make synth SYNTH_BUILD=large``
   :header-rows: 1

   * - Run
     - Instances
     - Cells
     - Registers
     - Area
     - Slack, ideal clocks
     - Slack, layout estimate
     - Latest output, ps
     - Output slack, ps
   * - ``mkb_ingress_deskew``
     - 4
     - 7,510
     - 1,200
     - 1,023
     - +128
     - +1
     - 116
     - +182
   * - ``mkb_farrow``
     - 4
     - 176,342
     - 30,274
     - 26,844
     - −2051
     - +2
     - 163
     - +28
   * - ``mkb_eq_fir``
     - 128
     - 32,779
     - 5,040
     - 4,854
     - −301
     - +8
     - 131
     - +35
   * - ``mkb_foe_term``
     - 64
     - 3,273
     - 420
     - 457
     - −54
     - +8
     - 109
     - +221
   * - ``mkb_phasor_rom``
     - 64
     - 504
     - 48
     - 54
     - −17
     - +9
     - 103
     - +289
   * - ``mkb_derotate``
     - 1
     - 192,900
     - 22,016
     - 26,212
     - −217
     - +1
     - 164
     - +37
   * - ``mkb_cpr_tentative``
     - 1
     - 753,269
     - 105,605
     - 107,881
     - −432
     - +15
     - 154
     - +15
   * - ``mkb_cpr_terms``
     - 2
     - 243,646
     - 20,955
     - 34,377
     - −263
     - +8
     - 137
     - +73
   * - ``mkb_cpr_scan``
     - 2
     - 316,244
     - 76,350
     - 48,877
     - −471
     - +8
     - 139
     - +40
   * - ``mkb_cpr_recursion``
     - 2
     - 129,176
     - 16,675
     - 19,106
     - −355
     - +9
     - 136
     - +81
   * - ``mkb_cpr_relative``
     - 1
     - 18,990
     - 3,295
     - 2,776
     - −82
     - +5
     - 133
     - +135
   * - ``mkb_cpr_normalize``
     - 128
     - 5,565
     - 981
     - 787
     - −47
     - +24
     - 111
     - +194
   * - ``mkb_rst_sync``
     - 0
     - 5
     - 2
     - 1
     - +1061
     - +985
     - 113
     - +985
   * - ``mkb_regs``
     - 0
     - 6,830
     - 1,525
     - 1,060
     - +29
     - +5
     - 618
     - +175
   * - ``mkb_acq``
     - 0
     - 781
     - 115
     - 110
     - −60
     - +16
     - 399
     - +478
   * - ``mkb_ted``
     - 1
     - 196,114
     - 29,599
     - 28,963
     - −263
     - +0
     - 177
     - +16
   * - ``mkb_eq_adapt``
     - 1
     - 2,169,437
     - 300,740
     - 340,655
     - −949
     - +4
     - 166
     - +25
   * - ``mkb_frame``
     - 0
     - 235,743
     - 59,042
     - 35,685
     - −115
     - +121
     - 282
     - +121
   * - ``mkb_slip``
     - 1
     - 41,517
     - 12,043
     - 6,071
     - −107
     - +9
     - 193
     - +28
   * - ``mkb_demap``
     - 1
     - 291,150
     - 35,228
     - 42,545
     - −228
     - +1
     - 154
     - +46
   * - ``mkb_gearbox``
     - 0
     - 75,463
     - 10,026
     - 10,170
     - −232
     - +41
     - 888
     - +41
   * - ``mkb_skid``
     - 0
     - 99,925
     - 27,985
     - 14,684
     - +454
     - +52
     - 835
     - +52
   * - ``mkb_monitor``
     - 1
     - 136,627
     - 27,130
     - 20,772
     - −337
     - +3
     - 189
     - +14
   * - ``mkb_capture``
     - 0
     - 16,585
     - 2,071
     - 14,129
     - +216
     - +0
     - 729
     - +251
   * - ``mkb_ingress``
     - 1
     - 668,822
     - 115,541
     - 100,438
     - −257
     - +8
     - 158
     - +8
   * - ``mkb_mimo_eq``
     - 1
     - 29,719
     - 10,633
     - 5,080
     - −383
     - +5
     - 435
     - +5
   * - ``mkb_foe``
     - 1
     - 113,946
     - 28,512
     - 17,127
     - −169
     - +48
     - 130
     - +78
   * - ``mkb_cpr``
     - 1
     - 136,751
     - 55,032
     - 47,808
     - −2716
     - +4
     - 131
     - +60
   * - ``mkb_cpr_phasor``
     - 1
     - 620,704
     - 112,355
     - 89,860
     - −496
     - +5
     - 141
     - +26
   * - ``mkb_top``
     - 1
     - 425,884
     - 100,778
     - 75,982
     - −185
     - +5
     - 763
     - +107

The total counts each run once per instance: 13,059,130 cells and
1,983,048 µm², with the logic of the top, of the units built in place and of
the glue of the ingress, the equalizer, the frequency-offset unit, the
carrier recovery and its phasor step. The rows come from one ``make synth
SYNTH_BUILD=large`` on the current RTL under the constraints of `Ports of
the units`_ and `Hold and clock uncertainty`_, whose 35 ps of setup
uncertainty every path pays, on four threads. The whole hierarchy took
37 minutes on a machine shared with simulations and layouts, each run
waiting for 8 GB of free memory. The top with its nine boxes meets the clock
by 5 ps, and every unit, part and glue meets the clock and
its output budget.

Built whole, ``mkb_ingress`` held 241,309 registers and its layout estimate
took a clock tree of 299 ps, so that every output left 16 ps after its
budget, although each leaves a register that drives nothing but its port.
Its glue has a tree of 279 ps, and its latest output, ``meta_o``, leaves
156 ps after the edge at the registers. The latest paths of the glue are the
products of ``mkb_ingress_gain``, from the copies of the coefficients and
from Q′ to the product registers, with 2 to 8 ps to spare. Those of
``mkb_monitor`` run from the input registers of ``mkb_monitor_phase`` to the
rotations and decisions of ``mkb_monitor_angles``, with 3 to 13 ps to spare,
and those of ``mkb_ted`` from the middle samples to the Gardner terms and
into the error filter of the loop, with 0 to 5 ps to spare.

``mkb_eq_adapt`` meets the clock by 4 ps, in the adder trees of the
gradient (level 2 to level 3 of a tap's sum), and by the same margin from a
word of the delay line (``u_delay_line.current_q``), whose registers the
estimate puts behind a clock gate, to a product of the gradient. The
comparison of the seed orientations at equal power meets the clock inside
these figures. The latest output leaves a coefficient register of
``u_update`` 166 ps after the edge, 25 ps inside its budget.
The glue of ``mkb_mimo_eq`` meets the clock by 5 ps, on the filter outputs
that it passes to ``sym_o``, and its window reaches the filters with 23 ps
to spare.

The seven units timed in place meet the clock in their own runs.

``mkb_foe`` is synthesized by its parts. Whole, it missed the clock by
148 ps under the uncertainty, on a product of d in ``mkb_foe_term``, with
wires estimated from the area of the whole unit, and that estimate had moved
by up to 150 ps between runs whose RTL differed only in paths far from the
latest one. The estimator and the NCO alone missed as well, by 177 and
175 ps, on the symbol squares and the lane offsets behind their input ports.
Each of them holds 64 copies of one module (the pair term, the phasor
table), which synthesis builds apart and times with the wires of the whole,
and a port read all over the part counts as a long wire there. The parts
are therefore the repeated modules and the derotation products. Each has
registered outputs, and its inputs take the defaults of `Ports of the
units`_.

The glue, which holds the estimator but for its terms, the NCO but for its
tables, the metadata and the join of the derotation, meets the clock by
48 ps, on the lane add of the NCO into the table of lane 21, and the
CORDIC of the estimator follows at the same slack. Its latest output leaves
130 ps after the edge. ``mkb_foe_term`` meets by 8 ps from the current
symbol to a product of d, ``mkb_phasor_rom`` by 9 ps from its phase input
to the cosine magnitude, and ``mkb_derotate`` by 1 ps from a phasor copy to
the low half of the real sum. The join of the halves, with the rounding
constant and the clamp, is built in the glue (``mkb_derotate_join``),
because an output of a box at 30 % leaves no time to reach an output of the
unit, which takes 30 % as well.

Each part of the carrier recovery reads its beat control and its clear from
registers of its own in the glue, and every output of ``mkb_cpr`` leaves a
register (see `Changes for timing`_). The glue with its six parts as boxes
meets the clock by 4 ps, from the tables of ``mkb_cpr_alpha_table`` to
``tables_i`` of ``mkb_cpr_recursion``, and its latest output leaves 131 ps
after the edge (``make LARGE_RULES=1 build/synth/mkb_cpr-large-boxed/figures.json
SYNTH_BUILD=large``).
Before these changes the glue missed by 26 ps from its beat control register
``ctrl_q`` to ``ctrl_i`` of ``mkb_cpr_tentative`` and by 11 ps from
``srst_i`` to ``clear_i`` of ``mkb_cpr_phasor``, and its status followed
``cfg_i`` in the same clock, so that it was refused as a box. Every part
meets the clock alone.

``mkb_cpr_phasor`` is itself synthesized as a glue, with its 128
normalizations (``mkb_cpr_normalize``, two per lane) as black boxes
(``make LARGE_RULES=1 build/synth/mkb_cpr_phasor-large-boxed/figures.json
SYNTH_BUILD=large``). Built whole, the part held 238,183 registers, and the
layout estimate took a clock tree of 299 ps, so that its outputs left
156 ps after the edge at the registers and missed their budget by 7 ps,
although each output register drives its port alone, and its joint sum
missed by 1 ps between registers. The normalizations hold 125,568
of those registers. Without them the glue has a tree of 278 ps and meets
the clock by 5 ps, from a symbol register to a product of the final
correction, and its latest output, ``phasor_o``, leaves 141 ps after the
edge, 26 ps inside its budget. ``floor_i`` passes through the glue to
every normalization, which gives it 50 % (see `Ports of the units`_), and
reaches them with 257 ps to spare. A normalization alone has a tree of
144 ps and meets the clock by 24 ps, in the Newton step of its reciprocal
square root, and its outputs leave registers that drive nothing but their
ports. The box model of ``mkb_cpr`` takes the area of the phasor step from
its boxed run, which includes the normalizations, and its budgets from the
constraints as before.

Ports of the units
~~~~~~~~~~~~~~~~~~

Every unit and part runs alone against ``syn/mkb.sdc``, which gives each of
its ports a budget: the time of the cycle that the module spends on its side
of the port, counted from the clock edge at its clock port. An output must
reach its port its budget after the clock edge, and an input has its budget
from the port to the registers behind it. The maximum delay of a port is the
period less its budget, and its minimum delay follows the hold budgets of
`Hold and clock uncertainty`_. The reset input is untimed in synthesis.

The budgets follow one rule. Along every connection, the output budget of
the driver, the wire and glue between the two modules and the input budget
of the receiver must fit in one period, and every budget is taken from the
clock trees and arrivals of the runs at the large build.

.. list-table:: Budgets in ``syn/mkb.sdc``
   :header-rows: 1

   * - Ports
     - Budget, ps
     - Share of the period
     - Maximum delay, ps
     - Reason
   * - Every output of a boxed unit or part, but those below
     - 522
     - 30 %
     - 1,217
     - A register launches at the end of the module's clock tree (up to
       299 ps) and its output leaves through a port buffer of about 32 ps,
       121 to 233 ps after that edge, at most 497 ps after the clock at the
       port.
   * - Every output of ``mkb_eq_adapt``
     - 574
     - 33 %
     - 1,165
     - The unit has the deepest tree of the boxed units, 305 ps for 297,427
       registers, and its coefficients leave up to 164 ps after its end.
   * - ``sym_o`` of ``mkb_eq_fir``
     - 435
     - 25 %
     - 1,304
     - The filter sits behind a tree of about 190 ps, and the glue of the
       equalizer passes its output to ``sym_o`` of ``mkb_mimo_eq``, which
       takes the 30 % of every unit.
   * - Every input of a boxed unit or part, but those below
     - 1,043
     - 60 %
     - 696
     - The driver takes 30 %, and 10 % is left for the wire and glue.
   * - Inputs driven by a register of the same run with no logic before the
       port: ``srst_i``, ``cfg_i`` and ``cpr_window_i`` of every unit, the
       inputs of ``mkb_slip`` and ``mkb_monitor`` from the registered outputs
       of ``mkb_frame``, ``framed_i`` of ``mkb_cpr``, both inputs of
       ``mkb_eq_fir``, and the clear, beat control, tables and registered
       symbols of the parts of ``mkb_cpr``
     - 1,391
     - 80 %
     - 348
     - The register shares the clock tree of the run that holds both and
       leaves within 10 %, and the wire takes another 10 %.
   * - ``modulation_i`` of every unit
     - 1,304
     - 75 %
     - 435
     - The modulation setting is one register whose net reaches 179 pins
       at the top, and its tree takes 15 %.
   * - Inputs of parts of ``mkb_cpr`` driven by a symbol delay
       (``sym_late_i`` of ``mkb_cpr_tentative``, ``sym_i`` of
       ``mkb_cpr_terms`` and ``mkb_cpr_phasor``)
     - 1,217
     - 70 %
     - 522
     - The read data of the register-file macro leaves 218 ps after the
       clock at the macro.
   * - ``floor_i`` of ``mkb_cpr_normalize``
     - 870
     - 50 %
     - 870
     - The glue of ``mkb_cpr_phasor`` passes its own ``floor_i`` of 60 % to
       the 128 normalizations, and 10 % is left for the net that spreads it.
   * - Every other port of a unit timed in place, in its own run
     - 1,217
     - 70 %
     - 522
     - The 30 % outside the port is the output budget of a box.
   * - Pins of ``mkb_top``, inputs and outputs
     - 1,217
     - 70 %
     - 522
     - 30 % is left to the chip.

The ADC inputs of ``mkb_ingress`` take the default of 60 %, the 70 % of the
block less 10 % for the wire to the pin. The budget of an output holds the
clock tree of its own run, because the box model releases the output that
long after the clock at the box. The budget of an input does not, because
the run of the unit adds its own tree to the time from the port to its
registers. ``framed_i`` of ``mkb_cpr`` is the AND of two registers of
``mkb_frame``, which the top run times against its 80 %.

Seven units are timed in place: ``mkb_rst_sync``, ``mkb_regs``,
``mkb_acq``, ``mkb_frame``, ``mkb_gearbox``, ``mkb_skid`` and
``mkb_capture``. The top run builds them again with their real neighbours
and times every path through them there, so a path from an input to an
output of such a unit is allowed. Their own runs give area and internal
paths only. Their reset, settings and modulation inputs take the budgets
above, and every other port takes 70 %. The summary judges them on their
slack alone.

In a boxed run, the model of each box (``syn/box_model.py``) releases every
output its budget after the clock and needs every input its budget before the
next edge. The script reads the period, the shares, the budgets by module
and the budgets by port from ``syn/mkb.sdc`` itself, so a box is timed in
the run that holds it by exactly the budgets with which its own run was
built. A path that crosses a port is timed up to the port in one run and
onward from it in the other, so the two runs time it whole. A box whose own
run has a path from an input port to an output port is refused by the box
model, which prints each such pair of ports. The path is found both among
the worst paths of the layout estimate and as the start of the worst path
of every output bit by ideal clocks.

The top run times the middle part of every connection between two boxes
against the box models, and times the units that are built in place whole.
The run of the glue of ``mkb_ingress``, ``mkb_mimo_eq``, ``mkb_foe``,
``mkb_cpr`` or ``mkb_cpr_phasor`` does the same for the connections inside
that unit or part.

.. list-table:: Budgets of the connections
   :header-rows: 1

   * - Connection
     - Output budget, ps
     - Input budget, ps
     - Sum, ps
     - Left for wire and glue, ps
   * - An output of a boxed unit or part to an input of another, but those
       below
     - 522
     - 1,043
     - 1,565
     - 174
   * - An output of ``mkb_eq_adapt`` to ``mkb_mimo_eq``
     - 574
     - 1,043
     - 1,617
     - 122
   * - An output of a filter to ``sym_o`` of ``mkb_mimo_eq``, across the glue
     - 435
     - 1,217 (the maximum delay of ``sym_o``)
     - 1,652
     - 87
   * - A register of the same run to an input of 80 %
     - 174 (the register)
     - 1,391
     - 1,565
     - 174
   * - The modulation register of ``mkb_regs`` to ``modulation_i``
     - 174 (the register)
     - 1,304
     - 1,478
     - 261
   * - A symbol delay of ``mkb_cpr`` to a part input
     - 348 (the macro)
     - 1,217
     - 1,565
     - 174
   * - ``floor_i`` of ``mkb_cpr_phasor`` to its normalizations, across the
       glue
     - 696 (the maximum delay of ``floor_i``)
     - 870
     - 1,565
     - 174
   * - A pin of the block to the ADC inputs of ``mkb_ingress``
     - 522 (the chip)
     - 1,043
     - 1,565
     - 174
   * - ``freq_word_o`` of ``mkb_ted`` to ``pll_freq_word_o``
     - 522
     - 522 (the chip)
     - 1,044
     - 695

A unit timed in place has no budget of its own in the top run, which times
each path from a box output through its logic to a register, a box input or
a pin with the real wire. Its own run assumes a driver that leaves at 30 %,
so it leaves nothing on paper for that wire. The same holds for the pins of
the APB and the stream.

The table below gives for every port of every unit and part at the large
build whether a register or RAM macro meets it directly
(``syn/port_sides.py`` on the netlist of its own run in the run above), and
the budget of each port that does not take the default of its side in
parentheses. A port marked box meets a part that is itself registered at
that port, but for ``floor_i`` of ``mkb_cpr_phasor``, which meets the logic of
its normalizations. A unit marked in place is timed in place. The reset input and
inputs that a unit leaves unused are left out.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - Inputs registered on entry
     - Inputs with logic before a register
     - Outputs from a register
     - Outputs with logic behind a register
   * - ``mkb_rst_sync`` (in place)
     -
     -
     - ``rst_no``
     -
   * - ``mkb_regs`` (in place)
     - ``output_status_i``
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``boundary_i``, ``capture_read_data_i``, ``capture_armed_i``, ``capture_filling_i``, ``capture_done_i``, ``ingress_status_i``, ``ted_status_i``, ``adapt_status_i``, ``foe_status_i``, ``cpr_status_i``, ``frame_status_i``, ``slip_status_i``, ``monitor_status_i``, ``acq_status_i``
     - ``pready_o``, ``srst_o``, ``cfg_o``, ``capture_cfg_o``, ``capture_arm_o``, ``capture_trigger_o``, ``capture_read_addr_o``
     - ``prdata_o``, ``pslverr_o``, ``irq_o``, ``capture_read_o``
   * - ``mkb_acq`` (in place)
     -
     - ``srst_i`` (80 %), ``cfg_i`` (80 %), ``modulation_i`` (75 %), ``block_i``, ``ingress_status_i``, ``ted_status_i``, ``adapt_status_i``, ``frame_status_i``, ``slip_status_i``
     - ``status_o``
     - ``cmd_o``
   * - ``mkb_ingress``
     - ``adc_xi_i``, ``adc_xq_i``, ``adc_yi_i``, ``adc_yq_i``, ``cfg_i`` (80 %)
     - ``srst_i`` (80 %), ``adc_valid_i``, ``cmd_i``
     - ``meta_o``, ``sample_o``, ``status_o``
     -
   * - ``mkb_ingress_deskew``
     -
     - ``valid_i``, ``restart_i``, ``rail_i``, ``int_delay_i``
     - ``window_o``
     -
   * - ``mkb_farrow``
     -
     - ``window_i``, ``frac_i``
     - ``y_o``
     -
   * - ``mkb_ted``
     -
     - ``srst_i`` (80 %), ``meta_i``, ``sample_i``, ``cfg_i`` (80 %), ``enable_i``
     - ``freq_word_o``, ``status_o``
     -
   * - ``mkb_mimo_eq``
     -
     - ``srst_i`` (80 %), ``meta_i``, ``sample_i``, ``coef_load_i``, ``coef_i``
     - ``bank_swap_o``, ``block_o``, ``meta_o``, ``sym_o`` (box)
     -
   * - ``mkb_eq_fir``
     -
     - ``window_i`` (80 %), ``coef_i`` (80 %)
     - ``sym_o`` (25 %)
     -
   * - ``mkb_eq_adapt``
     - ``eq_out_sym_i``, ``cpr_z_i``, ``cpr_phasor_i``
     - ``srst_i`` (80 %), ``eq_in_meta_i``, ``eq_in_sample_i``, ``eq_out_meta_i``, ``cpr_meta_i``, ``cpr_decision_i``, ``bank_swap_i``, ``cfg_i`` (80 %), ``modulation_i`` (75 %), ``cmd_i``
     - ``coef_load_o`` (33 %), ``coef_o`` (33 %), ``status_o`` (33 %)
     -
   * - ``mkb_foe``
     - ``sym_i``, ``cfg_i`` (80 %)
     - ``srst_i`` (80 %), ``meta_i``, ``freeze_i``, ``average_restart_i``
     - ``meta_o``, ``sym_o``, ``status_o``
     -
   * - ``mkb_foe_term``
     -
     - ``current_i``, ``previous_i``
     - ``term_re_o``, ``term_im_o``
     -
   * - ``mkb_phasor_rom``
     -
     - ``phase_i``
     - ``phasor_o``
     -
   * - ``mkb_derotate``
     - ``sym_i``, ``phasor_i``
     -
     - ``halves_o``
     -
   * - ``mkb_cpr``
     -
     - ``srst_i`` (80 %), ``meta_i``, ``sym_i``, ``quadrant_i``, ``sf_start_i``, ``framed_i`` (80 %), ``cfg_i`` (80 %), ``modulation_i`` (75 %), ``joint_allowed_i``
     - ``meta_o``, ``z_o``, ``decision_o``, ``tentative_o``, ``phasor_o``, ``status_o``
     -
   * - ``mkb_cpr_tentative``
     - ``sym_late_i`` (70 %)
     - ``clear_i`` (80 %), ``ctrl_i`` (80 %), ``sym_i`` (80 %), ``sym_cross_i`` (80 %)
     - ``sym_late_o``, ``tentative_o``, ``turn_o``
     -
   * - ``mkb_cpr_terms``
     -
     - ``clear_i`` (80 %), ``ctrl_i`` (80 %), ``sym_i`` (70 %), ``tentative_i``, ``tables_i`` (80 %)
     - ``x_o``
     -
   * - ``mkb_cpr_scan``
     -
     - ``clear_i`` (80 %), ``ctrl_i`` (80 %), ``x_i``, ``tables_i`` (80 %)
     - ``y_o``
     -
   * - ``mkb_cpr_recursion``
     - ``y_i``
     - ``clear_i`` (80 %), ``ctrl_i`` (80 %), ``tables_i`` (80 %)
     - ``v_o``
     -
   * - ``mkb_cpr_relative``
     - ``leak_shift_i``
     - ``clear_i`` (80 %), ``valid_i`` (80 %), ``restart_i`` (80 %), ``v_x_i``, ``v_y_i``, ``floor_i``
     - ``relative_o``
     -
   * - ``mkb_cpr_normalize``
     -
     - ``v_i``, ``floor_i`` (50 %)
     - ``phasor_o``, ``hold_o``
     -
   * - ``mkb_cpr_phasor``
     - ``v_i``, ``sym_i`` (70 %)
     - ``clear_i`` (80 %), ``ctrl_i`` (80 %), ``relative_early_i`` (80 %), ``floor_i`` (box)
     - ``v_o``, ``v_joint_o``, ``z_o``, ``decision_o``, ``phasor_o``, ``held_o``
     -
   * - ``mkb_frame`` (in place)
     - ``z_i``
     - ``srst_i`` (80 %), ``meta_i``, ``decision_i``, ``cpr_in_meta_i``, ``cfg_i`` (80 %), ``search_i``
     - ``meta_o``, ``z_o``, ``decision_o``, ``preamble_quadrant_valid_o``, ``preamble_quadrant_o``, ``status_o``
     - ``cpr_sf_start_o``, ``cpr_framed_o``
   * - ``mkb_slip``
     - ``z_i`` (80 %), ``preamble_quadrant_i`` (80 %)
     - ``srst_i`` (80 %), ``meta_i`` (80 %), ``decision_i`` (80 %), ``preamble_quadrant_valid_i`` (80 %), ``cfg_i`` (80 %)
     - ``quadrant_o``, ``meta_o``, ``z_o``, ``decision_o``, ``status_o``
     -
   * - ``mkb_demap``
     - ``decision_i``
     - ``srst_i`` (80 %), ``meta_i``, ``z_i``, ``modulation_i`` (75 %), ``cfg_i`` (80 %), ``scale_x_i``, ``scale_y_i``
     - ``meta_o``, ``llr_o``
     -
   * - ``mkb_gearbox`` (in place)
     -
     - ``srst_i`` (80 %), ``meta_i``, ``llr_i``, ``modulation_i`` (75 %), ``locked_i``, ``skid_full_i``, ``skid_reserve_free_i``
     -
     - ``push_o``, ``push_data_o``, ``push_last_o``, ``push_user_o``, ``push_close_o``, ``status_o``
   * - ``mkb_skid`` (in place)
     -
     - ``push_i``, ``push_data_i``, ``push_last_i``, ``push_user_i``, ``push_close_i``, ``m_axis_tready_i``
     - ``reserve_free_o``
     - ``full_o``, ``m_axis_tdata_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``m_axis_tuser_o``
   * - ``mkb_monitor``
     - ``modulation_i`` (75 %), ``cpr_phasor_i``
     - ``srst_i`` (80 %), ``cfg_i`` (80 %), ``cpr_window_i`` (80 %), ``frame_meta_i`` (80 %), ``frame_z_i`` (80 %), ``frame_decision_i`` (80 %), ``slip_status_i``
     - ``status_o``
     -
   * - ``mkb_capture`` (in place)
     -
     - ``srst_i`` (80 %), ``cfg_i`` (80 %), ``arm_i``, ``trigger_software_i``, ``trigger_slip_i``, ``trigger_lock_loss_i``, ``eq_meta_i``, ``eq_sym_i``, ``cpr_meta_i``, ``cpr_z_i``, ``read_i``, ``read_addr_i``
     - ``armed_o``, ``done_o``
     - ``read_data_o``, ``filling_o``

Hold and clock uncertainty
^^^^^^^^^^^^^^^^^^^^^^^^^^

The minimum delays of the ports compose along every connection, as the
budgets do. Every input is credited with data that holds for 87 ps, 5 % of
the period, after the clock edge at the clock port of its module, so its
minimum delay is +87 ps. Every output must hold its value for 117 ps after
the edge at its own clock port, so its minimum delay is −117 ps. The
difference of 30 ps is the skew allowed between the clock pins of two
units, whose clock trees are built in separate runs. The clock of the top
must reach the clock pins of two connected units within that skew at each
corner, and in setup the same skew is taken from the time left for the wire
and glue. Each run therefore checks its own side of a connection: the
driver that its output holds long enough, and the receiver that its
registers are safe behind the credit.
This holds for every connection between units in ``mkb_top`` and between
the glue of a split unit and its parts. The pins of ``mkb_top`` take the
same credit and hold against the chip.

Inside one run the propagated clock tree gives the skew between two
registers exactly, so the hold uncertainty is only a margin for variation
along the trees, because no derate is set. The setup uncertainty is the
cycle jitter of the clock. Both runs of a connection count the uncertainty
at their ports, so a connection between two units holds 35 ps more for
jitter than it needs, out of the 174 ps that the budgets leave for the wire
and glue, and 15 ps more for hold.

.. list-table:: Hold budgets, uncertainty, drive and load in ``syn/mkb.sdc``
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Minimum delay of every input
     - +87 ps
     - The credit of 5 % of the period.
   * - Minimum delay of every output
     - −117 ps
     - The credit of the receiver and 30 ps of skew between the clock pins
       of two units.
   * - Setup uncertainty
     - 35 ps
     - Cycle jitter of the 575 MHz clock, 2 % of the period.
   * - Hold uncertainty
     - 15 ps
     - Variation along the clock trees, with no derate set.
   * - Driving cell of every input but the clock
     - ``BUFx2_ASAP7_75t_R``
     - The output port buffer of another unit.
   * - Load of every output
     - 4 fF
     - The input of such a buffer (0.51 fF) and about 20 µm of wire at
       0.17 fF/µm before the first repeater of the top.

The driving cell is named without its library, so each corner takes its
own. The layout writes the constraints of each of its stages with the slow
library named on these lines, and its timer still takes the fast cell at
BC: in a check of one port the input slew was 5.2 ps at BC and 10.5 ps at
WC with and without the library named. Timing views of a unit for a
hierarchical assembly, which the flow does not make, must be made from
``syn/mkb.sdc`` itself, not from those stage files.

Synthesis is judged on setup alone, and the box model has no minimum delay,
so hold is checked and repaired in the layout of each unit at both corners.

Outputs late against their budgets
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

By ideal clocks, which leave the clock tree out, no output of any run above
arrives after its budget. The duplicated registers of ``sample_o`` in
``mkb_ingress``, ``sym_late_o`` in ``mkb_cpr_tentative`` and ``v_o`` in
``mkb_cpr_phasor`` drive their ports alone. The outputs of the units timed
in place that follow an input in the same clock (``cmd_o`` of ``mkb_acq``,
``capture_read_o`` of ``mkb_regs``, ``cpr_sf_start_o`` of ``mkb_frame`` and
the push outputs and ``status_o`` of ``mkb_gearbox``) are on time against
their budget of 70 % in their own runs, and the top run times them with
their neighbours.

Whole block
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - test
     - 1,512,406
     - 235,693
     - 34
     - 235,325
     - −358
     - +36
     - ``make synth SYNTH_BUILD=test``
   * - small
     - 3,679,220
     - 570,079
     - 83
     - 570,646
     - −336
     - +61
     - ``make synth SYNTH_BUILD=small``

Other builds of single units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Cells
     - Registers
     - Area
     - Worst slack, ideal clocks
     - Slack, layout estimate
     - Target
   * - ``mkb_cpr``, small
     - 832,331
     - 131,310
     - 128,256
     - −776
     - −20
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_cpr``
   * - ``mkb_foe``, small
     - 139,317
     - 21,553
     - 19,770
     - −166
     - −82
     - ``make synth-part-mkb_foe SYNTH_BUILD=small``
   * - ``mkb_eq_adapt``, small
     - 1,333,864
     - 180,953
     - 208,294
     - −315
     - +58
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_eq_adapt``
   * - ``mkb_monitor``, small
     - 80,810
     - 17,510
     - 12,344
     - −379
     - +2
     - ``make synth SYNTH_BUILD=small SYNTH_TOP=mkb_monitor``

These rows come from runs on earlier RTL, the carrier recovery before the
last change to the joint sum of ``mkb_cpr_phasor``, but for ``mkb_foe``,
which is run whole on the current RTL under the 35 ps of setup uncertainty.
It misses the clock by 82 ps on a product of d in ``mkb_foe_term``, by the
timing of the whole unit, and its latest output leaves at 189 ps. The same
logic with the join of the derotation inside ``mkb_derotate`` missed by
14 ps on the same product of another pair, so at this build too the
estimate of the whole unit moves by tens of picoseconds between runs of
equal logic. A run of the carrier
recovery before the change to ``mkb_cpr_scan`` and the copies of ê missed by
58 ps, on a path through the table select of a scan combine, and that path
now meets the clock. The latest path runs from a copy of ê to a product of
the joint sum, as in ``mkb_cpr_phasor`` at the large build, and its module
estimate shows it 1 ps late. The next are the Newton product of the
reciprocal square root and the product (q.re + q.im)(q.re − q.im) of the
fourth power, each with 2 ps to spare. The CORDIC stages of the tentative
pass meet the clock by more than 4 ps.

Area by build
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area
     - Source
   * - large
     - 13,059,130
     - 1,983,048
     - total of `Units at the large build`_, ``make synth SYNTH_BUILD=large``
   * - small
     - 3,679,220
     - 570,646
     - ``make synth SYNTH_BUILD=small``

The large figures count every run once per instance, with the logic of the
top, of the units built in place and of the glue of the ingress, the
equalizer, the frequency-offset unit, the carrier recovery and its phasor
step, and they equal the area of the top run
with its boxes.

Multipliers
~~~~~~~~~~~

``make multipliers`` counts the real multipliers of each unit from a
word-level reference of its RTL, built without optimization, at the build
given by ``SYNTH_BUILD``. A real multiplier is a product of which neither
operand is a constant. A product by a constant is built from shifts and adds
and is not counted. The budgets are those of the architecture.

.. list-table:: Large build, ``make multipliers SYNTH_BUILD=large``
   :header-rows: 1

   * - Unit
     - Real multipliers
     - Budget
   * - ``mkb_mimo_eq``
     - 15,360
     - 15,360 (16·NTAPS·LANES)
   * - ``mkb_eq_adapt``
     - 4,549
     - 3,840 for the gradient (16·NTAPS·GRAD_LANES)
   * - ``mkb_cpr``
     - 5,057
     - 3,840 (about 30 per lane and polarization)
   * - ``mkb_ingress``
     - 3,332
     - 2,500
   * - ``mkb_foe``
     - 1,668
     - 1,300 with the NCO
   * - ``mkb_demap``
     - 514
     -
   * - ``mkb_ted``
     - 512
     -
   * - ``mkb_monitor``
     - 306
     -
   * - Others
     - 0
     -
   * - Total
     - 31,298
     -

The budget of the adaptation covers its gradient alone, and the count of the
unit includes the error path and the step-size products. The ingress is 832
multipliers above its budget. The frequency-offset unit is 368 above, because
each of the 512 products of its derotation is formed as two products of
12 × 6 bits, counted apart. The row of ``mkb_cpr`` comes from a later run
with the carrier recovery in ``MULTIPLIER_MODULES``, after the changes for
timing of its normalization and joint sum, and counts split products apart
in the same way (see below).

The carrier recovery had 5,047 real multipliers at the large build, about 39
per lane and polarization. Three steps used general multipliers where none is
needed, and they now give exactly the same values without them (see the
carrier recovery chapter): the real part of the fourth power as one product
in place of two squares, the terms r·m̃* as signed sums scaled by a constant
constellation level, and y₀² of the reciprocal square root as a table. The
count by part, each part counted once:

.. list-table:: ``make multipliers SYNTH_BUILD=large`` with the parts in ``MULTIPLIER_MODULES``
   :header-rows: 1

   * - Part
     - Instances
     - Before the change
     - Now
   * - ``mkb_cpr_tentative``
     - 1
     - 1,344
     - 1,216
   * - ``mkb_cpr_terms``
     - 2
     - 512
     - 256
   * - ``mkb_cpr_scan``
     - 2
     - 240
     - 240
   * - ``mkb_cpr_recursion``
     - 2
     - 130
     - 130
   * - ``mkb_cpr_relative``
     - 1
     - 18
     - 28
   * - ``mkb_cpr_phasor``
     - 1
     - 1,920
     - 2,560
   * - ``mkb_cpr_alpha_table``
     - 1
     - 1
     - 1
   * - ``mkb_cpr``
     - 1
     - 5,047
     - 5,057

The count takes each half of a split product apart: the 512 products of
24 × 6 bits of the joint sum, and in each of the 130 normalizations the
four products of the scaling and the four of the Newton step (see `Changes
for timing`_). Counted as whole products the unit has 4,281 multipliers,
about 33 per lane and polarization and 441 above the budget. The
rest lie in the complex products that take four multipliers each: the
tentative derotation and the final correction of both polarizations, and the
two rotations of joint mode. Each could take three, but only with the sum of
the components of each operand registered a stage ahead. In each of them one
operand is formed in the stage before the products, by the phasor table, the
hold of the phasors or the join, so the sums would need a second output of
that step or a stage more of latency. This has not been done.

Run times
~~~~~~~~~

On a machine shared with other jobs, with two threads, ``make synth
SYNTH_BUILD=large`` took 13 minutes for every run of the hierarchy. The
largest runs were ``mkb_eq_adapt`` (3.5 minutes, peak 5.8 GB),
``mkb_ingress`` (1.8 minutes, 3.9 GB), ``mkb_cpr_tentative`` (1 minute, 2.1 GB) and the top with its
boxes (1 minute, 1.9 GB). Every other run took under 31 seconds and
1.3 GB, and the glue of the equalizer 2 seconds. With the ingress split
and four threads, its glue took 3 minutes with a peak of 2.6 GB, and
``mkb_farrow`` 40 seconds with 1 GB. With four threads, the glue of
``mkb_cpr_phasor`` took 2 minutes with a peak of 2.2 GB, and
``mkb_cpr_normalize`` 1 second. A run whose result was
newer than its inputs was taken as it stood, so a second invocation on
unchanged RTL took 18 seconds. The carrier recovery at the small build took
9 to 13 minutes with 2.3 GB, and the whole block 3 to 9 minutes at the test
build, with a peak of 5.4 GB.

The small row is a run of the RTL of this release with two threads, under
the budgets of `Ports of the units`_, which set only the pins of the top in
a flat run. It took 6 minutes (9 minutes of processor time) with a peak of
10.8 GB, and its latest path lies in an adder tree of the adaptation's
gradient, from the first level to the second. The test row is a run on earlier RTL with a
peak of 5.4 GB, whose latest path ran from the adaptation's delay line into
a gradient product. The registers by unit below are from a test build run
before this release cycle's last changes, those of the two kept CORDIC
instances (1,057 each) counted in ``u_cpr``. The netlist is flat but for
those instances, so other cells cannot be given per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
   * - ``u_eq_adapt``
     - 92,313
   * - ``u_mimo_eq``
     - 43,880
   * - ``u_cpr``
     - 36,646
   * - ``u_monitor``
     - 19,772
   * - ``u_ingress``
     - 17,147
   * - ``u_frame``
     - 7,677
   * - ``u_foe``
     - 7,136
   * - ``u_demap``
     - 2,311
   * - ``u_skid``
     - 2,065
   * - ``u_ted``
     - 1,816
   * - ``u_regs``
     - 1,444
   * - ``u_slip``
     - 835
   * - ``u_gearbox``
     - 694
   * - ``u_capture``
     - 156
   * - ``u_acq``
     - 103
   * - ``u_rst_sync``
     - 2

Changes for timing
------------------

Every change below keeps the results bit exact, except that the small and
large builds of the frequency-offset estimator take half the pairs, that
the carrier CORDIC of the monitor drops two bits and that the relative phase
of the carrier recovery takes its first angle one cycle later after a
reset. The first change to ``mkb_foe_term``, the registered inputs of the
monitor and the output registers of the carrier recovery change a latency.
The frequency-offset changes are described in its chapter and the monitor
changes in the monitor chapter.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Change
   * - ``mkb_ingress_gain``, ``mkb_cpr_tentative``, ``mkb_cpr_phasor``
     - The register behind ``sample_o`` of ``mkb_ingress``, ``sym_late_o``
       and ``v_o`` also fed logic inside its unit, and the output arrived
       312 to 400 ps after the clock by ideal clocks, before the clock tree
       of the unit is counted.
     - Each of these registers is held twice, one copy for the port and one
       for the logic inside. The copies are kept apart in synthesis, and
       latency and values are unchanged.
   * - ``mkb_monitor``
     - The update flag of ``status_o`` was loaded from the same net as the
       enable of every published result. The layout estimate delayed the
       clock of the flag by 100 ps to meet that net, and the output missed
       its budget by 53 ps at the large build.
     - The write step is decided a clock ahead in a register of its own, and
       the flag loads from a kept copy of it and the software reset alone.
       Latency and values are unchanged.
   * - ``mkb_ted``
     - The sum of the two 11 × 11 bit contrast products of a lane, formed in
       the stage of the products, missed by 21 ps at the large build, and a
       26-bit add of the contrast tree by 16 ps.
     - The two products are registered apart, and the 4·``LANES`` products
       are summed in low and high trees of one level more, as the Gardner
       terms are. The two sums are joined on the way into the loop in place
       of the register that held the whole sum, so the latency is unchanged.
   * - ``mkb_cpr``
     - With its six parts as boxes, the glue missed by 26 ps from its beat
       control register ``ctrl_q``, which drove the pins of several parts, to
       ``ctrl_i`` of ``mkb_cpr_tentative``, and by 11 ps from ``srst_i`` to
       ``clear_i`` of ``mkb_cpr_phasor``.
     - Each instance of a part reads a copy of the beat control of its own,
       and the delay line to the next part another, so that no glue register
       drives the pins of two parts. Each part takes its clear one clock
       after the glue, from a register of its own that is set during the
       hardware reset, and the first beat after a software reset takes the
       relative phase as 0. The latency is unchanged.
   * - ``mkb_cpr``
     - The symbols, decisions, tentative decisions and phasors left through
       the gate that zeroes the words of an invalid beat, the status followed
       ``cfg_i`` and the pending flag of the alpha-power table in the same
       clock, and ``meta_o`` left a RAM macro. A box model has no arc for
       such outputs, and the pending flag reached the status 891 ps after the
       clock edge.
     - The gate sits ahead of new output registers, the status is registered
       with them, and the metadata delay ends one stage short so that
       ``meta_o`` leaves a register. The latency is one cycle longer, 77, 84
       and 92 cycles at 4, 16 and 64 lanes.
   * - ``mkb_foe_term``
     - Each bit of the input symbol register fed about nine multipliers of
       12 × 12 bits across the whole unit, and the layout estimate missed
       the clock by 140 ps at the large build.
     - The estimator's term forms d = r(k)·r*(k − 1) from three products
       over registered operand sums, c(a + b), b(c − e) and a(c + e), in
       place of four products. The sums take a stage of their own, so the
       estimator is one clock longer, and each bit of the input register
       now drives one squarer and two adders.
   * - ``mkb_foe_estimator``
     - The large build had 1,792 multipliers in the unit against the plan's
       1,300.
     - The small and large builds take half the pairs, chained as (k, k + 1)
       over the first half of the beat, which leaves 1,092 multipliers at the
       large build (1,156 since the change of d⁴ below). The power is formed
       once per symbol of the chain, outside the terms. Most symbols of the chain feed two terms, so the earlier
       symbol of each pair comes from a second input register that synthesis
       keeps apart. Each bit of the input register drives at most one squarer,
       one adder and two registers, and each bit of the copy two adders and one
       register. The cost in accuracy is given in the frequency-offset
       chapter.
   * - ``mkb_foe_term``
     - With the chained pairs, the product of d⁴, (u + v)(u − v) of
       16 × 16 bits with its rounding, missed the clock by 136 ps in every
       term when the whole unit was timed with the estimate's wires, at the
       large build.
     - The real part of d⁴ is formed as u² − v². The two squares of 15 bits
       are registered beside the product uv in the stage that held the
       adders of the factors, and the subtraction and rounding take the last
       stage. The latency is unchanged, and each term holds one multiplier
       more, 1,156 in the unit at the large build. The layout estimate of the
       unit meets the clock by 1 ps.
   * - ``mkb_foe_term``, ``mkb_foe_estimator``
     - After the split of the derotation products the unit grew by 4.4 %,
       and by the timing of the whole unit the stage of d⁴ (the squares of
       u and v and the product uv with its rounding) missed by 20 ps at the
       large build and 87 ps at the small build. With that stage pipelined,
       the leaky average missed by 136 ps at the large build, from the
       settings register, whose leak bits selected the three variable
       shifts of 32 bits. With a copy of the leak for each shift it still
       missed by 28 ps at the small build, from a copy to the average.
     - The term takes eight clocks. The stage after d² registers u + v, and
       the next forms u², v² and (u + v)², so that uv is
       ((u + v)² − u² − v²) / 2 in the last stage. Three squares replace two
       squares and a product, so the multiplier count is unchanged. The
       average reads three kept copies of the leak setting, loaded with the
       settings register, and takes the bit below the cut as the lowest bit
       of {A, 0} shifted by s. The step follows the estimate one clock later,
       as the frequency-offset chapter states, and every other result is
       unchanged.
   * - ``mkb_cpr_relative``
     - ``cfg_i.relative_leak_shift`` drove two variable shifts and the
       three-operand add of the relative-phase average in one stage, with
       70 % of the cycle after the port delay (−32 ps at the small build).
     - The setting passes one register. A new value reaches the average one
       clock later, as the carrier recovery chapter states.
   * - ``mkb_ted``
     - At 64 lanes the full-width adders at the top of the detector's sum
       tree were built as ripple-carry chains of 28 bits and missed the
       clock by 17 ps.
     - The two 10 × 11 bit products of a lane and their sum form one stage,
       no larger than one 16 × 16 bit multiply. The stage this frees holds
       a final add, and the sum tree is split into a tree of the low 11 bits
       and a tree of the upper bits, so that no adder in either is wider
       than 19 bits. The latency and every result are unchanged.
   * - ``mkb_monitor_accum``
     - The adders of the error sum tree, up to 32 bits wide, were built as
       ripple-carry chains, and its third level missed the clock by 18 ps at
       the large build.
     - As in ``mkb_ted``, the two 13 × 13 bit squares of a lane and their sum
       form one stage. The stage this frees holds the add that joins a tree
       of the low 12 bits of the error powers and a tree of the upper 13
       bits, and no adder in either tree is wider than 20 bits. The latency
       and every result are unchanged.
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
   * - ``mkb_cpr_phasor``
     - The relative phasor ê was read from its table into one register that
       fed the 24 × 12 bit products of the joint sum in all lanes. The path
       from it missed the clock by 124 ps at the large build.
     - The table is read one clock earlier, and its output is registered
       again in one copy per four lanes, so that a bit drives eight
       multipliers. The second reading of ê, for Y in joint lanes, is copied
       in the same way. The path now meets the clock by 16 ps.
   * - ``mkb_cpr_tentative``
     - The last register of the ê⁴ delay fed the joint products of every
       sub-block and missed the clock by 17 ps at the large build.
     - The delay is one register shorter, and its last stage is one copy per
       four sub-blocks. The path now meets the clock by 22 ps.
   * - ``mkb_cpr``
     - Each bit of the input symbol register fed the symbol delay line and
       the three 12 × 12 bit multipliers of the fourth power in its lane, and
       the whole unit missed the clock by 44 ps at the small build on the
       cross product.
     - The fourth powers read two copies of the input register, one for the
       squares and one for the cross product, and the register itself feeds
       only the delay line.
   * - ``mkb_cpr_terms``
     - With the change above, the small build missed by 75 ps from the beat
       control to the products of the leaving term. The bank of each lane
       was selected in the same stage as its 17 × 16 bit multiplies.
     - The two weights of a lane are selected and registered one stage
       earlier, into registers that each polarization keeps for itself.
   * - ``mkb_cpr``, ``mkb_cpr_scan``
     - The two polarizations hold equal control values, and synthesis merged
       their registers, so that one register drove the table selects or the
       segment muxes of both. The latest paths of the small build moved
       between these after the change above (−36 ps to −98 ps).
     - The last stage of the join control is one copy per polarization, and
       the right-node flag of each scan node is kept in each polarization.
       The small build now meets the clock by 5 ps, and its latest path runs
       from a selected weight of the terms to its product.
   * - ``mkb_eq_adapt_update``
     - One step-size register fed all 16·NTAPS multipliers of the update
       (240 at 15 taps) through a shared Booth recoding. The layout estimate
       missed the clock by 25 ps at the large build and by 180 ps in the
       whole block at the test build. Plain copies of the register were
       joined back into one by synthesis. Once this path was mended, the
       leak shift, which drives the shifters of all 8·NTAPS accumulators,
       missed by 48 ps in the whole block.
     - Every tap of every filter registers its own copies of the step size,
       the leak shift and its nonzero flag, marked with the ``keep``
       attribute so that synthesis leaves the copies apart. Each copy is
       loaded in the same clock as the single register was.
   * - ``mkb_eq_adapt``
     - Each bit of the error register fed 4·NTAPS multipliers of the
       gradient, and in the whole block at the test build the path to the
       products missed by 74 ps.
     - The error is registered in one copy per input polarization and group
       of four taps, each marked ``keep``, so that a bit feeds at most eight
       multipliers. The error power reads the first copy.
   * - ``mkb_regs``
     - The read value of a request was formed by a chain of selects, one for
       each setting and counter, behind the case of the fixed addresses. The
       path from ``paddr_i`` to the read data register missed the clock by
       51 ps in the whole block at the test build.
     - The address selects are one-hot, so the fixed registers, the settings
       and the counters are each selected by an AND-OR of their words, and
       the three words are ORed. The legality check of a write is ORed in the
       same way. The APB timing is unchanged.
   * - ``mkb_cpr``
     - The last register of the flag delay held the valid flag that zeroes
       every output word of an invalid beat. The path from it through the
       gates to the products of ``mkb_monitor_angles`` missed the clock by
       12 ps in the whole block at the test build.
     - The gates of each lane read their own copy of the last stage of the
       flag, marked ``keep``, loaded in the same clock as the flag.
   * - ``mkb_monitor_moment``
     - The sum of squares added each square into its low 32 bits in one
       33-bit add, which missed the clock by 29 ps in the whole block at the
       test build.
     - The low 32 bits are kept in two parts of 16 bits. Each part takes the
       carry of the part below one cycle later, and the carries still in
       flight are added to the upper parts at the output, so the sums that
       are read are unchanged.
   * - ``mkb_cpr``, ``mkb_cpr_tentative``, ``mkb_cpr_phasor``
     - With its ports timed as in place, the tentative pass still missed by
       96 ps at the large build, from the read data of the RAM macros of the
       symbol delay, which leave 218 ps after the clock, to the products of
       the derotation. The final correction read its symbols from RAM macros
       in the same way.
     - Both symbol delays end one stage short, and each part registers the
       read data before its products. The latency is unchanged.
   * - ``mkb_cpr_phasor``
     - With its ports timed as in place, the part missed by 66 ps at the
       large build from a copy of ê to the products of the joint sum. Each
       bit of a copy fed eight multipliers of 24 × 12 bits.
     - The copies of ê for the joint sum are one per two lanes, so each bit
       feeds four. The copies for Y stay one per four lanes.
   * - ``mkb_cpr_scan``
     - In the unit at the small build the latest path (−58 ps) ran from a
       register of the beat control, which synthesis had merged with the
       equal registers of the other polarization and of the join control,
       through the table select of a combine to its 24 × 17 bit multiply.
     - Past the first level of the scan the weight of each combine is
       selected one stage ahead, into a register kept in each polarization.
       The first level still selects in the stage of its multiply.
   * - ``mkb_monitor_accum``
     - The error sum added each beat into its low 32 bits in one 33-bit add,
       15 ps late in the whole block at the small build.
     - Both window sums are kept in parts of 16, 16 and 8 bits in the same
       way as the sums of squares of ``mkb_monitor_moment``. The latency and
       the sums are unchanged.
   * - ``mkb_monitor_phase``
     - The products of ``mkb_monitor_angles`` read ``cpr_z_i``,
       ``cpr_phasor_i`` and the decisions straight from the ports, and
       ``modulation_i`` fanned out to every lane, 231 ps late at the large
       build with the port delay.
     - The phase units register their inputs and the symbol of the sample
       lane, and ``modulation_i`` passes one register in ``mkb_monitor``.
       The monitor chapter gives the latency.
   * - ``mkb_monitor_angles``
     - A CORDIC stage of the carrier phase (adders of 28 bits) and the
       general product that scales the radial error were up to 11 ps and
       13 ps late at the small build.
     - The residual CORDIC takes the 21 bits its products can reach, and the
       carrier CORDIC the products shifted right by two bits, 20 bits, as the
       monitor chapter states. The radial error is scaled by one of three
       constant products chosen by the point class.
   * - ``mkb_monitor_phase``
     - The serial multiplier added a 32-bit operand each clock, 11 ps late at
       the large build.
     - The squares of the means and the two scalings run on two multipliers
       whose wide operand is the one shifted through, so neither adds more
       than 18 bits a clock.
   * - ``mkb_eq_adapt_update``
     - The product of a step-size copy with the high part of the gradient,
       17 × 17 bits, was the latest path of the whole block at the test
       build, 40 ps late by the timing of the whole netlist. A copy of the
       step size for each part of a tap had left the figure unchanged.
     - The step size is split into its two bytes, so each part of a tap
       forms four products of at most 9 × 17 bits. Only the product of the
       low byte and the low 16 bits of g is truncated, because the other
       three are multiples of 256. The next stage adds the four products in a
       low half of 21 bits and a high half of 22 bits, and the saturation
       stage adds the carries of the low half into the high half first. The
       update delay and every result are unchanged.
   * - ``mkb_ingress_gain``
     - Each bit of a copy of the gains fed the products of eight samples,
       and the whole block at the small build missed by 42 ps from a copy of
       the quadrature gain to its products.
     - One copy of each coefficient is kept per four samples.
   * - ``mkb_nco``, ``mkb_derotate``
     - Each bit of the phasor register of an NCO lane fed the four products
       of both polarizations in the derotation, and ``mkb_foe`` missed the
       clock by 18 ps at the small build on that path. At the large build
       the unit then missed by 35 ps from the last symbol stage, whose bits
       each fed two products of 12 × 12 bits, each with the rounding
       constant, in one stage.
     - The lane add of the NCO feeds the table read in the same clock, which
       had over 700 ps to spare. The derotation registers the symbol and the
       phasor again in one kept copy per product and splits each product at
       bit 6 of the phasor. One stage forms the products of 12 × 6 bits and
       adds the two of equal weight for each output component, and the next
       joins the halves, adds the rounding constant and clamps. The NCO no
       longer keeps a copy of the phasor per polarization, so the latency
       and every result are unchanged.
   * - ``mkb_derotate``, ``mkb_derotate_join``
     - With ``mkb_foe`` synthesized by its parts at the large build, the
       result registers of the derotation drove ``sym_o`` of the unit
       through the glue, and the 30 % of the part and the 30 % of the unit
       left no time for the wire between them.
     - The derotation puts out its registered half sums
       (``derotate_halves_t``), and the join stage is a module of its own in
       the glue, whose result registers drive ``sym_o``. The latency and
       every result are unchanged.
   * - ``mkb_regs``
     - The SRST bit of ``CTRL`` drove the synchronous reset of every unit,
       and the top with its largest units as black boxes missed by 47 ps at
       the large build, on the reset of the ``mkb_demap`` box.
     - The register file keeps one copy of the bit per unit (``srst_t``),
       each marked ``keep`` and loaded in the same clock as the bit, so every
       unit sees the reset in the same clock as before. The top meets the
       clock by 39 ps.
   * - ``mkb_cpr_tentative``
     - In the whole block at the small build synthesis built one of the
       eight instances of ``mkb_cordic`` flat, with ripple-carry adds of 28
       bits, and missed by 57 ps on three of its stages.
     - Each instance is kept as a module (``keep_hierarchy``). The logic and
       the latency are unchanged. The whole small build has not been run
       again (see `Failing paths`_).
   * - ``mkb_farrow``
     - One copy of the fraction and of m6 per eight samples fed both Horner
       products and the product by m6 of every sample in its group. The
       whole block missed by 26 ps at the test build, from a fraction copy
       to a product of t2, and by 25 ps at the small build, from a copy of
       m6 to its product.
     - Each of the three products keeps its own copies, one per two
       samples, marked ``keep``. They load in the same clock as the single
       copy did, so the latency and every result are unchanged.
   * - ``mkb_eq_adapt_update``
     - The 1,200 coefficient registers loaded the rounded accumulators one
       clock after each write, under one enable. In the whole unit at the
       large build the estimate put them behind a clock gate that launched
       them 91 to 134 ps after the clock tree of 305 ps, and ``coef_o``
       missed its budget by 80 ps.
     - The coefficient registers take the rounded accumulators in every
       clock, with no enable. The accumulators change only in a write, so
       ``coef_o`` holds the same value as before in every clock. The guard
       reads a kept copy of these registers, so the registers of the port
       drive the port alone. The unit meets the clock by 15 ps, and
       ``coef_o`` leaves 29 ps inside its budget.
   * - ``mkb_mimo_eq``
     - With its filters as boxes, the glue missed by 10 ps at the large
       build from a register of the window to ``window_i`` of a filter. The
       window of both polarizations was written under the beat valid alone,
       and the estimate put its 5,640 registers behind one clock gate that
       launched them 139 ps after the tree.
     - Each eighth of the window of a polarization is written under a kept
       copy of the beat valid, so no gate holds more than 360 registers and
       they launch about 100 ps after the tree. The logic is unchanged, and
       the glue meets the clock by 5 ps.
   * - ``mkb_cpr_normalize``, ``mkb_rsqrt``
     - At the large build with the clock uncertainty, ``mkb_cpr_phasor``
       missed by 102 ps by the timing of the whole part, from the mantissa
       register of the reciprocal square root to the two 16 × 17 bit
       products that scale a normalized V, both of which each bit fed.
     - The mantissa is registered in one kept copy per product. Each
       product is split at the byte of the mantissa into two products of
       16 × 9 bits, and the next stage adds the halves and the rounding
       constant in one sum ahead of its shift. The Newton step splits its
       two products in the same way, at the byte of y₀² and of y₀. The
       latency and every result are unchanged.
   * - ``mkb_cpr_phasor``
     - With that path mended, the part missed by 11 ps from a copy of ê to
       the lower products of the joint sum, which take the lower part of e
       as a positive operand of 7 bits. Each bit of a copy fed two products
       of 24 × 7 bits.
     - e is split as 64·e\ :sub:`h` + e\ :sub:`l` into two signed parts of
       6 bits in the stage that copies ê, and the parts are held in one copy
       per lane and component of V_Y, so a bit feeds one product of 24 × 6
       bits. V_Y is held in one kept copy for the upper and one for the
       lower products. V_J is exactly as before.
   * - ``mkb_cpr_hold``, ``mkb_cpr_phasor``
     - The output register of the hold of Y fed the four products of the
       final correction of its lane and the output delay, 18 pins a bit, and
       the part missed by 9 ps on that path.
     - Each hold keeps its output register in two copies, one for the
       products by the same component of the other operand and one for the
       others, and the last stage of the wait of X is held in the same two
       copies. Latency and values are unchanged.
   * - ``mkb_cpr_phasor``
     - Synthesis joined registers of equal value: the stage that the
       normalization reads with the port copy of ``v_o`` and with
       ``v_joint_o``, and the decision bits that equal a sign of z with the
       register of ``z_o``, so one register drove a port and logic, or two
       ports. The held flag left a register with asynchronous reset 155 ps
       after the edge, where the budget left 149 ps.
     - Every output register drives its port alone. The equal registers are
       kept apart, and V_J has a register for the port of its own. The
       output stage of the held flag has no asynchronous reset and is
       zeroed by the clear of the part, which is high throughout a reset.
   * - ``mkb_cpr_phasor``
     - Built whole at the large build, the part held 238,183 registers, and
       the layout estimate put its output registers at the end of a clock
       tree of 299 ps, after which every output left 156 ps later and
       missed its budget by 7 ps.
     - The large build synthesizes the part as a glue with its 128
       normalizations as black boxes, and ``floor_i`` of a normalization
       takes 50 %. The glue holds 112,355 registers behind a tree of
       278 ps, and its outputs meet their budget by 26 ps. The RTL is
       unchanged.

The early selection of α\ :sup:`j` and of the weights of the terms is
safe because a table bank is never written while a beat that uses it is in
flight (the guard of ``TABLE_GUARD`` cycles). Synthesis merges registers
that hold equal values, so every copy above and every register kept per
polarization is declared with the ``keep`` attribute. An assertion checks
that the copies within a module hold equal values. The changes to the
detector and to the frequency-offset term were checked against the previous
RTL in simulation at 4 and 64 lanes. The detector matched on every cycle,
and the term matched one clock later on every input, saturated ones
included. The top-level monitor tests print the same figures before and
after the change to ``mkb_monitor_accum``, and its unit testbench checks
both window sums exactly over symbols drawn across their whole range, which
it also does for the split sums of the later change. The changes to
``mkb_regs`` and ``mkb_monitor_moment`` were checked
against the previous RTL in simulation, the first on random APB requests and
status inputs over 400,000 cycles, the second on random samples and windows
over 4 million cycles. No output differed on any cycle. After the change to
``mkb_farrow``, the top-level QPSK and 16-QAM tests at the test build
(``make test-top-qpsk test-top-qam16``, seed 1) compared 19,252 and 20,292
beats of the ingress with the model, and none differed.

The changes to the normalization, the joint sum, the holds and the outputs
of ``mkb_cpr_phasor`` were checked by the unit testbench (``make test-cpr``,
33 cases, every output and tap beat equal to the model) and by ``make
test-top-qam16 test-top-target-cpr test-top-joint-r2
test-top-qam16-middle-bursts`` at the test build (seed 1), which compared
22,166 to 1,018,412 beats of the carrier recovery and of its V(k) tap with
the model in each test, and none differed. The unit testbench passes its 33
cases at 16 lanes as well, and at 64 lanes every case is bit exact and 32
pass, the grid case at α 0.9, L 1 failing its own sensitivity check as
before (README, Known issues).

The copies of the reset bit were checked by ``make test-regs``, which reads
every copy after each write of SRST, by the shadow proof at all three sizes
(``make formal-shadow``) and the capture proof (``make formal-capture``), and
by an assertion that every copy equals the bit on every clock. That
assertion held in ``make test-top-qpsk`` and ``make test-top-sw-reset``
(seed 1), where every tap but that of the frequency-offset unit matched the
model on every beat and the QPSK bit error rate was 4.88e-4, as before. The
tap of the frequency-offset unit differs from the model in both runs,
because the model does not restart the offset average on entry to the
FOE state of acquisition, which the RTL does, so both tests fail.

Storage
-------

Arrays above 4,096 bits use RAM macros behind the wrappers in
``rtl/common``, with two stated exceptions that are flops in every build:

- the skid buffer and the gearbox's packing register (see the gearbox
  chapter), about 31 Kbit at 64 lanes,
- the pass-through delay of the frame unit (see the frame chapter), about
  35 Kbit at 64 lanes. It is 8 to 23 beats deep, so a 64-word macro would
  stay mostly empty, and at 64 lanes the 56 macros it would need take more
  area than its flops.

Without the macros, the 1R1W wrapper holds a register array of its own depth,
which is 21 to 60 words in some instances. A read address past the last word
reads word 0, so the read is defined at every depth, and assertions check
that no read or write address passes the depth.

Failing paths
-------------

The paths below still miss the clock by the layout estimate. The worst
slack by ideal clocks is negative in most units, from nets of high fan-out
before buffering, and is not listed.

Whole block at the test build.
   The whole block meets the clock by 16 ps (``make synth SYNTH_BUILD=test``,
   on the current RTL with the CORDIC instances of ``mkb_cpr_tentative`` kept
   as modules, see the small build below). The four latest paths lie in the
   adder trees of ``mkb_eq_adapt_grad`` that sum a gradient term over the
   lanes of a beat, each from the first level of a tree to the second, with
   16 to 28 ps to spare. Each is a ripple-carry chain of full adders about
   1.6 ns long. In this run no module is built apart, so there are no module
   estimates, and the netlist holds the top and the two kept CORDIC
   instances as modules of their own. The run took 6 minutes with a peak of
   5.6 GB.

   The run before, on the RTL before the guard bound and the longer FOE
   state of the acquisition, the shadowed settings of the register file, the
   acquisition step of the ingress loops and the result sequence of the
   monitor phase in a module of its own, met the clock by 23 ps. Its latest path ran from a copy of the
   error register of ``mkb_eq_adapt`` to a gradient product, and the next
   from the first stage of the estimator's CORDIC in ``mkb_foe`` (+26 ps).
   The RTL of the gradient is the same in both runs.

   A run before that met the clock by 6 ps, with its latest path from the
   restart flag of ``mkb_cpr_tentative`` to its fourth-power sums, and the
   module estimate of ``mkb_cpr_fourth``, which synthesis then built once for
   all lanes, showed one path 1.6 ps late, from the difference of the squares
   to the product that forms the real part of the fourth power. Alone at the
   test build (the synthesis of ``make pnr-mkb_cpr_fourth``) the part meets
   the clock with 0 ps to spare by the layout estimate, and its layout meets
   setup at WC by 71.6 ps, so the RTL of that path is unchanged. Earlier runs
   missed by 26 ps, from a fraction copy of ``mkb_farrow`` to a product of
   t2, and by 40 ps, from a copy of the step size to its high product with
   the gradient, and the changes in the table above removed both paths. In
   the form now used the update alone meets the clock by 3 ps (``make
   synth-part-mkb_eq_adapt_update SYNTH_BUILD=test``), on a path from its
   gradient input port that in place starts at a register.

Whole block at the small build.
   The whole block meets the clock by 61 ps (``make synth
   SYNTH_BUILD=small``), on an adder tree of ``mkb_eq_adapt_grad``. The
   run before the copies of the reset bit and the kept CORDIC instances of
   ``mkb_cpr_tentative`` missed by 57 ps on three CORDIC stages of one
   instance, which synthesis had built flat with ripple-carry adds of 28
   bits. With every instance kept as a module no CORDIC stage is among the
   latest paths.

Carrier recovery at the small build.
   The unit misses by 20 ps (``make synth SYNTH_BUILD=small
   SYNTH_TOP=mkb_cpr``), from a copy of ê to a product of the joint sum of
   ``mkb_cpr_phasor``, after two changes. The CORDIC stage that the whole
   block showed 8 ps late meets the clock in the unit, and ``mkb_cordic``,
   which other units share, was not changed.

Large build by unit.
   Runs of ``make synth SYNTH_BUILD=large`` missed the clock on paths
   inside them (see `Units at the large build`_). ``mkb_cpr_phasor`` built
   whole misses by 7 ps at its outputs, behind the clock tree of its
   238,183 registers, and meets the clock with its normalizations as boxes.
   ``mkb_eq_adapt`` missed by 23 ps from a word of the
   delay line to a product of the gradient, and under the uncertainty meets
   the clock by 15 ps on that path. ``mkb_ted`` missed by 19 ps in the adder
   tree of its contrast sum and meets the clock with the contrast products
   registered apart and summed in split trees (see `Changes for timing`_).

Copies of the sign of y in ``mkb_cordic``, marked ``keep``, were tried for
the CORDIC stages of ``mkb_monitor_angles``. With them synthesis built the
whole test build flat, in place of building its repeated modules once, and
the integrator of ``mkb_ted_loop`` then missed by 246 ps. The CORDIC is
therefore unchanged. In the whole block at the test build the CORDIC
stages of ``mkb_monitor_angles`` meet the clock by 5 ps.

Layout
------

``make pnr`` lays out the design unit by unit at the test build. Each unit
is synthesized alone, placed and routed by the router under the stock
OpenROAD flow scripts from the synthesized netlist, and its routed netlist
is then checked for equivalence with its RTL. All units run with the
configuration ``syn/config.mk`` and the constraints ``syn/mkb.sdc``,
``PNR_JOBS`` of them side by side with ``PNR_CORES`` cores each.
``make pnr-UNIT`` runs one unit, and ``PNR_UNITS`` and ``PNR_PARTS`` set
the lists. The tools and their options are given in
``tools/README.rst``.

Setup
~~~~~

The layout is timed at two corners, WC (slow cells, 0.63 V, 100 °C) and BC
(fast cells, 0.77 V, 25 °C), with regular threshold cells at 575 MHz. The
core is sized for 40 % utilization of the synthesized cells and placed at a
density of 0.60. The RAM macros are read in every run and are placed with a
halo of 2 µm. At the test build ``mkb_capture`` and the adaptation's
delay line hold macros.

Hold is repaired at both corners together, and a hold buffer is kept only
where setup stays met at both. The repair runs after the clock tree and
after the global route to a slack of 10 ps (``HOLD_SLACK_MARGIN``), and
again after the detailed route on the extracted wires to 5 ps
(``ROUTED_HOLD_SLACK_MARGIN``), after which the nets that it touched are
routed again. The routing moves a slack by a few ps, which this last repair
takes up. The hook ``syn/pnr_hold.tcl`` lifts the flow's cap of 20 % more
cells for hold buffers, because every output of a unit must hold 132 ps
after its clock edge (see `Hold and clock uncertainty`_), and at BC a path
from a register or from the reset to an output needs a chain of buffers for
that.

The layout reads the same constraints as synthesis, ``syn/mkb.sdc``, so
every port but the clock takes the maximum delay of its budget and the
minimum delay of the hold budgets, every input the driving cell and every
output the load, and the clock its setup and hold uncertainty (see `Ports of
the units`_ and `Hold and clock uncertainty`_). The glue of a split unit,
laid out with its parts cut out, takes 70 % on every port, as a unit timed
in place does, because a path from a pin of the unit through the glue into
a part is timed in the synthesis run of the unit.
``mkb_cpr_alpha_table`` passes its inputs to its outputs in the same clock,
so it is laid out in the glue of ``mkb_cpr``, as synthesis builds it, and
its paths from ``cfg_i``, ``meta_i`` and ``sf_start_i`` end at the glue's
control register.
At the top, ``rst_ni`` reaches only the reset synchronizer and is a false
path. In a unit it is the synchronized reset, so the layout of a unit times
it against the recovery and removal checks of the registers
(``TIME_UNIT_RESET`` in the configuration). Synthesis still
leaves it untimed, because before the layout buffers the net its fan-out
would set the slack of the whole unit.

A unit passes when all of the following hold:

- the flow ends without error,
- the router's wiring check finds no open or dangling wire,
- the detailed router reports no DRC violation,
- the worst setup and hold slack at both corners, timed on the extracted
  wires of the routed design, is zero or more,
- the equivalence check proves the routed netlist equal to the RTL.

A figure that is missing from the reports fails the unit. Where the
reference of the RTL holds an unknown value, the equivalence check lets the
netlist take any value there. In ``mkb_skid`` these come from reads of its
nine entries by 4-bit pointers, which never pass 8. In ``mkb_regs``,
``mkb_capture`` and the glue of ``mkb_cpr`` (from ``mkb_cpr_alpha_table``)
they are selects with no arm active, which the logic around them never
passes on, and these three were also proved with unknown values held as in
the reference.

Results
~~~~~~~

Cells are the instances of the routed netlist, macros included and tap and
fill cells left out. Area is their area in µm², and utilization is that area
over the core. Slack is the worst of all paths in ps, from ports and the
reset included. DRC counts the violations left by the detailed router.
Time is the wall time of the layout and of the equivalence check.

The rows come from one ``make pnr PNR_JOBS=3 PNR_CORES=2 PNR_FREE_GB=6``
on the current RTL under the constraints above, which laid out all 45
units, parts and glues in 64 minutes on a machine shared with other jobs.
Every unit is routed with no DRC violation or wiring fault, meets setup and
hold at both corners, and its routed netlist is proved equal to its RTL. The
worst setup slack is +16.6 ps at WC (``mkb_eq_adapt_update``) and +220.8 ps
at BC (``mkb_eq_fir``), and the worst hold slack is +14.2 ps at WC
(``mkb_nco``) and +5.0 ps at BC (``mkb_derotate``).

.. list-table:: ``make pnr``
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Time, s
   * - ``mkb_acq``
     - 1,210
     - 147
     - 53.9 %
     - +246.9
     - +42.9
     - +655.5
     - +16.9
     - 0
     - pass
     - 258, 4
   * - ``mkb_slip``
     - 5,558
     - 730
     - 54.7 %
     - +150.8
     - +22.6
     - +318.3
     - +9.4
     - 0
     - pass
     - 221, 3
   * - ``mkb_gearbox``
     - 3,808
     - 528
     - 49.9 %
     - +280.4
     - +15.5
     - +472.1
     - +12.4
     - 0
     - pass
     - 126, 4
   * - ``mkb_regs``
     - 9,665
     - 1,304
     - 49.5 %
     - +301.5
     - +23.3
     - +489.0
     - +11.5
     - 0
     - pass
     - 146, 7
   * - ``mkb_capture``
     - 2,615
     - 5,971
     - 41.3 %
     - +376.3
     - +64.5
     - +750.4
     - +18.9
     - 0
     - pass
     - 114, 3
   * - ``mkb_skid``
     - 8,746
     - 1,219
     - 45.2 %
     - +557.6
     - +26.7
     - +861.3
     - +14.5
     - 0
     - pass
     - 121, 15
   * - ``mkb_ted``
     - 16,827
     - 2,354
     - 43.9 %
     - +124.5
     - +38.9
     - +300.1
     - +11.5
     - 0
     - pass
     - 139, 27
   * - ``mkb_demap``
     - 21,986
     - 3,082
     - 44.5 %
     - +51.4
     - +33.4
     - +268.2
     - +12.8
     - 0
     - pass
     - 685, 142
   * - ``mkb_frame``
     - 31,263
     - 4,905
     - 43.9 %
     - +127.1
     - +40.8
     - +517.2
     - +11.5
     - 0
     - pass
     - 163, 30
   * - ``mkb_monitor_accum``
     - 3,406
     - 476
     - 45.0 %
     - +26.0
     - +15.9
     - +259.0
     - +10.3
     - 0
     - pass
     - 99, 5
   * - ``mkb_monitor_phase``
     - 37,570
     - 5,692
     - 42.4 %
     - +87.1
     - +40.7
     - +275.0
     - +11.7
     - 0
     - pass
     - 412, 93
   * - ``mkb_serial_divide``
     - 1,183
     - 155
     - 49.8 %
     - +87.3
     - +16.6
     - +295.8
     - +13.0
     - 0
     - pass
     - 78, 3
   * - ``mkb_foe_estimator``
     - 42,708
     - 5,990
     - 43.3 %
     - +37.6
     - +44.6
     - +248.2
     - +11.0
     - 0
     - pass
     - 457, 59
   * - ``mkb_nco``
     - 2,887
     - 328
     - 49.4 %
     - +96.0
     - +14.2
     - +300.8
     - +13.2
     - 0
     - pass
     - 84, 6
   * - ``mkb_derotate``
     - 14,853
     - 1,897
     - 46.6 %
     - +171.1
     - +43.9
     - +319.1
     - +5.0
     - 0
     - pass
     - 124, 14
   * - ``mkb_ingress_deskew``
     - 1,851
     - 233
     - 52.1 %
     - +156.6
     - +36.6
     - +329.0
     - +10.4
     - 0
     - pass
     - 81, 1
   * - ``mkb_farrow``
     - 12,601
     - 1,840
     - 43.4 %
     - +95.3
     - +37.7
     - +283.3
     - +11.7
     - 0
     - pass
     - 103, 17
   * - ``mkb_ingress_dc``
     - 2,016
     - 255
     - 55.8 %
     - +106.3
     - +15.9
     - +303.5
     - +13.6
     - 0
     - pass
     - 55, 2
   * - ``mkb_ingress_gain``
     - 15,055
     - 2,001
     - 46.0 %
     - +65.8
     - +25.8
     - +273.1
     - +9.5
     - 0
     - pass
     - 182, 33
   * - ``mkb_ingress_loops``
     - 8,147
     - 1,206
     - 43.3 %
     - +37.9
     - +39.7
     - +260.8
     - +10.8
     - 0
     - pass
     - 73, 9
   * - ``mkb_ingress_los``
     - 5,442
     - 806
     - 44.0 %
     - +182.1
     - +45.9
     - +327.3
     - +9.1
     - 0
     - pass
     - 60, 5
   * - ``mkb_eq_fir``
     - 37,204
     - 5,256
     - 43.4 %
     - +66.9
     - +49.1
     - +220.8
     - +13.9
     - 0
     - pass
     - 152, 21
   * - ``mkb_eq_adapt_error``
     - 16,141
     - 2,204
     - 45.3 %
     - +91.4
     - +23.0
     - +287.2
     - +8.9
     - 0
     - pass
     - 96, 13
   * - ``mkb_eq_adapt_power``
     - 4,752
     - 670
     - 44.0 %
     - +53.4
     - +44.7
     - +278.5
     - +10.6
     - 0
     - pass
     - 68, 29
   * - ``mkb_eq_adapt_dd``
     - 39,461
     - 5,415
     - 44.1 %
     - +86.8
     - +40.7
     - +274.6
     - +10.9
     - 0
     - pass
     - 502, 286
   * - ``mkb_eq_guard``
     - 11,911
     - 1,720
     - 46.8 %
     - +107.6
     - +37.2
     - +297.5
     - +11.5
     - 0
     - pass
     - 75, 8
   * - ``mkb_eq_delay_line``
     - 10,075
     - 3,440
     - 46.0 %
     - +55.8
     - +58.8
     - +263.7
     - +27.5
     - 0
     - pass
     - 76, 2
   * - ``mkb_eq_adapt_grad``
     - 49,626
     - 6,879
     - 43.0 %
     - +18.2
     - +35.2
     - +242.7
     - +16.7
     - 0
     - pass
     - 367, 56
   * - ``mkb_eq_adapt_update``
     - 62,516
     - 8,159
     - 46.6 %
     - +16.6
     - +47.4
     - +248.4
     - +13.0
     - 0
     - pass
     - 884, 257
   * - ``mkb_cpr_terms``
     - 18,973
     - 2,640
     - 43.3 %
     - +125.8
     - +37.3
     - +298.7
     - +11.6
     - 0
     - pass
     - 107, 23
   * - ``mkb_cpr_scan``
     - 10,375
     - 1,426
     - 46.1 %
     - +77.6
     - +22.0
     - +284.6
     - +7.6
     - 0
     - pass
     - 81, 11
   * - ``mkb_cpr_recursion``
     - 11,725
     - 1,595
     - 46.4 %
     - +96.6
     - +19.6
     - +287.1
     - +8.0
     - 0
     - pass
     - 88, 6
   * - ``mkb_cpr_relative``
     - 20,450
     - 2,942
     - 42.5 %
     - +120.9
     - +38.8
     - +302.3
     - +10.7
     - 0
     - pass
     - 104, 19
   * - ``mkb_cpr_normalize``
     - 6,089
     - 844
     - 43.3 %
     - +141.2
     - +40.2
     - +313.3
     - +10.9
     - 0
     - pass
     - 72, 5
   * - ``mkb_cpr_hold``
     - 1,100
     - 117
     - 74.0 %
     - +143.8
     - +38.9
     - +323.4
     - +14.4
     - 0
     - pass
     - 56, 2
   * - ``mkb_cpr_unwrap``
     - 313
     - 40
     - 56.3 %
     - +122.1
     - +52.6
     - +313.8
     - +15.1
     - 0
     - pass
     - 53, 1
   * - ``mkb_cpr_fourth``
     - 11,591
     - 1,461
     - 44.5 %
     - +69.5
     - +21.1
     - +279.0
     - +9.0
     - 0
     - pass
     - 73, 8
   * - ``mkb_cpr_tentative``
     - 58,020
     - 8,169
     - 43.2 %
     - +54.4
     - +42.4
     - +258.8
     - +11.0
     - 0
     - pass
     - 1088, 136
   * - ``mkb_cpr_phasor``
     - 94,576
     - 13,080
     - 43.5 %
     - +79.5
     - +37.6
     - +267.7
     - +10.8
     - 0
     - pass
     - 906, 135
   * - ``mkb_monitor``
     - 9,808
     - 1,377
     - 49.5 %
     - +183.9
     - +26.5
     - +522.8
     - +8.3
     - 0
     - pass
     - 57, 4
   * - ``mkb_foe``
     - 9,639
     - 1,287
     - 56.7 %
     - +293.3
     - +21.4
     - +711.1
     - +6.4
     - 0
     - pass
     - 57, 3
   * - ``mkb_ingress``
     - 4,547
     - 628
     - 61.8 %
     - +266.7
     - +17.4
     - +740.8
     - +9.4
     - 0
     - pass
     - 54, 3
   * - ``mkb_mimo_eq``
     - 20,544
     - 2,889
     - 54.2 %
     - +831.3
     - +23.8
     - +1001.4
     - +7.1
     - 0
     - pass
     - 82, 7
   * - ``mkb_eq_adapt``
     - 68,908
     - 9,664
     - 46.1 %
     - +162.1
     - +37.5
     - +442.4
     - +10.7
     - 0
     - pass
     - 194, 61
   * - ``mkb_cpr``
     - 28,441
     - 5,799
     - 48.4 %
     - +193.0
     - +32.2
     - +841.2
     - +9.3
     - 0
     - pass
     - 101, 27

The glue of ``mkb_eq_adapt`` (its ports with those of its parts) and of
``mkb_mimo_eq`` stopped at pin placement on every second track, and they
are given every track (``PLACE_PINS_ARGS`` in the configuration). The
netlist of ``mkb_foe`` sets a parameter on one box, which the equivalence
check refuses, so the parameter is taken off that instance, as in the
reference and the wrapper.

Gate-level simulation
---------------------

The netlist of the whole block at the test build (``make synth
SYNTH_BUILD=test``) is simulated with the cell models of the ASAP7 platform
and the behavioural models of the RAM macros, without delays. Both runs are
outside CI, and each fails when the netlist is missing or its check cannot
run. The simulators for each run are given in ``tools/README.rst``.

``make gate-top-qpsk`` runs the top-level QPSK test on the netlist. The
netlist keeps only the ports of the block, so the taps inside the units are
gone and only the tap of the stream port remains. The model's stream is
therefore recorded first, in a run of the same test and seed on the RTL: there
the gearbox model runs on the tapped output of the demapper, every other tap
compares its unit with its model, and the record is kept only if the run
ends without an error. The run on the netlist compares its stream port with
the record on every clock, tvalid and, on each beat, tlast, tuser and every
LLR, and fails if it ends on another clock than the record. The test's own
checks, the bit error rate over the payload, the superframe structure and
the monitor read, run as they do on the RTL.

``make gate-reset-x`` starts the netlist with every net unknown, in four
states, and holds reset for 16 clocks with every input idle and tready high.
The testbench ``dv/gate/tb_gate_reset.sv`` checks that tvalid, tlast,
pready, pslverr, irq_o and the PLL word are known in the last clock of reset
and in each of the 200 clocks after it. It then reads the ``ID`` register,
which must complete within 32 clocks with the word of the register map and
no error.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Result
   * - ``make gate-reset-x``
     - test build, current RTL
     - Passes on the netlist of the current RTL. tvalid, tlast, pready, pslverr, irq_o and the PLL word are
       known in the last clock of reset and in the 218 clocks after it, and
       the ``ID`` register reads as in the register map. An earlier netlist
       failed, because tlast was read from an entry of the skid buffer that
       no reset clears. The tlast flags of the entries are now reset
       registers. The run took 17 s.
   * - ``make gate-top-qpsk``
     - test build, RTL of an earlier release cycle
     - Passed on seed 1. The stream port equalled the record on all 18,752
       clocks and 3,968 beats, and the bit error rate was 4.88e-4 over
       126,976 bits, as on the RTL. Built by the simulator's verilate mode,
       which took about 7 minutes and over 11.5 GB. A build by Verilator was
       not tried, for lack of memory on the shared machine.
   * - ``make gate-top-qpsk-cross``
     - test build, current RTL
     - Passes on seed 1. The stream port equals the record on all 23,668
       clocks and 4,825 beats, and the bit error rate is 4.73e-4 over
       154,400 bits, as on the RTL. The build took about 3 minutes with two
       jobs, and at most 15 GB of the machine was in use by all its jobs
       together. The run took 169 s. Two earlier builds on a busier machine
       were stopped at 8 GB before the netlist model was compiled.
