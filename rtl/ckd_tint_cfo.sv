module ckd_tint_cfo
  import ckd_pkg::*;
#(
    parameter int unsigned NumLayers = MaxLayers,
    parameter int unsigned CorrWidth = 38
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      valid_i,
    // per layer {im, re}
    input  logic     [NumLayers-1:0][2*CorrWidth-1:0] corr_i,
    input  logic     [NumLayers-1:0]                  layer_en_i,
    input  logic     [         15:0]                  scale_i,
    output logic                                      valid_o,
    output phase16_t [NumLayers-1:0]                  cfo_o
);

  localparam int unsigned CordicWidth = 16;
  localparam int unsigned CordicLatency = 8;
  localparam int unsigned KeptBits = 15;
  localparam int unsigned ZeroCountWidth = $clog2(CorrWidth + 1);
  localparam int unsigned ScaledWidth = 16 + 17;
  localparam int unsigned ScaleShift = 16;
  localparam logic signed [ScaledWidth-1:0] PhaseMax = ScaledWidth'(32767);
  localparam logic signed [ScaledWidth-1:0] PhaseMin = -ScaledWidth'(32768);
  localparam logic signed [ScaledWidth-1:0] PhaseHalf = ScaledWidth'(32768);

  typedef struct packed {
    logic signed [CorrWidth-1:0] im;
    logic signed [CorrWidth-1:0] re;
  } corr_t;

  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // magnitude
  logic reduce_valid_q;
  logic [NumLayers-1:0][CorrWidth-1:0] magnitude_q;
  corr_t [NumLayers-1:0] corr_q;

  corr_t [NumLayers-1:0] corr_in;
  logic [NumLayers-1:0][CorrWidth-1:0] abs_re;
  logic [NumLayers-1:0][CorrWidth-1:0] abs_im;
  logic [NumLayers-1:0][CorrWidth-1:0] magnitude;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      corr_in[l] = corr_i[l];
      abs_re[l] = corr_in[l].re[CorrWidth-1] ? unsigned'(-corr_in[l].re) : unsigned'(corr_in[l].re);
      abs_im[l] = corr_in[l].im[CorrWidth-1] ? unsigned'(-corr_in[l].im) : unsigned'(corr_in[l].im);
      magnitude[l] = abs_re[l] | abs_im[l];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      magnitude_q <= magnitude;
      corr_q      <= corr_in;
    end
  end

  // keep 15 magnitude bits
  logic cordic_in_valid_q;
  logic [NumLayers-1:0][CordicWidth-1:0] cordic_x_q;
  logic [NumLayers-1:0][CordicWidth-1:0] cordic_y_q;
  logic [NumLayers-1:0] zero_q;

  for (genvar l = 0; l < NumLayers; l++) begin : g_reduce
    logic [ZeroCountWidth-1:0] leading;
    logic is_zero;
    logic [ZeroCountWidth-1:0] length;
    logic [ZeroCountWidth-1:0] shift;

    ckd_lzc #(
        .Width(CorrWidth)
    ) u_lzc (
        .value_i(magnitude_q[l]),
        .count_o(leading),
        .zero_o (is_zero)
    );

    assign length = ZeroCountWidth'(CorrWidth) - leading;
    assign shift  = (length > ZeroCountWidth'(KeptBits)) ? length - ZeroCountWidth'(KeptBits) : '0;

    always_ff @(posedge clk_i) begin
      if (reduce_valid_q) begin
        cordic_x_q[l] <= CordicWidth'(corr_q[l].re >>> shift);
        cordic_y_q[l] <= CordicWidth'(corr_q[l].im >>> shift);
        zero_q[l]     <= is_zero;
      end
    end
  end

  // angle
  logic [NumLayers-1:0][15:0] angle;
  logic [CordicLatency-1:0] angle_valid_q;
  logic [CordicLatency-1:0][NumLayers-1:0] angle_zero_q;

  for (genvar l = 0; l < NumLayers; l++) begin : g_cordic
    // only the angle is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic cordic_valid;
    logic [CordicWidth+1:0] cordic_x;
    logic [CordicWidth+1:0] cordic_y;
    /* verilator lint_on UNUSEDSIGNAL */

    ckd_cordic #(
        .Width (CordicWidth),
        .Rotate(1'b0)
    ) u_cordic (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .valid_i(cordic_in_valid_q && layer_en_i[l]),
        .x_i    (cordic_x_q[l]),
        .y_i    (cordic_y_q[l]),
        .z_i    ('0),
        .valid_o(cordic_valid),
        .x_o    (cordic_x),
        .y_o    (cordic_y),
        .z_o    (angle[l])
    );
  end

  // a zero correlation or a disabled layer gives no rotation
  always_ff @(posedge clk_i) begin
    if (cordic_in_valid_q) begin
      angle_zero_q[0] <= zero_q | ~layer_en_i;
    end
    for (int unsigned i = 1; i < CordicLatency; i++) begin
      if (angle_valid_q[i-1]) begin
        angle_zero_q[i] <= angle_zero_q[i-1];
      end
    end
  end

  // phase per half-symbol
  logic scale_valid_q;
  logic [NumLayers-1:0] scale_zero_q;
  scaled_t [NumLayers-1:0] scaled_q;
  logic cfo_valid_q;
  phase16_t [NumLayers-1:0] cfo_q;

  always_ff @(posedge clk_i) begin
    if (angle_valid_q[CordicLatency-1]) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        if (!angle_zero_q[CordicLatency-1][l]) begin
          scaled_q[l] <= ScaledWidth'($signed(angle[l])) * ScaledWidth'($signed({1'b0, scale_i}));
        end
      end
      scale_zero_q <= angle_zero_q[CordicLatency-1];
    end
  end

  scaled_t  [NumLayers-1:0] rounded;
  phase16_t [NumLayers-1:0] cfo_next;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      rounded[l] = ($signed(scaled_q[l]) + PhaseHalf) >>> ScaleShift;
      if (scale_zero_q[l]) begin
        cfo_next[l] = '0;
      end else if ($signed(rounded[l]) > PhaseMax) begin
        cfo_next[l] = 16'sh7fff;
      end else if ($signed(rounded[l]) < PhaseMin) begin
        cfo_next[l] = 16'sh8000;
      end else begin
        cfo_next[l] = phase16_t'(rounded[l]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      cfo_q <= cfo_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reduce_valid_q    <= 1'b0;
      cordic_in_valid_q <= 1'b0;
      angle_valid_q     <= '0;
      scale_valid_q     <= 1'b0;
      cfo_valid_q       <= 1'b0;
    end else if (flush_i) begin
      reduce_valid_q    <= 1'b0;
      cordic_in_valid_q <= 1'b0;
      angle_valid_q     <= '0;
      scale_valid_q     <= 1'b0;
      cfo_valid_q       <= 1'b0;
    end else begin
      reduce_valid_q    <= valid_i;
      cordic_in_valid_q <= reduce_valid_q;
      angle_valid_q     <= {angle_valid_q[CordicLatency-2:0], cordic_in_valid_q};
      scale_valid_q     <= angle_valid_q[CordicLatency-1];
      cfo_valid_q       <= scale_valid_q;
    end
  end

  assign valid_o = cfo_valid_q;
  assign cfo_o   = cfo_q;

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLayers; l++) begin : g_check
    disabled_layer_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !layer_en_i[l] |-> cfo_o[l] == '0)
    else $error("ckd_tint_cfo: disabled layer %0d has a CFO", l);

    magnitude_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reduce_valid_q |-> !magnitude_q[l][CorrWidth-1])
    else $error("ckd_tint_cfo: correlation of layer %0d too wide", l);
  end
`endif

endmodule
