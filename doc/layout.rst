Layout
------

The design is laid out unit by unit on ASAP7 through the stock OpenROAD flow scripts, because at 2.8
million cells it is far past the 40,000 cells up to which a block is laid out whole. ``tdm_ctl``,
``tdm_ingest``, ``tdm_out`` and ``tdm_state_buf`` are laid out whole. The large units are represented by
sub-units of under 40,000 cells, and their multiplier arrays by one lane each at its full operand widths.
The parts around the lanes are laid out with stand-ins in place of the lanes.
Every layout uses the same settings (``syn/pnr/config.mk``) and the same constraints as synthesis
(``syn/tdm_top.sdc``), and must reach the goals below at 600 MHz.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Goal
     - Limit
   * - worst setup and hold slack at the slow (WC) and fast (BC) corners
     - 0 ps or more
   * - routing violations left by the detailed router
     - 0
   * - signal nets without a wire
     - 0
   * - equivalence of the routed netlist with the RTL
     - proved (the check exits with 0)

Running the layout
~~~~~~~~~~~~~~~~~~

You need the OpenROAD flow scripts with the ASAP7 platform in ``FLOW_HOME``. Lay out every unit of the
list, one at a time, and print the figures with:

.. code-block:: sh

   make pnr

``make pnr-<unit>`` lays out one unit, and ``make pnr-report`` prints the figures of the layouts that are
already in ``build/pnr/``. ``PNR_UNITS`` selects the instances (by default every instance of the table
below) and ``PNR_CORES`` the cores of each layout (4 by default). Layouts of several instances can run
side by side under ``make -j``, and ``make pnr-report`` then reads them together:

.. code-block:: sh

   nice make -j4 -k PNR_CORES=1 pnr-out pnr-ctl pnr-ingest pnr-state_buf
   make pnr-report

A layout of a unit does the following:

#. It synthesizes the unit as ``make synth`` does, and also keeps the synthesis stages that guide the
   equivalence check.
#. It writes the reference of the equivalence check from the RTL, with every fakeram macro as a black box.
#. It runs the flow from the synthesized netlist to the final layout, with the fakeram macros that the
   netlist instantiates.
#. It proves the routed netlist equal to the RTL. Any exit of the check but 0 fails the layout, so an
   undecided proof is a failure.

``syn/pnr/report.py`` then reads the reports of each unit and prints its cells, area, utilization, worst
setup and hold slack at both corners, routing violations, unrouted nets, the equivalence result and the
run time. The target fails when a report or a figure is missing, when a line cannot be read, and when a
unit misses a goal. The summary is also written to ``build/pnr/summary.txt``. Nothing that the flow
writes is committed.

Instances laid out
~~~~~~~~~~~~~~~~~~

A unit is laid out through its testbench top, which turns its interface ports into flat ports. A
sub-unit with flat ports of its own is laid out as it is. Each instance is listed in ``syn/pnr.mk`` with
its top, its sources and, where the default does not fit, its utilization, so a new instance is added
there with a few lines. Every instance below runs at the default parameters of its top.

