Synthesis
=========

The design is synthesized with yosys through the stock OpenROAD flow scripts
for the ASAP7 PDK and timed with OpenSTA at the slow corner (SS, 0.63 V,
100 °C) before placement, against a 360 MHz clock (2.78 ns). ``make synth``
runs both steps for ``ckd_top``. The flow settings are in ``syn/config.mk``,
the constraints in ``syn/constraints.sdc`` and the target in
``syn/Makefile.inc``. Every file that the flow writes goes to
``build/synth/``.

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value and reason
   * - Sources
     - The files of ``rtl/ckd_top.f``, read by slang with ``SYNTHESIS``
       defined, so the RAM wrappers instantiate the platform macros and the
       clock gate instantiates ``ICGx1_ASAP7_75t_R``.
   * - Macros
     - Every fakeram7 and fakeregfile macro that ``ckd_ram_sp`` and
       ``ckd_ram_1r1w`` can choose is listed in ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``. The flow fails if an array over 4,096 bits is left
       in flops.
   * - Corners
     - WC (slow) for synthesis and timing, BC (fast) is loaded alongside. The
       macro Liberty files have a single corner and serve both.
   * - Mapping
     - ``SYNTH_ARGS = -noabc -booth`` for the generic pass, so multipliers
       are Booth encoded, abc's area script for the cell mapping
       (``ABC_AREA = 1``) and an empty adder map.
   * - Hierarchy
     - ``ckd_top`` is synthesized bottom-up. Each unit is a flat design of
       its own, and the top's own logic (reset synchronizer, clock gates,
       stream wiring) is mapped with the units as black boxes. The netlists
       are joined into one ``ckd_top`` and timed whole. Each unit is mapped
       flat, stage modules and leaves included, so abc optimizes across its
       stage boundaries. The largest flat unit, ckd_wgt, peaks at 7.2 GB in
       yosys, so two unit runs fit beside other work on a 24 GB machine.
   * - Constant tables
     - A canonicalize hook (``bmuxmap``) turns constant tables such as the
       quarter-wave sine table into multiplexers. Otherwise yosys infers them
       as read-only memories of 7,680 bits and the flow's memory check counts
       them as RAM.

The area script maps the largest units in 8 to 12 minutes. abc's speed script
gives faster netlists but takes several times as long, and ``ABC_AREA = 0``
in the config selects it.

Constraints
-----------

The clock ``clk`` is defined on ``clk_i`` with a period of 2,780 ps and an
ideal network. Every other port has a minimum and a maximum delay against
``clk``. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs carry 3.9 fF,
the same load that abc is given.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Delay
     - Value
     - Reason
   * - input max
     - 834 ps
     - The interconnect launches from its own flops and uses up to 30% of the
       period for clock-to-q and wiring.
   * - input min
     - 50 ps
     - A bare clock-to-q with no wire, so hold at the first flop is checked
       against the fastest launch.
   * - output max
     - 834 ps
     - The interconnect needs up to 30% of the period for wiring and the
       setup of its capture flop.
   * - output min
     - −20 ps
     - The hold time of the capture flop, with no wire delay credited.

In ``ckd_top``, ``rst_ni`` drives only the asynchronous clear of the
two-flop reset synchronizer, whose release is retimed to ``clk``, so the port
is declared a false path. This is the only timing exception. A unit's
``rst_ni`` is the synchronizer's output in ``ckd_top``, so a unit run keeps
the input delays above on it and times it. The synchronized reset is one
unbuffered net until placement buffers it, so the synthesis report turns off
recovery and removal checks and times data pins only. The layout flow checks
them once the reset tree is built.

Running
-------

``make synth`` synthesizes ``ckd_top``. ``SYNTH_TOPS`` names other tops, and
a unit or a stage module is synthesized alone with the same settings and
constraints (for example ``make synth SYNTH_TOPS="ckd_dma ckd_wgt"``). A unit
run also reads the unit's own ``rtl/<unit>_*.sv`` files that
``rtl/ckd_top.f`` does not list yet. Each yosys run uses at most
``SYNTH_CORES`` cores (four by default).

