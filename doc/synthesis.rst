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
a unit is synthesized alone with the same settings and constraints (for
example ``make synth SYNTH_TOPS="ckd_dma ckd_wgt"``). A unit run also reads
the unit's own ``rtl/<unit>_*.sv`` files that ``rtl/ckd_top.f`` does not list
yet. At most four cores are used (``SYNTH_CORES``).

For each top the target runs the flow's synthesis step, then the flow's
OpenROAD with a report script that it writes to ``build/synth/scripts/``. The
report is ``build/synth/reports/asap7/<top>/base/synth_timing_wc.rpt``. It
contains the cell count, area, register count and macros, the worst setup
and hold slack, the worst register-to-register path, the worst setup path
into each first-level instance with its start, end, slack and depth, the 20
worst setup endpoints and the three worst paths in full. The target fails
if synthesis fails, if the report script fails or if the report lacks its
last line. The yosys cell statistics are in ``synth_stat.txt`` next to it.

Results
-------

The figures below were measured by ``make synth`` on an earlier state of the
RTL, before the last changes to the clock-gate control in ckd_cmd, to the
abort path of ckd_dma and to ckd_wgt_out, and have not been rerun on the
committed design. The top level elaborates from ``rtl/ckd_top.f``,
but its full synthesis was not run to the end. The units alone took about
100 minutes of synthesis on the shared build machines, and ``ckd_wgt`` alone
exhausted their memory. Each unit was therefore synthesized alone with
``SYNTH_TOPS``, with the settings and constraints above. ``ckd_ls`` was mapped with abc's speed script and every
other unit with the area script. ``ckd_wgt`` did not complete, because abc
was stopped by the kernel when memory ran out at 8.1 GB during its mapping.

Cells count every instance, macros included, and area is the sum of their
footprints. Depth counts the cells on a path, buffers included, without the
launching flop or macro. Wires carry no delay before placement, and
high-fanout nets are not yet buffered. The ten units measured hold 2.55
million cells and 0.44 mm² without ``ckd_wgt``.

.. list-table:: Size
   :header-rows: 1
   :widths: 14 12 14 12 48

   * - Unit
     - Cells
     - Area (µm²)
     - Registers
     - RAM macros
   * - ckd_cmd
     - 61,860
     - 12,055
     - 12,032
     - 2 × fakeram7_64x256
   * - ckd_dma
     - 111,127
     - 20,874
     - 18,126
     - 20 × fakeregfile_32x46, 16 × fakeregfile_64x64
   * - ckd_dmrs
     - 20,134
     - 2,529
     - 1,181
     - none
   * - ckd_ls
     - 249,318
     - 30,403
     - 12,225
     - none
   * - ckd_fint
     - 503,980
     - 58,457
     - 21,024
     - 4 × fakeregfile_128x64
   * - ckd_tint
     - 260,465
     - 55,429
     - 11,310
     - 2 × fakeram7_128x64, 8 × fakeram7_256x256, 2 × fakeram7_64x256
   * - ckd_cov
     - 233,469
     - 42,937
     - 10,945
     - 2 × fakeram7_128x64, 10 × fakeram7_64x256
   * - ckd_eq
     - 357,810
     - 97,674
     - 39,306
     - 32 × fakeram7_64x256
   * - ckd_tdec
     - 550,856
     - 90,896
     - 65,225
     - 26 × fakeram7_256x32, 25 × fakeregfile_128x64, 9 × fakeregfile_64x64
   * - ckd_llr
     - 201,307
     - 24,295
     - 8,586
     - none

.. list-table:: Worst setup paths
   :header-rows: 1
   :widths: 14 50 12 8 16

   * - Unit
     - Worst path (start to end)
     - Slack (ps)
     - Depth
     - Register to register slack (ps)
   * - ckd_cmd
     - ``unit_idle_i`` to ``clk_en_o``
     - 1006
     - 3
     - 1578
   * - ckd_dma
     - ``abort_i`` to ``status_o``
     - 706
     - 7
     - 1419
   * - ckd_dmrs
     - ``job_i`` to ``u_cinit.crb_q``
     - 1448
     - 13
     - 2030
   * - ckd_ls
     - ``pilot_i`` to ``phase_low_q``
     - 323
     - 37
     - 971
   * - ckd_fint
     - ``resid_est_ready_i`` to ``u_resid.u_delay.g_ram.stored_q``
     - 1193
     - 19
     - 1391
   * - ckd_tint
     - ``chan_valid_i`` to ``u_chan_ram`` (flop rows)
     - 877
     - 16
     - 1484
   * - ckd_cov
     - ``cov_req_i`` to ``u_cov_ram`` (flop rows)
     - 954
     - 18
     - 1461
   * - ckd_eq
     - ``job_i`` to ``grid_ready_o``
     - 726
     - 11
     - 1556
   * - ckd_tdec
     - ``job_i`` to the address of a ``u_reorder`` macro
     - 575
     - 16
     - 1245
   * - ckd_llr
     - ``job_i`` to ``g_layer[0].u_demap.u_product_q``
     - 795
     - 32
     - 1521

Failing paths
-------------

No setup or hold path fails at the slow corner in the units measured, and
the worst hold slack is 28 ps (``ckd_cmd``). A unit run applies the port
budgets of the constraints at the unit's own ports. Inside the block those
ports connect to other units, so the port paths of a unit run are an
estimate until the top level is synthesized. The decoded job (``job_i``) is
held for a whole job, and its paths are timed as single-cycle paths all the
same.

The paths with the least margin are listed below. They are the first
candidates for an extra register if wiring uses up the slack after
placement. Several of them end in small cells that drive the pins of many
macros, which the flow buffers during floorplan repair.

.. list-table::
   :header-rows: 1
   :widths: 12 40 12 36

   * - Unit
     - Path
     - Slack (ps)
     - Cause
   * - ckd_ls
     - ``pilot_i.sc`` minus ``first_sc_q``, times ``slope_q``, into
       ``phase_low_q``
     - 323
     - The subtract on an unregistered input and the multiply share one
       stage (depth 37, with abc's speed script). Registering ``k_in`` gives
       the multiply a stage of its own.
   * - ckd_tdec
     - ``job_i`` to the address pins of the ``u_reorder`` macros
     - 575
     - The address is decoded from job fields in the cycle it is applied,
       and single ``AND2x2`` and ``AO21x1`` cells drive 65 to 69 fF of macro
       pins with slews up to 640 ps.
   * - ckd_dma
     - ``abort_i`` to ``status_o``
     - 706
     - An input reaches an output through seven cells, so the path uses
       both port budgets.
   * - ckd_eq
     - ``job_i`` to ``grid_ready_o``
     - 726
     - Same as above, through eleven cells.
   * - ckd_tint, ckd_cov
     - Request port into the flop rows that ``ckd_ram_sp`` adds below its
       macros (``u_chan_ram``, ``u_cov_ram``)
     - 877, 954
     - One ``INVx1`` or ``BUFx2`` drives 51 to 62 fF of macro and row pins,
       with a slew of 450 to 730 ps.
