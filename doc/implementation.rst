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

The current figures are those of the run at commit ``3ac6c31`` in the section "Run at commit 3ac6c31"
below. The earlier runs are kept because the failing paths are analysed on them.

The figures below were measured by ``make synth`` on ``tdm_top`` at commit ``a386e0f``, after every
unit was pipelined for the clock. Synthesis took 43 minutes (2,116 s of processor time on 4 threads) on a
shared machine and peaked at 9.3 GB.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 22,019
     - 3,116.4
     - -22.8
     - 28
   * - ``tdm_ingest``
     - 29,471
     - 8,442.9
     - 24.0
     - 24
   * - ``tdm_qr``
     - 249,127
     - 36,238.5
     - -261.7
     - 29
   * - ``tdm_lll``
     - 330,341
     - 45,309.4
     - -307.9
     - 22
   * - ``tdm_state_buf``
     - 4,159
     - 4,001.4
     - 256.9
     - 22
   * - ``tdm_search``
     - 1,921,303
     - 387,359.4
     - -236.3
     - 29
   * - ``tdm_llr``
     - 488,405
     - 70,413.3
     - -200.3
     - 31
   * - ``tdm_out``
     - 7,107
     - 1,114.4
     - 81.5
     - 18
   * - ``tdm_top``
     - 3,051,993
     - 556,002.5
     - -307.9
     - 22

The whole design has 656,292 registers and a total negative slack of -674,521 ps, against 555,536 and
-2,622,074 ps before the pipelining (``make synth`` at commit ``effd637``). The area includes 75 macros
with 104,657 um2: 62 ``fakeram7_64x256`` and 9 ``fakeram7_256x32`` in ``tdm_search``, one
``fakeram7_256x256`` and two ``fakeram_256x64`` in ``tdm_ingest``, and one ``fakeram7_2048x39`` in
``tdm_state_buf``. The context queues of the stages, which dropped from 8 macros to between 2 and 6 per
stage, account for the 65 macros saved. By the layout estimate of synthesis the clock is met with 2.3 ps to
spare. The synthesis lint found no latch, no combinational loop and no undriven or multiply driven net, and
the netlist holds no latch cell.

The first synthesis run after the pipelining, on the unit branches before their last changes were
merged, gave 3,059,777 cells, 573,543 um2, a worst setup slack of -280.4 ps (in ``tdm_search``) and 2.1 ps
to spare by the layout estimate. The figures of two runs differ by a few tens of picoseconds even where
the RTL did not change, because synthesis sizes cells against its own estimate.

The clock is met by the layout estimate in both runs and missed by static timing before layout in both.
The known-issues list records the miss with these figures.

Run at commit c44942f
~~~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make synth JOBS=1 SYNTH_THREADS=3`` at commit ``c44942f``. Against
commit ``f0ed718``, the run adds the kept projection copies of the QR column, a copy of the distance for
each mantissa part of the LLR gain lane, the regularization module of the LLR lane, the three-pass redo
write of ``tdm_lll``, the state header rules with the release of channel entries by name, the order of the
oldest live entry in the channel buffer of ``tdm_ingest`` and the header name check of the search loader.
The run took 17 minutes (1,011 s of synthesis after the lint, and 1,318 s of processor time on 3 threads)
on a shared machine, beside the layout of ``ingest`` on one core, and peaked at 8,937 MiB.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 18 20 18

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 21,861
     - 3,108.9
     - -56.5
     - 33.9 or more
     - 25
   * - ``tdm_ingest``
     - 31,032
     - 8,540.8
     - -18.7
     - 33.9 or more
     - 21
   * - ``tdm_qr``
     - 251,166
     - 36,747.9
     - -276.4
     - 32.7
     - 28
   * - ``tdm_lll``
     - 334,434
     - 45,748.1
     - -199.3
     - 33.9 or more
     - 28
   * - ``tdm_state_buf``
     - 3,198
     - 3,821.9
     - 253.4
     - 33.9 or more
     - 23
   * - ``tdm_search``
     - 1,922,124
     - 377,613.9
     - -294.5
     - 33.9 or more
     - 31
   * - ``tdm_llr``
     - 496,585
     - 71,682.2
     - -166.2
     - 26.2
     - 31
   * - ``tdm_out``
     - 7,080
     - 1,116.1
     - 65.0
     - 33.9 or more
     - 28
   * - ``tdm_top``
     - 3,067,539
     - 548,387.3
     - -294.5
     - 26.2
     - 31

The whole design has 649,888 registers and a total negative slack of -427,963 ps. The area includes the
same 69 macros as at ``f0ed718``: 56 ``fakeram7_64x256`` and 9 ``fakeram7_256x32`` in ``tdm_search``, one
``fakeram7_256x256`` and two ``fakeram_256x64`` in ``tdm_ingest``, and one ``fakeram7_2048x39`` in
``tdm_state_buf``. The synthesis lint found no latch, no combinational loop and no undriven or multiply
driven net, and the netlist holds no latch cell. All 2,000 worst endpoints fail static timing, from
-294.5 ps down to -66.8 ps.

The table below gives the worst static path of each unit, by the endpoints inside its instance. The last
column gives the slack of that path if each cell that drives 12 or more loads took 60 ps, as in the
section "Failing paths".

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 10 16

   * - Unit
     - From
     - To
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_ctl``
     - ``u_log.held_hit``
     - ``u_log.entry``
     - -56.5
     - 102.7
   * - ``tdm_ingest``
     - ``u_rebuf.q_head``
     - ``u_rebuf.seq_prb``
     - -18.7
     - 313.6
   * - ``tdm_qr``
     - ``u_column`` row ``column``
     - ``u_column`` row ``dot_part``
     - -276.4
     - 16.6
   * - ``tdm_lll``
     - ``u_core.u_lovasz.operand``
     - ``u_core.u_lovasz.sq_middle``
     - -199.3
     - 8.8
   * - ``tdm_state_buf``
     - ``u_search.u_fe.u_loader.consumer``
     - ``copy_word``
     - 253.4
     - 291.1
   * - ``tdm_search``
     - ``u_centre.rcp`` (stage 4)
     - ``u_centre.centre_low``
     - -294.5
     - -9.6
   * - ``tdm_llr``
     - ``u_error.ucr_7`` (lane 0, error row 2)
     - ``u_error.rp_8``
     - -166.2
     - -29.1
   * - ``tdm_out``
     - ``cur_seq``
     - ``out_record``
     - 65.0
     - 65.0

The path of ``tdm_ingest`` crosses four nets of 23 to 86 loads, which take 493 ps of it, and that of
``tdm_ctl`` crosses a net of 22 loads (167 ps). Neither path lies in RTL that changed after ``f0ed718``. The
paths of ``tdm_search`` and ``tdm_llr`` still miss with those nets buffered, so they do not fail by fan-out
alone. The worst path into ``tdm_state_buf`` starts in the search loader. The worst failing groups are the
reciprocal mantissa into the centre products of the search (46 endpoints to ``centre_low``, down to -294.5 ps,
and 57 to ``centre_high``, down to -254.0 ps), the ``column``, ``unit_dot`` and ``unit_update`` operands into
the dot and update products of the QR rows (-276.4 ps, -227.0 ps and -224.5 ps, 429 endpoints in all), and the
products of ``b_3``, ``diag_1`` and ``symbol`` in the enumerator (-212.3 ps and below).

The report of the layout estimate holds the four latest paths between registers of the whole design.
Three lie in the error rows of lane 0 of ``tdm_llr``, from ``u_error.ucr_7`` to ``u_error.rp_8`` (26.2 ps,
33.1 ps and 33.9 ps), and one in ``tdm_qr``, from ``u_scale.mant_copy`` to ``u_scale.unit_part`` (32.7 ps).
Every path of the other units has at least 33.9 ps to spare by the estimate, but their own worst figure
is not reported.

Against ``f0ed718`` (worst setup slack -496.9 ps, 12.4 ps by the layout estimate, 3,035,396 cells and
544,971.6 um2), the worst slack rose by 202.4 ps and the estimate by 13.8 ps, the search moved from
-496.9 ps to -294.5 ps on the same reciprocal registers, ``tdm_ctl`` and ``tdm_ingest`` dropped below zero
on paths whose RTL did not change (from 29.9 ps and 86.8 ps), and the design grew by 32,143 cells and
3,415.7 um2.

Run at commit 81f3333
~~~~~~~~~~~~~~~~~~~~~

These figures were measured by ``make synth JOBS=1 SYNTH_THREADS=3`` at commit ``81f3333``. Against
commit ``c44942f``, the run adds the erased bit of each channel buffer entry and of the oldest live entry,
the start of a skipped job at once in the channel framing of ``tdm_ingest``, and the erase by the channel
entry's erased bit and the flags of a repaired recompute request in the search loader. The run took 12
minutes (730 s of synthesis after the lint) on a shared machine (load between 5 and 7 on 8 cores). The results
report gives 1,272 s of processor time on 3 threads and a peak of 9,421 MB.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 18 20 18

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 21,637
     - 3,084.7
     - 64.3
     - 12.5 or more
     - 17
   * - ``tdm_ingest``
     - 30,588
     - 8,513.7
     - -36.8
     - 12.5 or more
     - 21
   * - ``tdm_qr``
     - 246,817
     - 36,228.6
     - -326.4
     - 12.5 or more
     - 35
   * - ``tdm_lll``
     - 330,405
     - 45,364.3
     - -213.3
     - 11.9
     - 25
   * - ``tdm_state_buf``
     - 3,189
     - 3,819.7
     - 252.0
     - 12.5 or more
     - 24
   * - ``tdm_search``
     - 1,911,284
     - 376,047.1
     - -233.0
     - 1.3
     - 27
   * - ``tdm_llr``
     - 492,613
     - 71,289.2
     - -233.9
     - 12.5 or more
     - 29
   * - ``tdm_out``
     - 7,327
     - 1,130.7
     - -84.8
     - 12.5 or more
     - 23
   * - ``tdm_top``
     - 3,043,904
     - 545,484.2
     - -326.4
     - 1.3
     - 35

