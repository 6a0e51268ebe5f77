// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_llr
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic eq_valid_i,
    output logic eq_ready_o,
    input eq_t eq_i,
    input logic tdec_valid_i,
    output logic tdec_ready_o,
    input eq_t tdec_i,
    output logic llr_valid_o,
    input logic llr_ready_i,
    output llr_t llr_o,
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,
    output logic idle_o
);

  assign eq_ready_o = 1'b1;
  assign tdec_ready_o = 1'b1;
  assign llr_valid_o = 1'b0;
  assign llr_o = '0;
  assign report_valid_o = 1'b0;
  assign report_o = '0;
  assign idle_o = 1'b1;

endmodule