.. list-table::
   :header-rows: 1
   :widths: 14 20 12 54

   * - Name
     - Top
     - Unit
     - Why this instance
   * - ``out``
     - ``tdm_out_tb_top``
     - ``tdm_out``
     - the whole unit
   * - ``ctl``
     - ``tdm_ctl_tb_top``
     - ``tdm_ctl``
     - the whole unit
   * - ``ingest``
     - ``tdm_ingest_tb_top``
     - ``tdm_ingest``
     - the whole unit, with its channel and RE buffer macros
   * - ``state_buf``
     - ``tdm_state_buf_tb_top``
     - ``tdm_state_buf``
     - the whole unit, with its state macros
   * - ``qr_scale``
     - ``tdm_qr_scale``
     - ``tdm_qr``
     - the pivot column times the root (32 products in two parts each) and the diagonal product. It
       drives the unit column that feeds the 128 multipliers of the column pipeline.
   * - ``qr_noise``
     - ``tdm_qr_noise``
     - ``tdm_qr``
     - the products of ``sig``, of the gain and of the noise row entries
   * - ``rsqrt``
     - ``tdm_rsqrt``
     - ``tdm_qr``, ``tdm_lll``
     - the reciprocal square root that both units instantiate, with its mantissa products
   * - ``lll_lovasz``
     - ``tdm_lll_lovasz``
     - ``tdm_lll``
     - the squares in halves and the scaled sides of the Lovasz test (``WORK_W`` of 24, as in the unit)
   * - ``search_expand``
     - ``tdm_search_expand``
     - ``tdm_search``
     - the Schnorr-Euchner expansion of one search stage (``M_MAX`` of 8): the diagonal times the child
       symbol and the square of the residual
   * - ``search_centre``
     - ``tdm_search_centre``
     - ``tdm_search``
     - the interference tree and the reciprocal product of one stage. ``LEVEL`` of 0 gives the bottom
       level, whose tree takes all 15 levels above it, so it is the largest tree of the unit.
   * - ``search_count``
     - ``tdm_search_count``
     - ``tdm_search``
     - the threshold products of the path metrics of one stage (``LEVEL`` of 0, ``M_MAX`` of 8)
   * - ``qr_column_row``
     - ``tdm_qr_column_row``
     - ``tdm_qr``
     - one of the 16 rows of the column pipeline (``tdm_qr_column``): the products of the projection, the
       update of the column entry and its square
   * - ``lll_sr_lane``
     - ``tdm_lll_sr_lane``
     - ``tdm_lll``
     - one of the 8 lanes of the size reduction (``tdm_lll_sr``): the products of the coefficient with the
       W, T and T^-1 entries and their sums (``WORK_W`` of 24, as in the unit)
   * - ``lll_rot_lane``
     - ``tdm_lll_rot_lane``
     - ``tdm_lll``
     - one of the 8 lanes of the Givens rotation (``tdm_lll_rot``): the 24 half products of the rotation
       and the rounded rotated entries (``WORK_W`` of 24)
   * - ``search_rotate_lane``
     - ``tdm_search_rotate_lane``
     - ``tdm_search``
     - one of the 4 lanes of the front-end rotation (``tdm_search_rotate``): the 128 partial products of a
       row of ``Q^H`` with the received vector, the antenna sum and the rounding
   * - ``lll_sr``
     - ``tdm_lll_sr_layout``
     - ``tdm_lll``
     - ``tdm_lll_sr`` with 2 of its 8 lanes (``LANES`` of 2): the coefficient products and rounding that
       the lanes share, and the fan-out of the coefficient to more than one lane
   * - ``lll_rot``
     - ``tdm_lll_rot_layout``
     - ``tdm_lll``
     - ``tdm_lll_rot`` with 2 of its 8 lanes (``LANES`` of 2): the products of the coefficients, of the new
       diagonal and of the reciprocals, which the lanes share, and the fan-out of the coefficients to more
       than one lane
   * - ``llr_map``
     - ``tdm_llr_map``
     - ``tdm_llr``
     - one back-mapping row of ``T`` in an LLR lane (``tdm_llr_lane``)
   * - ``llr_error``
     - ``tdm_llr_error``
     - ``tdm_llr``
     - one error row of ``R`` in an LLR lane
   * - ``llr_sum``
     - ``tdm_llr_sum``
     - ``tdm_llr``
     - the squares and sums of the metric of an LLR lane
   * - ``llr_energy``
     - ``tdm_llr_energy``
     - ``tdm_llr``
     - the regularization term of the metric of an LLR lane
   * - ``llr_gain``
     - ``tdm_llr_gain``
     - ``tdm_llr``
     - one gain lane of the soft output (``tdm_llr_soft``)
   * - ``qr_column_tree``
     - ``tdm_qr_column_tree``
     - ``tdm_qr``
     - the adder trees of the column pipeline, which sum the dot products of the 16 rows and the squares
       of the updated column
   * - ``qr_load``
     - ``tdm_qr_load``
     - ``tdm_qr``
     - the channel load of the unit with the layer scale products
   * - ``search_rotate``
     - ``tdm_search_rotate_layout``
     - ``tdm_search``
     - ``tdm_search_rotate`` with the coefficient bank of the front end (``tdm_search_fe_bank``) and a
       stand-in for each of its 4 lanes: the slot control, the coefficient select of each lane, the row
       marks and the collection of the four groups of an RE
   * - ``llr_metric``
     - ``tdm_llr_metric_layout``
     - ``tdm_llr``
     - ``tdm_llr_metric`` with both of its lanes and a stand-in for each row of a lane: the slot control,
       and in each lane the clipping, the clip count, the bits and their pipeline
   * - ``llr_soft``
     - ``tdm_llr_soft_layout``
     - ``tdm_llr``
     - ``tdm_llr_soft`` with a stand-in for each of its 16 gain lanes, at 32 of its 64 bit slots
       (``KEPT_BITS``): the collection of the list, the sort network, the search for the
       counter-hypotheses, the phase select of the gain lanes and the placement of the LLRs
   * - ``llr_bank``
     - ``tdm_llr_bank``
     - ``tdm_llr``
     - the coefficient bank of the LLR unit, whole
   * - ``search_select``
     - ``tdm_search_select``
     - ``tdm_search``
     - the sort of 8 and the three merges that keep the best candidates of one search stage (``ELEM_W`` of
       45 and ``M_MAX`` of 8, as in every stage)
   * - ``search_gather``
     - ``tdm_search_gather``
     - ``tdm_search``
     - the result and parent queues and the output register of one search stage (``LEVEL`` of 0)

The sub-units below are past the limit at their default parameters. Their widths and their row and lane
counts come from the package (``MAX_LAYERS``, ``NUM_ANT``), and every one of them is an array of identical
lanes or rows. Each lane is a module of its own at the full operand widths of its
sub-unit, and it is laid out in place of the sub-unit. The two LLL sub-units also hold multipliers outside
their lanes, so they take a lane count (``LANES``, ``MAX_LAYERS`` by default), and each is laid out at a
reduced count through a layout top in ``syn/pnr/``. The adder trees of ``tdm_qr_column`` are a module of
their own (``tdm_qr_column_tree``) and are laid out as ``qr_column_tree``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 36 26

   * - Sub-unit
     - Cells
     - What it holds
     - Laid out as
   * - ``tdm_qr_column``
     - 133,628
     - the projection and update multipliers of ``tdm_qr`` (128) and their adder trees
     - ``qr_column_row``, ``qr_column_tree``
   * - ``tdm_lll_sr``
     - 69,112
     - the size-reduction products of ``tdm_lll``
     - ``lll_sr_lane``, ``lll_sr``
   * - ``tdm_lll_rot``
     - 127,285
     - the rotation coefficients and the 8 rotation lanes of ``tdm_lll``
     - ``lll_rot_lane``, ``lll_rot``
   * - ``tdm_llr_lane``
     - 172,063
     - the ``T`` and ``R`` products and the metric of one LLR lane
     - ``llr_map``, ``llr_error``, ``llr_sum``, ``llr_energy``, ``llr_metric``
   * - ``tdm_llr_soft``
     - 117,051
     - the counter-hypothesis metrics and the gain products of ``tdm_llr`` (two lanes)
     - ``llr_gain``, ``llr_soft``
   * - ``tdm_search_rotate``
     - 149,222
     - the ``Q^H`` rotation of the search front end
     - ``search_rotate_lane``, ``search_rotate``

The bank of the LLR unit (``tdm_llr_bank``, 22,418 cells) is under the limit and is laid out whole.
The cell counts above are those of synthesis of each sub-unit as its own top, with ``syn/tdm_top.sdc``,
at commit ``37b9503``, before the lanes were split out. The same synthesis of the RTL of commit ``52eb562``
gives 138,464 cells for ``tdm_qr_column``, whose update now takes the wider projection, 68,697 for
``tdm_lll_sr``, 127,285 for ``tdm_lll_rot`` and 149,284 for ``tdm_search_rotate``. No make target runs
these syntheses.

