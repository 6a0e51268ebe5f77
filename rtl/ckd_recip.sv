module ckd_recip (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic        flush_i,
    input  logic        valid_i,
    input  logic [15:0] x_i,
    output logic        valid_o,
    output logic [16:0] y_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned Seeds = 64;
  localparam int unsigned SeedIndexWidth = 6;
  localparam int unsigned ProductWidth = 32;
  localparam int unsigned CorrectionWidth = 17;
  localparam int unsigned ScaledWidth = 16 + CorrectionWidth;

  typedef logic [Seeds-1:0][15:0] seed_table_t;

  // round(2^16 / (1 + (s + 0.5) / 64)) = round(2^23 / (129 + 2 s))
  function automatic seed_table_t build_seeds();
    seed_table_t seeds;
    for (int unsigned s = 0; s < Seeds; s++) begin
      seeds[s] = 16'(((64'd1 << 24) + 64'(129 + 2 * s)) / 64'(2 * (129 + 2 * s)));
    end
    return seeds;
  endfunction

  localparam seed_table_t SeedTable = build_seeds();

  logic [Stages-1:0] valid_q;
  logic [15:0] x_q;
  logic [15:0] seed_q[3];
  logic [3:0] unity_q;
  logic [ProductWidth-1:0] product_q;
  // the low half only feeds the borrow and rounding carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth+1:0] error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CorrectionWidth-1:0] correction_q;
  logic [ScaledWidth-1:0] scaled_q;
  logic [ScaledWidth-1:0] rounded;
  logic [16:0] y_q;

  // the flush clears the valid bits only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // seed lookup
  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      x_q <= x_i;
      seed_q[0] <= SeedTable[x_i[14-:SeedIndexWidth]];
      unity_q[0] <= (x_i[14:0] == '0);
    end
  end

  // x times seed
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[0]) begin
      product_q  <= x_q * seed_q[0];
      seed_q[1]  <= seed_q[0];
      unity_q[1] <= unity_q[0];
    end
  end

  // correction 2 - x r0, round to 16 fraction bits
  assign error = (34'd1 << 32) - 34'(product_q) + (34'd1 << 15);

  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[1]) begin
      correction_q <= error[16+:CorrectionWidth];
      seed_q[2] <= seed_q[1];
      unity_q[2] <= unity_q[1];
    end
  end

  // seed times correction
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[2]) begin
      scaled_q   <= {1'b0, seed_q[2]} * correction_q;
      unity_q[3] <= unity_q[2];
    end
  end

  // round and saturate
  // A normalised input gives at most 16'hfffc, so the clamp never acts. It is
  // kept because the operator is defined with it.
  assign rounded = (scaled_q + ScaledWidth'(15'h4000)) >> 15;

  // An input of exactly 1.0 bypasses the Newton step, which falls short of
  // 2^16 by four LSB there, so that the mean of a power-of-two count is exact.
  always_ff @(posedge clk_i) begin
    if (en_i && valid_q[3]) begin
      if (unity_q[3]) begin
        y_q <= 17'h1_0000;
      end else begin
        y_q <= {1'b0, (rounded > ScaledWidth'(16'hffff)) ? 16'hffff : rounded[15:0]};
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign y_o = y_q;

`ifndef SYNTHESIS
  input_normalised :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && valid_i |-> x_i[15])
  else $error("ckd_recip: input %h is not normalised", x_i);

  correction_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && valid_q[1] |-> (error[ProductWidth+1:16] < (18'd1 << 16)))
  else $error("ckd_recip: correction overflow");

  control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({en_i, flush_i, valid_i}))
  else $error("ckd_recip: enable, flush or valid is unknown");

  // operands owed a result since the last flush
  localparam int unsigned OwedWidth = $clog2(Stages + 1);

  logic [OwedWidth-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush_i) begin
      owed_q <= '0;
    end else if (en_i) begin
      owed_q <= owed_q + OwedWidth'(valid_i) - OwedWidth'(valid_o);
    end
  end

  result_after_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> owed_q != '0)
  else $error("ckd_recip: result with no operand since the last flush");
`endif

endmodule