For ``ckd_top`` the target first makes the netlist of every unit and of the
top's own logic, up to ``SYNTH_JOBS`` at a time (two by default), and makes
a netlist again only when one of its sources has changed (the unit's own
files, ``ckd_pkg``, the leaf library or ``syn/config.mk``). The units take
the same parameters alone as in ``ckd_top``, the configuration and the bus
types, so each unit netlist is the one that the top instantiates. The flow
then reads the joined netlists as the synthesized ``ckd_top``. No
optimization crosses a unit boundary. The top is built this way because a
single yosys run over the whole of it runs out of memory on a 24 GB
machine.

For each top the target then runs the flow's OpenROAD with a report script
that it writes to ``build/synth/scripts/``. The report is
``build/synth/reports/asap7/<top>/base/synth_timing_wc.rpt``. It contains
the cell count, area, register count and macros, the worst setup and hold
slack, the worst register-to-register path, the worst setup path into each
first-level instance with its start, end, slack and depth, a table of cells,
area, registers, macros and macro bits per first-level instance (per unit in
a ``ckd_top`` run, per stage in a unit run) with the totals against the size
budget, the macros by instance, the 20 worst setup endpoints, and the three
worst setup and hold paths in full. The target fails if a synthesis fails, if
the report script fails or if the report lacks its last line. The yosys cell
statistics of a unit are in ``synth_stat.txt`` next to its report.

Results
-------

The figures below come from ``make synth`` with the settings and constraints
above, on the RTL of version 1.0 before PT-RS phase tracking. The units that
PT-RS changed were synthesized alone afterwards (`Units with PT-RS`_), and the
whole block has not been synthesized again. Cells count every instance, macros included, and registers count
edge-triggered flops. The top's own logic (the two flops of the reset
synchronizer, ten clock gates and 23 other cells) is left out of the unit rows
and counted in the total. A whole run with ``SYNTH_JOBS=2`` takes about
46 minutes on an eight-core machine and peaks at 7.3 GB, in the yosys run of
ckd_wgt.

.. list-table:: ``ckd_top`` by unit (``make synth``)
   :header-rows: 1
   :widths: 16 14 16 14 10 14

   * - Unit
     - Cells
     - Area (µm²)
     - Registers
     - Macros
     - Macro bits
   * - ckd_cmd
     - 32,453
     - 8,087
     - 5,802
     - 3
     - 40,960
   * - ckd_cov
     - 158,168
     - 27,969
     - 7,098
     - 7
     - 188,416
   * - ckd_dma
     - 64,411
     - 14,510
     - 5,942
     - 44
     - 117,248
   * - ckd_dmrs
     - 21,307
     - 8,243
     - 1,306
     - 2
     - 131,072
   * - ckd_eq
     - 186,390
     - 46,483
     - 7,284
     - 28
     - 499,712
   * - ckd_fint
     - 244,166
     - 32,961
     - 12,111
     - 20
     - 98,304
   * - ckd_llr
     - 120,527
     - 13,599
     - 4,991
     - 0
     - 0
   * - ckd_ls
     - 117,957
     - 14,962
     - 10,897
     - 0
     - 0
   * - ckd_tdec
     - 193,351
     - 42,278
     - 10,749
     - 67
     - 507,904
   * - ckd_tint
     - 77,179
     - 37,795
     - 3,467
     - 13
     - 679,936
   * - ckd_wgt
     - 339,699
     - 40,203
     - 20,863
     - 2
     - 8,192
   * - total
     - 1,555,643
     - 287,096
     - 90,512
     - 186
     - 2,271,744
   * - budget
     - 1,200,000
     -
     - 80,000
     -
     -

The block is 1.30 times the cell budget and 1.13 times the flip-flop budget,
a missed target listed in the known issues.

