[tasks]
gather_clocked unbounded
desc_req_clocked unbounded
record_clocked unbounded
pilot_cmd_clocked unbounded
seq_fill_clocked unbounded
grid_est_clocked unbounded
pilot_clocked unbounded
slope_clocked unbounded
ls_clocked unbounded
resid_clocked unbounded
resid_est_clocked unbounded
chan_clocked unbounded
chan_req_clocked unbounded
chan_rsp_clocked unbounded
cov_req_clocked unbounded
cov_rsp_clocked unbounded
weights_clocked unbounded
grid_data_clocked unbounded
ptrs_ref_clocked unbounded
eq_llr_clocked unbounded
eq_tdec_clocked unbounded
tdec_llr_clocked unbounded
llr_clocked unbounded
bounded

[options]
unbounded: mode prove
unbounded: timeout 300
bounded: mode bmc
bounded: depth 1000
bounded: timeout 1200

[engines]
unbounded: abc pdr
bounded: abc bmc3

[script]
read_rtlil gate_cut.il

# one assertion per model
gather_clocked: delete t:$check n:*_clocked %i n:*.gather_clocked %d
desc_req_clocked: delete t:$check n:*_clocked %i n:*.desc_req_clocked %d
record_clocked: delete t:$check n:*_clocked %i n:*.record_clocked %d
pilot_cmd_clocked: delete t:$check n:*_clocked %i n:*.pilot_cmd_clocked %d
seq_fill_clocked: delete t:$check n:*_clocked %i n:*.seq_fill_clocked %d
grid_est_clocked: delete t:$check n:*_clocked %i n:*.grid_est_clocked %d
pilot_clocked: delete t:$check n:*_clocked %i n:*.pilot_clocked %d
slope_clocked: delete t:$check n:*_clocked %i n:*.slope_clocked %d
ls_clocked: delete t:$check n:*_clocked %i n:*.ls_clocked %d
resid_clocked: delete t:$check n:*_clocked %i n:*.resid_clocked %d
resid_est_clocked: delete t:$check n:*_clocked %i n:*.resid_est_clocked %d
chan_clocked: delete t:$check n:*_clocked %i n:*.chan_clocked %d
chan_req_clocked: delete t:$check n:*_clocked %i n:*.chan_req_clocked %d
chan_rsp_clocked: delete t:$check n:*_clocked %i n:*.chan_rsp_clocked %d
cov_req_clocked: delete t:$check n:*_clocked %i n:*.cov_req_clocked %d
cov_rsp_clocked: delete t:$check n:*_clocked %i n:*.cov_rsp_clocked %d
weights_clocked: delete t:$check n:*_clocked %i n:*.weights_clocked %d
grid_data_clocked: delete t:$check n:*_clocked %i n:*.grid_data_clocked %d
ptrs_ref_clocked: delete t:$check n:*_clocked %i n:*.ptrs_ref_clocked %d
eq_llr_clocked: delete t:$check n:*_clocked %i n:*.eq_llr_clocked %d
eq_tdec_clocked: delete t:$check n:*_clocked %i n:*.eq_tdec_clocked %d
tdec_llr_clocked: delete t:$check n:*_clocked %i n:*.tdec_llr_clocked %d
llr_clocked: delete t:$check n:*_clocked %i n:*.llr_clocked %d

[files]
gate_cut.il ../../../build/formal_top/gate_cut.il
