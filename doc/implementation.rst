Implementation
==============

Teesdale-MIMO is synthesized at full size for ASAP7 at the slow corner, with one clock of 600 MHz
(1.667 ns). Every array of more than 4,096 bits is mapped to the platform's fakeram macros through the
RAM wrapper, and every other array stays in flops. ``make synth`` runs synthesis and prints the figures of
each unit. The tools behind it and their versions are listed in ``tools/README.rst``.

Running synthesis
-----------------

You need the OpenROAD flow scripts with the ASAP7 platform. Synthesis finds the platform through
``PLATFORM_DIR``, or through ``FLOW_HOME`` as ``$FLOW_HOME/platforms/asap7``, and reads its Liberty files
where they are. Nothing of the platform is copied into the repository.

.. code-block:: sh

   make synth

The target synthesizes ``tdm_top`` once every unit exists. While a unit is missing, it synthesizes every
unit that exists on its own, through its testbench top, and the search stages through theirs in place of
the search unit. Each run does the following:

#. It reads the shipped build with ``TDM_RAM_MACROS`` defined under the chip rules of the synthesis lint,
   which refuse a latch, a combinational loop and an undriven or multiply driven net.
#. It synthesizes the build against the RVT slow-corner cell libraries (0.63 V, 100 C) and the fakeram
   libraries, with ``syn/tdm_top.sdc``. Registers keep the polarity of the RTL, so that the netlist can be
   proved equal to it, and a combinational loop fails the run. Each unit is kept as its own module.
#. It writes the netlist and the reports to ``build/syn/<top>/``.

``syn/report.py`` then reads the reports of every run and prints one line per unit, the totals, the worst
path of each unit and the failing paths grouped by start and end register. The target fails when a run
fails, when a report or a report section is missing, when a report line cannot be parsed, or when the
netlist holds a latch cell. A missed clock does not fail the target, because the figures are the result.
The summary is also written to ``build/syn/summary.txt``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File in ``build/syn/<top>/``
     - Contents
   * - ``<top>.v``
     - the netlist
   * - ``results.rpt``
     - cells, registers, area and worst slack of the whole design
   * - ``cells.rpt``
     - cell count and area of each kept module
   * - ``timing.rpt``
     - the worst path into each unit, then the 2,000 worst endpoints
   * - ``estimate.rpt``
     - the latest paths by the layout estimate of synthesis
   * - ``design_rules.rpt``
     - nets over the slew, capacitance and fan-out limits
   * - ``lint.log``, ``synth.log``
     - the logs

``SYNTH_THREADS`` sets the threads of each run (the core count for ``tdm_top``, 2 for each unit run).

Constraints
-----------

``syn/tdm_top.sdc`` holds the clock and the port delays. Times are in picoseconds, the time unit of the
ASAP7 libraries.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Ports
   * - clock period
     - 1,667 ps
     - ``clk``
   * - input delay, maximum and minimum
     - 333 ps, 33 ps
     - every input but ``clk`` and ``rst_n``
   * - output delay, maximum and minimum
     - 333 ps, -33 ps
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every timed input
   * - load
     - 2 fF
     - every output

The reset ``rst_n`` is not timed before placement, because it reaches every register without buffers
until the layout builds its tree. There is no other timing exception: no false path, no multicycle path
and no case analysis.

Results
-------

The figures below were measured by ``make synth`` on ``tdm_top`` at commit ``effd637``. Synthesis took
32 minutes on a shared machine and peaked at 9.6 GB.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 20,748
     - 2,958.8
     - -3.0
     - 10
   * - ``tdm_ingest``
     - 29,373
     - 8,381.1
     - -27.6
     - 22
   * - ``tdm_qr``
     - 220,447
     - 31,658.7
     - -422.4
     - 35
   * - ``tdm_lll``
     - 291,944
     - 40,469.5
     - -298.7
     - 32
   * - ``tdm_state_buf``
     - 254
     - 3,391.3
     - 502.6
     - 17
   * - ``tdm_search``
     - 1,864,265
     - 472,155.5
     - -318.1
     - 28
   * - ``tdm_llr``
     - 369,808
     - 51,484.5
     - -327.9
     - 32
   * - ``tdm_out``
     - 7,174
     - 1,122.1
     - 6.2
     - 24
   * - ``tdm_top``
     - 2,804,060
     - 611,627.6
     - -422.4
     - 35

