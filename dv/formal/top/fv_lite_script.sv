// AXI4-Lite writes for the top-level proofs: a fixed setup script, then, when FreeWrites is
// set, any number of writes of free data to the registers in FreeAddr at free times
module fv_lite_script
  import ckd_pkg::*;
#(
    parameter int unsigned Steps = 5,
    parameter logic [Steps-1:0][11:0] Addr = '0,
    parameter logic [Steps-1:0][31:0] Data = '0,
    parameter bit FreeWrites = 1'b0,
    parameter int unsigned FreeCount = 4,
    parameter logic [FreeCount-1:0][11:0] FreeAddr = '0
) (
    input logic clk_i,
    input logic rst_ni,

    output lite_req_t lite_req_o,
    input  lite_rsp_t lite_rsp_i,

    input logic                         free_valid_i,
    input logic [$clog2(FreeCount)-1:0] free_select_i,
    input logic [                 31:0] free_data_i,

    output logic doorbell_o,
    output logic script_done_o
);

  localparam int unsigned StepWidth = $clog2(Steps + 1);

  logic [StepWidth-1:0] step_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic b_pending_q;
  logic [11:0] addr_q;
  logic [31:0] data_q;
  logic issue;
  logic [11:0] issue_addr;
  logic [31:0] issue_data;
  logic script_done;

  assign script_done = step_q == StepWidth'(Steps);
  assign issue = !aw_pending_q && !w_pending_q && !b_pending_q &&
      (!script_done || (FreeWrites && free_valid_i && (free_select_i < FreeCount)));
  assign issue_addr = script_done ? FreeAddr[free_select_i] : Addr[step_q];
  assign issue_data = script_done ? free_data_i : Data[step_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
      b_pending_q  <= 1'b0;
      addr_q       <= '0;
      data_q       <= '0;
    end else begin
      if (issue) begin
        aw_pending_q <= 1'b1;
        w_pending_q  <= 1'b1;
        b_pending_q  <= 1'b1;
        addr_q       <= issue_addr;
        data_q       <= issue_data;
      end
      if (aw_pending_q && lite_rsp_i.aw_ready) begin
        aw_pending_q <= 1'b0;
      end
      if (w_pending_q && lite_rsp_i.w_ready) begin
        w_pending_q <= 1'b0;
      end
      if (b_pending_q && !aw_pending_q && !w_pending_q && lite_rsp_i.b_valid) begin
        b_pending_q <= 1'b0;
        if (!script_done) begin
          step_q <= step_q + 1'b1;
        end
      end
    end
  end

  assign doorbell_o = b_pending_q && !aw_pending_q && !w_pending_q && lite_rsp_i.b_valid &&
      (step_q == StepWidth'(Steps - 1));
  assign script_done_o = script_done;

  always_comb begin
    lite_req_o = '0;
    lite_req_o.aw_valid = aw_pending_q;
    lite_req_o.aw.addr = LiteAddrWidth'(addr_q);
    lite_req_o.w_valid = w_pending_q;
    lite_req_o.w.data = data_q;
    lite_req_o.w.strb = '1;
    lite_req_o.b_ready = b_pending_q && !aw_pending_q && !w_pending_q;
  end

endmodule