Stand-ins for the lanes
~~~~~~~~~~~~~~~~~~~~~~~

The slot control of ``tdm_search_rotate`` and the sort network of ``tdm_llr_soft`` are not modules of their
own, and ``tdm_llr_metric`` holds two LLR lanes of about 170,000 cells each. In all three the lanes and rows
hold most of the cells. Each part is laid out in its enclosing module, with every lane or row that has a layout of its own replaced by a stand-in from
``syn/pnr/stand_in/``. A stand-in has the name, parameters and ports of the module that it replaces. It
folds its inputs by XOR onto the width of its outputs and drives every output from a register enabled
by ``advance``. The module that it replaces also drives every output from a register, so the logic after
a lane starts at a register, as in the unit. The logic in front of a lane reaches a register through the
XOR tree of the stand-in, which only lengthens the path. A real lane registers its inputs with one or two
copies, so the fan-out of each lane input is close to that of the unit. The logic inside a lane is in the
layout of that lane, not in these instances.

Each layout top in ``syn/pnr/`` ties off the inputs that pass from its ports to the lanes without any
logic of the part, and the instance is then cut to under 40,000 cells where it was past the limit:

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Instance
     - Stand-ins
     - Tied off in the layout top
   * - ``search_rotate``
     - ``tdm_search_rotate_lane`` (4)
     - ``in_y``, the received vector, which goes straight to the lanes. ``in_bank`` is held at 0, so the
       registers of bank 1 and the 2-to-1 bank select are removed. With both banks the instance has
       40,661 cells after synthesis.
   * - ``llr_metric``
     - ``tdm_llr_map`` and ``tdm_llr_error`` (8 each a lane), ``tdm_llr_energy`` and ``tdm_llr_sum`` (1 each
       a lane)
     - ``bank_t``, ``bank_r``, ``bank_reg`` and ``y0``, 7,200 bits that go straight from the LLR bank and
       the y0 ring to the rows. As ports they would not fit on the edge of the die.
   * - ``llr_soft``
     - ``tdm_llr_gain`` (16)
     - the bit slots past ``KEPT_BITS`` (32) of ``in_bits``, so 32 of the 64 columns of slot bits are kept.
       The sort keys and metrics are whole, and gain phases 0 and 1 are live. With all 64 slots the
       instance has 55,661 cells after synthesis.

The cell counts of the two untied variants come from synthesis of the layout top with the tie removed,
with ``syn/tdm_top.sdc``, at the RTL of commit ``c6c9b87``. No make target runs these variants.

Settings
~~~~~~~~

``syn/pnr/config.mk`` holds the settings of every layout in the variables of the flow scripts. The
values that differ from the platform's defaults are:

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Variable
     - Value
     - Reason
   * - ``CORNERS``, ``CORNER``
     - ``WC BC``, ``WC``
     - timing at the slow and fast corners, optimized at the slow one
   * - ``CORE_UTILIZATION``
     - 40 %, 30 % for ``ingest``, 20 % for ``state_buf``, 10 % for ``llr_bank``, 35 % for ``search_gather``
     - room for the buffers and the macro halos, and a die edge long enough for the 7,291 ports of
       ``llr_bank`` and the 4,233 of ``search_gather``
   * - ``CORE_ASPECT_RATIO``
     - 1, 2.5 for ``state_buf``, 2 for ``search_gather``
     - the state macro (``fakeram7_2048x39``) is 167 um tall and 20 um wide, and a die twice as tall as
       wide has a longer edge for the ports of ``search_gather``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the platform's views of each macro in the netlist
     - the macros are found in the synthesized netlist
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the fakeram macros have no layout in the platform
   * - cap on the buffers of the timing repair
     - 20 % of the cells, 100 % for ``search_gather``
     - room for the hold buffers that the 4,233 inputs of ``search_gather`` need (``PNR_HOLD_BUFFERS`` of
       ``syn/pnr.mk``, set through a hook of the platform because the flow scripts have no variable for it)
   * - ``PRE_CTS_TCL``
     - ``syn/pnr/reset_timing.tcl``
     - times the reset once placement has buffered it
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr/figures.tcl``
     - writes the figures that the report reads

The macros are placed with the platform's halo (``MACRO_PLACE_HALO``, 10 um on each side). Before placement, only the data
ports are timed, as in synthesis. From clock tree synthesis on, the reset ``rst_n`` gets the input delays
of the data inputs (333 ps maximum, 33 ps minimum).

Gate-level runs
~~~~~~~~~~~~~~~

``make pnr-gate`` runs the synthesized netlists of ``tdm_out``, ``tdm_ctl``, ``tdm_ingest`` and
``tdm_state_buf``, which ``make pnr`` leaves in ``build/pnr/<unit>/syn/``, in the simulator with the
platform's cell models and without timing. The fakeram macros of ``tdm_ingest`` and ``tdm_state_buf`` run
on the macro models of the RTL build. The netlist of the whole design is far too large to simulate, and
the sub-units are not run. Only ``tdm_rsqrt`` has a unit test of its own, and that test runs a
``TAG_W`` of 4, where the laid-out instance has 1. For each unit it runs two checks:

#. The unit test on the netlist, with every expected value from the model or the register rules as in the
   RTL run. ``tdm_out`` and ``tdm_ctl`` run every case of ``test_out`` and ``test_ctl``. ``tdm_ingest`` runs
   the cases of ``ingest_normal`` (``test_normal_jobs`` and ``test_channel_runs_ahead``). ``tdm_state_buf``
   runs every case of ``test_state_buf`` but ``test_header_copy``, which reads the storage and the header
   copy inside the unit, and the netlist has neither by that name.
