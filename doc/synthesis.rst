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
     - ``SYNTH_ARGS = -noabc`` for the generic pass, abc's area script for
       the cell mapping (``ABC_AREA = 1``) and an empty adder map.
   * - Hierarchy
     - Flat. Flops and macros keep their instance path, so paths are sorted
       by unit from their endpoint name.
   * - Constant tables
     - A canonicalize hook (``bmuxmap``) turns constant tables such as the
       quarter-wave sine table into multiplexers. Otherwise yosys infers them
       as read-only memories of 7,680 bits and the flow's memory check counts
       them as RAM.

The speed script of abc gives faster netlists but took 30 minutes for
``ckd_ls`` alone on a loaded machine, against about 10 minutes for the area
script. ``ABC_AREA = 0`` in the config selects it.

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
a unit is synthesized alone with the same settings and constraints (for
example ``make synth SYNTH_TOPS="ckd_dma ckd_wgt"``). A unit run also reads
the unit's own ``rtl/<unit>_*.sv`` files that ``rtl/ckd_top.f`` does not list
yet. At most four cores are used (``SYNTH_CORES``).

For each top the target runs the flow's synthesis step, then the flow's
OpenROAD with a report script that it writes to ``build/synth/scripts/``. The
report is ``build/synth/reports/asap7/<top>/base/synth_timing_wc.rpt``. It
contains the cell count, area, register count and macros, the worst setup
path to each first-level instance with its start, end, slack and depth, the
20 worst setup endpoints and the three worst paths in full. The target fails
if synthesis fails, if the report script fails or if the report lacks its
last line. The yosys cell statistics are in ``synth_stat.txt`` next to it.

Results
-------

RESULTS
