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
  localparam int unsigned EdgeLimit = 3;
  localparam int unsigned PilotSlots = 2;
  // every position has M columns, so four positions of 819 need 12 bits
  localparam int unsigned ColumnWidth = 12;
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned ResidDepth = 128;
  localparam int unsigned ProductWidth = 32;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned AntennaWidth = 2;
  localparam int unsigned EdgeWidth = 2;
  localparam int unsigned SetWidth = $clog2(FirSets);
  localparam logic [MaxAntennas-1:0] AntennaMask = MaxAntennas'((1 << NumAntennas) - 1);

  typedef logic signed [15:0] part_t;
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
  logic [SetWidth-1:0] set;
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
  assign set = {left_edge, right_edge};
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

  // pilot window, fir products and adder tree
  localparam int unsigned TreeStages = 2;

  logic product_valid_q;
  logic [AntennaWidth-1:0] product_antenna_q;
  info_t product_info_q;
  logic [TreeStages-1:0] tree_valid_q;
  logic [TreeStages-1:0][AntennaWidth-1:0] tree_antenna_q;
  info_t [TreeStages-1:0] tree_info_q;
  logic [MaxLayers-1:0][ProductWidth-1:0] real_real;
  logic [MaxLayers-1:0][ProductWidth-1:0] imag_imag;
  logic [MaxLayers-1:0][ProductWidth-1:0] imag_real;
  logic [MaxLayers-1:0][ProductWidth-1:0] real_imag;
  cplx16_t [NumLayers-1:0] filtered;

  ckd_fint_filter #(
      .Cfg         (Cfg),
      .ProductWidth(ProductWidth)
  ) u_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .fir_coef_i       (job_i.fir_coef),
      .set_i            (set),
      .layer_en_i       (layer_en_q),
      .antenna_en_i     (antenna_en_q),
      .lane_en_i        (lane_en),
      .go_i             (fir_go),
      .push_i           (push),
      .first_i          (push_first),
      .zero_i           (zero_push),
      .load_i           (push && push_pass2 && opens),
      .pilot_i          (ls_head.h),
      .issue_i          (issue_now),
      .pass2_i          (info_q.pass2),
      .antenna_i        (antenna_q),
      .product_valid_i  (product_valid_q),
      .product_antenna_i(product_antenna_q),
      .tree_valid_i     (tree_valid_q[0]),
      .real_real_o      (real_real),
      .imag_imag_o      (imag_imag),
      .imag_real_o      (imag_real),
      .real_imag_o      (real_imag),
      .filtered_o       (filtered)
  );

  // antenna and column tags of the adder tree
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
      end
      if (product_valid_q) begin
        tree_antenna_q[0] <= product_antenna_q;
        tree_info_q[0]    <= product_info_q;
      end
      if (tree_valid_q[0]) begin
        tree_antenna_q[1] <= tree_antenna_q[0];
        tree_info_q[1]    <= tree_info_q[0];
      end
    end
  end

  // timing slope, pass 1
  logic   slope_idle;
  slope_t slope;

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
            chan_q[l][a] <= filtered[l];
          end else if (out_info.chan) begin
            chan_q[l][a] <= type2_q ? pair_sum(chan_q[l][a], filtered[l]) : filtered[l];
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
      .filtered_i     (filtered),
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

  for (genvar l = 0; l < MaxLayers; l++) begin : g_chan_check
    for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
      chan_disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        chan_valid_o && !(job_i.layer_enable[l] && job_i.antenna_enable[a])
        |-> chan_o.h[l][a] == '0)
      else $error("ckd_fint: disabled lane %0d/%0d carries a channel estimate", l, a);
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