Against ``c44942f``, the worst setup slack fell by 31.9 ps and the layout estimate by 24.9 ps, the worst
path moved from the search centre to the QR row update, whose RTL did not change, and the design lost
23,635 cells and 2,903.1 um2.

The whole design has 649,900 registers and a total negative slack of -899,223 ps. The area includes the
same 69 macros as at ``c44942f``. The synthesis lint found no latch, no combinational loop and no undriven
or multiply driven net, and the netlist holds no latch cell. All 2,000 worst endpoints fail static timing,
from -326.4 ps down to -106.0 ps.

The table below gives the worst static path of each unit, by the endpoints inside its instance, and its
slack if each cell that drives 12 or more loads took 60 ps, as in the section "Failing paths".

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 10 16

   * - Unit
     - From
     - To
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_ctl``
     - input ``s_axil_araddr``
     - ``u_axil.r_data``
     - 64.3
     - 222.9
   * - ``tdm_ingest``
     - ``u_jobs.read_ptr``
     - ``u_jobs.count``
     - -36.8
     - 405.8
   * - ``tdm_qr``
     - ``u_column`` row ``unit_update``
     - ``u_column`` row ``update_part``
     - -326.4
     - -136.9
   * - ``tdm_lll``
     - ``u_core.u_sr`` lane ``row_ti_im``
     - ``u_core.u_sr`` lane ``ip_ri``
     - -213.3
     - 227.7
   * - ``tdm_state_buf``
     - ``u_search.u_fe.u_loader.consumer``
     - ``copy_word``
     - 252.0
     - 326.6
   * - ``tdm_search``
     - ``u_expand.diag_1`` (stage 5)
     - ``u_expand.rx_high``
     - -233.0
     - 68.0
   * - ``tdm_llr``
     - ``u_error.ucr_7`` (lane 0, error row 1)
     - ``u_error.rp_8`` (error row 0)
     - -233.9
     - -33.7
   * - ``tdm_out``
     - ``cur_first_of_job``
     - ``out_record``
     - -84.8
     - 381.3

The paths of ``tdm_ingest`` and ``tdm_out`` start at a register that drives 70 and 81 loads, and with its
inverter these nets take 563 ps and 586 ps of the path. Neither path lies in RTL that changed after
``c44942f``, and ``tdm_out`` met the clock there with 65.0 ps. The path of ``tdm_qr`` still misses by
136.9 ps with its nets of 33 and 57 loads buffered. It holds 35 levels, because synthesis built the sum of
the update partial products as a chain of majority cells. At ``c44942f`` the worst path of ``tdm_qr``,
into the dot products, met the clock with its nets buffered (16.6 ps). The path of ``tdm_llr`` also misses
with its nets buffered, as at ``c44942f``. The worst failing groups are the ``unit_update`` operand into the update
products of the QR rows (171 endpoints, down to -326.4 ps), the ``column`` and ``unit_dot`` operands into
the dot products of the QR rows (-275.2 ps and -207.8 ps, 238 endpoints), the error rows of lane 0 of
``tdm_llr`` (-233.9 ps), the diagonal operand and the reciprocal mantissa of the search stages into the
enumerator and centre products (-233.0 ps and -226.4 ps), the list head of ``tdm_qr`` into the factor of
its loader (12 endpoints, -221.3 ps) and the ``T^-1`` row and ``mu`` operands of the LLL size reduction
(-213.3 ps and -208.2 ps).

The report of the layout estimate holds the four latest paths between registers of the whole design. Two
lie in the front-end rotation of ``tdm_search``, from ``u_fe.u_rotate`` lane 0 ``y_1`` to lane 1
``part_2`` (1.3 ps and 7.7 ps), and two in the rotation lanes of ``tdm_lll``, from ``ga_re`` to
``rp_low`` (11.9 ps and 12.6 ps). Every path of the other units has at least 12.5 ps to spare by the
estimate, but their own worst figure is not reported.

Units synthesized alone after 81f3333
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes of tdm_qr, tdm_llr, tdm_out, tdm_ingest, tdm_lll and tdm_search that followed were measured
by synthesis of each unit alone, through its testbench top, with the same script and constraints. ``SYNTH_RUNS`` selects the
runs, so that ``make synth SYNTH_RUNS=qr`` synthesizes ``tdm_qr_tb_top`` alone and prints the summary of
``syn/report.py``. Each unit was also synthesized in the same way at commit ``8c643d9`` as the reference.
A unit synthesized alone sees its ports with the budgets of the constraints, not with the units around
it, so these figures do not replace those of the whole design, which was synthesized again after these
changes (section "Run at commit ea7ae26").

The products of tdm_qr are now formed as a sum and a carry word (preprocessing document). Its figures
come from ``nice make synth SYNTH_RUNS=qr SYNTH_THREADS=2``, and the failing endpoints are counted among
the 2,000 of the timing report:

.. list-table::
   :header-rows: 1
   :widths: 12 12 11 12 27 12 14

   * - Commit
     - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
     - Failing endpoints
   * - ``8c643d9``
     - 246,309
     - 36,925
     - 36,149.7
     - -210.4 (30 levels, ``unit_update`` to ``update_part``)
     - 7.4
     - 1,154
   * - ``334c36e``
     - 285,757
     - 34,370
     - 39,630.7
     - -82.2 (31 levels, in ``tdm_rsqrt``)
     - 17.3
     - 131

At ``8c643d9`` the failing groups were ``unit_update`` to ``update_part`` (-210.4 ps, 411 endpoints), the
``column`` and ``unit_dot`` operands to ``dot_part`` (-164.6 ps and -121.5 ps), the projection to
``update_part`` (-105.6 ps), the load's ``hold_factor`` to ``scale_part`` (-95.6 ps), ``new_value`` to
``square_part`` (-92.1 ps) and the noise products (-80.1 ps). At ``334c36e`` no product register of
``rtl/qr`` fails. What fails are the row adds of the carry-save words (``square``, ``dot_re``,
``dot_im``, 53 endpoints from -65.2 ps to -54.9 ps), the scaling adds (``unit_product``,
``diag_product``, 50 endpoints, -60.2 ps and -35.2 ps), the first levels of the adder trees (8 endpoints,
-36.2 ps and -31.9 ps) and the products of ``tdm_rsqrt``, whose RTL did not change (20 endpoints,
-82.2 ps). No endpoint in the load, the list or the noise block fails. Two earlier runs of the same work
gave -63.5 ps (``a041f85``) and -98.1 ps (``dd9968f``). The worst figure moves between runs because
synthesis relaxes whichever wide add its estimate allows. The unit grew by 39,448 cells and 3,481.0 um2
(9.6 %) and lost 2,555 registers.

The error rows and the metric sums of tdm_llr are now split into lower and upper parts (search document).
Its figures come from ``nice make synth SYNTH_RUNS=llr SYNTH_THREADS=2``, with a peak of about 1.5 GB:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Figure
     - ``8c643d9``
     - ``6e68804``
     - ``6497fc9``
   * - Cells / registers
     - 501,476 / 91,385
     - 505,025 / 93,960
     - 513,800 / 94,986
   * - Area (um2)
     - 72,435.1
     - 73,181.8
     - 73,990.5
   * - Worst setup slack (ps)
     - -102.0 (``u_sum`` ``e_14`` to ``cross_15``, 25 levels)
     - -156.6 (the same path)
     - -201.5 (``u_map`` ``t_re_1`` to ``tv_2``, 25 levels)
   * - By the layout estimate (ps)
     - 9.9
     - -19.7 (``regt_15`` to ``regt_16``)
     - 22.6
   * - Failing endpoints, total negative slack
     - 204, -4,505.9 ps
     - 307, not read
     - 193, -9,584.7 ps
   * - Worst error-row endpoint (ps)
     - -79.3 (``ucr_7`` to ``rp_8``), -12.4 buffered
     - none in the worst 2,000 (119.9 or more)
     - none in the worst 2,000 (153.8 or more)

The worst paths of tdm_llr at ``6497fc9`` lie in RTL that did not change, and the same paths moved by
150 ps or more between runs. The failing groups are below. The buffered column takes each cell that drives
12 or more loads as 60 ps over the 400 worst paths. It was computed by a script that is not in the
repository, so no make target reproduces it.

.. list-table::
   :header-rows: 1
   :widths: 20 32 16 16

   * - Unit part
     - Path
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_llr_map``
     - ``t_re_1`` to ``tv_2``
     - -201.3
     - -36.1
   * - ``tdm_llr_map``
     - ``v_1`` to ``tv_2``
     - -176.9
     - 43.7
   * - ``tdm_llr_map``
     - ``t_im_1`` to ``tv_2``
     - -162.7
     - -55.2
   * - ``tdm_llr_energy``
     - ``energy_9`` to ``regt_low_10``
     - -151.1
     - 68.1
   * - ``tdm_llr_sum``
     - ``e_14`` to ``cross_15``
     - -146.7
     - -74.2
   * - ``tdm_llr_sum``
     - ``mid_20`` to ``mid_21``
     - -19.4
     - -19.4
   * - ``tdm_llr_gain``
     - ``mant_2`` to ``part_3``
     - -14.9
     - 21.5
   * - ``tdm_llr_soft``
     - ``sort_key``
     - -13.1
     - 171.5