#. A reset from unknown values (``dv/unit/<unit>/tdm_<unit>_gate_reset_tb.sv``). Every register and every
   macro word starts unknown, the reset is held for 8 cycles with every input idle, and on each of the 16
   cycles after it every control output must be known.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Control outputs checked after reset
   * - ``tdm_out``
     - ``llr_ready``, ``m_axis_llr_tvalid``, ``m_axis_llr_tlast``, ``record_valid``, ``busy``,
       ``re_done``, ``event_hit``
   * - ``tdm_ctl``
     - the AXI4-Lite ready, valid and response outputs, ``irq``, ``job_valid``, ``record_ready``,
       ``abort_pulse``, ``inject``, ``ended``, ``queue_valid``
   * - ``tdm_ingest``
     - ``s_axis_ch_tready``, ``s_axis_re_tready``, ``job_ready``, ``prb_valid``, ``chan_gnt``,
       ``chan_rvalid``, ``chan_perr``, ``free_ready``, ``re_valid``, ``event_hit``, ``busy``, ``prb_done``
   * - ``tdm_state_buf``
     - ``wr_ready``, ``rd_avail``, ``rd_rvalid``, ``rd_perr``, ``rd_repaired``, ``busy``

Results
~~~~~~~

The first 22 instances of the table of instances were laid out from the RTL of commit ``981ae34``, with the
layout script of commit ``9de89fd``, by ``make pnr-<unit> PNR_CORES=1``, four layouts at a time
(``make -j4 -k``) on a shared machine, and the figures below were then read by ``make pnr-report``. The 22 layouts took 19.5 minutes in all. Cells and area leave out fill
and tap cells and include the macros. Slack is in ps, and the time covers synthesis, the flow and the
equivalence check of the instance on one core.

.. list-table::
   :header-rows: 1
   :widths: 20 8 9 7 8 8 8 8 5 8 9 8

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``out``
     - 9,880
     - 1,352.6
     - 49.7
     - 194.6
     - 37.6
     - 811.4
     - 16.5
     - 0
     - 0
     - proved
     - 168
   * - ``ctl``
     - 27,164
     - 3,647.5
     - 44.0
     - 272.3
     - 58.8
     - 716.5
     - 21.9
     - 0
     - 0
     - proved
     - 253
   * - ``ingest``
     - 37,225
     - 9,172.0
     - 32.4
     - 52.5
     - 73.3
     - 557.6
     - 33.7
     - 0
     - 0
     - proved
     - 318
   * - ``state_buf``
     - 3,618
     - 3,889.0
     - 20.3
     - 550.0
     - 43.2
     - 923.4
     - 23.9
     - 0
     - 0
     - proved
     - 99
   * - ``search_expand``
     - 25,521
     - 3,630.4
     - 45.0
     - 106.4
     - 44.0
     - 914.9
     - 16.0
     - 0
     - 0
     - proved
     - 205
   * - ``qr_scale``
     - 39,762
     - 5,176.6
     - 45.4
     - 100.6
     - 51.5
     - 722.3
     - 15.0
     - 0
     - 0
     - proved
     - 371
   * - ``qr_noise``
     - 3,559
     - 468.8
     - 43.6
     - 138.8
     - 31.0
     - 762.2
     - 24.9
     - 0
     - 0
     - proved
     - 104
   * - ``rsqrt``
     - 5,163
     - 720.6
     - 42.6
     - 132.6
     - 53.2
     - 926.1
     - 23.1
     - 0
     - 0
     - proved
     - 98
   * - ``lll_lovasz``
     - 6,100
     - 797.5
     - 44.3
     - 117.8
     - 22.6
     - 723.1
     - 18.0
     - 0
     - 0
     - proved
     - 131
   * - ``search_centre``
     - 27,940
     - 3,998.2
     - 45.5
     - 113.4
     - 48.2
     - 921.9
     - 20.9
     - 0
     - 0
     - proved
     - 261
   * - ``search_count``
     - 11,525
     - 1,597.3
     - 44.7
     - 105.4
     - 36.7
     - 917.3
     - 15.0
     - 0
     - 0
     - proved
     - 132
   * - ``qr_column_row``
     - 9,364
     - 1,308.2
     - 43.8
     - 107.5
     - 35.7
     - 749.0
     - 18.3
     - 0
     - 0
     - proved
     - 156
   * - ``lll_sr_lane``
     - 9,210
     - 1,225.7
     - 44.0
     - 108.3
     - 38.7
     - 732.5
     - 17.4
     - 0
     - 0
     - proved
     - 141
   * - ``lll_rot_lane``
     - 15,682
     - 2,063.9
     - 42.4
     - 71.6
     - 62.9
     - 718.2
     - 24.2
     - 0
     - 0
     - proved
     - 211
   * - ``search_rotate_lane``
     - 43,033
     - 5,825.7
     - 43.7
     - 267.3
     - 56.1
     - 990.3
     - 21.7
     - 0
     - 0
     - proved
     - 352
   * - ``lll_sr``
     - 22,878
     - 3,019.6
     - 44.1
     - 118.3
     - 43.7
     - 737.5
     - 17.2
     - 0
     - 0
     - proved
     - 254
   * - ``lll_rot``
     - 39,216
     - 5,118.1
     - 42.3
     - 44.4
     - 72.3
     - 707.1
     - 34.3
     - 0
     - 0
     - proved
     - 390
   * - ``llr_gain``
     - 4,948
     - 666.5
     - 43.2
     - 374.0
     - 27.9
     - 1,044.2
     - 17.1
     - 0
     - 0
     - proved
     - 98
   * - ``llr_map``
     - 12,274
     - 1,652.5
     - 44.1
     - 354.7
     - 43.7
     - 1,031.9
     - 19.9
     - 0
     - 0
     - proved
     - 151
   * - ``llr_error``
     - 14,522
     - 1,941.5
     - 45.4
     - 135.3
     - 28.7
     - 920.2
     - 9.3
     - 0
     - 0
     - proved
     - 206
   * - ``llr_sum``
     - 19,362
     - 2,556.5
     - 45.2
     - 84.1
     - 39.5
     - 892.3
     - 17.9
     - 0
     - 0
     - proved
     - 238
   * - ``llr_energy``
     - 6,919
     - 917.5
     - 45.5
     - 197.3
     - 32.4
     - 972.9
     - 17.5
     - 0
     - 0
     - proved
     - 151

