`verilator_config
// the package also serves the register header check, so not every constant is used in RTL
lint_off -rule UNUSEDPARAM -file "*ckd_pkg.sv"
// ckd_cmd runs on clk_i, so entry 0 of the clock-gate arrays has no gate
lint_off -rule UNUSEDSIGNAL -file "*ckd_top.sv" -match "*'unit_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*ckd_top.sv" -match "*'clk_en'*"
