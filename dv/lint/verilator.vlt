`verilator_config
// the package also serves the register header check, so not every constant is used in RTL
lint_off -rule UNUSEDPARAM -file "*ckd_pkg.sv"
// ckd_tdec is single-layer by definition and takes Cfg only for a uniform unit interface
lint_off -rule UNUSEDPARAM -file "*ckd_tdec.sv" -match "*'Cfg'*"
// ckd_cmd runs on clk_i, so entry 0 of the clock-gate arrays has no gate
lint_off -rule UNUSEDSIGNAL -file "*ckd_top.sv" -match "*'unit_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*ckd_top.sv" -match "*'clk_en'*"
