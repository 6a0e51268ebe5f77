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

  // angle, one layer per cycle through a shared cordic
  // A new correlation arrives at most once per NumLayers cycles, so the reduced
  // values of every layer stay put until the last layer has been read.
  localparam int unsigned LayerWidth = (NumLayers > 1) ? $clog2(NumLayers) : 1;
  localparam logic [LayerWidth-1:0] LastLayer = LayerWidth'(NumLayers - 1);

  typedef struct packed {
    logic valid;
    logic zero;
    logic last;
    logic [LayerWidth-1:0] layer;
  } slot_t;

  logic serial_q;
  logic [LayerWidth-1:0] serial_layer_q;
  logic serial_start;
  logic [LayerWidth-1:0] serial_layer;
  slot_t serial_slot;
  logic [15:0] angle;
  slot_t [CordicLatency-1:0] slot_q;
  // only the angle is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic cordic_valid;
  logic [CordicWidth+1:0] cordic_x;
  logic [CordicWidth+1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign serial_start = cordic_in_valid_q;
  assign serial_layer = serial_start ? '0 : serial_layer_q;

  // a zero correlation or a disabled layer gives no rotation
  always_comb begin
    serial_slot.valid = serial_start || serial_q;
    serial_slot.layer = serial_layer;
    serial_slot.zero  = zero_q[serial_layer] || !layer_en_i[serial_layer];
    serial_slot.last  = (serial_layer == LastLayer);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ckd_cordic #(
      .Width (CordicWidth),
      .Rotate(1'b0)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .flush_i(flush_i),
      .valid_i(serial_slot.valid && !serial_slot.zero),
      .x_i    (cordic_x_q[serial_layer]),
      .y_i    (cordic_y_q[serial_layer]),
      .z_i    ('0),
      .valid_o(cordic_valid),
      .x_o    (cordic_x),
      .y_o    (cordic_y),
      .z_o    (angle),
      .busy_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // phase per half-symbol
  slot_t scale_slot_q;
  scaled_t scaled_q;
  logic cfo_valid_q;
  phase16_t [NumLayers-1:0] cfo_q;

  always_ff @(posedge clk_i) begin
    if (slot_q[CordicLatency-1].valid) begin
      if (!slot_q[CordicLatency-1].zero) begin
        scaled_q <= ScaledWidth'($signed(angle)) * ScaledWidth'($signed({1'b0, scale_i}));
      end
    end
  end

  scaled_t  rounded;
  phase16_t cfo_next;

  always_comb begin
    rounded = ($signed(scaled_q) + PhaseHalf) >>> ScaleShift;
    if (scale_slot_q.zero) begin
      cfo_next = '0;
    end else if ($signed(rounded) > PhaseMax) begin
      cfo_next = 16'sh7fff;
    end else if ($signed(rounded) < PhaseMin) begin
      cfo_next = 16'sh8000;
    end else begin
      cfo_next = phase16_t'(rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_slot_q.valid) begin
      cfo_q[scale_slot_q.layer] <= cfo_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reduce_valid_q    <= 1'b0;
      cordic_in_valid_q <= 1'b0;
      serial_q          <= 1'b0;
      serial_layer_q    <= '0;
      slot_q            <= '0;
      scale_slot_q      <= '0;
      cfo_valid_q       <= 1'b0;
    end else if (flush_i) begin
      reduce_valid_q    <= 1'b0;
      cordic_in_valid_q <= 1'b0;
      serial_q          <= 1'b0;
      serial_layer_q    <= '0;
      slot_q            <= '0;
      scale_slot_q      <= '0;
      cfo_valid_q       <= 1'b0;
    end else begin
      reduce_valid_q    <= valid_i;
      cordic_in_valid_q <= reduce_valid_q;
      if (serial_slot.valid) begin
        serial_q       <= !serial_slot.last;
        serial_layer_q <= serial_layer + 1'b1;
      end
      slot_q       <= {slot_q[CordicLatency-2:0], serial_slot};
      scale_slot_q <= slot_q[CordicLatency-1];
      cfo_valid_q  <= scale_slot_q.valid && scale_slot_q.last;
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

  // cordic operands of this job, at the stage they have reached
  logic cordic_start;
  logic [CordicLatency-1:0] cordic_flight_q;

  assign cordic_start = serial_slot.valid && !serial_slot.zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_flight_q <= '0;
    end else if (flush_i) begin
      cordic_flight_q <= '0;
    end else begin
      cordic_flight_q <= {cordic_flight_q[CordicLatency-2:0], cordic_start};
    end
  end

  cordic_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cordic_valid == cordic_flight_q[CordicLatency-1])
  else $error("ckd_tint_cfo: cordic result of an operand from before the last flush, or lost");

  cordic_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cordic_valid |-> slot_q[CordicLatency-1].valid && !slot_q[CordicLatency-1].zero)
  else $error("ckd_tint_cfo: cordic output out of step with its layer");

  input_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_in_valid_q |-> !serial_q)
  else $error("ckd_tint_cfo: correlation arrived while the layers of the last one were read");
`endif

endmodule