At ``8c643d9`` the group of ``t_re_1`` gave -28.4 ps (134.2 ps buffered) and that of ``e_14`` -105.6 ps
(33.0 ps buffered). The four groups that still miss with their nets buffered are each a single product of
at most 16x16 bits or a plain add of two inputs.

tdm_out now clears its job counts when a job's first RE is loaded, and tdm_ingest matches later jobs by a
mask of the entries behind the head. Both were run by ``make synth SYNTH_RUNS='out ingest'
SYNTH_THREADS=2 JOBS=1``, which gave the same figures when repeated:

.. list-table::
   :header-rows: 1
   :widths: 10 11 9 10 11 12 25 12

   * - Unit
     - Commit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
     - Worst path
     - Buffered (ps)
   * - ``tdm_out``
     - ``8c643d9``
     - 6,837
     - 1,094.1
     - -26.7
     - 5.5
     - ``cur_beat`` to ``out_record`` (clip count)
     - 100.9
   * - ``tdm_out``
     - ``656eba0``
     - 7,111
     - 1,095.2
     - 325.8
     - 291.0
     - input ``llr_data`` to ``u_input.out_data``
     - 325.8
   * - ``tdm_ingest``
     - ``8c643d9``
     - 29,640
     - 8,410.0
     - -128.8
     - 0.2
     - ``u_jobs.read_ptr`` to ``u_re_in.spare_data``
     - 672.1
   * - ``tdm_ingest``
     - ``bce894b``
     - 29,409
     - 8,409.7
     - -94.2
     - -37.7
     - input ``ctl_abort`` to ``u_re_in.spare_data``
     - 273.1
   * - ``tdm_ingest``
     - ``656eba0``
     - 29,579
     - 8,414.4
     - -79.2
     - 1.8
     - input ``queue_tag`` to ``u_ch_in.out_data`` (24 levels)
     - 16.7

tdm_out meets the clock, and its worst path between registers (``cur_seq`` to ``out_record``) has
383.7 ps to spare. tdm_ingest misses on the paths below. Each starts at an input with the input delay of
333 ps, runs through the channel framing or the channel buffer and ends at the enable of ``tdm_elastic``
(84 loads). In the whole design ``queue_tag`` comes from the ``queue_job`` registers of ``tdm_ctl_queue``.
Between registers only one endpoint fails.

.. list-table::
   :header-rows: 1
   :widths: 36 34 12 18

   * - From
     - To
     - Slack (ps)
     - Endpoints
   * - input ``queue_tag``
     - ``u_ch_in.out_data``
     - -79.2
     - 84
   * - input ``queue_tag``
     - ``u_ch_in.spare_data``
     - -44.7
     - 84
   * - input ``ctl_abort``
     - ``u_re_in.spare_data``
     - -12.8
     - not counted
   * - input ``ctl_abort``
     - ``u_chbuf.u_record.out_data``
     - -12.7
     - not counted
   * - input ``queue_tag``
     - ``u_ch_frame.job_active``
     - -9.4
     - not counted
   * - ``u_chbuf.write_valid``
     - the parity of the read data of ``u_chbuf``
     - -5.4
     - 1

The operands that drive many multipliers in the search stages and in the LLL lanes are now copied once per
lane or per product pair, and each copy is a kept register, so the netlists keep every copy. Before, synthesis
had merged the diagonal of the child enumerator from 8 registers of 18 bits to one in every stage. tdm_lll
was synthesized alone, and tdm_search by ``make synth-search-parts``. The search runs took 570 s before and
1,533 s after on a loaded machine. The RTL of these units at ``ad999c1`` is the same as at ``9537bb6``:

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 12 12 14 14

   * - Run
     - Commit
     - Cells
     - Registers
     - Area (um2)
     - Worst setup slack (ps)
     - By the layout estimate (ps)
   * - ``make synth SYNTH_RUNS=lll SYNTH_THREADS=2 JOBS=1``
     - ``8c643d9``
     - 336,560
     - 43,143
     - 46,495.8
     - -152.2
     - 8.1
   * - the same
     - ``9537bb6``
     - 348,711
     - 46,103
     - 47,896.8
     - -135.7
     - 7.0
   * - ``make synth-search-parts SEARCH_PARTS_THREADS=2``
     - ``8c643d9``
     - 1,985,882
     - 473,008
     - 381,018.8
     - -299.8
     - -9.9
   * - the same
     - ``9537bb6``
     - 1,982,111
     - 475,324
     - 380,322.6
     - -283.4
     - 17.1

In tdm_lll the worst path at ``8c643d9`` ran from ``gc`` to ``rp_high`` in the rotation lanes (-152.2 ps),
and the size reduction followed with ``row_ti_im`` to ``ip_ii`` and ``ip_ri`` (-117.9 ps and -114.3 ps) and
``mu_w_im`` and ``mu_w_re`` to ``mp_ii_high`` and ``mp_rr_high`` (-109.8 ps and -108.8 ps). At ``9537bb6``
the worst ``T`` and ``T^-1`` product paths give -8.3 ps and -7.7 ps, and the rotation lanes -110.5 ps
(``ga_im`` to ``rp_high``). The new worst path runs from the sign bit ``col_w_im[0][23]`` to ``mp_ri_high``
(-135.7 ps). That bit drives 29 loads inside a single product, so another copy cannot reduce it. The next
is ``mu_w_re[1]`` to ``mp_ri_high`` (-122.2 ps).

In tdm_search the failing groups at ``8c643d9`` were ``rcp`` to ``centre_high`` (-250.4 ps, 34 endpoints),
``diag_1`` to ``rx_low`` and ``rx_high`` (-189.0 ps and -180.1 ps, 74 and 63 endpoints) and ``rcp`` to
``centre_low`` (-131.5 ps). At ``9537bb6`` no endpoint of ``diag_1`` is among the 2,017 worst, which reach
down to -90.1 ps, the worst path from the new mantissa copy ``mant`` gives -126.6 ps, and the worst path of
the unit runs in ``u_centre`` from ``sym_q`` to ``part_high`` (-283.4 ps). A copy of the shift of the centre
per lane (``a3c626c``) improved the stage alone but lengthened the path from ``shift_left`` to ``shifted``
to -178.7 ps over 86 endpoints in the whole search unit, against -94.6 ps before, so ``ad999c1`` returns
the centre to one shift register for both lanes.

The same sub-units synthesized alone move by 30 to 100 ps between runs. ``tdm_search_expand`` gave
-93.0 ps before and -97.6 ps after (-13.9 ps and -14.0 ps by the layout estimate, on the ripple adder from
the symbol to ``rx``), ``tdm_search_centre`` with 2 lanes -72.6 ps and -105.5 ps (1.9 ps and -11.1 ps), and
``tdm_search_stage`` at ``LEVEL`` 0 -275.3 ps, from an input port, and -183.2 ps (-17.5 ps and -20.4 ps).

Run at commit ea7ae26
~~~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make synth SYNTH_THREADS=6`` at commit ``ea7ae26``, which holds
every RTL change of the sections above (the carry-save products of tdm_qr, the split error rows and sums of
tdm_llr, the counts of tdm_out, the job mask of tdm_ingest, the operand copies of the search stages and the
LLL lanes, and the flush and redo-write changes of tdm_lll). The run took 17 minutes (1,029 s of
synthesis after the lint) on a shared machine, and the results report gives 2,559 s of processor time
and a peak of 9,600 MB.

.. list-table::
   :header-rows: 1
   :widths: 18 16 16 20 16

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 21,610
     - 3,083.0
     - 3.2
     - 26
   * - ``tdm_ingest``
     - 30,444
     - 8,482.8
     - 87.1
     - 27
   * - ``tdm_qr``
     - 283,586
     - 39,452.2
     - -178.3
     - 28
   * - ``tdm_lll``
     - 335,380
     - 46,091.5
     - -205.7
     - 34
   * - ``tdm_state_buf``
     - 3,177
     - 3,819.2
     - 279.0
     - 23
   * - ``tdm_search``
     - 1,911,946
     - 376,140.3
     - -221.2
     - 31
   * - ``tdm_llr``
     - 497,426
     - 72,313.3
     - -86.4
     - 22
   * - ``tdm_out``
     - 7,300
     - 1,121.9
     - 294.2
     - 24
   * - ``tdm_top``
     - 3,090,958
     - 550,513.0
     - -221.2
     - 31

The worst setup slack rose by 105.2 ps against ``81f3333``, and tdm_ingest and tdm_out now meet the clock
by static timing. Four units still miss: tdm_search, tdm_lll, tdm_qr and tdm_llr. The layout estimate of
synthesis misses the clock by 7.7 ps, where it met it with 1.3 ps at ``81f3333``. Its four latest paths
between registers are the final add of the carry-save words of a QR row (``dot_part`` to ``dot_im``,
-7.7 ps), which synthesis built as a chain of full adders, a size-reduction lane of tdm_lll (``tgt_ti_re``
to ``in_re``, -7.4 ps), the adder tree of a search centre (-7.3 ps) and the child count of a search stage
(``lhs_low`` to ``lhs``, -6.8 ps). The laid-out instances that hold the first two, ``qr_column_row`` and
``lll_sr_lane``, meet the clock with 150.6 ps and 64.2 ps.

