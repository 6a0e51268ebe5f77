module ckd_wgt_ctrl #(
    parameter int unsigned Steps = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic                       load_o,
    output logic                       run_o,
    output logic [$clog2(Steps+1)-1:0] step_o,
    output logic                       busy_o
);

  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));

  logic full_q;
  logic done_q;
  logic [StepWidth-1:0] step_q;

  assign in_ready_o = !full_q;
  assign load_o = in_valid_i && !full_q;
  assign run_o = full_q && !done_q;
  assign out_valid_o = full_q && done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (flush_i) begin
      full_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (load_o) begin
      full_q <= 1'b1;
      done_q <= 1'b0;
      step_q <= '0;
    end else if (run_o) begin
      step_q <= step_q + 1'b1;
      done_q <= (step_q == StepWidth'(Steps - 1));
    end else if (out_valid_o && out_ready_i) begin
      full_q <= 1'b0;
      done_q <= 1'b0;
    end
  end

  assign step_o = step_q;
  assign busy_o = full_q;

`ifndef SYNTHESIS
  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o)
  else $error("ckd_wgt_ctrl: result dropped before it was taken");

  step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_o |-> step_q < StepWidth'(Steps))
  else $error("ckd_wgt_ctrl: step past the schedule");
`endif

endmodule
