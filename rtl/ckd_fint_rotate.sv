module ckd_fint_rotate
  import ckd_pkg::*;
(
    input  logic           clk_i,
    input  logic           lookup_i,
    input  logic    [11:0] phase_i,
    // hold the factor of pilot RE 0 and of RE 1
    input  logic    [ 1:0] capture_i,
    // RE 1 takes the table output itself on the cycle it is captured
    input  logic           direct_i,
    input  logic           rotate_i,
    input  cplx16_t        sample_i,
    output cplx16_t [ 1:0] restored_o
);

  localparam int unsigned PilotSlots = 2;
  localparam int unsigned FactorWidth = 17;
  localparam int unsigned ProductWidth = 34;
  localparam int unsigned SumWidth = 35;
  localparam int unsigned Shift = 15;
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1 << (Shift - 1));
  localparam logic signed [SumWidth-1:0] OutMax = SumWidth'(32767);
  localparam logic signed [SumWidth-1:0] OutMin = -SumWidth'(32768);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  function automatic logic signed [15:0] saturate(sum_t value);
    if (value > OutMax) begin
      return 16'sh7fff;
    end else if (value < OutMin) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  // rotation factors of the column, cos + j sin
  logic [15:0] cosine;
  logic [15:0] sine;
  cplx16_t [PilotSlots-1:0] factor_q;
  cplx16_t [PilotSlots-1:0] factor;

  ckd_sincos u_sincos (
      .clk_i  (clk_i),
      .en_i   (lookup_i),
      .phase_i({phase_i, 4'b0}),
      .cos_o  (cosine),
      .sin_o  (sine)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PilotSlots; p++) begin
      if (capture_i[p]) begin
        factor_q[p] <= '{q: sine, i: cosine};
      end
    end
  end

  assign factor[0] = factor_q[0];
  assign factor[1] = direct_i ? '{q: sine, i: cosine} : factor_q[1];

  // three real products each, t1 = c(x + y), t2 = x(s - c), t3 = y(c + s)
  // The 17-bit sums are formed in the multiply stage, which leaves time for
  // them, so neither the factor nor the sample needs a register stage of sums.
  logic signed [FactorWidth-1:0] sample_sum;

  assign sample_sum = FactorWidth'(sample_i.i) + FactorWidth'(sample_i.q);

  for (genvar p = 0; p < PilotSlots; p++) begin : g_slot
    logic signed [FactorWidth-1:0] factor_difference;
    logic signed [FactorWidth-1:0] factor_sum;
    product_t product_cosine_q;
    product_t product_real_q;
    product_t product_imag_q;
    sum_t re;
    sum_t im;
    cplx16_t restored_q;

    assign factor_difference = FactorWidth'(factor[p].q) - FactorWidth'(factor[p].i);
    assign factor_sum = FactorWidth'(factor[p].i) + FactorWidth'(factor[p].q);

    always_ff @(posedge clk_i) begin
      if (rotate_i) begin
        product_cosine_q <= product_t'(factor[p].i) * product_t'(sample_sum);
        product_real_q   <= product_t'(sample_i.i) * product_t'(factor_difference);
        product_imag_q   <= product_t'(sample_i.q) * product_t'(factor_sum);
      end
    end

    // re = t1 - t3, im = t1 + t2, rounded and saturated
    assign re = (sum_t'(product_cosine_q) - sum_t'(product_imag_q) + Half) >>> Shift;
    assign im = (sum_t'(product_cosine_q) + sum_t'(product_real_q) + Half) >>> Shift;

    always_ff @(posedge clk_i) begin
      if (rotate_i) begin
        restored_q.i <= saturate(re);
        restored_q.q <= saturate(im);
      end
    end

    assign restored_o[p] = restored_q;
  end

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown({lookup_i, capture_i, rotate_i}))
  else $error("ckd_fint_rotate: enable is unknown");
`endif

endmodule