The whole design has 655,274 registers and a total negative slack of -1,030,518 ps. The synthesis lint
found no latch, no combinational loop and no undriven or multiply driven net, and the netlist holds no
latch cell. The log reports 78,167 register bits replaced by constants (88,568 at ``81f3333``).

The table below gives the worst static path of each unit and its slack if each cell that drives 12 or more
loads took 60 ps, as in the section "Failing paths".

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 10 16

   * - Unit
     - From
     - To
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_ctl``
     - ``u_log.held_hit``
     - ``u_log.entry``
     - 3.2
     - 184.7
   * - ``tdm_ingest``
     - ``u_ch_frame.next_prb``
     - ``u_ch_frame.job_active``
     - 87.1
     - 87.1
   * - ``tdm_qr``
     - ``u_root`` ``square``
     - ``u_root`` ``weighted_part``
     - -178.3
     - 40.4
   * - ``tdm_lll``
     - ``u_core.u_rot`` lane ``ga_re``
     - ``u_core.u_rot`` lane ``rp_low``
     - -205.7
     - -7.6
   * - ``tdm_state_buf``
     - ``u_search.u_fe.u_loader.consumer``
     - ``copy_word``
     - 279.0
     - 354.7
   * - ``tdm_search``
     - ``u_centre.sym_q`` (stage 11)
     - ``u_centre.part_high``
     - -221.2
     - -117.5
   * - ``tdm_llr``
     - ``u_error`` ``u_im_7`` (lane 1, error row 4)
     - ``u_error`` ``product_low_8``
     - -86.4
     - 270.5
   * - ``tdm_out``
     - ``cur_seq``
     - ``out_record``
     - 294.2
     - 294.2

The paths of tdm_qr and tdm_llr meet the clock with their nets buffered, where both missed at ``81f3333``.
The path of tdm_lll misses by 7.6 ps and that of tdm_search by 117.5 ps with their nets buffered. The worst
failing groups are the interference products of the search centre (``sym_q`` to ``part_high``, 200
endpoints, down to -221.2 ps, and ``row_q`` to ``part_low``, -187.1 ps), the enumerator products of the
search stages (``symbol`` to ``rx_low``, 172 endpoints, -216.8 ps), the rotation lanes of tdm_lll
(``ga_re``, ``gc`` and ``ga_im`` to ``rp_low`` and ``rp_high``, -205.7 ps to -194.6 ps), the child count of
the search stages (``layers`` to ``lhs_low``, -195.4 ps), the ``W`` products of the LLL size reduction
(``mu_w_re`` to ``mp_rr_high`` and ``mp_ri_high``, -183.7 ps and -177.2 ps) and the root of tdm_qr
(``square`` to ``weighted_part``, -178.3 ps).

Run at commit 314c86a
~~~~~~~~~~~~~~~~~~~~~

The current figures were measured by ``make synth SYNTH_THREADS=6`` at commit ``314c86a``, which holds
the abort, framing and reset changes of tdm_ingest, tdm_ctl and tdm_out, the changes of the front end,
stages and pipeline of tdm_search and the kept PRB flags of tdm_llr. The run took 34 minutes (2,043 s) on
a shared machine at a load of about 12, and the results report gives 2,386 s of processor time and a
peak of 10,104 MB.

.. list-table::
   :header-rows: 1
   :widths: 18 16 16 20 16

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 26,834
     - 3,770.8
     - -109.8
     - 29
   * - ``tdm_ingest``
     - 30,464
     - 8,512.1
     - -16.3
     - 22
   * - ``tdm_qr``
     - 283,453
     - 39,456.0
     - -175.0
     - 29
   * - ``tdm_lll``
     - 337,526
     - 46,257.4
     - -215.3
     - 29
   * - ``tdm_state_buf``
     - 3,156
     - 3,818.4
     - 259.6
     - 23
   * - ``tdm_search``
     - 1,910,678
     - 376,702.1
     - -221.2
     - 29
   * - ``tdm_llr``
     - 498,116
     - 72,298.7
     - -101.3
     - 27
   * - ``tdm_out``
     - 7,701
     - 1,148.1
     - 256.0
     - 25
   * - ``tdm_top``
     - 3,097,999
     - 551,971.2
     - -221.2
     - 29

The worst setup slack is -221.2 ps, as at ``ea7ae26``, but it now lies on a path that crosses units. It
starts at the read pointer of the RE buffer output of tdm_ingest (``u_rebuf.u_out.read_ptr``), where one
inverter drives 119 loads, and runs through 25 levels of the front end of tdm_search into its meta ring (``u_fe.meta_ring``, 128 endpoints). From the same read pointer a path runs through
the front end into the error log of tdm_ctl (``u_log.held_info``, 16 endpoints, -109.8 ps), so tdm_ctl
now misses the clock, where it met it with 3.2 ps at ``ea7ae26``. tdm_ingest misses by 16.3 ps inside its
RE buffer (``q_head`` to ``count``), where it met the clock with 87.1 ps. Six of the eight units miss.
The layout estimate of synthesis meets the clock with 6.8 ps, where it missed by 7.7 ps at ``ea7ae26``.
Its latest path lies in the adder tree of a search centre (``tree[0]`` to ``tree[1]``).

The whole design has 656,436 registers and a total negative slack of -1,089,164 ps. The synthesis lint
found no latch, no combinational loop and no undriven or multiply driven net, and the netlist holds no
latch cell. The log reports 78,167 register bits replaced by constants, as at ``ea7ae26``.

The table below gives the worst static path of each unit and its slack if each cell that drives 12 or more
loads took 60 ps, as in the section "Failing paths".

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 10 16

   * - Unit
     - From
     - To
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_ctl``
     - ``u_ingest.u_rebuf.u_out.read_ptr``
     - ``u_log.held_info``
     - -109.8
     - 105.8
   * - ``tdm_ingest``
     - ``u_rebuf.q_head``
     - ``u_rebuf.count``
     - -16.3
     - 360.8
   * - ``tdm_qr``
     - ``u_root`` ``y``
     - ``u_root`` ``scaled_part``
     - -175.0
     - 59.2
   * - ``tdm_lll``
     - ``u_core.u_rot`` lane ``ga_im``
     - ``u_core.u_rot`` lane ``rp_high``
     - -215.3
     - 23.2
   * - ``tdm_state_buf``
     - ``u_search.u_fe.u_loader.consumer``
     - ``copy_word``
     - 259.6
     - 313.8
   * - ``tdm_search``
     - ``u_ingest.u_rebuf.u_out.read_ptr``
     - ``u_fe.meta_ring``
     - -221.2
     - 70.0
   * - ``tdm_llr``
     - ``u_metric`` lane 0 ``u_sum.e_14``
     - ``u_sum.cross_15``
     - -101.3
     - 143.1
   * - ``tdm_out``
     - ``tally``
     - ``out_record``
     - 256.0
     - 256.0

The worst path of every unit meets the clock with its nets buffered, where those of tdm_lll and
tdm_search missed at ``ea7ae26``. The 2,000 worst endpoints all fail, down to -108.0 ps: 1,821 in
tdm_search, 151 in tdm_lll, 16 in tdm_ctl and 12 in tdm_qr. The worst failing groups are the read pointer
of tdm_ingest into the meta ring of the search front end (-221.2 ps), the rotation lanes of tdm_lll
(``ga_im``, ``gc`` and ``ga_re`` to ``rp_high`` and ``rp_low``, -215.3 ps to -186.8 ps), the centre of a
search stage (``b`` to ``centre_low``, -212.3 ps, and ``sym_q`` to ``part_high``, 120 endpoints,
-198.7 ps) and the ``W`` products of the LLL size reduction (``col_w_re`` to ``mp_rr_high``, -192.7 ps).

Run at commit 3ac6c31
~~~~~~~~~~~~~~~~~~~~~

The current figures were measured by ``make synth SYNTH_THREADS=4`` at commit ``3ac6c31``, whose RTL is
that of the current head. Against ``314c86a`` it registers the event reports of tdm_search and decides on
the registered reports, holds each RE token that the search front end takes for one cycle before its
fields, its kept PRB flags and its tightened radius enter the meta ring, drives the RE stream of
tdm_ingest from the head register of its output FIFO, and builds the RE buffer count so that the read
decision only selects among precomputed sums. The run took 7 minutes on a shared machine, and the
results report gives 1,004 s of processor time and a peak of 10,075 MB.

.. list-table::
   :header-rows: 1
   :widths: 18 16 16 20 16

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
     - Levels on the worst path
   * - ``tdm_ctl``
     - 27,008
     - 3,778.3
     - 82.8
     - 24
   * - ``tdm_ingest``
     - 30,958
     - 8,697.9
     - 29.4
     - 16
   * - ``tdm_qr``
     - 284,582
     - 39,599.3
     - -110.9
     - 22
   * - ``tdm_lll``
     - 339,220
     - 46,487.3
     - -208.9
     - 28
   * - ``tdm_state_buf``
     - 3,196
     - 3,824.2
     - 306.5
     - 21
   * - ``tdm_search``
     - 1,932,839
     - 378,987.5
     - -252.8
     - 27
   * - ``tdm_llr``
     - 497,450
     - 72,388.8
     - -140.3
     - 26
   * - ``tdm_out``
     - 7,455
     - 1,133.9
     - 268.3
     - 24
   * - ``tdm_top``
     - 3,122,786
     - 554,905.1
     - -252.8
     - 27

