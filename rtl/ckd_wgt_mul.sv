module ckd_wgt_mul #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 32,
    parameter int unsigned Stages = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            valid_i,
    input  logic signed [       AWidth-1:0] a_i,
    input  logic signed [       BWidth-1:0] b_i,
    output logic signed [AWidth+BWidth-1:0] p_o
);

  localparam int unsigned MaxLimbWidth = 16;
  localparam int unsigned ALimbs =
      (AWidth > MaxLimbWidth + 1) ? (AWidth + MaxLimbWidth - 2) / MaxLimbWidth : 1;
  localparam int unsigned BLimbs =
      (BWidth > MaxLimbWidth + 1) ? (BWidth + MaxLimbWidth - 2) / MaxLimbWidth : 1;
  localparam int unsigned ALimbWidth = (AWidth - 1 + ALimbs - 1) / ALimbs;
  localparam int unsigned BLimbWidth = (BWidth - 1 + BLimbs - 1) / BLimbs;
  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned PartialWidth = ALimbWidth + BLimbWidth + 2;
  localparam int unsigned RowWidth = PartialWidth + BLimbWidth * (BLimbs - 1) + 1;
  localparam int unsigned SumWidth = RowWidth + ALimbWidth * (ALimbs - 1) + 1;
  localparam int unsigned SumStages = Stages - 1;

  typedef logic signed [ALimbWidth:0] a_limb_t;
  typedef logic signed [BLimbWidth:0] b_limb_t;

  a_limb_t [ALimbs-1:0] a_limb;
  b_limb_t [BLimbs-1:0] b_limb;
  logic signed [PartialWidth-1:0] partial_q[ALimbs][BLimbs];
  logic signed [RowWidth-1:0] row[ALimbs];
  logic signed [RowWidth-1:0] row_q[ALimbs];
  logic signed [ProductWidth-1:0] product_q;
  logic [SumStages-1:0] valid_q;

  // limbs of equal width, unsigned below and signed at the top, each at most 17 bits
  always_comb begin
    for (int unsigned i = 0; i < ALimbs; i++) begin
      if (i == ALimbs - 1) begin
        a_limb[i] = a_limb_t'(a_i >>> (ALimbWidth * i));
      end else begin
        a_limb[i] = {1'b0, a_i[ALimbWidth*i+:ALimbWidth]};
      end
    end
    for (int unsigned j = 0; j < BLimbs; j++) begin
      if (j == BLimbs - 1) begin
        b_limb[j] = b_limb_t'(b_i >>> (BLimbWidth * j));
      end else begin
        b_limb[j] = {1'b0, b_i[BLimbWidth*j+:BLimbWidth]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= SumStages'({valid_q, valid_i});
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

  // row sums, registered only in the three-stage form
  always_comb begin
    for (int unsigned i = 0; i < ALimbs; i++) begin
      row[i] = '0;
      for (int unsigned j = 0; j < BLimbs; j++) begin
        row[i] = row[i] + (RowWidth'(partial_q[i][j]) <<< (BLimbWidth * j));
      end
    end
  end

  if (Stages == 3) begin : g_rows
    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        row_q <= row;
      end
    end
  end else begin : g_no_rows
    assign row_q = row;
  end

  // product
  always_ff @(posedge clk_i) begin
    if (valid_q[SumStages-1]) begin
      logic signed [SumWidth-1:0] sum;
      sum = '0;
      for (int unsigned i = 0; i < ALimbs; i++) begin
        sum = sum + (SumWidth'(row_q[i]) <<< (ALimbWidth * i));
      end
      product_q <= ProductWidth'(sum);
    end
  end

  assign p_o = product_q;

`ifndef SYNTHESIS
  if (Stages != 2 && Stages != 3) begin : g_stages_check
    $error("ckd_wgt_mul: two or three stages");
  end

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("ckd_wgt_mul: valid is unknown");
`endif

endmodule
