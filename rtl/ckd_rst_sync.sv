module ckd_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  if (Stages < 2) begin : g_stages_check
    $error("ckd_rst_sync needs at least two stages");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  assert_follows_input :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("ckd_rst_sync: output released while the input is asserted");

  release_after_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rst_no |-> ##[1:Stages] rst_no)
  else $error("ckd_rst_sync: release took more than %0d cycles", Stages);
`endif

endmodule