.. list-table:: ``ckd_top`` timing before placement (``make synth``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack at WC
     - 782.4 ps
   * - Total negative setup slack
     - 0 ps
   * - Worst hold slack
     - 40.3 ps
   * - Worst clock gate enable slack
     - 1,820.9 ps

The block meets 2.78 ns before placement on every timed path. The worst
register-to-register path runs from the build controller of ckd_wgt into one
of its lane multipliers, 50 cells deep. No reset net reaches a data pin.

.. list-table:: Worst setup path into each unit (``make synth``)
   :header-rows: 1
   :widths: 12 12 8 68

   * - Unit
     - Slack (ps)
     - Depth
     - Start and end
   * - ports
     - 1,035.5
     - 15
     - ``u_dma/u_write.read_pointer_q[7]$_DFFE_PN0P_/QN`` to ``axi_req_o[79]``
   * - ckd_cmd
     - 1,301.4
     - 16
     - ``lite_req_i[1]`` to ``u_cmd/u_regs.copy_index_q[4]$_DFFE_PN0P_/D``
   * - ckd_cov
     - 1,580.6
     - 29
     - ``u_cov/u_norm.inverse_q[1]$_DFFE_PP_/Q`` to ``u_cov/u_norm.g_lane[1].low_q[30]$_DFFE_PP_/D``
   * - ckd_dma
     - 1,098.1
     - 22
     - ``axi_rsp_i[264]`` to ``u_dma/u_gather.u_lanes.reserved_q[12]$_DFF_PN0_/D``
   * - ckd_dmrs
     - 1,893.6
     - 20
     - ``u_dmrs/u_cinit.g_layer[2].g_lane.low_q[1]$_DFFE_PP_/Q`` to ``u_dmrs/u_cinit.g_layer[2].g_lane.product_q[13]$_DFFE_PP_/D``
   * - ckd_eq
     - 1,376.8
     - 18
     - ``u_cmd/u_seq.job_o[2885]$_DFFE_PP_/Q`` to ``u_eq/g_bank[0].u_meta_ram.g_macro.g_row[0].g_column[0].g_256x34.u_macro/wd_in[23]``
   * - ckd_fint
     - 963.3
     - 45
     - ``u_tint/ready_prbs_q[0]$_DFFE_PN0P_/QN`` to ``u_fint/u_ramp.g_restore[0].u_rotate.u_sincos.g_angle[0].g_quarter.sin_q[5]$_SDFFCE_PP1P_/D``
   * - ckd_llr
     - 1,196.8
     - 37
     - ``u_cmd/u_seq.decode_desc_o[389]$_DFFE_PP_/Q`` to ``u_llr/g_layer[2].u_demap.g_dim[0].g_bit[0].product_q[24]$_DFFE_PP_/D``
   * - ckd_ls
     - 1,460.5
     - 33
     - ``u_ls/delay_q[0]$_DFF_PN0_/QN`` to ``u_ls/u_rotate.g_slot[0].phase_low_q[17]$_DFFE_PP_/D``
   * - ckd_tdec
     - 1,237.8
     - 37
     - ``u_tdec/u_plan.length_o[25]$_SDFF_PN0_/Q`` to ``u_tdec/g_stage[3].u_stage.u_bfly.imag_q[133]$_DFFE_PP_/D``
   * - ckd_tint
     - 1,230.1
     - 35
     - ``u_tint/tag_q[13]$_DFF_PN0_/QN`` to ``u_tint/g_layer[1].product_b_q[30]$_DFFE_PP_/D``
   * - ckd_wgt
     - 782.4
     - 50
     - ``u_wgt/u_build.u_ctrl.step_o[1]$_DFFE_PN0P_/QN`` to ``u_wgt/u_build.g_lane[2].k2_q[30]$_DFFE_PP_/D``

Units with PT-RS
~~~~~~~~~~~~~~~~

Each unit that PT-RS phase tracking changed was synthesized once as a top of
its own with ``make synth SYNTH_TOPS=<unit>`` at 2.78 ns. Every one meets
setup and hold before placement. The last column gives the same unit inside
``ckd_top`` of version 1.0 for comparison.

.. list-table:: Units with PT-RS, alone (``make synth SYNTH_TOPS=...``)
   :header-rows: 1
   :widths: 14 14 12 10 16 14 20

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst setup slack (ps)
     - Worst hold slack (ps)
     - Version 1.0 cells, registers
   * - ckd_cmd
     - 46,253
     - 7,026
     - 3
     - 1,026.3
     - 27.8
     - 32,453, 5,802
   * - ckd_dma
     - 72,882
     - 7,187
     - 56
     - 624.5
     - 35.3
     - 64,411, 5,942
   * - ckd_dmrs
     - 29,581
     - 2,524
     - 2
     - 1,012.0
     - 27.8
     - 21,307, 1,306
   * - ckd_eq
     - 199,979
     - 9,921
     - 28
     - 534.0
     - 52.3
     - 186,390, 7,284
   * - ckd_llr
     - 118,658
     - 5,027
     - 0
     - 488.3
     - 75.9
     - 120,527, 4,991

The growth of ckd_cmd is the PT-RS decode, of ckd_dma the 12 fakeram7_256x32
macros of the PT-RS buffer with its fetch and emission, of ckd_dmrs the
1,216-bit reference store, and of ckd_eq the CPE table (896 bits), the PT-RS
entries and the correlation sums. The worst register-to-register path of
ckd_cmd runs into the PT-RS command mask of ckd_cmd_seq (1,482.5 ps). The
whole-block figures above, and so the size budget, do not yet include these
units.

Memory choices
--------------

ckd_tdec keeps the delay banks of slots 4 and 5 (four banks of 15 words and
four of 3 words, 36 bits each) in flops and every longer bank in a macro. As
macros the eight banks would be eight fakeregfile_32x46, 659.3 µm² and
1,031.2 µW by their Liberty files. As flops they are 2,872 flip-flops of the
kind that the flow maps (DFFHQx4_ASAP7_75t_R, 0.3645 µm² and 6.7 nW), about
1,046.8 µm² and 19.2 µW before their read multiplexers and write enables. The
flops are kept because the block puts leakage first, and the
``FlopBankWords`` threshold in ``ckd_tdec_stage`` moves the banks back into
macros. ckd_eq takes its weight arrays as one 256 × 256 and one 64 × 256
macro each, as the leaf library chapter describes.

Layout
------

``make pnr`` places and routes units of ``ckd_top`` as tops of their own
with the stock OpenROAD flow for ASAP7, from synthesis through detailed
routing and the flow's final report, in which OpenRCX extracts the routed
parasitics. The run reads ``syn/pnr_config.mk``, which includes
``syn/config.mk``, and the constraints of synthesis, so the netlist of a
layout run is that of ``make synth SYNTH_TOPS=<unit>``. The target is in
``syn/pnr.mk`` and every file the flow writes goes to ``build/pnr/``.
``PNR_TOPS`` names the units (``ckd_dmrs ckd_cmd`` by default),
``make pnr-<unit>`` runs one, and each run uses ``PNR_CORES`` threads (four
by default). A unit takes one to several hours, depending on the load of the
machine, and its detailed routing needs about 15 GB of free memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value and reason
   * - Floorplan
     - A square core at 40% utilization (``CORE_UTILIZATION``) with a 2 µm
       margin. The RAM macros take most of a unit's area, and at 40% the
       standard cells fill between a fifth and a third of the rows left
       beside the macros and their 2 µm halos.
   * - Placement
     - The platform's placement density of 0.60 and its pin layers (M4 and
       M5). Pins and macros are placed by the flow.
   * - Timing repair
     - The flow's defaults, which repair every violating endpoint and add
       hold buffers up to 20% of the instances.
   * - Reports
     - ``syn/pnr_timing.tcl`` runs in the flow after clock tree synthesis
       and after the final report.