tdm_ctl and tdm_ingest meet the clock again, with 82.8 ps and 29.4 ps. No path runs from tdm_ingest through
the front end of tdm_search into tdm_ctl or into the meta ring, and no path from the RE buffer of
tdm_ingest is among the 2,000 worst endpoints. A timing report of the same netlist run by hand, outside
the make targets, lists the 400 worst paths from tdm_ingest into tdm_search: none fails, and the worst of
them ends in the backlog count of the front end with 11.0 ps to spare. Four of the eight units miss: tdm_search -252.8 ps, tdm_lll -208.9 ps, tdm_llr -140.3 ps and
tdm_qr -110.9 ps. Their worst paths lie in RTL that did not change since ``314c86a``. The layout estimate
of synthesis meets the clock with 26.1 ps.

The worst setup slack of the whole design is -252.8 ps, against -221.2 ps at ``314c86a``, in the centre
products of a search stage (``sym_q`` to ``part_high``, 57 endpoints), where that group had -198.7 ps at
``314c86a``. Synthesis draws its cells anew on every change of the RTL text, and the same search stages
gave -233.2 ps after the registering of the event reports alone (``84e00f6``) and -169.1 ps with the RE
buffer change of ``aed348d`` merged onto that, before the reports were decided on registered inputs. The worst path of tdm_ingest moved
between runs in the same way, from -1.9 ps (input buffer ``u_re_in``) to -65.4 ps (channel framing into
``u_chbuf``) to 29.4 ps, so a slack within about 100 ps of zero on a unit that is not among the worst of
the design is not settled by one run.

The whole design has 656,896 registers and a total negative slack of -894,716 ps. The synthesis lint found
no latch, no combinational loop and no undriven or multiply driven net, and the netlist holds no latch
cell. The log reports 78,180 register bits replaced by constants, 13 more than at ``314c86a``.

The table below gives the worst static path of each unit and its slack if each cell that drives 12 or more
loads took 60 ps, as in the section "Failing paths".

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 10 16

   * - Unit
     - From
     - To
     - Slack (ps)
     - Buffered (ps)
   * - ``tdm_ctl``
     - ``u_log.held_hit``
     - ``u_log.entry``
     - 82.8
     - 207.2
   * - ``tdm_ingest``
     - ``u_rebuf.q_head``
     - ``u_rebuf.q_count``
     - 29.4
     - 389.0
   * - ``tdm_qr``
     - ``u_root`` ``square``
     - ``u_root`` ``weighted_part``
     - -110.9
     - 230.4
   * - ``tdm_lll``
     - ``u_core.u_sr`` lane ``col_w_im``
     - ``u_core.u_sr`` lane ``mp_ri_high``
     - -208.9
     - 98.3
   * - ``tdm_state_buf``
     - ``u_search.u_fe.u_loader.segment``
     - ``copy_word``
     - 306.5
     - 312.8
   * - ``tdm_search``
     - stage centre ``sym_q``
     - stage centre ``part_high``
     - -252.8
     - 79.5
   * - ``tdm_llr``
     - ``u_metric`` lane 0 ``u_sum.e_14``
     - ``u_sum.cross_15``
     - -140.3
     - 117.1
   * - ``tdm_out``
     - ``tally``
     - ``tally``
     - 268.3
     - 268.3

The 2,000 worst endpoints all fail, down to -90.7 ps: 1,759 in tdm_search, 233 in tdm_lll, 6 in tdm_qr and
2 in tdm_llr. The largest failing groups are the sort and merge networks of the search stages
(``u_select``, 1,481 endpoints, down to -217.3 ps), the centre products of the search stages (``sym_q`` to
``part_high``, -252.8 ps), the size reduction and rotation lanes of tdm_lll (``col_w_im`` to ``mp_ri_high``,
-208.9 ps, and ``gc``, ``ga_re`` and ``ga_im`` to ``rp_high`` and ``rp_low``, down to -197.6 ps) and the
rotation lanes of the search front end (``y_1`` to ``part_2``, -203.3 ps).

Reading the figures
~~~~~~~~~~~~~~~~~~~

The worst setup slack is that of static timing on the synthesized netlist, with an ideal clock and wire
loads estimated from fan-out, before any repair. High fan-out nets are not yet buffered, so this figure is
pessimistic where such a net lies on the path. Synthesis also times the design by its own estimate of the
layout (wires, clock tree and port buffers), which ``syn/report.py`` prints beside the total. Synthesis
sizes cells only until that estimate meets the clock and trades the rest for area, so a slack close to zero
there is expected, and static timing of the same netlist stays negative on every path that the estimate
has buffered.
Hold is not timed before the layout.

Size of the search
~~~~~~~~~~~~~~~~~~

``tdm_search`` holds most of the design's cells and macros. To see where they go, you synthesize the unit
alone with each of its parts kept as a module of its own:

.. code-block:: sh

   make synth-search-parts

The target synthesizes the unit through its testbench top, with the same build, libraries and constraints
as ``make synth``, and writes the reports to ``build/syn/search_parts/``. ``syn/search_parts.py`` then
prints the cells, registers, area and macros of every part over all its instances, and the total. A row
counts the cells of the module itself and not those of the parts kept inside it, so the rows add up to the
unit. The script fails when a report is missing, when a line cannot be parsed, when a module is not one of
the parts or a part has no cells, and when the parts do not add up to the totals of the run.
``SEARCH_PARTS_THREADS`` sets the threads (3 by default). The target is not part of ``make ci``.

The figures below were measured by ``make synth-search-parts SEARCH_PARTS_THREADS=2`` at commit
``939f653``. The run took 23 minutes on 2 threads and peaked at 5.3 GB. A first run at the same commit
was stopped by mistake after 16 minutes and gave no figures.

.. list-table::
   :header-rows: 1
   :widths: 28 10 13 13 14 9 13

   * - Part
     - Instances
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Share of area
   * - ``tdm_search``, unit top
     - 1
     - 145
     - 12
     - 17.7
     - 0
     - 0.0%
   * - ``tdm_search_fe``, front end
     - 1
     - 5,531
     - 1,514
     - 807.0
     - 0
     - 0.2%
   * - ``tdm_search_fe_bank``, front end banks
     - 1
     - 31,955
     - 10,368
     - 4,772.1
     - 0
     - 1.3%
   * - ``tdm_search_rotate``, rotation
     - 1
     - 144,577
     - 23,247
     - 21,484.0
     - 0
     - 5.7%
   * - ``tdm_search_loader``
     - 1
     - 1,000
     - 205
     - 131.6
     - 0
     - 0.0%
   * - ``tdm_search_backlog``
     - 1
     - 773
     - 62
     - 85.1
     - 0
     - 0.0%
   * - ``tdm_search_y0_fifo``, y0 side FIFO
     - 1
     - 2,199
     - 606
     - 3,413.2
     - 9
     - 0.9%
   * - ``tdm_search_pipe``, stage input buffers and job table
     - 1
     - 103,169
     - 33,830
     - 16,359.4
     - 0
     - 4.3%
   * - ``tdm_search_stage``, coefficient banks, token start and slot table
     - 16
     - 172,948
     - 42,592
     - 24,725.7
     - 0
     - 6.5%
   * - ``tdm_search_ctx``, context queue
     - 16
     - 1,344
     - 224
     - 85,133.5
     - 56
     - 22.4%
   * - ``tdm_search_count``, child count
     - 16
     - 148,690
     - 30,554
     - 22,107.3
     - 0
     - 5.8%
   * - ``tdm_search_centre``, centre and interference
     - 16
     - 221,638
     - 47,046
     - 34,219.3
     - 0
     - 9.0%
   * - ``tdm_search_expand``, enumerator
     - 16
     - 343,258
     - 84,864
     - 52,133.0
     - 0
     - 13.7%
   * - ``tdm_search_sort8``, sort
     - 16
     - 125,903
     - 34,240
     - 18,330.0
     - 0
     - 4.8%
   * - ``tdm_search_merge``, merge
     - 48
     - 367,423
     - 85,872
     - 50,728.1
     - 0
     - 13.4%
   * - ``tdm_search_gather``, result and parent queues, output register
     - 16
     - 307,259
     - 77,584
     - 45,368.7
     - 0
     - 11.9%
   * - ``tdm_search``, total
     - 1
     - 1,977,812
     - 472,820
     - 379,815.7
     - 65
     - 100%

``tdm_search_select`` holds only the sort and its three merges and has no cells of its own. The testbench
top adds 453 cells and 33.3 um2. Keeping the parts costs some area, because synthesis cannot optimize
across their borders. At commit ``938f8c1`` the same run with no part kept (``make synth-search-parts
SEARCH_PARTS=``) showed the table of that commit 3.6% high in cells and 1.0% in area. That run was not
repeated at ``939f653``. The unit is much smaller than before the pipelining (472,155.5 um2 in ``make
synth`` at commit ``effd637``), mainly because its context queues have since dropped 71 macros.

The 16 stages take 92% of the area, about 21,800 um2 each, and the front end with its banks 8.1%. The
context queues are the largest part, and almost all of their area is their 56 macros of 64 by 256 bits
(1,520 um2 each). A queue of 16 tokens uses a quarter of the words of its macros, which makes its width
and not its depth set the macro count. The sort and the merges come next with 18.2%. Every layer of the
sorting and merging networks registers its elements of 45 bits, each with a 32-bit metric, and the merges
alone hold 85,872 registers. The enumerator (13.7%) computes the partial distances and path metrics of
eight children a cycle over 9 stages. The gather part keeps its result queue of 8 lists in flops (38,912
registers over the 16 stages), because 8 lists stay below the size at which an array is mapped to a
macro.

