module ckd_wgt_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 32
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            valid_i,
    input  logic signed [       AWidth-1:0] a_i,
    input  logic signed [       BWidth-1:0] b_i,
    output logic signed [AWidth+BWidth-1:0] p_o
);

  localparam int unsigned LimbWidth = 16;
  localparam int unsigned ALimbs =
      (AWidth > LimbWidth + 1) ? (AWidth + LimbWidth - 2) / LimbWidth : 1;
  localparam int unsigned BLimbs =
      (BWidth > LimbWidth + 1) ? (BWidth + LimbWidth - 2) / LimbWidth : 1;
  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned PartialWidth = 2 * (LimbWidth + 1);
  localparam int unsigned RowWidth = PartialWidth + LimbWidth * (BLimbs - 1) + 1;
  localparam int unsigned Stages = 2;

  typedef logic signed [LimbWidth:0] limb_t;

  limb_t [ALimbs-1:0] a_limb;
  limb_t [BLimbs-1:0] b_limb;
  logic signed [PartialWidth-1:0] partial_q[ALimbs][BLimbs];
  logic signed [RowWidth-1:0] row_q[ALimbs];
  logic signed [ProductWidth-1:0] product_q;
  logic [Stages-1:0] valid_q;

  // limbs: unsigned 16-bit below, signed at the top, each fits a 17x17 multiplier
  always_comb begin
    logic signed [LimbWidth*ALimbs:0] a_wide;
    logic signed [LimbWidth*BLimbs:0] b_wide;
    a_wide = (LimbWidth * ALimbs + 1)'(a_i);
    b_wide = (LimbWidth * BLimbs + 1)'(b_i);
    for (int unsigned i = 0; i < ALimbs; i++) begin
      if (i == ALimbs - 1) begin
        a_limb[i] = limb_t'(a_wide >>> (LimbWidth * i));
      end else begin
        a_limb[i] = {1'b0, a_wide[LimbWidth*i+:LimbWidth]};
      end
    end
    for (int unsigned j = 0; j < BLimbs; j++) begin
      if (j == BLimbs - 1) begin
        b_limb[j] = limb_t'(b_wide >>> (LimbWidth * j));
      end else begin
        b_limb[j] = {1'b0, b_wide[LimbWidth*j+:LimbWidth]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // partial products
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned i = 0; i < ALimbs; i++) begin
        for (int unsigned j = 0; j < BLimbs; j++) begin
          partial_q[i][j] <= a_limb[i] * b_limb[j];
        end
      end
    end
  end

  // row sums
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int unsigned i = 0; i < ALimbs; i++) begin
        logic signed [RowWidth-1:0] sum;
        sum = '0;
        for (int unsigned j = 0; j < BLimbs; j++) begin
          sum = sum + (RowWidth'(partial_q[i][j]) <<< (LimbWidth * j));
        end
        row_q[i] <= sum;
      end
    end
  end

  // product
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      logic signed [ProductWidth+LimbWidth-1:0] sum;
      sum = '0;
      for (int unsigned i = 0; i < ALimbs; i++) begin
        sum = sum + ((ProductWidth + LimbWidth)'(row_q[i]) <<< (LimbWidth * i));
      end
      product_q <= ProductWidth'(sum);
    end
  end

  assign p_o = product_q;

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("ckd_wgt_mul: valid is unknown");
`endif

endmodule