No figure but the time moved from the latest earlier layout of each instance, at its own commit. Every
instance met every goal at its first attempt, so no setting was changed for a second one. The equivalence
check compares the routed netlist with free registers, because the flow keeps every register but adds and
resizes buffers. It does not judge clock-domain crossings, of which the design has none.

``search_rotate_lane`` has 37,339 cells after synthesis, under the limit, and 43,033 after layout, because
the flow adds buffers and hold cells. The layout of ``ingest`` starts from 30,046 cells of synthesis. Its
worst setup path at the slow corner runs from the input ``job_data`` to ``u_chbuf.allocated`` and holds 29
hold buffers with 853 ps of delay. The flow adds them to meet hold from the inputs, whose minimum input
delay (33 ps) lies far below the latency of the clock tree at the register (262 ps at the slow corner). The
worst path between registers (``u_re_in.out_data`` to ``u_jobs.head_job``) has 92.5 ps to spare.

A sub-unit laid out on its own sees its ports with the budgets of the constraints (333 ps of input and
output delay), not with the logic that drives them inside its unit. Its figures therefore say nothing about
a path that crosses its boundary in the whole design, such as the multiplies whose operands are selected in
the same cycle, which are listed under the failing paths of synthesis. Nor do they say anything about the
other parts of its unit.

The channel buffer and the channel framing of ``tdm_ingest`` changed after that commit, so ``ingest`` was
laid out once more from the RTL of commit ``6c4b74c`` by ``make pnr-ingest PNR_CORES=1``. It met every
goal at its first attempt:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``ingest`` at ``6c4b74c``
     - 35,113
     - 8,987.1
     - 31.8
     - 121.7
     - 68.7
     - 582.8
     - 30.3
     - 0
     - 0
     - proved
     - 274

The four parts without a multiplier were laid out one at a time by ``make pnr-<unit> PNR_CORES=2`` on a
shared machine, each from the commit that added its instance, and read together by ``make pnr-report``.
The RTL under them is the same at all four commits. Every instance met every goal, three of them at the
first attempt:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``search_rotate`` at ``3eaca7a``
     - 24,314
     - 3,511.2
     - 42.8
     - 668.2
     - 59.6
     - 1,027.8
     - 22.5
     - 0
     - 0
     - proved
     - 247
   * - ``llr_metric`` at ``17ac945``
     - 13,257
     - 1,810.4
     - 43.4
     - 516.0
     - 46.5
     - 1,091.8
     - 20.8
     - 0
     - 0
     - proved
     - 226
   * - ``llr_soft`` at ``79e3546``
     - 44,695
     - 6,114.9
     - 43.5
     - 260.2
     - 74.3
     - 862.7
     - 33.0
     - 0
     - 0
     - proved
     - 799
   * - ``llr_bank`` at ``c6c9b87``
     - 33,646
     - 4,208.2
     - 12.7
     - 630.5
     - 89.4
     - 1,027.8
     - 38.8
     - 0
     - 0
     - proved
     - 374

The first layout of ``llr_bank`` stopped at pin placement. Its 7,291 ports need a die edge of 700 um, and
the default utilization of 40 % gave 380 um. At 10 % the edge is long enough, and the instance reaches
12.7 %. Synthesis gives 22,424 cells for ``llr_bank``, 22,154 for ``search_rotate``, 11,854 for
``llr_metric`` and 39,277 for ``llr_soft``, and the flow adds buffers and hold cells to each.

The worst setup path at the slow corner of ``search_rotate`` runs from the input ``in_group`` through the
group select of a lane into the register of its stand-in. That of ``llr_metric`` runs from the pipeline of
``half_bits`` in the slot control to the clip count of a lane. That of ``llr_soft`` runs through one layer of
the sort network, from a sort key to the key of the next layer, with 260.2 ps to spare. In ``llr_bank`` it
runs from the word address ``wr_addr`` to a register of the regularization constants.

The sort and merges (``search_select``) and the result gathering (``search_gather``) of a search stage were
laid out in the same way. ``search_select`` met every goal at its first attempt, from the commit that added
it. ``search_gather`` met every goal once hold repair was allowed more buffers (``make pnr-search_gather``
at commit ``46993a5``), and the table also gives the better of its two earlier attempts, which missed hold:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``search_select`` at ``16589d1``
     - 33,604
     - 4,623.7
     - 43.4
     - 39.0
     - 48.2
     - 717.0
     - 18.2
     - 0
     - 0
     - proved
     - 367
   * - ``search_gather`` at ``46993a5``
     - 43,636
     - 5,129.9
     - 52.0
     - 244.7
     - 75.7
     - 733.3
     - 23.6
     - 0
     - 0
     - proved
     - 351
   * - ``search_gather`` at ``1a5adaf``
     - 42,123
     - 5,131.4
     - 52.0
     - 283.7
     - -87.2
     - 735.1
     - -52.9
     - 0
     - 0
     - proved
     - 424

Synthesis gives 30,129 cells for ``search_select`` and 23,256 for ``search_gather``. The worst setup path of
``search_select`` (39.0 ps to spare) runs from the input ``in_elems`` through the first compare and exchange
of the sort into its register.

The hold paths of ``search_gather`` run from its inputs into the storage of its queues and its output
register. Most of its 4,233 port bits go through one multiplexer into a register. An input arrives after
its minimum input delay of 33 ps and about 85 ps of buffer and multiplexer, and the clock reaches the
register 180 ps after the clock port. The flow finds 5,187 such endpoints after clock tree synthesis, with
-134.6 ps at the worst. These inputs come from registers on the same clock tree inside
``tdm_search_stage``, so the misses belong to the instance laid out alone, not to the RTL.

Hold repair may add buffers up to a share of the cells of the instance, 20 % by default. The two earlier
attempts stopped at that cap after clock tree synthesis (6,067 hold buffers) and again after global
routing (7,276). At 20 % utilization and an aspect of 1 they left -104.4 ps of hold at WC and -57.2 ps at
BC (42,525 cells), and at 35 % and an aspect of 2, which shortened the clock tree by about 12 ps, -87.2 ps
and -52.9 ps (42,123 cells). With a cap of 100 % (``PNR_HOLD_BUFFERS_search_gather`` in ``syn/pnr.mk``)
and the same floorplan, hold repair inserts 14,032 hold buffers after clock tree synthesis and meets hold
there, and 824 more after global routing for 246 endpoints that the routes had pushed under 0 ps. The
routed instance has 43,636 cells against 23,256 after synthesis. The worst hold path, at BC, runs from the
input ``ctx_tok`` into ``out_tok`` with 23.6 ps to spare. The worst setup slack at WC falls from 283.7 ps to
244.7 ps, on a path from ``head_list`` into ``out_tok``.

