module ckd_fint_slope
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           type2_i,
    input  logic   [  MaxLayers-1:0]       layer_en_i,
    input  logic   [MaxAntennas-1:0]       antenna_en_i,
    input  logic                           issue_i,
    input  logic                           end_i,
    input  logic   [            1:0]       antenna_i,
    // products of the later and the earlier pilot, made by the filter multipliers
    input  logic   [  MaxLayers-1:0][31:0] real_real_i,
    input  logic   [  MaxLayers-1:0][31:0] imag_imag_i,
    input  logic   [  MaxLayers-1:0][31:0] imag_real_i,
    input  logic   [  MaxLayers-1:0][31:0] real_imag_i,
    output logic                           slope_valid_o,
    input  logic                           slope_ready_i,
    output slope_t                         slope_o,
    output logic                           idle_o
);

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned TermWidth = 33;
  localparam int unsigned AccWidth = 48;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned KeepBits = 15;
  localparam int unsigned CountWidth = $clog2(AccWidth + 1);
  localparam int unsigned ScaleWidth = 15;
  localparam int unsigned ProductWidth = AngleWidth + ScaleWidth + 1;
  localparam int unsigned SlopeShift = 8;
  localparam int unsigned SlopeWidth = 24;
  localparam int unsigned LayerWidth = 2;
  // 2^16 over the pilot spacing
  localparam logic [ScaleWidth-1:0] ScaleType1 = 15'd16384;
  localparam logic [ScaleWidth-1:0] ScaleType2 = 15'd10923;
  localparam logic [LayerWidth-1:0] LastLayer = LayerWidth'(NumLayers - 1);
  localparam logic signed [ProductWidth-1:0] SlopeHalf = 128;

  typedef logic signed [AccWidth-1:0] acc_t;

  // correlation terms
  logic [NumLayers-1:0][2*TermWidth-1:0] term;
  logic term_valid_q;
  logic sum_valid_q;
  logic end_term_q;
  logic end_sum_q;
  logic [1:0] antenna_term_q;
  logic [1:0] antenna_sum_q;
  acc_t [NumLayers-1:0] acc_re_q;
  acc_t [NumLayers-1:0] acc_im_q;
  acc_t [NumLayers-1:0] add_re;
  acc_t [NumLayers-1:0] add_im;

  for (genvar l = 0; l < NumLayers; l++) begin : g_term
    logic signed [TermWidth-1:0] term_re_q;
    logic signed [TermWidth-1:0] term_im_q;

    // conjugate product, later times conj(earlier)
    always_ff @(posedge clk_i) begin
      if (layer_en_i[l] && term_valid_q) begin
        term_re_q <= TermWidth'($signed(real_real_i[l])) + TermWidth'($signed(imag_imag_i[l]));
        term_im_q <= TermWidth'($signed(imag_real_i[l])) - TermWidth'($signed(real_imag_i[l]));
      end
    end

    assign term[l] = {term_im_q, term_re_q};

    // disabled lanes add zero
    always_comb begin
      add_re[l] = '0;
      add_im[l] = '0;
      if (layer_en_i[l] && antenna_en_i[antenna_sum_q]) begin
        add_re[l] = AccWidth'($signed(term[l][TermWidth-1:0]));
        add_im[l] = AccWidth'($signed(term[l][2*TermWidth-1:TermWidth]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      end_term_q   <= 1'b0;
      end_sum_q    <= 1'b0;
    end else if (flush_i) begin
      term_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
      end_term_q   <= 1'b0;
      end_sum_q    <= 1'b0;
    end else begin
      term_valid_q <= issue_i;
      sum_valid_q  <= term_valid_q;
      end_term_q   <= issue_i && end_i;
      end_sum_q    <= term_valid_q && end_term_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      antenna_term_q <= antenna_i;
    end
    if (term_valid_q) begin
      antenna_sum_q <= antenna_term_q;
    end
  end

  // accumulate over antennas, pilots and positions
  logic start;
  logic [LayerWidth-1:0] read_layer_q;
  logic reading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (flush_i) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (sum_valid_q) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        acc_re_q[l] <= acc_re_q[l] + add_re[l];
        acc_im_q[l] <= acc_im_q[l] + add_im[l];
      end
    end else if (reading_q) begin
      acc_re_q[read_layer_q] <= '0;
      acc_im_q[read_layer_q] <= '0;
    end
  end

  // one layer at a time through the normaliser and the cordic, the next one
  // read when the angle of the last one is known
  logic angle_valid;

  assign start = end_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q    <= 1'b0;
      read_layer_q <= '0;
    end else if (flush_i) begin
      reading_q    <= 1'b0;
      read_layer_q <= '0;
    end else if (start) begin
      reading_q    <= 1'b1;
      read_layer_q <= '0;
    end else if (reading_q) begin
      reading_q <= 1'b0;
    end else if (angle_valid && (read_layer_q != LastLayer)) begin
      reading_q    <= 1'b1;
      read_layer_q <= read_layer_q + 1'b1;
    end
  end

  // magnitude
  acc_t read_re;
  acc_t read_im;
  acc_t abs_re;
  acc_t abs_im;
  logic [AccWidth-1:0] magnitude;
  logic norm1_valid_q;
  acc_t norm1_re_q;
  acc_t norm1_im_q;
  logic [AccWidth-1:0] norm1_magnitude_q;
  logic [LayerWidth-1:0] norm1_layer_q;
  logic [NumLayers-1:0] zero_q;

  assign read_re = acc_re_q[read_layer_q];
  assign read_im = acc_im_q[read_layer_q];
  assign abs_re = read_re[AccWidth-1] ? -read_re : read_re;
  assign abs_im = read_im[AccWidth-1] ? -read_im : read_im;
  assign magnitude = unsigned'(abs_re) | unsigned'(abs_im);

  always_ff @(posedge clk_i) begin
    if (reading_q) begin
      norm1_re_q <= read_re;
      norm1_im_q <= read_im;
      norm1_magnitude_q <= magnitude;
      norm1_layer_q <= read_layer_q;
    end
  end

  // shift down to 16 bits
  logic [CountWidth-1:0] leading_zeros;
  logic magnitude_zero;
  logic [CountWidth-1:0] bit_length;
  logic norm2_valid_q;
  logic [CountWidth-1:0] shift_q;
  acc_t norm2_re_q;
  acc_t norm2_im_q;
  logic [AngleWidth-1:0] shifted_re;
  logic [AngleWidth-1:0] shifted_im;

  ckd_lzc #(
      .Width(AccWidth)
  ) u_lzc (
      .value_i(norm1_magnitude_q),
      .count_o(leading_zeros),
      .zero_o (magnitude_zero)
  );

  assign bit_length = CountWidth'(AccWidth) - leading_zeros;

  always_ff @(posedge clk_i) begin
    if (norm1_valid_q) begin
      shift_q <= (bit_length > CountWidth'(KeepBits)) ? bit_length - CountWidth'(KeepBits) : '0;
      norm2_re_q <= norm1_re_q;
      norm2_im_q <= norm1_im_q;
      zero_q[norm1_layer_q] <= magnitude_zero;
    end
  end

  // the shift leaves at most 15 magnitude bits, so 16 bits hold the result
  assign shifted_re = unsigned'(AngleWidth'(norm2_re_q >>> shift_q));
  assign shifted_im = unsigned'(AngleWidth'(norm2_im_q >>> shift_q));

  // angle
  // The slope is solved once per job, so the folded cordic is used instead of
  // the pipeline of seven stages.
  logic cordic_done;
  logic cordic_busy;
  logic [15:0] angle;
  logic solving_q;

  /* verilator lint_off PINCONNECTEMPTY */
  ckd_cordic #(
      .Width (AngleWidth),
      .Rotate(1'b0),
      .Folded(1'b1)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .flush_i(flush_i),
      .valid_i(norm2_valid_q),
      .x_i    (shifted_re),
      .y_i    (shifted_im),
      .z_i    ('0),
      .valid_o(cordic_done),
      .x_o    (),
      .y_o    (),
      .z_o    (angle),
      .busy_o (cordic_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // scale to a phase per subcarrier
  logic scale_valid_q;
  logic signed [ProductWidth-1:0] product_q;
  logic [LayerWidth-1:0] out_layer_q;
  logic [LayerWidth-1:0] product_layer_q;
  logic [SlopeWidth-1:0] rounded;
  logic [NumLayers-1:0][SlopeWidth-1:0] slope_q;
  logic slope_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm1_valid_q <= 1'b0;
      norm2_valid_q <= 1'b0;
      scale_valid_q <= 1'b0;
      out_layer_q <= '0;
      solving_q <= 1'b0;
    end else if (flush_i) begin
      norm1_valid_q <= 1'b0;
      norm2_valid_q <= 1'b0;
      scale_valid_q <= 1'b0;
      out_layer_q <= '0;
      solving_q <= 1'b0;
    end else begin
      norm1_valid_q <= reading_q;
      norm2_valid_q <= norm1_valid_q;
      scale_valid_q <= angle_valid;
      if (start) begin
        solving_q   <= 1'b1;
        out_layer_q <= '0;
      end else begin
        if (scale_valid_q && (product_layer_q == LastLayer)) begin
          solving_q <= 1'b0;
        end
        if (angle_valid) begin
          out_layer_q <= out_layer_q + 1'b1;
        end
      end
    end
  end

  assign angle_valid = cordic_done && solving_q;

  always_ff @(posedge clk_i) begin
    if (angle_valid) begin
      product_q <= ProductWidth'($signed(
          angle
      )) * ProductWidth'($signed(
          {1'b0, type2_i ? ScaleType2 : ScaleType1}
      ));
      product_layer_q <= out_layer_q;
    end
  end

  assign rounded = unsigned'(SlopeWidth'((product_q + SlopeHalf) >>> SlopeShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_q <= '0;
      slope_valid_q <= 1'b0;
    end else if (flush_i) begin
      slope_q <= '0;
      slope_valid_q <= 1'b0;
    end else begin
      if (scale_valid_q) begin
        slope_q[product_layer_q] <= zero_q[product_layer_q] ? '0 : rounded;
      end
      if (scale_valid_q && (product_layer_q == LastLayer)) begin
        slope_valid_q <= 1'b1;
      end else if (slope_ready_i) begin
        slope_valid_q <= 1'b0;
      end
    end
  end

  assign slope_valid_o = slope_valid_q;

  always_comb begin
    slope_o = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      slope_o.slope[l] = signed'(slope_q[l]);
    end
  end

  assign idle_o = !term_valid_q && !sum_valid_q && !reading_q && !norm1_valid_q && !norm2_valid_q
      && !cordic_busy && !solving_q && !scale_valid_q && !slope_valid_q;

`ifndef SYNTHESIS
  slope_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    slope_valid_o && !slope_ready_i |=> slope_valid_o && $stable(
      slope_o
  ))
  else $error("ckd_fint_slope: slope output changed while stalled");

  for (genvar l = 0; l < NumLayers; l++) begin : g_lane_check
    disabled_lane_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_valid_q && !(layer_en_i[l] && antenna_en_i[antenna_sum_q])
      |-> (add_re[l] == '0) && (add_im[l] == '0))
    else $error("ckd_fint_slope: disabled lane %0d adds a term", l);
  end

  no_issue_while_solving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !solving_q)
  else $error("ckd_fint_slope: correlation term during the slope solve");

  // angle owed to this job
  logic angle_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_owed_q <= 1'b0;
    end else if (flush_i) begin
      angle_owed_q <= 1'b0;
    end else if (norm2_valid_q) begin
      angle_owed_q <= 1'b1;
    end else if (cordic_done) begin
      angle_owed_q <= 1'b0;
    end
  end

  angle_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cordic_done |-> angle_owed_q)
  else $error("ckd_fint_slope: angle of an operand from before the last flush");
`endif

endmodule
