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

The figures below were measured by ``make synth`` on ``tdm_top`` at commit ``9ec09e1``, with every unit
in place. The run took 72 minutes on a shared machine and peaked at 9.2 GB.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 19,377
     - 2,791.8
     - -105.2
     - 26
   * - ``tdm_ingest``
     - 29,097
     - 8,364.4
     - -56.8
     - 23
   * - ``tdm_qr``
     - 215,022
     - 31,274.1
     - -407.3
     - 34
   * - ``tdm_lll``
     - 291,916
     - 40,727.0
     - -295.0
     - 29
   * - ``tdm_state_buf``
     - 250
     - 3,390.6
     - 571.9
     - 18
   * - ``tdm_search``
     - 1,858,013
     - 472,004.4
     - -459.2
     - 29
   * - ``tdm_llr``
     - 366,566
     - 51,262.8
     - -229.0
     - 27
   * - ``tdm_out``
     - 7,332
     - 1,143.6
     - -69.5
     - 28
   * - ``tdm_top``
     - 2,787,601
     - 610,961.8
     - -459.2
     - 29

The whole design has 555,430 registers and a total negative slack of -2,779,414 ps. The area includes
141 macros with 203,633 um2: 127 ``fakeram7_64x256`` and 10 ``fakeram7_256x32`` in ``tdm_search``, one
``fakeram7_256x256`` and two ``fakeram_256x64`` in ``tdm_ingest``, and one ``fakeram7_2048x39`` in
``tdm_state_buf``. By the layout estimate of synthesis the clock is missed by 46.6 ps, in the rotation of
the search front end (see below). The synthesis lint found no latch, no combinational loop and no undriven
or multiply driven net, and the netlist holds no latch cell. 7,985 nets are over the slew limit before
buffering.

The clock of 600 MHz is missed. The worst paths are listed in the next section, and each is to be fixed in
the RTL of its unit.

A second run, on each unit alone through its testbench top at commit ``d5fe31c``, gave the figures
below. Paths from the ports of a unit run start at the input delay of the constraints (333 ps), which is
more than a neighbouring register needs, so port paths there are a bound and not a measurement. The
figures of the two runs differ by a few tens of picoseconds even where the RTL did not change, because
synthesis sizes cells against its own estimate.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
   * - ``tdm_ctl``
     - 22,457
     - 3,167.5
     - -46.3
     - 1.4
   * - ``tdm_ingest``
     - 29,272
     - 8,307.1
     - -145.4 (port path)
     - -19.1
   * - ``tdm_qr``
     - 222,834
     - 31,879.8
     - -214.8 (port path)
     - -2.6
   * - ``tdm_lll``
     - 306,728
     - 42,415.4
     - -338.9
     - -10.2
   * - ``tdm_state_buf``
     - 241
     - 3,389.5
     - 684.3
     - 474.4
   * - ``tdm_llr``
     - 366,305
     - 51,727.4
     - -309.3 (port path)
     - 9.2
   * - ``tdm_out``
     - 7,308
     - 1,120.4
     - -42.5
     - 14.9

Reading the figures
~~~~~~~~~~~~~~~~~~~

The worst setup slack is that of static timing on the synthesized netlist, with an ideal clock and wire
loads estimated from fan-out, before any repair. High fan-out nets are not yet buffered, so this figure is
pessimistic where such a net lies on the path. Synthesis also times the design by its own estimate of the
layout (wires, clock tree and port buffers), which is given beside the total. Synthesis sizes cells only
until that estimate meets the clock and trades the rest for area, so a slack close to zero there is
expected. Hold is not timed before the layout.

Failing paths
-------------