The whole design has 555,536 registers and a total negative slack of -2,622,074 ps. The area includes 140
macros with 203,289 um2: 127 ``fakeram7_64x256`` and 9 ``fakeram7_256x32`` in ``tdm_search``, one
``fakeram7_256x256`` and two ``fakeram_256x64`` in ``tdm_ingest``, and one ``fakeram7_2048x39`` in
``tdm_state_buf``. By the layout estimate of synthesis the clock is missed by 28.6 ps, in the rotation of
the search front end (see below). The synthesis lint found no latch, no combinational loop and no undriven
or multiply driven net, and the netlist holds no latch cell. 8,660 nets are over the slew limit before
buffering.

The clock of 600 MHz is missed. The worst paths are listed in the next section, and each is to be fixed in
the RTL of its unit.

An earlier run of ``make synth``, at commit ``9ec09e1``, gave 2,787,601 cells, 610,961.8 um2, a worst setup
slack of -459.2 ps (in ``tdm_search``) and a miss of 46.6 ps by the layout estimate. The figures of two runs
differ by a few tens of picoseconds even where the RTL did not change, because synthesis sizes cells
against its own estimate.

Reading the figures
~~~~~~~~~~~~~~~~~~~

The worst setup slack is that of static timing on the synthesized netlist, with an ideal clock and wire
loads estimated from fan-out, before any repair. High fan-out nets are not yet buffered, so this figure is
pessimistic where such a net lies on the path. Synthesis also times the design by its own estimate of the
layout (wires, clock tree and port buffers), which ``syn/report.py`` prints beside the total. Synthesis
sizes cells only until that estimate meets the clock and trades the rest for area, so a slack close to zero
there is expected. Hold is not timed before the layout.

Failing paths
-------------

