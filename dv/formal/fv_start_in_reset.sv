// the unit proofs start every trace in reset
module fv_start_in_reset (
    input logic clk_i,
    input logic rst_ni
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q) begin
      start_in_reset : assume (!rst_ni);
    end
  end

endmodule