The input delays of a unit run count from the clock at one standard-cell
flop of the unit (``-reference_pin`` in ``syn/constraints.sdc``) instead of
the ideal clock. In ``ckd_top`` the flops that launch a unit's inputs sit on
a clock tree built to the same insertion delay as the unit's own (about 240
to 290 ps at WC and 145 to 180 ps at BC in ckd_dmrs), so once the tree is
built the launch follows it at each corner, and hold repair covers only the
skew between sinks. Before the tree is built the pin sees the ideal clock,
and the synthesis figures are unchanged by it. With the ideal clock as the
reference, hold repair of ckd_dmrs added 3,576 buffers, most of them behind
input ports. The output delays stay on the ideal clock. That is pessimistic
for setup by the insertion delay of the unit's tree, and leaves the insertion
delay of the capturing flop in ``ckd_top`` out of the hold check of a unit
output, so the hold margin of a unit output is known only up to the skew
between the two trees.

A unit's ``rst_ni`` is driven in ``ckd_top`` by the second flop of the reset
synchronizer. In a unit run it is therefore an input with the delays of any
other input (834 ps maximum and 50 ps minimum, the launch of an interconnect
flop) and no false path. Before placement it is one net with a load on every
flop of the unit and fails its recovery checks. The flow buffers it in
placement, and its recovery and removal checks at every asynchronous set and
clear pin are timed from the clock tree onwards.