The netlists that the layouts of ``out``, ``ctl`` and ``ingest`` at ``78aa59d`` wrote were run by
``make pnr-gate-out``, ``make pnr-gate-ctl`` and ``make pnr-gate-ingest``, and that of ``state_buf`` by
``make pnr-gate`` at ``981ae34``. Every check passes. The pattern of ``tdm_state_buf`` (``test_abort``) also
selects ``test_abort_during_write``, so that unit runs every case but ``test_header_copy``.

.. list-table::
   :header-rows: 1
   :widths: 16 44 26 14

   * - Unit
     - Unit test on the netlist
     - Reset from unknown values
     - Commit
   * - ``tdm_out``
     - all 9 cases of ``test_out`` pass (104 s)
     - every control output known
     - ``78aa59d``
   * - ``tdm_ctl``
     - all 14 cases of ``test_ctl`` pass (211 s)
     - every control output known
     - ``78aa59d``
   * - ``tdm_ingest``
     - both cases of ``ingest_normal`` pass (379 s)
     - every control output known
     - ``78aa59d``
   * - ``tdm_state_buf``
     - the 5 cases run pass (78 s)
     - every control output known
     - ``981ae34``

The first run of the reset check found ``chan_perr`` of ``tdm_ingest`` unknown on all 16 cycles, because the
channel buffer registered it only when a read returned and never cleared it in reset. Before the reset of
``m_axis_llr_tlast`` was added, the same check found that output of ``tdm_out`` unknown. Both registers are
now reset.

Layouts after the RTL changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The products of ``tdm_qr`` are now formed as carry-save words, the error rows and the metric sums of
``tdm_llr`` were split into lower and upper parts, the fan-out of ``tdm_out`` and ``tdm_ingest`` was
reduced, the operands that drive many multipliers in the search stages and the LLL lanes are copied
once per lane, and the abort, framing and reset handling of ``tdm_ingest``, ``tdm_ctl`` and ``tdm_out``
changed. The instances that hold the changed RTL were laid out again, one or two at a time, by
``make pnr-<unit> PNR_CORES=2`` on a shared machine, and read by ``make pnr-report``. Every one of them
met every goal at its first attempt. The other 8 of the first 22 instances stay at ``981ae34``.

The five QR instances, two of them new, were laid out from the RTL of commit ``334c36e``, which the
commits that added ``qr_column_tree`` and ``qr_load`` (``cdc48b3``, ``332849d``) hold unchanged:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``qr_column_row``
     - 11,953
     - 1,512.2
     - 42.7
     - 150.6
     - 33.6
     - 844.5
     - 20.2
     - 0
     - 0
     - proved
     - 283
   * - ``qr_column_tree``
     - 12,808
     - 1,604.3
     - 54.9
     - 22.2
     - 33.6
     - 703.6
     - 11.8
     - 0
     - 0
     - proved
     - 268
   * - ``qr_load``
     - 4,179
     - 542.2
     - 43.7
     - 503.2
     - 27.1
     - 1,069.5
     - 20.9
     - 0
     - 0
     - proved
     - 443
   * - ``qr_noise``
     - 4,419
     - 571.8
     - 42.8
     - 192.7
     - 33.3
     - 948.8
     - 25.1
     - 0
     - 0
     - proved
     - 152
   * - ``qr_scale``
     - 44,657
     - 5,718.1
     - 44.0
     - 79.2
     - 46.0
     - 747.0
     - 18.9
     - 0
     - 0
     - proved
     - 472

At ``981ae34`` ``qr_column_row`` had 9,364 cells and 107.5 ps of setup slack at WC, ``qr_noise`` 3,559
cells and 138.8 ps, and ``qr_scale`` 39,762 cells and 100.6 ps. The carry-save products add cells to each,
and ``qr_scale`` now has 44,657 cells after layout, past the 40,000 of a block laid out whole. Its cell
count after synthesis was not recorded.

``llr_error`` and ``llr_sum`` were laid out from the RTL of commit ``6497fc9`` with the layout script of
``9de89fd``. ``tdm_llr_metric`` takes the tag of ``y0`` from an earlier stage since that RTL, so
``llr_metric`` was laid out again at commit ``7eeb6b7``, which holds it:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``llr_error``
     - 16,436
     - 2,113.1
     - 45.8
     - 419.2
     - 43.6
     - 1,047.3
     - 20.0
     - 0
     - 0
     - proved
     - 565
   * - ``llr_sum``
     - 19,536
     - 2,573.7
     - 45.3
     - 162.4
     - 33.1
     - 931.6
     - 15.7
     - 0
     - 0
     - proved
     - 270
   * - ``llr_metric`` at ``7eeb6b7``
     - 13,295
     - 1,810.9
     - 43.4
     - 456.4
     - 63.3
     - 1,006.7
     - 27.9
     - 0
     - 0
     - proved
     - 112

At ``981ae34`` ``llr_error`` had 135.3 ps and ``llr_sum`` 84.1 ps of setup slack at WC, and ``llr_metric``
had 516.0 ps at ``17ac945``.

``out``, ``ctl`` and ``ingest`` were laid out from the RTL of commit ``78aa59d``, which holds the abort,
framing and reset changes of the three units. Each met every goal at its first attempt:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``out``
     - 10,067
     - 1,346.4
     - 49.4
     - 518.1
     - 27.8
     - 859.3
     - 13.6
     - 0
     - 0
     - proved
     - 164
   * - ``ctl``
     - 32,769
     - 4,391.6
     - 44.1
     - 278.8
     - 51.0
     - 683.0
     - 18.1
     - 0
     - 0
     - proved
     - 457
   * - ``ingest``
     - 37,111
     - 9,211.7
     - 32.5
     - 58.4
     - 71.8
     - 549.2
     - 26.4
     - 0
     - 0
     - proved
     - 391