The 2,000 worst endpoints reach down to about -170 ps, and many more endpoints fail by less. The table
groups them by start and end register, the worst group first within each unit. The paths are fixed in the
RTL by their units, and the clock is never relaxed for them.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 12 32

   * - Unit
     - From
     - To
     - Slack (ps)
     - What the path does
   * - ``tdm_search``
     - ``u_fe.issue_group``, ``u_fe.issue_bank``
     - ``u_fe.u_rotate.prod_1``
     - -318.1
     - The coefficient is selected from the banks by bank and row group and multiplied in the same cycle (554 endpoints, 28 levels). Register the selected coefficient.
   * - ``tdm_search``
     - ``u_pipe`` stage buffer ``out_data`` (path metric)
     - ``u_count.lhs``, ``u_count.rhs``
     - -281.8
     - The threshold test multiplies the path metric straight from the stage's input buffer, whose bits have a high fan-out. Register the operands inside ``tdm_search_count``.
   * - ``tdm_search``
     - ``u_expand.symbol``, ``u_expand.diag_1``
     - ``u_expand.rx``
     - -276.8
     - Diagonal times child symbol in one stage.
   * - ``tdm_search``
     - ``u_centre.sym_q``, ``u_centre.row_q``
     - ``u_centre.tree``
     - -259.0
     - First level of the interference tree, a product and a sum in one cycle.
   * - ``tdm_search``
     - ``u_centre.rcp``
     - ``u_centre.product``, ``u_centre.shifted``
     - -229.4
     - The product with the reciprocal mantissa, and the barrel shift whose amount (19 plus the exponent, clamped both ways) is computed in the same cycle. The shift was the worst path of the earlier run (-348.1 ps).
   * - ``tdm_search``
     - ``u_expand.residual``
     - ``u_expand.square``
     - -177.1
     - Square of the residual.
   * - ``tdm_search``
     - ``u_fe.u_rotate.sum_3``, ``cprod_2``
     - ``u_fe.u_rotate.sum_4``, ``sum_3``
     - -28.6 (estimate)
     - The only paths that miss by the layout estimate: full-width adds of the rotation tree.
   * - ``tdm_qr``
     - ``unit``
     - ``u_column.dot_product``
     - -422.4
     - An 18x18 product whose ``unit`` operand reaches 70 loads through one inverter (267 endpoints, 35 levels). Copy the operand register per group of multipliers, or split the product over two stages.
   * - ``tdm_qr``
     - ``u_column.r_reg``
     - ``u_column.update_product``
     - -263.5
     - Update product of the Gram-Schmidt step (175 endpoints).
   * - ``tdm_qr``
     - ``u_column.column``
     - ``u_column.dot_product``
     - -243.5
     - The dot products again, from the column operand.
   * - ``tdm_qr``
     - ``u_noise.index``
     - ``u_noise.sig_scaled``
     - -191.0
     - An operand selected by index and multiplied in the same cycle.
   * - ``tdm_qr``
     - ``u_load.factor``
     - ``u_load.scale_product``
     - -171.6
     - Column scaling product.
   * - ``tdm_lll``
     - ``u_core.sr_shift``
     - ``u_core.state``
     - -298.7
     - The size-reduction coefficient is shifted by a variable amount, rounded and saturated, and the result decides the next state, all in one cycle (32 levels). Register the coefficient before the state decision.
   * - ``tdm_lll``
     - ``u_core.row_ti_re``, ``row_ti_im``
     - ``u_core.ip_rr``, ``ip_ri``, ``ip_ir``, ``ip_ii``
     - -275.3
     - Products of the ``T^-1`` update.
   * - ``tdm_lll``
     - ``u_core.col_t_re``, ``col_t_im``
     - ``u_core.tp_rr``, ``tp_ri``, ``tp_ir``, ``tp_ii``
     - -264.0
     - Products of the ``T`` update.
   * - ``tdm_lll``
     - ``u_core.gc``, ``ga_re``, ``rot_y_re``
     - ``u_core.rp``
     - -254.4
     - Givens rotation products with an operand select in front (about 230 endpoints).
   * - ``tdm_lll``
     - ``u_core.col_idx``
     - ``u_core.t_re``, ``t_im``, ``ti_re``, ``ti_im``, ``w_re``, ``ms_re``
     - -245.8
     - A column read by index, a subtraction and the write back by the same index in one cycle (about 340 endpoints).
   * - ``tdm_lll``
     - ``u_core.rot_mant``
     - ``u_core.pn``, ``pa_re``, ``pa_im``
     - -233.1
     - Rotation coefficient products.
   * - ``tdm_lll``
     - ``u_core.mu_im``
     - ``u_core.mp_ii``, ``mp_ir``
     - -224.1
     - Size-reduction products.
   * - ``tdm_lll``
     - ``u_core.u_rsqrt`` step ``norm``
     - ``u_core.u_rsqrt`` step ``weighted``
     - -177.7
     - One step of the reciprocal square root. The primitive is shared with ``tdm_qr``.
   * - ``tdm_llr``
     - ``issue_phase``
     - ``u_metric.tv_1``
     - -327.9
     - The symbols are selected by phase, multiplied by ``T`` from the bank, and the two products are summed, all in one cycle (98 endpoints, 32 levels).
   * - ``tdm_llr``
     - ``u_metric.e_6``
     - ``u_metric.sq_7``
     - -205.1
     - Square of the metric error.
   * - ``tdm_llr``
     - ``u_soft.held_phase``, ``u_soft.diff_1``
     - ``u_soft.diff_1``, ``u_soft.low_2``
     - -192.4
     - The counter-hypothesis metric is selected by phase and subtracted, and the next stage forms partial products of the distance and the gain mantissa.
   * - ``tdm_ingest``
     - ``u_jobs.read_ptr``
     - ``u_re_frame.job_active``
     - -27.6
     - The head of the started-job list is read by pointer and decides the framing state of the RE stream in the same cycle (22 levels).
   * - ``tdm_ctl``
     - ``u_ring.write_ptr``
     - ``u_ring.slot_record``
     - -3.0
     - Write select of the status ring from its pointer (10 levels).

``tdm_out`` and ``tdm_state_buf`` meet the clock in this run. ``tdm_out`` missed it by 69.5 ps in the
earlier run, on the byte and keep masks of the last beat (from ``u_input.out_data`` to ``cur_last_keep``).

.. include:: layout.rst