The timing script writes ``4_cts_timing.rpt`` and ``6_finish_timing.rpt``
to ``build/pnr/reports/asap7/<unit>/base/``. Each holds the standard cell
count and area (fill, tap and decap cells left out), the macro count and
area, the core area and utilization, the worst setup slack and total
negative setup slack at WC and the worst hold slack at BC over the data
pins, the worst setup and hold paths, and the worst recovery and removal
paths from ``rst_ni`` at both corners. At the end of a run
``syn/pnr_report.py`` prints per unit the figures of ``6_finish_timing.rpt``,
the reset checks of both reports, the router's violation count from
``5_2_route.json`` and the total power at each corner from the power section
of the flow's ``6_finish.rpt``. The power is that of the flow's default
switching activity. The script fails with a message if a report is missing
or incomplete, a section is missing or a line does not parse.
``make pnr-report-<unit>`` prints the summary of a finished run again, and
``make pnr-report-<unit> PNR_STAGE=cts`` prints the figures after clock tree
synthesis (timing, area and power of ``4_cts_final.rpt``) while the routing
is still running.

``ckd_top`` is not placed and routed. The detailed routing of ckd_cmd took
15.2 GB for 35,849 cells, so the 1,555,643 cells and macros of ``ckd_top``
would need more than 600 GB by the same measure, against the 24 GB of the
build machines. The timing of the whole block is the synthesis
figure above.

Layout results
~~~~~~~~~~~~~~

The figures below come from ``make pnr`` runs of the present RTL and
constraints at 2.78 ns, as printed by ``make pnr-report-<unit>``. The slacks
are those of the data pins, and the reset checks are those from ``rst_ni`` to
the asynchronous set and clear pins. Cells are standard cells without fill,
tap and decap cells. Both units are routed.

.. list-table:: Units after layout (``make pnr``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ckd_cmd
     - ckd_dmrs
   * - Stage of the figures
     - routed (``6_finish_timing.rpt``)
     - routed (``6_finish_timing.rpt``)
   * - Setup WNS at WC
     - 517.1 ps
     - 1,018.7 ps
   * - Setup TNS at WC
     - 0.0 ps
     - 0.0 ps
   * - Hold WNS at BC
     - 9.3 ps
     - 17.6 ps
   * - Reset recovery at WC (BC)
     - 1,423.1 ps (1,661.3 ps)
     - 1,542.2 ps (1,723.4 ps)
   * - Reset removal at BC (WC)
     - 69.0 ps (74.3 ps)
     - 45.7 ps (38.7 ps)
   * - Hold buffers added after clock tree synthesis
     - none
     - none
   * - Router DRC violations
     - 0, and no antenna violation
     - 0, and no antenna violation
   * - Utilization of the core
     - 42.1% of 20,192.7 µm²
     - 40.3% of 20,570.4 µm²
   * - Cells
     - 35,849, 5,029.0 µm²
     - 21,264, 2,711.4 µm²
   * - Macros
     - 3, 3,463.3 µm²
     - 2, 5,586.0 µm²
   * - Total power at WC (BC)
     - 7.87 mW (10.50 mW)
     - 5.13 mW (6.91 mW)
   * - Wall time and peak memory of the run
     - 2 h 5 min, 15.2 GB
     - 2 h 12 min, 10.4 GB

The worst setup path of ckd_cmd runs from ``unit_idle_i[1]`` to ``clk_en_o[1]``,
an input-to-output path that spends the input and the output delay. Its
detailed routing converged in five iterations and peaked at 15.2 GB. The
worst setup path of ckd_dmrs runs from the job input into the Gold sequence
lanes, and its worst hold path from the sequence fill input into a sequence
bank macro. Its detailed routing converged in four iterations and peaked at
10.4 GB. Both runs used six threads (``PNR_CORES=6``) on a machine shared with
other builds.