Synthesis gives 7,097 cells for ``out``, 28,557 for ``ctl`` and 29,605 for ``ingest``. At ``656eba0``
``out`` had 534.7 ps and ``ingest`` 87.5 ps of setup slack at WC, and ``ctl`` had 27,164 cells and
272.3 ps at ``981ae34``.

The worst setup path of ``ingest`` at WC runs from the input ``job_data`` through the channel framing to
the output ``event_info``, so it spends both port budgets of 333 ps. Eight hold buffers that the flow
placed on the input take about 300 ps of it. The worst register path of ``ingest`` runs inside
``u_ch_in`` with 82.8 ps to spare. In ``ctl`` the worst path runs from ``u_log.held_hit`` to
``u_log.entry``. In ``out`` it runs from the input ``llr_data`` into ``u_input.out_data``, and the worst
register path (``cur_seq`` to ``tally``) has 548.6 ps to spare.

The four search and LLL lane instances and the two reduced LLL instances were laid out from the RTL of
commit ``9537bb6``, and ``search_centre`` once more at ``ad999c1``, whose RTL is the same, with the same
figures. The utilization of these layouts was not reported:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``search_expand``
     - 25,953
     - 3,670.0
     - 112.0
     - 42.0
     - 919.5
     - 17.7
     - 0
     - 0
     - proved
     - 379
   * - ``search_centre``
     - 28,151
     - 3,992.2
     - 87.5
     - 45.8
     - 898.2
     - 18.6
     - 0
     - 0
     - proved
     - 214
   * - ``lll_sr_lane``
     - 10,330
     - 1,341.3
     - 64.2
     - 30.5
     - 715.5
     - 15.5
     - 0
     - 0
     - proved
     - 217
   * - ``lll_rot_lane``
     - 16,011
     - 2,123.5
     - 71.4
     - 48.8
     - 719.1
     - 20.1
     - 0
     - 0
     - proved
     - 294
   * - ``lll_sr``
     - 25,171
     - 3,242.5
     - 70.2
     - 43.4
     - 727.3
     - 18.0
     - 0
     - 0
     - proved
     - 257
   * - ``lll_rot``
     - 40,592
     - 5,249.8
     - 45.7
     - 73.4
     - 708.6
     - 30.6
     - 0
     - 0
     - proved
     - 436

Against ``981ae34``, ``lll_sr_lane`` has 1,120 more cells and 64.2 ps of setup slack at WC (108.3 ps
before), ``lll_sr`` 70.2 ps (118.3 ps) and ``search_centre`` 87.5 ps (113.4 ps). ``lll_rot`` has 40,592 cells
after layout, past the 40,000 of a block laid out whole. ``search_count`` did not change and was not laid
out again. The changes of ``tdm_lll`` and ``tdm_lll_writer`` in the recovery from two consecutive hits lie
outside every LLL instance.

The output FIFO of the RE buffer in ``tdm_ingest`` now holds its head token in a register, and the count
of the RE buffer takes the late read decision only at its last select. ``ingest`` was laid out again from
the RTL of commit ``aed348d`` by ``make pnr-ingest PNR_CORES=3`` on a shared machine and read by
``make pnr-report``. It met every goal at its first attempt:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Util. (%)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Equivalence
     - Time (s)
   * - ``ingest`` at ``aed348d``
     - 37,041
     - 9,265.4
     - 32.0
     - 78.5
     - 70.9
     - 568.4
     - 24.3
     - 0
     - 0
     - proved
     - 74

Synthesis gives 31,096 cells, 1,491 more than at ``78aa59d``, of which 367 are the bits of the head
register. The same target run on the RTL of ``84e00f6``, whose ``tdm_ingest`` is that of ``78aa59d``, gives
exactly the figures of ``78aa59d``, so the differences come from the RTL alone. The worst setup path at WC
still runs from the input ``job_data`` to the output ``event_info``. In synthesis of the unit
(``make synth SYNTH_RUNS=ingest``), the worst path into the buffer count started at the release queue head
``q_head`` with 83.2 ps to spare at ``78aa59d``. It now starts at the RE input register, with 99.1 ps.

The register paths below were timed by hand on both routed layouts at WC, with the extracted parasitics and
the clock tree. No make target runs this timing.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Path
     - ``78aa59d`` (ps)
     - ``aed348d`` (ps)
   * - worst between two registers of ``u_rebuf``
     - 307.9 (``q_head`` to ``closed``)
     - 464.7 (``q_head`` to ``out_job``)
   * - worst between two registers of the unit
     - 82.8 (inside ``u_ch_in``)
     - 176.5 (inside ``u_ch_frame``)
   * - from ``u_rebuf.u_out`` to the output ``re_data``, against its budget of 333 ps
     - 343.3 (from ``read_ptr`` through the read select)
     - 886.8 (from the head register)

The netlist of this layout was run by ``make pnr-gate-ingest``. Both cases of ``ingest_normal`` pass (124 s),
and every control output is known on each of the 16 cycles after a reset from unknown values.

``search_gather`` holds the one other laid-out ``tdm_fifo``, whose text changed with the new parameter
while its default mode kept its function. It was laid out again from the RTL of commit ``8d195ea`` by
``make pnr-search_gather PNR_CORES=6`` and read by ``make pnr-report``, and gave the figures of ``46993a5``
exactly: 43,636 cells, 244.7 ps and 75.7 ps of setup and hold slack at WC, 733.3 ps and 23.6 ps at BC,
0 DRC violations, 0 unrouted nets, and its routed netlist proved equal to the RTL (391 s).

