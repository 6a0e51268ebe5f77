module ckd_fint_filter
  import ckd_pkg::*;
#(
    parameter cfg_t        Cfg          = CfgDefault,
    parameter int unsigned ProductWidth = 32
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  flush_i,
    input  coef_bank_t                                            fir_coef_i,
    input  logic       [$clog2(FirSets)-1:0]                      set_i,
    input  logic       [      MaxLayers-1:0]                      layer_en_i,
    input  logic       [    MaxAntennas-1:0]                      antenna_en_i,
    input  logic       [  Cfg.NumLayers-1:0][Cfg.NumAntennas-1:0] lane_en_i,
    // the filter pipeline advances
    input  logic                                                  go_i,
    // a pilot or an empty pilot enters the window, and a column opens
    input  logic                                                  push_i,
    input  logic                                                  first_i,
    input  logic                                                  zero_i,
    input  logic                                                  load_i,
    input  cplx16_t    [      MaxLayers-1:0][    MaxAntennas-1:0] pilot_i,
    // one antenna of the open column
    input  logic                                                  issue_i,
    input  logic                                                  pass2_i,
    input  logic       [                1:0]                      antenna_i,
    // the antenna in the product registers, and the first adder stage full
    input  logic                                                  product_valid_i,
    input  logic       [                1:0]                      product_antenna_i,
    input  logic                                                  tree_valid_i,
    // products of the later and the earlier pilot, for the slope
    output logic       [      MaxLayers-1:0][   ProductWidth-1:0] real_real_o,
    output logic       [      MaxLayers-1:0][   ProductWidth-1:0] imag_imag_o,
    output logic       [      MaxLayers-1:0][   ProductWidth-1:0] imag_real_o,
    output logic       [      MaxLayers-1:0][   ProductWidth-1:0] real_imag_o,
    output cplx16_t    [  Cfg.NumLayers-1:0]                      filtered_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned LastTap = FirTaps - 1;
  localparam int unsigned SlopeCells = 2;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned CoefShift = 15;
  localparam int unsigned TapWidth = $clog2(FirTaps);
  localparam logic signed [ProductWidth+1:0] Half = (ProductWidth + 2)'(1 << (CoefShift - 1));

  typedef logic signed [15:0] part_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] column_t;
  typedef logic [NumLayers-1:0][NumAntennas-1:0] lane_mask_t;

  localparam sum_t EstMax = sum_t'(32767);
  localparam sum_t EstMin = -sum_t'(32768);

  function automatic part_t saturate(sum_t value);
    if (value > EstMax) begin
      return part_t'(EstMax);
    end else if (value < EstMin) begin
      return part_t'(EstMin);
    end
    return part_t'(value);
  endfunction

  // pilot window, d[m-3] to d[m+3]
  // the window is a ring of cells, so a push writes one cell and the six older
  // pilots stay still, and each cell's coefficient follows its tap instead
  column_t [FirTaps-1:0] window_q;
  logic [FirTaps-1:0] window_valid_q;
  logic [TapWidth-1:0] newest_q;
  logic [TapWidth-1:0] previous_q;
  logic [TapWidth-1:0] write_cell;
  coef_t [FirTaps-1:0] coef_q;
  coef_t [FirTaps-1:0] set_coef;
  logic push;
  logic zero_push;
  lane_mask_t lane_en;

  assign push = push_i;
  assign zero_push = zero_i;
  assign lane_en = lane_en_i;

  assign set_coef = fir_coef_i[set_i];
  assign write_cell = (newest_q == TapWidth'(LastTap)) ? '0 : newest_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      newest_q       <= '0;
      previous_q     <= '0;
    end else if (flush_i) begin
      window_valid_q <= '0;
      newest_q       <= '0;
      previous_q     <= '0;
    end else if (push) begin
      if (first_i) begin
        window_valid_q <= '0;
      end
      window_valid_q[write_cell] <= !zero_push;
      newest_q <= write_cell;
      previous_q <= newest_q;
    end
  end

  for (genvar cell_index = 0; cell_index < FirTaps; cell_index++) begin : g_cell
    localparam logic [TapWidth:0] CellPlusLast = (TapWidth + 1)'(cell_index + LastTap);

    logic [  TapWidth:0] tap_sum;
    logic [TapWidth-1:0] tap;

    // tap of this cell_index once the push has written the newest pilot
    assign tap_sum = CellPlusLast - (TapWidth + 1)'(write_cell);
    assign tap = (tap_sum >= (TapWidth + 1)'(FirTaps)) ?
        TapWidth'(tap_sum - (TapWidth + 1)'(FirTaps)) : TapWidth'(tap_sum);

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        coef_q[cell_index] <= set_coef[tap];
      end
    end

    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
        always_ff @(posedge clk_i) begin
          if (push && !zero_push && (write_cell == TapWidth'(unsigned'(cell_index))) && lane_en[l][a]) begin
            window_q[cell_index][l][a] <= pilot_i[l][a];
          end
        end
      end
    end
  end

  // fir products, one antenna of every layer and cell per cycle
  // In pass 1 the multipliers of cells 0 and 1 form the slope's correlation of
  // the newest pilot with the one before it, so the slope has none of its own.

  cplx16_t [MaxLayers-1:0] later;
  cplx16_t [MaxLayers-1:0] earlier;
  logic [FirTaps-1:0][NumLayers-1:0] tap_mask;
  logic [FirTaps-1:0][NumLayers-1:0] tap_mask_q;
  logic [FirTaps-1:0][NumLayers-1:0] product_en;
  product_t [FirTaps-1:0][NumLayers-1:0] product_re_q;
  product_t [FirTaps-1:0][NumLayers-1:0] product_im_q;

  // the antenna is picked first, so the slope's two pilots share those muxes
  cplx16_t [FirTaps-1:0][NumLayers-1:0] cell_sample;

  always_comb begin
    for (int unsigned t = 0; t < FirTaps; t++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        cell_sample[t][l] = window_q[t][l][antenna_i];
      end
    end
    later   = '0;
    earlier = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      later[l]   = cell_sample[newest_q][l];
      earlier[l] = cell_sample[previous_q][l];
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < FirTaps; t++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        tap_mask[t][l] = window_valid_q[t] && layer_en_i[l] && antenna_en_i[antenna_i];
        if (pass2_i) begin
          product_en[t][l] = issue_i && tap_mask[t][l];
        end else begin
          product_en[t][l] = issue_i && (t < SlopeCells) && layer_en_i[l];
        end
      end
    end
  end

  for (genvar t = 0; t < FirTaps; t++) begin : g_tap
    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      part_t   factor;
      cplx16_t sample;

      if (t < SlopeCells) begin : g_shared
        assign factor = pass2_i ? coef_q[t] : ((t == 0) ? earlier[l].i : earlier[l].q);
        assign sample = pass2_i ? cell_sample[t][l] : later[l];
      end else begin : g_filter
        assign factor = coef_q[t];
        assign sample = cell_sample[t][l];
      end

      always_ff @(posedge clk_i) begin
        if (product_en[t][l]) begin
          product_re_q[t][l] <= product_t'(factor) * product_t'($signed(sample.i));
          product_im_q[t][l] <= product_t'(factor) * product_t'($signed(sample.q));
        end
      end
    end
  end

  // slope correlation products
  always_comb begin
    real_real_o = '0;
    imag_imag_o = '0;
    imag_real_o = '0;
    real_imag_o = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      real_real_o[l] = product_re_q[0][l];
      imag_real_o[l] = product_im_q[0][l];
      real_imag_o[l] = product_re_q[1][l];
      imag_imag_o[l] = product_im_q[1][l];
    end
  end

  // adder tree over two stages
  // Each half of the taps is summed as two pairs of products and their sum,
  // two adds deep, so the tree needs one register stage fewer than pairwise.
  product_t [FirTaps-1:0][NumLayers-1:0] add_re;
  product_t [FirTaps-1:0][NumLayers-1:0] add_im;
  sum_t [NumLayers-1:0][1:0] half_re_q;
  sum_t [NumLayers-1:0][1:0] half_im_q;
  cplx16_t [NumLayers-1:0] filtered_q;

  // disabled lanes and pilots outside the allocation add zero
  always_comb begin
    for (int unsigned t = 0; t < FirTaps; t++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        add_re[t][l] = tap_mask_q[t][l] ? product_re_q[t][l] : product_t'(0);
        add_im[t][l] = tap_mask_q[t][l] ? product_im_q[t][l] : product_t'(0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      if (issue_i && pass2_i) begin
        tap_mask_q <= tap_mask;
      end
      if (product_valid_i) begin
        for (int unsigned l = 0; l < NumLayers; l++) begin
          half_re_q[l][0] <= (sum_t'(add_re[0][l]) + sum_t'(add_re[1][l]))
              + (sum_t'(add_re[2][l]) + sum_t'(add_re[3][l]));
          half_im_q[l][0] <= (sum_t'(add_im[0][l]) + sum_t'(add_im[1][l]))
              + (sum_t'(add_im[2][l]) + sum_t'(add_im[3][l]));
          half_re_q[l][1] <= (sum_t'(add_re[4][l]) + sum_t'(add_re[5][l]))
              + (sum_t'(add_re[LastTap][l]) + Half);
          half_im_q[l][1] <= (sum_t'(add_im[4][l]) + sum_t'(add_im[5][l]))
              + (sum_t'(add_im[LastTap][l]) + Half);
        end
      end
      if (tree_valid_i) begin
        for (int unsigned l = 0; l < NumLayers; l++) begin
          if (layer_en_i[l]) begin
            filtered_q[l].i <= saturate((half_re_q[l][0] + half_re_q[l][1]) >>> CoefShift);
            filtered_q[l].q <= saturate((half_im_q[l][0] + half_im_q[l][1]) >>> CoefShift);
          end
        end
      end
    end
  end

  assign filtered_o = filtered_q;

`ifndef SYNTHESIS
  for (genvar t = 0; t < FirTaps; t++) begin : g_tap_check
    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        product_valid_i && !(layer_en_i[l] && antenna_en_i[product_antenna_i])
        |-> (add_re[t][l] == '0) && (add_im[t][l] == '0))
      else $error("ckd_fint_filter: disabled lane of layer %0d adds a product", l);
    end
  end

  // operands of disabled lanes hold
  for (genvar l = 0; l < NumLayers; l++) begin : g_held
    cplx16_t filtered_past_q;
    logic layer_held_q;

    always_ff @(posedge clk_i) begin
      filtered_past_q <= filtered_q[l];
      layer_held_q <= rst_ni && !layer_en_i[l];
    end

    filtered_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_held_q |-> filtered_q[l] == filtered_past_q)
    else $error("ckd_fint_filter: disabled layer %0d rotate operand moved", l);

    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      cplx16_t [FirTaps-1:0] window_past_q;
      logic lane_held_q;

      always_ff @(posedge clk_i) begin
        for (int unsigned t = 0; t < FirTaps; t++) begin
          window_past_q[t] <= window_q[t][l][a];
        end
        lane_held_q <= rst_ni && !lane_en[l][a];
      end

      for (genvar t = 0; t < FirTaps; t++) begin : g_window
        window_held :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          lane_held_q |-> window_q[t][l][a] == window_past_q[t])
        else $error("ckd_fint_filter: disabled lane %0d/%0d filter operand moved", l, a);
      end
    end
  end
`endif

endmodule
