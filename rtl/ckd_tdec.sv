// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_tdec
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    input  job_t job_i,
    input  logic eq_valid_i,
    output logic eq_ready_o,
    input  eq_t  eq_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output eq_t  out_o,
    output logic idle_o
);

  assign eq_ready_o = 1'b1;
  assign out_valid_o = 1'b0;
  assign out_o = '0;
  assign idle_o = 1'b1;

endmodule
