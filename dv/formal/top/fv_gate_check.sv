// bound into ckd_top: every inter-unit stream is valid only while its consumer is clocked
module fv_gate_check
  import ckd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumUnits-1:0] clk_en_i,
    input logic                gather_valid_i,
    input logic                desc_req_valid_i,
    input logic                record_valid_i,
    input logic                pilot_cmd_valid_i,
    input logic                seq_fill_valid_i,
    input logic                grid_est_valid_i,
    input logic                pilot_valid_i,
    input logic                slope_valid_i,
    input logic                ls_valid_i,
    input logic                resid_valid_i,
    input logic                resid_est_valid_i,
    input logic                chan_valid_i,
    input logic                chan_req_valid_i,
    input logic                chan_rsp_valid_i,
    input logic                cov_req_valid_i,
    input logic                cov_rsp_valid_i,
    input logic                weights_valid_i,
    input logic                grid_data_valid_i,
    input logic                ptrs_ref_valid_i,
    input logic                eq_llr_valid_i,
    input logic                eq_tdec_valid_i,
    input logic                tdec_llr_valid_i,
    input logic                llr_valid_i
);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      gather_clocked : assert (!gather_valid_i || clk_en_i[UnitDma]);
      desc_req_clocked : assert (!desc_req_valid_i || clk_en_i[UnitDma]);
      record_clocked : assert (!record_valid_i || clk_en_i[UnitDma]);
      pilot_cmd_clocked : assert (!pilot_cmd_valid_i || clk_en_i[UnitDmrs]);
      seq_fill_clocked : assert (!seq_fill_valid_i || clk_en_i[UnitDmrs]);
      grid_est_clocked : assert (!grid_est_valid_i || clk_en_i[UnitLs]);
      pilot_clocked : assert (!pilot_valid_i || clk_en_i[UnitLs]);
      slope_clocked : assert (!slope_valid_i || clk_en_i[UnitLs]);
      ls_clocked : assert (!ls_valid_i || clk_en_i[UnitFint]);
      resid_clocked : assert (!resid_valid_i || clk_en_i[UnitFint]);
      resid_est_clocked : assert (!resid_est_valid_i || clk_en_i[UnitCov]);
      chan_clocked : assert (!chan_valid_i || clk_en_i[UnitTint]);
      chan_req_clocked : assert (!chan_req_valid_i || clk_en_i[UnitTint]);
      chan_rsp_clocked : assert (!chan_rsp_valid_i || clk_en_i[UnitWgt]);
      cov_req_clocked : assert (!cov_req_valid_i || clk_en_i[UnitCov]);
      cov_rsp_clocked : assert (!cov_rsp_valid_i || clk_en_i[UnitWgt]);
      weights_clocked : assert (!weights_valid_i || clk_en_i[UnitEq]);
      grid_data_clocked : assert (!grid_data_valid_i || clk_en_i[UnitEq]);
      ptrs_ref_clocked : assert (!ptrs_ref_valid_i || clk_en_i[UnitEq]);
      eq_llr_clocked : assert (!eq_llr_valid_i || clk_en_i[UnitLlr]);
      eq_tdec_clocked : assert (!eq_tdec_valid_i || clk_en_i[UnitTdec]);
      tdec_llr_clocked : assert (!tdec_llr_valid_i || clk_en_i[UnitLlr]);
      llr_clocked : assert (!llr_valid_i || clk_en_i[UnitDma]);
    end
  end

endmodule