The 2,000 worst endpoints of the run on ``tdm_top`` reach down to about -190 ps, and many more endpoints
fail by less. The table lists them grouped by start and end register, the worst group first within each
unit, and adds the worst groups of the second run. The slack is that of the run on ``tdm_top`` unless a
run is named. The paths are fixed in the RTL by their units, and the clock
is never relaxed for them.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 12 32

   * - Unit
     - From
     - To
     - Slack (ps)
     - What the path does
   * - ``tdm_search``
     - ``u_pipe`` stage buffer ``out_data`` (path metric)
     - ``u_count.lhs``
     - -459.2
     - The threshold test multiplies the path metric by the layer count straight from the stage's input buffer, and the metric bit fans out to 79 loads first. Register the operands inside ``tdm_search_count``.
   * - ``tdm_search``
     - ``u_centre.rcp``
     - ``u_centre.shifted``
     - -348.1
     - The shift amount (19 plus the exponent, clamped both ways) is computed and applied as a barrel shift in one cycle. Register the amount one stage earlier.
   * - ``tdm_search``
     - ``u_fe.issue_group``, ``u_fe.issue_bank``
     - ``u_fe.u_rotate.prod_1``
     - -342.2
     - The coefficient is selected from the banks by bank and row group and multiplied in the same cycle (551 endpoints). Register the selected coefficient.
   * - ``tdm_search``
     - ``u_expand.diag_1``, ``u_expand.symbol``
     - ``u_expand.rx``
     - -308.9
     - Diagonal times child symbol, with the symbol register driving 34 loads.
   * - ``tdm_search``
     - ``u_centre.sym_q``
     - ``u_centre.tree``
     - -253.6
     - First level of the interference tree, a product and a sum in one cycle.
   * - ``tdm_search``
     - ``u_select.u_sort.data``
     - ``u_select.u_sort.data``
     - -218.8
     - One compare-and-select level of the sort network.
   * - ``tdm_search``
     - ``u_fe.u_rotate.cprod_2``
     - ``u_fe.u_rotate.sum_3``
     - -46.6 (estimate)
     - The one path that misses by the layout estimate: an add of two complex products at full width.
   * - ``tdm_qr``
     - ``unit``
     - ``u_column.dot_product``
     - -407.3
     - An 18x18 product whose ``unit`` operand drives 53 loads (196 endpoints). Duplicate the operand register or give the product a second stage.
   * - ``tdm_qr``
     - ``u_column.column``
     - ``u_column.dot_product``
     - -269.4
     - The same products, from the column operand.
   * - ``tdm_qr``
     - ``root_mant``
     - ``unit_product``
     - -248.8
     - Scaling by the reciprocal square root in one multiply stage.
   * - ``tdm_qr``
     - ``u_column.r_reg``
     - ``u_column.update_product``
     - -205.5
     - Update product of the Gram-Schmidt step.
   * - ``tdm_qr``
     - ``chan_rdata`` (port)
     - ``u_load.scale_product``
     - -214.8 (second run)
     - A channel word read from the buffer goes into a multiply in the same cycle. Register the read data first.
   * - ``tdm_lll``
     - ``u_core.ga_re``, ``ga_im``, ``gc``
     - ``u_core.rp``
     - -295.0
     - Givens rotation products with an operand select in front (about 400 endpoints).
   * - ``tdm_lll``
     - ``u_core.col_t_im``, ``col_t_re``
     - ``u_core.tp_ri``, ``tp_ii``, ``tp_rr``
     - -273.3
     - Products of the ``T`` update. In the second run this is the worst path of the unit (-338.9 ps).
   * - ``tdm_lll``
     - ``u_core.row_ti_re``, ``row_ti_im``
     - ``u_core.ip_*``
     - -261.1
     - Products of the ``T^-1`` update.
   * - ``tdm_lll``
     - ``u_core.col_idx``
     - ``u_core.ti_re``, ``ti_im``, ``t_re``, ``t_im``, ``ms_re``
     - -234.9
     - A column read by index, a subtraction and the write back by the same index in one cycle.
   * - ``tdm_lll``
     - ``u_core.delta_q``
     - ``u_core.rhs``
     - -223.8
     - Right side of the Lovasz test, a wide product.
   * - ``tdm_lll``
     - ``u_core.rot_mant``
     - ``u_core.pc``, ``pn``, ``pa_re``
     - -212.1
     - Rotation coefficient products.
   * - ``tdm_lll``
     - ``u_core.u_rsqrt`` step ``y``
     - ``u_core.u_rsqrt`` step ``next_y``
     - -201.7
     - One Newton step of the reciprocal square root. The primitive is shared with ``tdm_qr``.
   * - ``tdm_llr``
     - ``u_soft.diff_1``
     - ``u_soft.low_2``, ``high_2``
     - -229.0
     - Partial products of the LLR distance and the gain mantissa.
   * - ``tdm_llr``
     - ``u_metric.uc_3``
     - ``u_metric.ru_4``
     - -211.3
     - Product of the exact metric.
   * - ``tdm_llr``
     - ``u_metric.e_6``
     - ``u_metric.sq_7``
     - -193.8
     - Square of the metric error.
   * - ``tdm_llr``
     - ``issue_phase``
     - ``u_metric.tv_1``
     - -227.5 (second run)
     - The symbols selected by phase are multiplied by ``T`` from the bank and the two products are summed, all in one cycle (854 endpoints).
   * - ``tdm_llr``
     - ``list_data`` (port)
     - ``meta_ring``
     - -309.3 (second run)
     - The layer layout of the RE (offsets and bit counts through the layer permutation) is computed from the incoming token and written into the ring in the cycle it arrives.
   * - ``tdm_ctl``
     - ``u_log.held_hit``
     - ``u_log.entry``
     - -105.2
     - The error log ranks every reporting source with a running count and then compares each rank with every entry offset, all in one cycle (26 levels).
   * - ``tdm_ctl``
     - ``s_axil_araddr`` (port)
     - ``u_axil.r_data``
     - -41.5 (second run)
     - Register read decode straight from the address port.
   * - ``tdm_ingest``
     - ``u_rebuf.q_head``
     - ``u_rebuf.seq_prb``
     - -56.8
     - The PRB number of the next token is chosen from the head entry and incremented in one cycle (23 levels).
   * - ``tdm_ingest``
     - ``queue_tag`` (port)
     - ``u_ch_in.spare_data``, ``u_jobs.entries``
     - -145.4 (second run)
     - The tag of the queued job is compared with the beat and decides the write in the same cycle. In the run on ``tdm_top`` the worst path of the unit was -56.8 ps, so this path does better there.
   * - ``tdm_out``
     - ``u_input.out_data``
     - ``cur_last_keep``, ``cur_bytes``
     - -69.5
     - The bit count of the RE is summed over its layers, then turned into the byte mask and the keep mask of the last beat (28 levels).

Layout
------

The layout (``make pnr``) is not part of the flow yet. The figures above come from synthesis alone, and
the clock is signed off only after placement, routing and timing at the slow and fast corners. With 2.8
million cells the design is far past the 40,000 cells up to which a block is laid out whole, so the layout
will be done unit by unit or at reduced size.