Ports of the lanes and rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The constraints give every output of a lane laid out on its own an output delay of 333 ps, which stands
in for the logic that follows it inside its unit. Every output of ``qr_column_row``, ``qr_column_tree``,
``search_rotate_lane``, the five LLR lanes and rows and ``llr_bank`` comes straight from a register. Of ``search_rotate``,
``llr_metric`` and ``llr_soft``, only ``busy`` passes through logic, an OR of the valid registers, and the
busy flag of the unit ORs it again. The LLL lanes and the two reduced LLL instances
have outputs that pass through logic first, and the table below names the logic that follows each of them
in the unit. That logic is not part of any layout, and its delay against the 333 ps budget has not been
measured.

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Instance
     - Unregistered output
     - Logic that follows it in the unit
   * - ``lll_sr_lane``
     - ``sum_w_re``, ``sum_w_im`` (the saturated new entry of W)
     - the 8-to-1 selection by ``row`` and the load multiplexer of ``check_re`` and ``check_im`` in
       ``tdm_lll_sr``
   * - ``lll_sr_lane``
     - ``outside`` (the range check of the new T and T^-1 entries)
     - the 8-input OR into ``overflow``, then in ``tdm_lll_core`` the write enables of the W, T and T^-1
       entries of the step, the next state of the sequencer, and ``correct``, which enables the
       coefficient and target registers of all 8 lanes
   * - ``lll_rot_lane``
     - ``top_re``, ``top_im``, ``bottom_re``, ``bottom_im`` (the rounded rotated entries)
     - in ``tdm_lll_core``, the input multiplexers of the W, Q and shift-vector entries that the rotation
       writes, selected by the registered state and pivot indices
   * - ``lll_sr``
     - ``mu_zero``, ``mu_applied``, ``needs_correction``, ``overflow``
     - the next state of the sequencer in ``tdm_lll_core``, and for ``overflow`` and ``mu_applied`` also
       the write enables and ``correct`` as above
   * - ``lll_rot``
     - ``rcp_top``, ``rcp_bottom`` (the new reciprocals), and the lane outputs above
     - the input multiplexers of the reciprocal registers in ``tdm_lll_core``
   * - ``qr_load``
     - ``chan_rd.addr`` (a decrement and select of ``issue_index``), ``idle`` (a compare of
       ``outstanding``)
     - the read port of the channel buffer in ``tdm_ingest``, and the move from drain to idle in the state
       machine of ``tdm_qr``

The new T and T^-1 entries of ``lll_sr_lane`` are the low bits of registers, and ``new_w_re``, ``new_w_im``
and ``n_val`` are registers.

The inputs of the LLR instances are driven inside ``tdm_llr`` by registers, or by short selects of
registers: a 4-to-1 phase select of the held metrics for the gain lane, a 16-to-1 read of the meta ring
for its mantissa and shift, a 4-to-1 phase select of the issued symbols for a map row, the clipping
compare of the lane for an error row, and an 8-to-1 ring read of ``y0``. The input budget of 333 ps stands
in for these selects, and their delay has not been measured.

What is not met
~~~~~~~~~~~~~~~

* The logic that follows the unregistered outputs of the LLL lanes and of ``lll_sr`` and ``lll_rot``
  inside ``tdm_lll``, and of ``qr_load`` inside ``tdm_qr``, is not laid out, and its delay against the
  output budget of 333 ps is not measured.
* Each lane is laid out alone. A signal that drives several lanes in its unit (the projection of the
  QR rows, the coefficients of the size reduction and the rotation, and the received vector and
  ``advance`` of the front-end rotation) is timed against the input budget of 333 ps, not with its real
  fan-out. ``lll_sr`` and ``lll_rot`` show the shared logic of their sub-units driving 2 of its 8 lanes.
  ``search_rotate`` and ``llr_metric`` show their slot control driving every lane, but through stand-ins,
  which load ``advance`` and the data far less than the lanes do. The received vector of the front-end
  rotation is tied off there, so its fan-out to the 4 lanes is still not timed.
* Several parts of the large units without a multiplier are not laid out: the top and the list logic of
  ``tdm_qr``,
  ``tdm_lll_core`` around its lanes and ``tdm_lll_writer``, the top of ``tdm_llr``, and in ``tdm_search`` the
  front end around the rotation, the loader, the backlog, the y0 FIFO, the stage input buffers of
  ``tdm_search_pipe`` and the banks, token start and slot table of each ``tdm_search_stage``.
* ``tdm_lll`` cannot be laid out with stand-ins for its lanes, as the other units are. Its testbench top
  with a stand-in for each of its 16 LLL lanes still has 159,277 cells after synthesis, and its engine
  ``tdm_lll_core`` has about 12,000 port bits. No unit takes a lane or row count, and the only pipeline that
  takes a size, ``tdm_search_pipe``, has 99,156 cells at 2 levels and ``M_MAX`` of 2 (its testbench top, as
  ``make gate-synth-search_pipe`` synthesizes it). No whole unit at a reduced size is therefore under the
  limit. Both syntheses were run by hand with ``syn/tdm_top.sdc`` at the RTL of commit ``8c643d9``, and the
  LLL stand-ins were written for that run and not kept.
* Bank 1 of the front-end coefficient bank with its 2-to-1 select, and the bit slots 32 to 63 of the soft
  output with their phases 2 and 3, are left out of ``search_rotate`` and ``llr_soft`` to keep them under
  40,000 cells. The y0 ring of ``tdm_llr``, which feeds the error rows, is not laid out.

The synthesis of ``tdm_qr_column`` as its own top shows how far the input budget can be from the unit.
Synthesis had merged the four copies of the projection into one register that drove all 16 rows. Its
layout estimate then missed the clock by 142 ps, and its path report gave -67.9 ps from that register into
the update products of a row. The row laid out alone meets the same products with 107.5 ps to spare against
its input budget. The copies are now kept apart (commit ``52eb562``). The estimate then misses the clock by
90 ps, and the worst path of its report is -3.1 ps, inside the dot products of a row, with +1.7 ps on the
projection path. These are estimates of synthesis, not layouts, and the sub-unit is too large to lay out.

Every one of the 30 laid-out instances meets every goal at its latest layout. The layout settings of an
instance were changed for the pin placement of ``llr_bank`` and for the hold repair of ``search_gather``.
