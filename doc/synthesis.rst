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
       are joined into one ``ckd_top`` and timed whole. Within a unit, each
       stage module of the unit's own (``ckd_wgt_subst`` in ``u_subst``, for
       example) is kept as a module, so abc maps one stage at a time. Leaf
       modules are flattened into their parents.
   * - Constant tables
     - A canonicalize hook (``bmuxmap``) turns constant tables such as the
       quarter-wave sine table into multiplexers. Otherwise yosys infers them
       as read-only memories of 7,680 bits and the flow's memory check counts
       them as RAM.

The speed script of abc gives faster netlists but took 30 minutes for
``ckd_ls`` alone on a loaded machine, where the area script maps the largest
units in 8 to 12 minutes. ``ABC_AREA = 0`` in the config selects it.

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

``rst_ni`` drives only the asynchronous clear of the two-flop reset
synchronizer, whose release is retimed to ``clk``, so the port is declared a
false path. This is the only timing exception. The synchronized reset is one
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
top's own logic, up to ``SYNTH_JOBS`` at a time (three by default), and makes
a netlist again only when one of its sources has changed (the unit's own
files, ``ckd_pkg``, the leaf library or ``syn/config.mk``). The units take
the same parameters alone as in ``ckd_top``, the configuration and the bus
types, so each unit netlist is the one that the top instantiates. The flow
then reads the joined netlists as the synthesized ``ckd_top``. A single yosys
run over the whole top spent more than an hour before abc and was stopped by
the kernel for lack of memory, which is why the top is built this way. No
optimization crosses a unit boundary.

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

The whole ``ckd_top`` has not yet been synthesized to the end. A ``make
synth`` run of the design before the size work of this release was stopped
by the kernel for lack of memory in yosys's technology mapping, with 7.1 GB in
use, while other builds shared the machine. That run mapped the top flat,
which is why a top run now keeps each unit and stage as a module. A run of the
present design with that setting passed generic synthesis, technology mapping
and flip-flop mapping in about 55 minutes, using under 7 GB, and abc had
mapped 21 of its 39 modules after 75 minutes, when the run was stopped.
It is not reported here because it did not finish.

The figures below come from ``make synth SYNTH_TOPS=<unit>``, each unit
synthesized alone with the settings and constraints above, on the unit's
final RTL. They are not from one run, and three things differ between them.
The runs of ckd_cmd, ckd_ls, ckd_fint, ckd_tint and ckd_cov used ``-booth``
and the whole-macro RAM wrappers, and the others did not. ckd_dma and
ckd_dmrs were measured with the earlier RAM wrappers, which built rows past
the last whole macro from flops. The abc step of the ckd_wgt run used about
7.2 GB. Cells count every instance, macros included. Registers count
edge-triggered flops.

.. list-table:: Units synthesized alone (``make synth SYNTH_TOPS=<unit>``)
   :header-rows: 1
   :widths: 16 14 14 10 16

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst setup slack (ps)
   * - ckd_cmd
     - 32,563
     - 5,803
     - 3
     - 1,029
   * - ckd_dma
     - 64,249
     - 5,944
     - 44
     - 628
   * - ckd_dmrs
     - 21,583
     - 1,306
     - 2
     - 1,363
   * - ckd_ls
     - 115,159
     - 10,897
     - 0
     - 765
   * - ckd_fint
     - 241,333
     - 12,111
     - 20
     - 709
   * - ckd_tint
     - 76,908
     - 3,467
     - 13
     - 965
   * - ckd_cov
     - 162,057
     - 7,232
     - 13
     - 1,025
   * - ckd_wgt
     - 338,786
     - 20,808
     - 2
     - 193
   * - ckd_eq
     - 184,910
     - 7,308
     - 40
     - 642
   * - ckd_tdec
     - 178,483
     - 7,877
     - 75
     - 1,223
   * - ckd_llr
     - 119,122
     - 4,983
     - 0
     - 366
   * - sum
     - 2,281,979
     - 123,818
     - 188
     -
   * - budget for ``ckd_top``
     - 1,200,000
     - 80,000
     -
     - 0

The sum of the units is about 1.9 times the cell budget and 1.5 times the
flip-flop budget. Before this release the ten units other than ckd_wgt held
2.55 million cells alone. No setup path fails in any unit run. Hold slack was
read from the ckd_tdec, ckd_dma and ckd_cmd runs only, where it is 38, 35 and
28 ps. A unit run times
the unit's ports against the port budgets of the constraints, so paths that
cross units are estimates until the top is synthesized. The decoded job
(``job_i``) is held for a whole job, and its paths are timed as single-cycle
paths all the same.

doc/known_issues.rst lists the size and timing work that is still open.
