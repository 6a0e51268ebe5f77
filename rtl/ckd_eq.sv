// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_eq
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic grid_valid_i,
    output logic grid_ready_o,
    input grid_t grid_i,
    input logic weights_valid_i,
    output logic weights_ready_o,
    input weights_t weights_i,
    output logic llr_valid_o,
    input logic llr_ready_i,
    output eq_t llr_o,
    output logic tdec_valid_o,
    input logic tdec_ready_i,
    output eq_t tdec_o,
    output logic [1:0] bank_busy_o,
    output logic idle_o
);

  assign grid_ready_o = 1'b1;
  assign weights_ready_o = 1'b1;
  assign llr_valid_o = 1'b0;
  assign llr_o = '0;
  assign tdec_valid_o = 1'b0;
  assign tdec_o = '0;
  assign bank_busy_o = '0;
  assign idle_o = 1'b1;

endmodule