Two kinds of state that the search does not need were removed after commit ``938f8c1``. The table gives
the parts that changed against the run at that commit.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Part
     - Registers
     - Area (um2)
     - Macros
   * - ``tdm_search_expand``, enumerator
     - 93,216 to 84,864
     - 53,484.7 to 52,133.0
     - 0
   * - ``tdm_search_ctx``, context queue
     - 224
     - 94,237.0 to 85,133.5
     - 62 to 56
   * - ``tdm_search_pipe``, stage input buffers
     - 35,958 to 33,830
     - 17,319.6 to 16,359.4
     - 0
   * - ``tdm_search_gather``, output register
     - 78,912 to 77,584
     - 46,038.1 to 45,368.7
     - 0
   * - ``tdm_search_fe``, front end
     - 2,314 to 1,514
     - 1,217.5 to 807.0
     - 0
   * - ``tdm_search_stage``, job table reads and parent select
     - 42,544 to 42,592
     - 23,827.0 to 24,725.7
     - 0
   * - ``tdm_search``, total
     - 485,352 to 472,820
     - 391,575.6 to 379,815.7
     - 71 to 65

The enumerator no longer keeps a copy of its parents one cycle late. It loads its parents register one
cycle after the start instead, which saves 8,352 registers over the 16 stages. The tokens between the
stages carry the job's sequence number in place of the 87 bits of job fields, and the fields that a later
part reads are held once in a table of ``tdm_search_pipe`` (see the search document, section "Job
table"). This takes 6 macros out of the context queues and 3,456 registers out of the stage buffers and
output registers, the 528 registers of the table included. The front end loses 800 registers, because
synthesis now removes its registers of the job fields that no later part reads. Each stage gains a
16-way select of the job table and a second select of its slot table, which adds 898.7 um2 over the 16
stages. The job table select lies on the path from the stage input buffer to the token start. None of
the 2,000 worst endpoints of the run (-235.8 ps to -87.6 ps, led by the diagonal products of the
enumerator as in the section "Failing paths") starts at the job table, a stage input buffer or the
parents register, and the run reports no slack for paths outside those endpoints. The whole unit is 11,759.9 um2 (3.0%)
smaller, with 12,532 fewer registers and 6 fewer macros. ``make throughput`` at commit ``939f653`` gives
the same figures as before the change: 5.782 cycles per vector, 664.3 preprocessing cycles per PRB, no
tightened RE, and all 39,312 REs bit-exact with the model.

The context queue also drops the metrics, the symbols of the stage's own level and below, and the targets
of its own level and above, which brings its macros from 128 to 56 (see the search document, section
"Context queue"). Synthesis also removes register bits that nothing reads, such as the candidate
position of every element in the result queue and the coefficients left of a stage's own row. The depth
of the context queue (16 tokens) and of the y0 FIFO (256 words) must stay, for the reasons in the search
document, section "Queue depths". With 128 words in the y0 FIFO the front end stalls and the job misses
its target. With 8 tokens in the context queue a stage runs the adaptive load of its test above the
allowed cycles per RE, and the queue would still take the same macros. The depth of the result and parent
queues (8) has not been swept.

Failing paths
-------------

Every multiply of 16x16 or wider now takes both operands from registers and ends in a register, and the wider
products are split into partial products and their sum. All 2,000 worst endpoints of the run at ``a386e0f``
still fail static timing, from -307.9 ps down to -87.6 ps. The table groups them by start and end register,
worst first. The last column gives the slack of the unit's worst path if each cell that drives 12 or more
loads took 60 ps, a typical delay once the net is buffered. Where that figure is positive, the path fails only
because of an unbuffered high fan-out net, which the layout buffers.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 10 24 10

   * - Unit
     - From
     - To
     - Slack (ps)
     - Cause
     - Buffered (ps)
   * - ``tdm_lll``
     - ``u_core.u_sr.row_ti_im``
     - ``u_core.u_sr.ip_ii``, ``ip_ri``
     - -307.9
     - The ``T^-1`` row register drives 34 loads and its inverter 63, which take 521 ps of the path,
       ahead of the partial products of the size reduction (17 endpoints).
     - 286.1
   * - ``tdm_qr``
     - ``u_column.unit_update``
     - ``u_column.update_part``
     - -261.7
     - Two nets of 34 and 28 loads take 581 ps ahead of the partial products of the update (221
       endpoints).
     - 199.3
   * - ``tdm_qr``
     - ``u_column.column``, ``u_column.unit_dot``
     - ``u_column.dot_part``
     - -239.5
     - The same kind of operand fan-out into the partial products of the dot products (256 endpoints).
     - not timed
   * - ``tdm_search``
     - ``u_expand.diag_1``
     - ``u_expand.rx_high``, ``rx_low``
     - -236.3
     - The diagonal operand drives 59, 22 and 51 loads ahead of the partial products of the diagonal
       times the child symbol (166 endpoints, all 16 stages).
     - 61.9
   * - ``tdm_search``
     - ``u_centre.rcp``
     - ``u_centre.centre_low``, ``centre_high``
     - -206.4
     - The reciprocal mantissa drives the partial products of the centre (48 endpoints).
     - not timed
   * - ``tdm_llr``
     - ``u_soft.mant_1``
     - ``u_soft.quarter_2``
     - -200.3
     - The quarter products of the gain mantissa and the distance. The path holds 31 levels of which two
       nets of 17 and 12 loads take 217 ps. It misses by about 100 ps even with those nets buffered, so
       this path does not fail by fan-out alone (79 endpoints).
     - -103.2
   * - ``tdm_ctl``
     - ``u_log.held_hit``
     - ``u_log.entry``
     - -22.8
     - The write select of the error log entries, with nets of 13, 22 and 36 loads (28 levels).
     - 198.8

"Not timed" means that the group is not the unit's worst path, so the report holds no detail of it. Its
start and end registers are of the same kind as the worst path of its unit. ``tdm_ingest``, ``tdm_out``
and ``tdm_state_buf`` meet the clock. ``tdm_ingest`` and ``tdm_ctl`` traded places against the first run
(-67.7 ps and +17.0 ps there), which shows how far the sizing of synthesis moves a path that is close to
the clock.

Netlist runs of the large units and the whole design
----------------------------------------------------

The RTL of the large units has been compiled wrongly once (a signed product read as unsigned by one
simulator), so the unit tests of ``tdm_qr``, ``tdm_lll``, ``tdm_llr`` and the search pipeline are also run on
netlists that synthesis writes from the same sources. Each unit is synthesized alone through its testbench
top, with the build, libraries and constraints of ``make synth``, and the search pipeline at the size of its
small test (``LEVELS`` 4, ``M_MAX`` 2). The netlist then runs in the simulator with the platform's cell
models, without timing, and the fakeram macros run on the macro models of the RTL build. Every expected
value comes from the model, as in the RTL run.

.. code-block:: sh

   make gate-units

The target runs ``make gate-synth-<unit>`` and then ``make gate-<unit>`` for every unit of ``GATE_UNITS``
(``qr``, ``lll``, ``llr`` and ``search_pipe``), and writes the netlist and reports to
``build/gate/<unit>/syn/`` and the test results to ``build/gate/<unit>/run/``. ``GATE_THREADS`` sets the
threads of synthesis (2 by default). A unit netlist simulates at one to three cycles a second on a shared machine,
against about 300 for the RTL of the whole design, so each unit runs a subset of its cases, which
``GATE_FILTER_<unit>`` names.

The whole design runs from the netlist of ``make synth`` in ``build/syn/tdm_top/``, or from the file that
``GATE_TOP_NETLIST`` names:

.. code-block:: sh

   make synth
   make gate-top-sv
   make gate-top-reset
   make gate-top

``make gate-top-sv`` runs the short case of ``dv/top/test_top_gate.py`` (``test_gate_short``) through a
plain testbench, which needs no cocotb access to the netlist. The case is one job of 3 PRBs with 7 layers,
modulations from QPSK to 256QAM mixed over the layers, LLL and adaptive expansion on (delta 0.99), random
gaps on both inputs and backpressure on the output for 40% of the cycles. ``make gate-top-case`` first
draws the case as the cocotb test does (seed 54) and writes it to ``build/gate/top_sv/short/`` with
``dv/top/write_gate_case.py``. The expected LLR beats and completion record come from the transaction
model of ``dv/model``, and every RE passes the scoreboard of the top-level tests before it is written. The
writer fails when the model does not swap in any PRB of the case.

The testbench ``dv/top/tdm_top_gate_tb.sv`` reads the files, holds reset for 8 cycles and then drives the
ports of ``tdm_top`` cycle by cycle with valid and ready handshakes. It compares every LLR beat (``tdata``,
``tkeep``, ``tuser``, ``tlast``) as it leaves, then reads the completion record and the idle status. It
reports its progress every 200 cycles and ends with one line that begins ``gate top: PASS`` or
``gate top: FAIL``. It fails on the first LLR beat or register value that differs, on an unknown control
output, a missing file or an unparsed line, and on its watchdogs: 20,000 cycles in all, or 5,000 cycles
without a stream transfer while LLR beats are still expected (plusargs ``+cycle_limit`` and
``+stall_limit``). The target passes only with the PASS line and exit status 0, and it stops the simulator
when the memory of the run passes ``GATE_TOP_MEMORY_MB`` (12,000). ``GATE_TOP_CASE=layers`` runs the
second case of ``test_top_gate.py``, with jobs of 2, 5 and 8 layers. ``make gate-top-sv-rtl`` runs the same
testbench on the RTL build with the checkers.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - File
     - One line for each
     - Fields, in hexadecimal but for the single bits
   * - ``registers.txt``
     - register step, in order
     - operation, address, data, mask
   * - ``channel.txt``, ``re.txt``
     - input beat
     - ``tdata``, ``tuser``, ``tlast``
   * - ``llr.txt``
     - expected LLR beat
     - ``tdata``, ``tkeep``, ``tuser``, ``tlast``
   * - ``pauses.txt``
     - cycle of a pattern of 64 that repeats
     - pause of the channel input, pause of the RE input, backpressure on the output

The operations of ``registers.txt`` are a write (0), a read compared under the mask (1), a read repeated
every 50 cycles until it matches under the mask (2), the release of the input beats up to the channel and
RE counts in the data and mask fields (3), a wait until the number of LLR beats in the data field has left
(4), a wait of the cycles in the data field (5), holding the output's ready low while the data field is 1
(6), and a wait until every released input beat is taken and, when the data field is 1, an LLR beat is
valid (7). An input starts a beat only after a transfer or from
idle, so that a pause never takes back a valid beat. The testbench steps the pause patterns of the cocotb
test by its own cycle count, so the gaps fall on other cycles and the short case takes 4,562 cycles against
the 4,574 of the cocotb test. The expected values do not depend on the timing.

Besides the short and layers cases, ``GATE_TOP_CASE`` selects three error cases, which the writer builds from
the model and which use only the ports, with no input pauses or output backpressure:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Case
     - Stimulus
     - Expected
   * - ``skip``
     - two jobs queued (tags 10 and 11), and both streams carry only the second (1 PRB), so the first
       (10 PRBs) is skipped
     - 1,440 REs of the skipped job erased with the PRB-erased flag and a FLAGGED record with 10 erased
       PRBs, the second job bit-exact with an OK record, ``FRAMING_CH`` 1, ``FRAMING_RE`` 1,
       ``PRB_ERASED`` 10 and ``ABORT`` 0
   * - ``abort``
     - the output held from the start, a 1-PRB job sent whole, and ``CONTROL.ABORT`` written once every
       beat is taken and RE 0 waits on the output
     - RE 0 keeps its LLRs, REs 1 to 143 leave erased with the aborted flag, an ABORTED record of 144 REs
       with 143 erased, ``ABORT`` count 1 and a first log entry for the abort, then a clean job
       bit-exact
   * - ``framing``
     - a 3-PRB job whose channel PRB 1 has no ``tlast`` and whose RE PRB 2 loses beat 5
     - PRB 1 erased with the PRB-erased flag, the REs of PRB 2 erased, a FLAGGED record,
       ``FRAMING_CH`` 1, ``FRAMING_RE`` 1, ``PRB_ERASED`` 1 and a first log entry from tdm_ingest for
       PRB 61 and tag 30, then a clean job bit-exact

Every RE of a case is also checked against the scoreboard of the top-level tests before the case is
written. None of the three cases depends on the cycle counts of the QR, LLL, search or LLR units, and the
model gives no LLL swap in any of them.

``make test`` runs the testbench on the RTL build in ``top_gate_bench``. All five cases must pass, and three
faults planted in copies of the case files must fail with their own message: one bit of LLR beat 700
flipped, an unparsed register line and a missing pause file. The short case must also fail on the
watchdog when it is given ``+cycle_limit=1000``. Each error case must also fail on a copy of the RTL with a
fault planted in its path: a skipped job erased as a job of 8 PRBs (fails at LLR beat 1,151), aborted REs
that keep their LLR bytes (beat 1) and a channel PRB closed without ``tlast`` (beat 144). The test passes
12 cases in 154 s (``make test TESTS=top_gate_bench JOBS=1``).

``make gate-top`` runs ``test_gate_short`` itself through cocotb, and ``GATE_TOP_FILTER`` picks another case,
such as ``test_gate_layers``. The test logs the cycle reached and the simulation speed every 200 cycles. It
takes 4,574 cycles (22 s on the RTL build in ``make test TESTS=top_gate_short``).
``make gate-top-reset`` starts the netlist from unknown register and macro values, holds reset for 8
cycles with every input idle, checks on each of the next 64 cycles that the AXI4-Lite ready and valid
outputs, ``s_axis_ch_tready``, ``s_axis_re_tready``, ``m_axis_llr_tvalid``, ``m_axis_llr_tlast`` and
``irq`` are known, and then reads ``ID`` and ``STATUS``, which must give the identity of the register map
and a known idle status. Both cases of ``test_top_gate.py`` also run on the RTL build in ``make test``
(``top_gate_short`` and ``top_gate_layers``). None of these targets is part of ``make ci``.

Results of the netlist runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit netlists below were synthesized by ``make gate-synth-<unit>`` and run by ``make gate-<unit>`` at
commit ``e5ede73``, on a machine shared with other runs (load between 14 and 26 on 8 cores), so the
speeds are those of a few tenths of a core.

.. list-table::
   :header-rows: 1
   :widths: 16 22 34 28

   * - Unit
     - Netlist
     - Cases run and result
     - Cycles, wall time
   * - ``tdm_qr``
     - 243,030 cells, 36,505 registers
     - ``test_recompute`` and ``test_saturation`` pass
     - 2,442 cycles in 1,945 s
   * - ``tdm_lll``
     - 336,837 cells, 43,122 registers
     - ``test_half_correction`` passes
     - 2,595 cycles in 1,008 s
   * - ``tdm_llr``
     - 493,361 cells, 85,539 registers
     - ``test_full_scale_metrics`` and ``test_gain_extremes`` pass
     - 1,552 cycles in 2,005 s
   * - search pipeline, 4 levels, ``M_MAX`` 2
     - 204,233 cells, 56,703 registers
     - ``test_layers_and_modulations``, ``test_ties_and_halves`` and ``test_saturation`` pass
     - 1,070 cycles in 2,594 s

The unit netlists were synthesized from the RTL of commit ``0ef57ba``, which holds the quarter products of
the LLR gain and not the gain lanes that replaced them, so the LLR row says nothing about the new lanes.
Every other case of the four unit tests was not run on a netlist.

The whole design was synthesized by ``make synth`` at commit ``81f3333`` (see the results above). The runs
below take that netlist with the testbench, case writer and script of the same commit and one simulator
thread, on a machine shared with other runs (load between 3 and 7 on 8 cores). The fakeram macros run on
the macro models of the RTL build, and the cells run without timing. Memory is the sum over the
simulator's processes of each one's share of its pages, read every 2 s.

.. list-table::
   :header-rows: 1
   :widths: 30 34 10 14 12

   * - Run
     - Result
     - Cycles
     - Build, wall time, speed
     - Peak memory
   * - ``make gate-top-sv``
     - passes. All 1,296 LLR beats (432 REs) equal the model, and so do the completion record and the
       idle status at the end.
     - 4,562
     - 38 s, 130 s, 49.6 cycles a second
     - 6.0 GB
   * - ``make gate-top-sv GATE_TOP_CASE=layers``
     - passes. All 864 LLR beats of the three jobs equal the model, and so do the three records.
     - 6,706
     - 25 s, 222 s, 34.0 cycles a second
     - 6.1 GB
   * - the testbench on a copy of the short case in which one bit of LLR beat 700 is flipped
     - fails at that beat, as it must. The netlist gives the beat that the model gives.
     - 3,301
     - 23 s, 98 s, 44.0 cycles a second
     - 6.0 GB
   * - ``make gate-top-reset``
     - passes. Every control output is known on all 64 cycles after reset, ``ID`` reads ``0x54444D01``
       and ``STATUS`` reads idle.
     - 64 after 8 of reset, then two reads
     - 23 s in all
     - 4.0 GB in its largest process

So the LLRs of the whole-design netlist, with the erased bit of the channel entries and the start of a
skipped job, have been compared with the model on both cases of ``test_top_gate.py``, and every one
matched. Neither case erases or recomputes a PRB or skips a job, so that logic is in the netlist but is
not exercised by these runs. The netlist of ``c44942f`` passed the same runs with the testbench of commit
``1de0b33`` (the reset check with that of ``56323dd``), at 55.0 and 33.2 cycles a second.

``make gate-top``, which runs the same short case through cocotb, was not run on either netlist. On the
netlist of commit ``f0ed718`` it did not complete, because the simulator builds the netlist with the access
that cocotb needs in 19.6 GB of the machine's 24 GB and then ran at 0.3 cycles a second, so the test would
have taken about 4 hours. The reset check of that netlist passed in 17 s and 3.9 GB. The same check on the
RTL build passes too, and it fails on a copy of the RTL in which the read response flag of ``tdm_ctl`` is
left out of reset, which shows that it can see an unknown output.

Netlist runs at commit 8c643d9
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole design was synthesized once more from the RTL of commit ``8c643d9``, before the timing changes
of the units, by ``nice make synth SYNTH_THREADS=3`` at commit ``54a7f38``, which changes only tests and
documents. The run took 2,378 s at a load of about 19 and peaked at about 9.3 GB. It gave 3,054,406 cells
and 649,900 registers, a worst setup slack of -399.9 ps in the update products of the QR rows
(``unit_update`` to ``update_part``) and 6.0 ps by the layout estimate. The worst slack of each unit was
0.4 ps for tdm_ctl, -48.4 ps for tdm_ingest, -399.9 ps for tdm_qr, -258.1 ps for tdm_lll, 258.3 ps for
tdm_state_buf, -327.4 ps for tdm_search, -178.0 ps for tdm_llr and 26.5 ps for tdm_out. The log again
reports 88,568 register bits that became constants.

Every case of the plain testbench ran on that netlist with one simulator thread. The cycle counts equal
those of the RTL build.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 22 12

   * - Run
     - Result
     - Cycles
     - Build, wall time, speed
     - Peak memory
   * - ``make gate-top-sv GATE_TOP_CASE=skip``
     - passes, 1,728 of 1,728 beats
     - 6,942
     - 48 s, 379 s, 21.0 cycles a second
     - 5,974 MB
   * - ``make gate-top-sv GATE_TOP_CASE=abort``
     - passes, 432 of 432 beats
     - 3,879
     - 72 s, 280 s, 18.6 cycles a second
     - 5,968 MB
   * - ``make gate-top-sv GATE_TOP_CASE=framing``
     - passes, 720 of 720 beats
     - 5,074
     - 42 s, 220 s, 28.5 cycles a second
     - 5,993 MB
   * - ``make gate-top-sv``
     - passes, 1,296 of 1,296 beats
     - 4,562
     - 53 s, 225 s, 26.5 cycles a second
     - 5,988 MB
   * - ``make gate-top-sv GATE_TOP_CASE=layers``
     - passes, 864 of 864 beats
     - 6,706
     - 65 s, 328 s, 25.5 cycles a second
     - 6,273 MB
   * - ``make gate-top-reset``
     - passes. No control output is unknown on any of the 64 cycles, ``ID`` reads ``0x54444D01`` and
       ``STATUS`` reads ``0x00000001``
     - 64 after 8 of reset, then two reads
     - 38 s in all
     - 4.1 GB

No case recomputes a PRB after a state parity hit, repairs a state header or flushes, and none reaches
the loader rule for a repaired PRB of an erased channel entry, so these paths are in the netlist but are
not exercised. ``make gate-top`` was not run, for its memory. Every case of ``make gate-top-sv`` writes
to the same build folder.

The unit netlist of tdm_llr was synthesized again from the RTL of ``8c643d9`` by
``make gate-synth-llr GATE_THREADS=3`` (501,476 cells, 91,385 registers, 335 s). Synthesis warned that some
cells give an unknown value at power-up where the RTL has a value. ``make gate-llr`` with
``GATE_FILTER_llr`` passed 8 of the 14 cases at 7.6 to 8.0 GB: ``test_full_scale_metrics``,
``test_gain_extremes``, ``test_erasures_and_markers``, ``test_erased_before_bank``, ``test_abort``,
``test_zero_clip``, ``test_clipped_components`` and ``test_clip_register_and_gain``. The other six were not
run. This netlist holds the LLR RTL before the split of the error rows (``6e68804`` to ``6497fc9``).

Netlist runs at commit ea7ae26
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the run at ``ea7ae26`` (section "Run at commit ea7ae26") was taken by every case of the plain
testbench and the reset check, with the testbench, case writer and script of ``9f4b54d``, which change no
RTL. Each run had one simulator thread and a build folder of its own (``BUILD`` and ``GATE_TOP_NETLIST`` on
the make command line), and two ran side by side on a machine shared with other runs. The cycle counts
equal those of the RTL build and of the netlist of ``8c643d9``.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 22 12

   * - Run
     - Result
     - Cycles
     - Build, wall time, speed
     - Peak memory
   * - ``make gate-top-sv``
     - passes, 1,296 of 1,296 beats
     - 4,562
     - 29 s, 131 s, 44.7 cycles a second
     - 6,045 MB
   * - ``make gate-top-sv GATE_TOP_CASE=layers``
     - passes, 864 of 864 beats
     - 6,706
     - 24 s, 233 s, 32.1 cycles a second
     - 6,827 MB
   * - ``make gate-top-sv GATE_TOP_CASE=skip``
     - passes, 1,728 of 1,728 beats
     - 6,942
     - 29 s, 233 s, 34.0 cycles a second
     - 6,027 MB
   * - ``make gate-top-sv GATE_TOP_CASE=abort``
     - passes, 432 of 432 beats
     - 3,879
     - 26 s, 112 s, 45.1 cycles a second
     - 6,051 MB
   * - ``make gate-top-sv GATE_TOP_CASE=framing``
     - passes, 720 of 720 beats
     - 5,074
     - 24 s, 159 s, 37.6 cycles a second
     - 6,149 MB
   * - ``make gate-top-reset``
     - passes. No control output is unknown on any of the 64 cycles, ``ID`` reads ``0x54444D01`` and
       ``STATUS`` reads ``0x00000001``
     - 64 after 8 of reset, then two reads
     - 30 s in all
     - 4.1 GB

The same paths as at ``8c643d9`` stay unexercised at gate level: a recompute, a repaired state header, a
flush of tdm_lll and the loader rule for a repaired PRB of an erased channel entry.

Netlist runs at commit 3ac6c31
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the run at ``3ac6c31`` (section "Run at commit 3ac6c31") was taken by every case of the
plain testbench and by the reset check at commit ``8d195ea``, which changes only tests and documents
against ``3ac6c31``, one case at a time beside other runs. Every case passes, and the cycle counts equal
those of the netlist of ``314c86a``.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 22 12

   * - Run
     - Result
     - Cycles
     - Build, wall time, speed
     - Peak memory
   * - ``make gate-top-sv``
     - passes, 1,296 of 1,296 beats
     - 4,562
     - 12 s, 116 s, 43.9 cycles a second
     - 6,103 MB
   * - ``make gate-top-sv GATE_TOP_CASE=layers``
     - passes, 864 of 864 beats
     - 6,706
     - 34 s, 319 s, 23.5 cycles a second
     - 6,143 MB
   * - ``make gate-top-sv GATE_TOP_CASE=skip``
     - passes, 1,728 of 1,728 beats
     - 6,942
     - 35 s, 239 s, 34.0 cycles a second
     - 6,066 MB
   * - ``make gate-top-sv GATE_TOP_CASE=abort``
     - passes, 432 of 432 beats
     - 3,879
     - 12 s, 88 s, 51.0 cycles a second
     - 6,131 MB
   * - ``make gate-top-sv GATE_TOP_CASE=framing``
     - passes, 720 of 720 beats
     - 5,074
     - 10 s, 104 s, 54.0 cycles a second
     - 6,123 MB
   * - ``make gate-top-reset``
     - passes. No control output is unknown on any of the 64 cycles, ``ID`` reads ``0x54444D01`` and
       ``STATUS`` reads ``0x00000001``
     - 64 after 8 of reset, then two reads
     - 26 s in all
     - 4,113 MB

The RTL of the search pipeline did not change, so its netlist of ``314c86a`` (below) stands.

Netlist runs at commit 314c86a
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the run at ``314c86a`` (section "Run at commit 314c86a") was taken by every case of the
plain testbench and the reset check in the same way, at commits ``2ad9868`` and ``6328e36``, which change
only documents against ``314c86a``. Every case passes, and the cycle counts equal those of the netlist of
``ea7ae26``.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 22 12

   * - Run
     - Result
     - Cycles
     - Build, wall time, speed
     - Peak memory
   * - ``make gate-top-sv``
     - passes, 1,296 of 1,296 beats
     - 4,562
     - 27 s, 109 s, 55.6 cycles a second
     - 6,120 MB
   * - ``make gate-top-sv GATE_TOP_CASE=layers``
     - passes, 864 of 864 beats
     - 6,706
     - 25 s, 188 s, 41.1 cycles a second
     - 6,103 MB
   * - ``make gate-top-sv GATE_TOP_CASE=skip``
     - passes, 1,728 of 1,728 beats
     - 6,942
     - 25 s, 208 s, 37.9 cycles a second
     - 6,076 MB
   * - ``make gate-top-sv GATE_TOP_CASE=abort``
     - passes, 432 of 432 beats
     - 3,879
     - 24 s, 139 s, 33.7 cycles a second
     - 6,076 MB
   * - ``make gate-top-sv GATE_TOP_CASE=framing``
     - passes, 720 of 720 beats
     - 5,074
     - 24 s, 159 s, 37.6 cycles a second
     - 6,279 MB
   * - ``make gate-top-reset``
     - passes. No control output is unknown on any of the 64 cycles, ``ID`` reads ``0x54444D01`` and
       ``STATUS`` reads ``0x00000001``
     - 64 after 8 of reset, then two reads
     - 28 s in all
     - not recorded

The search pipeline was synthesized again from the RTL of ``314c86a``, which changed its stages and
pipeline, by ``make gate-synth-search_pipe GATE_THREADS=4`` at ``6328e36`` (207,391 cells and 56,635
registers at 4 levels and ``M_MAX`` of 2). ``make gate-search_pipe`` passes its three cases on that
netlist (``test_layers_and_modulations``, ``test_ties_and_halves`` and ``test_saturation``), with the
1,070 cycles of the netlist of ``0ef57ba``, in 883 s. The netlists of tdm_qr and tdm_lll are still those
of ``0ef57ba``.

.. include:: layout.rst
