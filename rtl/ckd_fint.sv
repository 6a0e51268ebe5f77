module ckd_fint
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ls_valid_i,
    output logic ls_ready_o,
    input ls_t ls_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input resid_t resid_i,
    output logic slope_valid_o,
    input logic slope_ready_i,
    output slope_t slope_o,
    output logic resid_est_valid_o,
    input logic resid_est_ready_i,
    output resid_est_t resid_est_o,
    output logic chan_valid_o,
    input logic chan_ready_i,
    output chan_t chan_o,
    output logic idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned CenterTap = FirTaps / 2;
  localparam int unsigned LastTap = FirTaps - 1;
  localparam int unsigned EdgeLimit = 3;
  localparam int unsigned SlopeCells = 2;
  localparam int unsigned PilotSlots = 2;
  // every position has M columns, so four positions of 819 need 12 bits
  localparam int unsigned ColumnWidth = 12;
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned ResidDepth = 128;
  localparam int unsigned ProductWidth = 32;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned CoefShift = 15;
  localparam int unsigned AntennaWidth = 2;
  localparam int unsigned EdgeWidth = 2;
  localparam int unsigned SetWidth = $clog2(FirSets);
  localparam int unsigned TapWidth = $clog2(FirTaps);
  localparam logic [MaxAntennas-1:0] AntennaMask = MaxAntennas'((1 << NumAntennas) - 1);
  localparam logic signed [ProductWidth+1:0] Half = (ProductWidth + 2)'(1 << (CoefShift - 1));

  typedef logic signed [15:0] part_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] column_t;
  typedef logic [NumLayers-1:0][NumAntennas-1:0] lane_mask_t;

  localparam sum_t EstMax = sum_t'(32767);
  localparam sum_t EstMin = -sum_t'(32768);

  typedef struct packed {
    logic pass2;
    logic first_column;
    logic end_of_pass1;
    logic [ColumnWidth-1:0] column;
    position_t position;
    logic chan;
    logic pair;
    prb_t prb;
    logic last;
    logic last_of_est;
  } info_t;

  function automatic logic [AntennaWidth-1:0] lowest_antenna(logic [MaxAntennas-1:0] mask);
    lowest_antenna = '0;
    for (int unsigned a = MaxAntennas; a > 0; a--) begin
      if (mask[a-1]) begin
        lowest_antenna = AntennaWidth'(a - 1);
      end
    end
  endfunction

  function automatic logic [AntennaWidth-1:0] highest_antenna(logic [MaxAntennas-1:0] mask);
    highest_antenna = '0;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      if (mask[a]) begin
        highest_antenna = AntennaWidth'(a);
      end
    end
  endfunction

  function automatic part_t saturate(sum_t value);
    if (value > EstMax) begin
      return part_t'(EstMax);
    end else if (value < EstMin) begin
      return part_t'(EstMin);
    end
    return part_t'(value);
  endfunction

  function automatic cplx16_t pair_sum(cplx16_t even, cplx16_t odd);
    sum_t re;
    sum_t im;
    re = (sum_t'(even.i) + sum_t'(odd.i) + sum_t'(1)) >>> 1;
    im = (sum_t'(even.q) + sum_t'(odd.q) + sum_t'(1)) >>> 1;
    return '{q: saturate(im), i: saturate(re)};
  endfunction

  // job constants
  logic type2_q;
  logic double_q;
  sc_t first_sc_q;
  prb_t last_prb_q;
  logic [PilotIndexWidth-1:0] pilots_q;
  logic [MaxPositions-1:0][ColumnWidth-1:0] position_base_q;
  logic [MaxLayers-1:0] layer_en_q;
  logic [MaxAntennas-1:0] antenna_en_q;
  logic [AntennaWidth-1:0] first_antenna_q;
  logic [AntennaWidth-1:0] last_antenna_q;
  logic [MaxLayers-1:0][2:0] delta_q;
  lane_mask_t lane_en;
  logic [PilotIndexWidth-1:0] pilots;

  assign pilots = (PilotIndexWidth'(job_i.prb_count) << 1)
      + (job_i.dmrs_type2 ? '0 : PilotIndexWidth'(job_i.prb_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type2_q         <= 1'b0;
      double_q        <= 1'b0;
      first_sc_q      <= '0;
      last_prb_q      <= '0;
      pilots_q        <= '0;
      position_base_q <= '0;
      layer_en_q      <= '0;
      antenna_en_q    <= '0;
      first_antenna_q <= '0;
      last_antenna_q  <= '0;
      delta_q         <= '0;
    end else begin
      type2_q    <= job_i.dmrs_type2;
      double_q   <= job_i.double_symbol;
      first_sc_q <= (sc_t'(job_i.prb_start) << 3) + (sc_t'(job_i.prb_start) << 2);
      last_prb_q <= job_i.prb_count - 1'b1;
      pilots_q   <= pilots;
      for (int unsigned p = 0; p < MaxPositions; p++) begin
        position_base_q[p] <= ColumnWidth'(p) * ColumnWidth'(pilots);
      end
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        layer_en_q[l] <= job_i.layer_enable[l] && (l < NumLayers);
        delta_q[l]    <= job_i.layer[l].delta;
      end
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        antenna_en_q[a] <= job_i.antenna_enable[a] && (a < NumAntennas);
      end
      first_antenna_q <= lowest_antenna(job_i.antenna_enable & AntennaMask);
      last_antenna_q  <= highest_antenna(job_i.antenna_enable & AntennaMask);
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        lane_en[l][a] = layer_en_q[l] && antenna_en_q[a];
      end
    end
  end

  // LS input
  logic ls_head_valid;
  logic ls_take;
  // the PRB tag follows from the pilot count
  /* verilator lint_off UNUSEDSIGNAL */
  ls_t  ls_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ls_ready_q;
  logic ls_accept;
  logic ls_head_next;

  // one entry that takes a pilot only when empty, so ready is a register; a
  // pilot every two cycles is more than the window can push
  assign ls_accept = ls_valid_i && ls_ready_q;
  assign ls_head_next = ls_accept || (ls_head_valid && !ls_take);
  assign ls_ready_o = ls_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ls_head_valid <= 1'b0;
      ls_ready_q    <= 1'b0;
    end else if (flush_i) begin
      ls_head_valid <= 1'b0;
      ls_ready_q    <= 1'b1;
    end else begin
      ls_head_valid <= ls_head_next;
      ls_ready_q    <= !ls_head_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ls_accept) begin
      ls_head <= ls_i;
    end
  end

  // push and issue control
  // each push writes one pilot into the window and opens at most one column,
  // whose antennas are then issued one per cycle
  logic fir_go;
  logic issuing_q;
  logic [AntennaWidth-1:0] antenna_q;
  logic [AntennaWidth-1:0] antenna_next;
  logic [PilotIndexWidth-1:0] push_index_q;
  logic [1:0] zero_left_q;
  position_t zero_position_q;
  logic zero_last_of_pass_q;
  info_t info_q;
  info_t info_next;
  logic [ColumnWidth-1:0] issued_q;
  prb_t next_prb_q;
  logic [1:0] third_q;
  logic [1:0] third;
  logic [ColumnWidth-1:0] floor;
  logic pass_done;

  logic issue_now;
  logic issue_last;
  logic window_free;
  logic zero_push;
  logic push_first;
  logic push_pass2;
  logic opens;
  logic ring_ok;
  logic push;
  logic [PilotIndexWidth-1:0] push_index;
  logic [PilotIndexWidth-1:0] column_pilot;
  logic [PilotIndexWidth-1:0] remaining;
  logic [EdgeWidth-1:0] left_edge;
  logic [EdgeWidth-1:0] right_edge;
  prb_t column_prb;

  assign issue_now = issuing_q && fir_go;
  assign issue_last = issue_now && (antenna_q == last_antenna_q);
  // a column of one antenna still takes two cycles, because the ramp factors
  // of its two pilot REs come from one lookup table per layer in turn
  assign window_free = !issuing_q || (issue_last && (first_antenna_q != last_antenna_q));
  assign zero_push = (zero_left_q != '0);
  assign push_first = !zero_push && ls_head.first;
  assign push_index = push_first ? '0 : push_index_q;
  assign push_pass2 = zero_push || (ls_head.pass == PassEst2);
  assign opens = push_pass2 ? (push_index >= PilotIndexWidth'(CenterTap)) : (push_index != '0);
  // a column may take a store slot only once no residual can still read its old column
  assign ring_ok = !(push_pass2 && opens)
      || ({1'b0, issued_q} < {1'b0, floor} + (ColumnWidth + 1)'(Slots));
  assign push = fir_go && window_free && (zero_push || ls_head_valid) && ring_ok;
  assign ls_take = push && !zero_push;

  // column m = j - 3 and its edge coefficient set
  assign column_pilot = push_index - PilotIndexWidth'(CenterTap);
  assign remaining = pilots_q + PilotIndexWidth'(CenterTap - 1) - push_index;
  assign left_edge = (column_pilot >= PilotIndexWidth'(EdgeLimit)) ?
      EdgeWidth'(EdgeLimit) : EdgeWidth'(column_pilot);
  assign right_edge = (remaining >= PilotIndexWidth'(EdgeLimit)) ?
      EdgeWidth'(EdgeLimit) : EdgeWidth'(remaining);
  assign third = ((column_pilot == '0) || (third_q == 2'd2)) ? 2'd0 : third_q + 1'b1;
  assign column_prb = (column_pilot == '0) ? '0 : next_prb_q;

  always_comb begin
    info_next.pass2 = push_pass2;
    info_next.first_column = (column_pilot == '0);
    info_next.end_of_pass1 = !push_pass2 && ls_head.last_of_pass;
    info_next.column = issued_q;
    info_next.position = zero_push ? zero_position_q : ls_head.position;
    info_next.chan = type2_q ? column_pilot[0] : (third == 2'd1);
    info_next.pair = type2_q && !column_pilot[0];
    info_next.prb = column_prb;
    info_next.last = info_next.chan && (column_prb == last_prb_q);
    info_next.last_of_est  = info_next.last && (zero_push ? zero_last_of_pass_q : ls_head.last_of_pass);
  end

  always_comb begin
    antenna_next = antenna_q;
    for (int unsigned a = MaxAntennas; a > 0; a--) begin
      if (antenna_en_q[a-1] && (AntennaWidth'(a - 1) > antenna_q)) begin
        antenna_next = AntennaWidth'(a - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q           <= 1'b0;
      antenna_q           <= '0;
      push_index_q        <= '0;
      zero_left_q         <= '0;
      zero_position_q     <= '0;
      zero_last_of_pass_q <= 1'b0;
      info_q              <= '0;
      issued_q            <= '0;
      next_prb_q          <= '0;
      third_q             <= '0;
    end else if (flush_i) begin
      issuing_q           <= 1'b0;
      antenna_q           <= '0;
      push_index_q        <= '0;
      zero_left_q         <= '0;
      zero_position_q     <= '0;
      zero_last_of_pass_q <= 1'b0;
      info_q              <= '0;
      issued_q            <= '0;
      next_prb_q          <= '0;
      third_q             <= '0;
    end else begin
      if (push && opens) begin
        issuing_q <= 1'b1;
        antenna_q <= first_antenna_q;
        info_q    <= info_next;
      end else if (issue_last) begin
        issuing_q <= 1'b0;
      end else if (issue_now) begin
        antenna_q <= antenna_next;
      end
      if (push) begin
        push_index_q <= push_index + 1'b1;
        if (zero_push) begin
          zero_left_q <= zero_left_q - 1'b1;
        end else if (push_pass2 && ls_head.last) begin
          // three empty pilots flush the last columns of the position
          zero_left_q         <= 2'd3;
          zero_position_q     <= ls_head.position;
          zero_last_of_pass_q <= ls_head.last_of_pass;
        end
      end
      if (push && push_pass2 && opens) begin
        third_q    <= third;
        next_prb_q <= column_prb + prb_t'(info_next.chan);
      end
      if (pass_done) begin
        issued_q <= '0;
      end else if (push && push_pass2 && opens) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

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
  logic [SetWidth-1:0] set;

  assign set = {left_edge, right_edge};
  assign set_coef = job_i.fir_coef[set];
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
      if (push_first) begin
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
      if (push && push_pass2 && opens) begin
        coef_q[cell_index] <= set_coef[tap];
      end
    end

    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
        always_ff @(posedge clk_i) begin
          if (push && !zero_push && (write_cell == TapWidth'(unsigned'(cell_index))) && lane_en[l][a]) begin
            window_q[cell_index][l][a] <= ls_head.h[l][a];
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
  logic product_valid_q;
  logic [AntennaWidth-1:0] product_antenna_q;
  info_t product_info_q;

  // the antenna is picked first, so the slope's two pilots share those muxes
  cplx16_t [FirTaps-1:0][NumLayers-1:0] cell_sample;

  always_comb begin
    for (int unsigned t = 0; t < FirTaps; t++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        cell_sample[t][l] = window_q[t][l][antenna_q];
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
        tap_mask[t][l] = window_valid_q[t] && layer_en_q[l] && antenna_en_q[antenna_q];
        if (info_q.pass2) begin
          product_en[t][l] = issue_now && tap_mask[t][l];
        end else begin
          product_en[t][l] = issue_now && (t < SlopeCells) && layer_en_q[l];
        end
      end
    end
  end

  for (genvar t = 0; t < FirTaps; t++) begin : g_tap
    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      part_t   factor;
      cplx16_t sample;

      if (t < SlopeCells) begin : g_shared
        assign factor = info_q.pass2 ? coef_q[t] : ((t == 0) ? earlier[l].i : earlier[l].q);
        assign sample = info_q.pass2 ? cell_sample[t][l] : later[l];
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

  // timing slope, pass 1
  logic slope_idle;
  slope_t slope;
  logic [MaxLayers-1:0][ProductWidth-1:0] real_real;
  logic [MaxLayers-1:0][ProductWidth-1:0] imag_imag;
  logic [MaxLayers-1:0][ProductWidth-1:0] imag_real;
  logic [MaxLayers-1:0][ProductWidth-1:0] real_imag;

  always_comb begin
    real_real = '0;
    imag_imag = '0;
    imag_real = '0;
    real_imag = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      real_real[l] = product_re_q[0][l];
      imag_real[l] = product_im_q[0][l];
      real_imag[l] = product_re_q[1][l];
      imag_imag[l] = product_im_q[1][l];
    end
  end

  ckd_fint_slope #(
      .Cfg(Cfg)
  ) u_slope (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .type2_i      (type2_q),
      .layer_en_i   (layer_en_q),
      .antenna_en_i (antenna_en_q),
      .issue_i      (issue_now && !info_q.pass2),
      .end_i        (info_q.end_of_pass1 && (antenna_q == last_antenna_q)),
      .antenna_i    (antenna_q),
      .real_real_i  (real_real),
      .imag_imag_i  (imag_imag),
      .imag_real_i  (imag_real),
      .real_imag_i  (real_imag),
      .slope_valid_o(slope_valid_o),
      .slope_ready_i(slope_ready_i),
      .slope_o      (slope),
      .idle_o       (slope_idle)
  );

  assign slope_o = slope;

  // adder tree over two stages
  // Each half of the taps is summed as two pairs of products and their sum,
  // two adds deep, so the tree needs one register stage fewer than pairwise.
  localparam int unsigned TreeStages = 2;

  logic [TreeStages-1:0] tree_valid_q;
  logic [TreeStages-1:0][AntennaWidth-1:0] tree_antenna_q;
  info_t [TreeStages-1:0] tree_info_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      tree_valid_q    <= '0;
    end else if (flush_i) begin
      product_valid_q <= 1'b0;
      tree_valid_q    <= '0;
    end else if (fir_go) begin
      product_valid_q <= issue_now && info_q.pass2;
      tree_valid_q    <= {tree_valid_q[TreeStages-2:0], product_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fir_go) begin
      if (issue_now && info_q.pass2) begin
        product_antenna_q <= antenna_q;
        product_info_q    <= info_q;
        tap_mask_q        <= tap_mask;
      end
      if (product_valid_q) begin
        tree_antenna_q[0] <= product_antenna_q;
        tree_info_q[0]    <= product_info_q;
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
      if (tree_valid_q[0]) begin
        tree_antenna_q[1] <= tree_antenna_q[0];
        tree_info_q[1]    <= tree_info_q[0];
        for (int unsigned l = 0; l < NumLayers; l++) begin
          if (layer_en_q[l]) begin
            filtered_q[l].i <= saturate((half_re_q[l][0] + half_re_q[l][1]) >>> CoefShift);
            filtered_q[l].q <= saturate((half_im_q[l][0] + half_im_q[l][1]) >>> CoefShift);
          end
        end
      end
    end
  end

  // channel estimates
  logic out_valid;
  logic out_last_antenna;
  logic [AntennaWidth-1:0] out_antenna;
  // the pass flags are used at issue only
  /* verilator lint_off UNUSEDSIGNAL */
  info_t out_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MaxAntennas-1:0] out_write;
  column_t chan_q;
  logic chan_valid_q;
  prb_t chan_prb_q;
  position_t chan_position_q;
  logic chan_last_q;
  logic chan_last_of_est_q;

  assign out_valid = tree_valid_q[TreeStages-1];
  assign out_antenna = tree_antenna_q[TreeStages-1];
  assign out_info = tree_info_q[TreeStages-1];
  assign out_last_antenna = (out_antenna == last_antenna_q);
  // a finished channel transfer must leave before the next one is written
  assign fir_go = !(out_valid && (out_info.chan || out_info.pair) && chan_valid_q && !chan_ready_i);

  always_comb begin
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      out_write[a] = fir_go && out_valid && (out_antenna == AntennaWidth'(a)) && (a < NumAntennas);
    end
  end

  for (genvar l = 0; l < NumLayers; l++) begin : g_chan
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      always_ff @(posedge clk_i) begin
        // the even column of a type 2 pair waits in the output register
        if (out_write[a]) begin
          if (out_info.pair) begin
            chan_q[l][a] <= filtered_q[l];
          end else if (out_info.chan) begin
            chan_q[l][a] <= type2_q ? pair_sum(chan_q[l][a], filtered_q[l]) : filtered_q[l];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q       <= 1'b0;
      chan_prb_q         <= '0;
      chan_position_q    <= '0;
      chan_last_q        <= 1'b0;
      chan_last_of_est_q <= 1'b0;
    end else if (flush_i) begin
      chan_valid_q       <= 1'b0;
      chan_prb_q         <= '0;
      chan_position_q    <= '0;
      chan_last_q        <= 1'b0;
      chan_last_of_est_q <= 1'b0;
    end else if (fir_go && out_valid && out_info.chan && out_last_antenna) begin
      chan_valid_q       <= 1'b1;
      chan_prb_q         <= out_info.prb;
      chan_position_q    <= out_info.position;
      chan_last_q        <= out_info.last;
      chan_last_of_est_q <= out_info.last_of_est;
    end else if (chan_ready_i) begin
      chan_valid_q <= 1'b0;
    end
  end

  assign chan_valid_o = chan_valid_q;

  always_comb begin
    chan_o = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (lane_en[l][a]) begin
          chan_o.h[l][a] = chan_q[l][a];
        end
      end
    end
    chan_o.prb         = chan_prb_q;
    chan_o.position    = chan_position_q;
    chan_o.last        = chan_last_q;
    chan_o.last_of_est = chan_last_of_est_q;
    chan_o.slope       = slope;
  end

  // ramp restore and column store writes
  logic ramp_load;
  logic ramp_first;
  logic ramp_second;
  logic ramp_capture;
  logic ramp_idle;
  logic [MaxAntennas-1:0] column_write;
  logic [ColumnWidth-1:0] column_written;
  logic column_done;
  cplx16_t [MaxLayers-1:0][PilotSlots-1:0] column_slice;

  // phases when the column opens, then the factor of RE 0 looked up at its
  // first issue, that of RE 1 a cycle later, and each held from its stage on
  assign ramp_load = push && push_pass2 && opens;
  assign ramp_first = issue_now && info_q.pass2 && (antenna_q == first_antenna_q);
  assign ramp_second = fir_go && product_valid_q && (product_antenna_q == first_antenna_q);
  assign ramp_capture = fir_go && tree_valid_q[0] && (tree_antenna_q[0] == first_antenna_q);

  ckd_fint_ramp #(
      .Cfg        (Cfg),
      .ColumnWidth(ColumnWidth)
  ) u_ramp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .type2_i        (type2_q),
      .delta_i        (delta_q),
      .layer_en_i     (layer_en_q),
      .first_antenna_i(first_antenna_q),
      .last_antenna_i (last_antenna_q),
      .slope_i        (slope),
      .go_i           (fir_go),
      .load_i         (ramp_load),
      .first_column_i (info_next.first_column),
      .first_i        (ramp_first),
      .second_i       (ramp_second),
      .capture_i      (ramp_capture),
      .valid_i        (out_valid),
      .antenna_i      (out_antenna),
      .column_i       (out_info.column),
      .filtered_i     (filtered_q),
      .write_o        (column_write),
      .column_o       (column_written),
      .slice_o        (column_slice),
      .done_o         (column_done),
      .idle_o         (ramp_idle)
  );

  // residuals
  logic resid_idle;

  ckd_fint_resid #(
      .Cfg        (Cfg),
      .ColumnWidth(ColumnWidth),
      .Slots      (Slots),
      .Depth      (ResidDepth)
  ) u_resid (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .type2_i          (type2_q),
      .double_i         (double_q),
      .first_sc_i       (first_sc_q),
      .position_base_i  (position_base_q),
      .layer_en_i       (layer_en_q),
      .antenna_en_i     (antenna_en_q),
      .resid_valid_i    (resid_valid_i),
      .resid_ready_o    (resid_ready_o),
      .resid_i          (resid_i),
      .column_write_i   (column_write),
      .column_slot_i    (column_written[SlotWidth-1:0]),
      .column_slice_i   (column_slice),
      .column_done_i    (column_done),
      .floor_o          (floor),
      .pass_done_o      (pass_done),
      .resid_est_valid_o(resid_est_valid_o),
      .resid_est_ready_i(resid_est_ready_i),
      .resid_est_o      (resid_est_o),
      .idle_o           (resid_idle)
  );

  assign idle_o = !ls_head_valid && !issuing_q && (zero_left_q == '0) && !product_valid_q
      && !(|tree_valid_q) && ramp_idle && !chan_valid_q && slope_idle && resid_idle;

`ifndef SYNTHESIS
  chan_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    chan_valid_o && !chan_ready_i |=> chan_valid_o && $stable(
      chan_o
  ))
  else $error("ckd_fint: channel output changed while stalled");

  pilot_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ls_take |-> ls_head.index == push_index)
  else $error("ckd_fint: LS pilot %0d where %0d was expected", ls_head.index, push_index);

  position_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ls_take && ls_head.last |-> push_index == pilots_q - 1'b1)
  else
    $error(
        "ckd_fint: position ended after %0d of %0d pilots (pass %0d index %0d)",
        push_index + 1'b1,
        pilots_q,
        ls_head.pass,
        ls_head.index
    );

  store_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |column_write |-> {1'b0, column_written}
      < {1'b0, floor} + (ColumnWidth + 1)'(Slots))
  else $error("ckd_fint: column %0d overwrites a column still needed", column_written);

  for (genvar t = 0; t < FirTaps; t++) begin : g_tap_check
    for (genvar l = 0; l < NumLayers; l++) begin : g_layer
      disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        product_valid_q && !(layer_en_q[l] && antenna_en_q[product_antenna_q])
        |-> (add_re[t][l] == '0) && (add_im[t][l] == '0))
      else $error("ckd_fint: disabled lane of layer %0d adds a product", l);
    end
  end

  for (genvar l = 0; l < MaxLayers; l++) begin : g_chan_check
    for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
      chan_disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        chan_valid_o && !(job_i.layer_enable[l] && job_i.antenna_enable[a])
        |-> chan_o.h[l][a] == '0)
      else $error("ckd_fint: disabled lane %0d/%0d carries a channel estimate", l, a);
    end
  end

  // operands of disabled lanes hold
  for (genvar l = 0; l < NumLayers; l++) begin : g_held
    cplx16_t filtered_past_q;
    logic layer_held_q;

    always_ff @(posedge clk_i) begin
      filtered_past_q <= filtered_q[l];
      layer_held_q <= rst_ni && !layer_en_q[l];
    end

    filtered_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_held_q |-> filtered_q[l] == filtered_past_q)
    else $error("ckd_fint: disabled layer %0d rotate operand moved", l);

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
        else $error("ckd_fint: disabled lane %0d/%0d filter operand moved", l, a);
      end
    end
  end

  ls_head_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ls_accept |-> !ls_head_valid)
  else $error("ckd_fint: LS pilot accepted over a waiting one");

  handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {ls_valid_i, resid_valid_i, slope_ready_i, resid_est_ready_i, chan_ready_i}
  ))
  else $error("ckd_fint: handshake input is unknown");
`endif

`ifndef SYNTHESIS
  // gate lemmas, proven on the unit alone
  fint_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !slope_valid_o && !resid_est_valid_o && !chan_valid_o)
  else $error("ckd_fint: output valid while idle");

  fint_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && !ls_valid_i && !resid_valid_i |=> idle_o)
  else $error("ckd_fint: left idle without input");

  // last pilot of the second estimation pass in, last channel estimate out
  logic est_end_in_q;
  logic est_end_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_end_in_q  <= 1'b0;
      est_end_out_q <= 1'b0;
    end else if (flush_i) begin
      est_end_in_q  <= 1'b0;
      est_end_out_q <= 1'b0;
    end else begin
      if (ls_accept && (ls_i.pass == PassEst2) && ls_i.last_of_pass) begin
        est_end_in_q <= 1'b1;
      end
      if (chan_valid_o && chan_ready_i && chan_o.last_of_est) begin
        est_end_out_q <= 1'b1;
      end
    end
  end

  fint_end_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_end_out_q |-> est_end_in_q)
  else $error("ckd_fint: last channel estimate before the last pilot");

  // no pilot, column, product, angle, residual or output while idle
  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !ls_head_valid && !issuing_q && (zero_left_q == '0) && !product_valid_q &&
        (tree_valid_q == '0) && !chan_valid_q && !u_slope.term_valid_q && !u_slope.sum_valid_q &&
        !u_slope.end_sum_q && !u_slope.reading_q && !u_slope.norm1_valid_q &&
        !u_slope.norm2_valid_q && !u_slope.u_cordic.g_folded.busy_q &&
        !u_slope.u_cordic.g_folded.done_q && !u_slope.solving_q && !u_slope.scale_valid_q &&
        !u_slope.slope_valid_q && (u_ramp.rotate_valid_q == '0) && (u_resid.in_valid_q == '0) &&
        (u_resid.u_delay.count_q == '0) && (u_resid.out_valid_q == '0))
  else $error("ckd_fint: idle with work held");
`endif

`ifndef SYNTHESIS
  // gate lemmas on the channel and slope streams, which the unit proof states under rules on the
  // job and the pilot order
  logic est_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_late_q <= 1'b0;
    end else if (flush_i) begin
      est_late_q <= 1'b0;
    end else if (ls_accept && est_end_in_q) begin
      est_late_q <= 1'b1;
    end
  end

  fint_est_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    est_end_out_q && !est_late_q |-> !chan_valid_o)
  else $error("ckd_fint: channel estimate after the last one");

  // one slope per job, which ends with its last channel estimate or a flush
  logic slope_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_out_q <= 1'b0;
    end else if (flush_i || (chan_valid_o && chan_ready_i && chan_o.last_of_est)) begin
      slope_out_q <= 1'b0;
    end else if (slope_valid_o && slope_ready_i) begin
      slope_out_q <= 1'b1;
    end
  end

  fint_slope_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slope_out_q |-> !slope_valid_o)
  else $error("ckd_fint: second slope in a job");
`endif

endmodule
