# elaboration check: no latch, no combinational loop, no undriven or multiply driven net
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

yosys read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
foreach macro [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  yosys read_liberty -lib $macro
}

yosys read_slang -D SYNTHESIS -F rtl/ckd_top.f --top ckd_top
yosys hierarchy -check -top ckd_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys stat
