// one lemma or input rule of a unit proof: asserted where it is proven, assumed where it is used
module fv_claim #(
    parameter bit Assume = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic holds_i
);

  if (Assume) begin : g_assume
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        holds : assume (holds_i);
      end
    end
  end else begin : g_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        holds : assert (holds_i);
      end
    end
  end

endmodule
