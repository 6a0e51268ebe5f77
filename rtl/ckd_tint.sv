module ckd_tint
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
    input logic chan_valid_i,
    output logic chan_ready_o,
    // the end of each position is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_t chan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic chan_req_valid_i,
    output logic chan_req_ready_o,
    input chan_req_t chan_req_i,
    output logic chan_rsp_valid_o,
    input logic chan_rsp_ready_i,
    output chan_rsp_t chan_rsp_o,
    output logic idle_o
);

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned Prbs = Cfg.MaxPrbs;
  // One antenna per beat sweeps a PRB in four cycles per position, which keeps
  // up with one channel transfer per 12 cycles for up to three positions.
  localparam int unsigned Beats = NumAntennas;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  // antennas kept from one read, and the groups of them in a PRB
  localparam int unsigned Held = (NumAntennas % 2 == 0) ? 2 : 1;
  localparam int unsigned Groups = NumAntennas / Held;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned ChanWords = Prbs * MaxPositions;
  localparam int unsigned ChanAddrWidth = $clog2(ChanWords);
  localparam int unsigned ChanBits = NumLayers * NumAntennas * $bits(cplx16_t);
  // a RAM has at least two words, so a one-PRB build keeps a spare CFO word
  localparam int unsigned CfoWords = (Prbs > 1) ? Prbs : 2;
  localparam int unsigned CfoAddrWidth = $clog2(CfoWords);
  localparam int unsigned CfoBits = NumLayers * $bits(phase16_t);
  localparam int unsigned TermWidth = 33;
  localparam int unsigned GaussWidth = 34;
  localparam int unsigned CorrWidth = 38;
  localparam int unsigned SquareWidth = 31;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned RsrpWidth = 48;
  localparam int unsigned CfoSumWidth = 32;
  // stages between the sweep counters and the accumulators
  localparam int unsigned SweepStages = 4;
  localparam int unsigned FinishWaitWidth = $clog2(NumLayers + 1);

  typedef enum logic [1:0] {
    TintIdle    = 2'd0,
    TintCollect = 2'd1,
    TintDrain   = 2'd2,
    TintServe   = 2'd3
  } state_e;

  typedef cplx16_t [NumLayers-1:0][NumAntennas-1:0] chan_word_t;
  typedef phase16_t [NumLayers-1:0] cfo_word_t;

  typedef struct packed {
    logic valid;
    logic [BeatWidth-1:0] beat;
    logic load;
    logic slot;
    logic corr;
    logic start;
    logic finish;
  } sweep_tag_t;

  typedef struct packed {
    logic signed [CorrWidth-1:0] im;
    logic signed [CorrWidth-1:0] re;
  } corr_t;

  state_e state_q;
  logic out_of_reset_q;

  // job constants
  logic [NumLayers-1:0] layer_en_q;
  logic [NumLayers-1:0][NumAntennas-1:0] lane_en_q;
  logic [CfoAddrWidth-1:0] last_prb_q;
  position_t last_position_q;
  logic [15:0] cfo_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_en_q      <= '0;
      lane_en_q       <= '0;
      last_prb_q      <= '0;
      last_position_q <= '0;
      cfo_scale_q     <= '0;
    end else begin
      layer_en_q      <= job_i.layer_enable[NumLayers-1:0];
      last_prb_q      <= CfoAddrWidth'(job_i.prb_count - 1'b1);
      last_position_q <= position_t'(job_i.num_positions - 1'b1);
      cfo_scale_q     <= job_i.cfo_scale;
      for (int unsigned l = 0; l < NumLayers; l++) begin
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          lane_en_q[l][a] <= job_i.layer_enable[l] && job_i.antenna_enable[a];
        end
      end
    end
  end

  // channel stream
  logic chan_accept;
  logic job_start;
  logic est_done;
  logic last_position_in;
  prb_t ready_prbs_q;
  position_t position_q;
  slope_t slope_q;
  logic sweep_read;
  logic rsp_valid_q;

  // the sweep reads the RAM on its own cycles, so the stream waits for them
  // The response is read straight from the RAM outputs and the job's sums, so
  // the next job's first transfer waits until the response is taken.
  assign chan_ready_o = out_of_reset_q && (state_q != TintDrain) && !rsp_valid_q && !sweep_read;
  assign chan_accept = chan_valid_i && chan_ready_o;
  assign job_start = chan_accept && ((state_q == TintIdle) || (state_q == TintServe));
  assign est_done = chan_accept && chan_i.last_of_est;
  assign last_position_in = (chan_i.position == last_position_q);

  always_ff @(posedge clk_i) begin
    if (est_done) begin
      slope_q <= chan_i.slope;
    end
    if (chan_accept) begin
      position_q <= chan_i.position;
    end
  end

  // sweep counters, a PRB is swept once its last position is stored
  // Every other beat reads one position and keeps two antennas of it, group
  // by group and position by position within a group, so the position before
  // is the one read before.
  prb_t sweep_prb_q;
  position_t sweep_position_q;
  logic [GroupWidth-1:0] sweep_group_q;
  logic sweep_slot_q;
  logic sweep_go;
  logic last_slot;
  logic last_group;
  logic last_position;
  logic sweep_finish;
  sweep_tag_t sweep_tag;
  sweep_tag_t [SweepStages-1:0] tag_q;
  logic write_done;
  logic [FinishWaitWidth-1:0] finish_wait_q;

  // the CFO stage takes one layer per cycle, so PRBs finish NumLayers cycles apart
  assign sweep_go = ((state_q == TintCollect) || (state_q == TintDrain))
      && (sweep_prb_q < ready_prbs_q) && !(sweep_finish && (finish_wait_q != '0));
  assign last_slot = (sweep_slot_q == 1'(Held - 1));
  assign last_group = (sweep_group_q == GroupWidth'(Groups - 1));
  assign last_position = (sweep_position_q == last_position_q);
  assign sweep_finish = last_group && last_position && last_slot;
  assign sweep_read = sweep_go && !sweep_slot_q;

  always_comb begin
    sweep_tag.valid = sweep_go;
    sweep_tag.beat = BeatWidth'(sweep_group_q * Held) + BeatWidth'(sweep_slot_q);
    sweep_tag.load = !sweep_slot_q;
    sweep_tag.slot = sweep_slot_q;
    sweep_tag.corr = sweep_position_q != '0;
    sweep_tag.start  = (sweep_position_q == position_t'(1)) && (sweep_group_q == '0) && !sweep_slot_q;
    sweep_tag.finish = sweep_finish;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= TintIdle;
      out_of_reset_q   <= 1'b0;
      ready_prbs_q     <= '0;
      sweep_prb_q      <= '0;
      sweep_position_q <= '0;
      sweep_group_q    <= '0;
      sweep_slot_q     <= 1'b0;
      tag_q            <= '0;
      finish_wait_q    <= '0;
    end else if (flush_i) begin
      state_q          <= TintIdle;
      out_of_reset_q   <= 1'b1;
      ready_prbs_q     <= '0;
      sweep_prb_q      <= '0;
      sweep_position_q <= '0;
      sweep_group_q    <= '0;
      sweep_slot_q     <= 1'b0;
      tag_q            <= '0;
      finish_wait_q    <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      tag_q          <= {tag_q[SweepStages-2:0], sweep_tag};
      if (sweep_go && sweep_finish) begin
        finish_wait_q <= FinishWaitWidth'(NumLayers - 1);
      end else if (finish_wait_q != '0) begin
        finish_wait_q <= finish_wait_q - 1'b1;
      end

      case (state_q)
        TintCollect: begin
          if (est_done) begin
            state_q <= TintDrain;
          end
        end
        TintDrain: begin
          if (write_done) begin
            state_q <= TintServe;
          end
        end
        default: begin
          if (job_start) begin
            state_q <= est_done ? TintDrain : TintCollect;
          end
        end
      endcase

      if (job_start) begin
        ready_prbs_q     <= last_position_in ? prb_t'(1) : '0;
        sweep_prb_q      <= '0;
        sweep_position_q <= '0;
        sweep_group_q    <= '0;
        sweep_slot_q     <= 1'b0;
      end else begin
        if (chan_accept && last_position_in) begin
          ready_prbs_q <= ready_prbs_q + 1'b1;
        end
        if (sweep_go) begin
          sweep_slot_q <= !last_slot;
          if (last_slot) begin
            sweep_position_q <= last_position ? '0 : sweep_position_q + 1'b1;
            if (last_position) begin
              sweep_group_q <= last_group ? '0 : sweep_group_q + 1'b1;
              if (last_group) begin
                sweep_prb_q <= sweep_prb_q + 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // service requests
  logic serve_read;
  logic first_q;

  // a channel transfer in service starts the next job and wins the RAM
  assign chan_req_ready_o = out_of_reset_q && (state_q == TintServe) && !chan_valid_i
      && !rsp_valid_q;
  assign serve_read = chan_req_valid_i && chan_req_ready_o;

  // channel RAM
  logic chan_ram_req;
  logic chan_ram_we;
  logic [ChanAddrWidth-1:0] chan_ram_addr;
  chan_word_t chan_ram_wdata;
  chan_word_t chan_ram_rdata;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        chan_ram_wdata[l][a] = chan_i.h[l][a];
      end
    end
  end

  always_comb begin
    chan_ram_req  = chan_accept || sweep_read || serve_read;
    chan_ram_we   = chan_accept;
    chan_ram_addr = ChanAddrWidth'({chan_i.prb, chan_i.position});
    if (sweep_read) begin
      chan_ram_addr = ChanAddrWidth'({sweep_prb_q, sweep_position_q});
    end else if (serve_read) begin
      chan_ram_addr = ChanAddrWidth'({chan_req_i.prb, chan_req_i.segment});
    end
  end

  ckd_ram_sp #(
      .Words(ChanWords),
      .Width(ChanBits)
  ) u_chan_ram (
      .clk_i  (clk_i),
      .req_i  (chan_ram_req),
      .we_i   (chan_ram_we),
      .addr_i (chan_ram_addr),
      .wdata_i(chan_ram_wdata),
      .rdata_o(chan_ram_rdata)
  );

  // two antennas of the current and the previous position
  cplx16_t [NumLayers-1:0][Held-1:0] current_q;
  cplx16_t [NumLayers-1:0][Held-1:0] previous_q;

  always_ff @(posedge clk_i) begin
    if (tag_q[0].valid && tag_q[0].load) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        for (int unsigned h = 0; h < Held; h++) begin
          if (lane_en_q[l][tag_q[0].beat+BeatWidth'(h)]) begin
            current_q[l][h]  <= chan_ram_rdata[l][tag_q[0].beat+BeatWidth'(h)];
            previous_q[l][h] <= current_q[l][h];
          end
        end
      end
    end
  end

  // products of one beat
  logic [NumLayers-1:0] beat_lane_en;
  logic [NumLayers-1:0][2*TermWidth-1:0] corr_term;
  logic [NumLayers-1:0][SquareWidth-1:0] square_re_q;
  logic [NumLayers-1:0][SquareWidth-1:0] square_im_q;
  logic [NumLayers-1:0][PowerWidth-1:0] power_q;

  for (genvar l = 0; l < NumLayers; l++) begin : g_layer
    logic lane_en;
    logic sum_lane_en;
    logic corr_en;
    logic power_en;
    cplx16_t current;
    cplx16_t previous;

    assign lane_en = lane_en_q[l][tag_q[1].beat];
    assign sum_lane_en = lane_en_q[l][tag_q[2].beat];
    assign corr_en = tag_q[1].valid && tag_q[1].corr && lane_en;
    assign power_en = tag_q[1].valid && lane_en;
    assign current = current_q[l][tag_q[1].slot];
    assign previous = previous_q[l][tag_q[1].slot];
    assign beat_lane_en[l] = lane_en_q[l][tag_q[3].beat];

    // correlation with the previous position, conjugate product from three
    // real products: re = c(a + b) - b(c - d), im = c(a + b) - a(c + d)
    // The 17-bit sums are formed in the multiply stage, which leaves time for
    // them, to avoid a register stage of sums per layer.
    logic signed [16:0] sum_ab;
    logic signed [16:0] sum_cd;
    logic signed [16:0] difference_cd;
    logic signed [GaussWidth-1:0] product_c_q;
    logic signed [GaussWidth-1:0] product_a_q;
    logic signed [GaussWidth-1:0] product_b_q;
    logic signed [TermWidth-1:0] term_re_q;
    logic signed [TermWidth-1:0] term_im_q;

    assign sum_ab = 17'(current.i) + 17'(current.q);
    assign sum_cd = 17'(previous.i) + 17'(previous.q);
    assign difference_cd = 17'(previous.i) - 17'(previous.q);

    always_ff @(posedge clk_i) begin
      if (corr_en) begin
        product_c_q <= GaussWidth'(previous.i) * GaussWidth'(sum_ab);
        product_a_q <= GaussWidth'(current.i) * GaussWidth'(sum_cd);
        product_b_q <= GaussWidth'(current.q) * GaussWidth'(difference_cd);
      end
    end

    always_ff @(posedge clk_i) begin
      if (tag_q[2].valid && tag_q[2].corr && sum_lane_en) begin
        term_re_q <= TermWidth'(product_c_q - product_b_q);
        term_im_q <= TermWidth'(product_c_q - product_a_q);
      end
    end

    assign corr_term[l] = {term_im_q, term_re_q};

    // power
    always_ff @(posedge clk_i) begin
      if (power_en) begin
        square_re_q[l] <= SquareWidth'(current.i * current.i);
        square_im_q[l] <= SquareWidth'(current.q * current.q);
      end
    end

    always_ff @(posedge clk_i) begin
      if (tag_q[2].valid && sum_lane_en) begin
        power_q[l] <= PowerWidth'(square_re_q[l]) + PowerWidth'(square_im_q[l]);
      end
    end
  end

  // accumulators, disabled lanes forced to zero
  logic [NumLayers-1:0][2*TermWidth-1:0] corr_masked;
  logic [NumLayers-1:0][PowerWidth-1:0] power_masked;
  corr_t [NumLayers-1:0] corr_acc_q;
  corr_t [NumLayers-1:0] corr_next;
  logic [NumLayers-1:0][RsrpWidth-1:0] rsrp_q;
  logic finish_valid_q;
  logic finish_corr_q;
  corr_t [NumLayers-1:0] finish_corr;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      corr_masked[l] = beat_lane_en[l] ? corr_term[l] : '0;
      power_masked[l] = beat_lane_en[l] ? power_q[l] : '0;
      corr_next[l] = tag_q[3].start ? '0 : corr_acc_q[l];
      corr_next[l].re = corr_next[l].re + CorrWidth'($signed(corr_masked[l][TermWidth-1:0]));
      corr_next[l].im = corr_next[l].im +
          CorrWidth'($signed(corr_masked[l][2*TermWidth-1:TermWidth]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= 1'b0;
    end else if (flush_i) begin
      finish_valid_q <= 1'b0;
    end else begin
      finish_valid_q <= tag_q[3].valid && tag_q[3].finish;
    end
  end

  logic [NumLayers-1:0][RsrpWidth-1:0] rsrp_next;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      rsrp_next[l] = rsrp_q[l] + RsrpWidth'(power_masked[l]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      rsrp_q <= '0;
    end else if (tag_q[3].valid) begin
      rsrp_q <= rsrp_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[3].valid && tag_q[3].corr) begin
      corr_acc_q <= corr_next;
    end
    if (tag_q[3].valid && tag_q[3].finish) begin
      finish_corr_q <= tag_q[3].corr;
    end
  end

  // The accumulator holds a finished PRB's sum until the next PRB's first
  // correlation, at least two beats later, which the CFO stage reads it before.
  assign finish_corr = finish_corr_q ? corr_acc_q : '0;

  // cfo per PRB and layer
  logic cfo_valid;
  cfo_word_t cfo;
  logic [CfoAddrWidth-1:0] cfo_prb_q;
  logic [NumLayers-1:0][CfoSumWidth-1:0] cfo_sum_q;

  ckd_tint_cfo #(
      .NumLayers(NumLayers),
      .CorrWidth(CorrWidth)
  ) u_cfo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .valid_i   (finish_valid_q),
      .corr_i    (finish_corr),
      .layer_en_i(layer_en_q),
      .scale_i   (cfo_scale_q),
      .valid_o   (cfo_valid),
      .cfo_o     (cfo)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfo_prb_q <= '0;
    end else if (flush_i || job_start) begin
      cfo_prb_q <= '0;
    end else if (cfo_valid) begin
      cfo_prb_q <= cfo_prb_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      cfo_sum_q <= '0;
    end else if (cfo_valid) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        cfo_sum_q[l] <= cfo_sum_q[l] + CfoSumWidth'(cfo[l]);
      end
    end
  end

  assign write_done = cfo_valid && (cfo_prb_q == last_prb_q);

  // cfo RAM
  logic cfo_ram_req;
  logic [CfoAddrWidth-1:0] cfo_ram_addr;
  cfo_word_t cfo_ram_rdata;

  assign cfo_ram_req  = cfo_valid || serve_read;
  assign cfo_ram_addr = cfo_valid ? cfo_prb_q : CfoAddrWidth'(chan_req_i.prb);

  ckd_ram_sp #(
      .Words(CfoWords),
      .Width(CfoBits)
  ) u_cfo_ram (
      .clk_i  (clk_i),
      .req_i  (cfo_ram_req),
      .we_i   (cfo_valid),
      .addr_i (cfo_ram_addr),
      .wdata_i(cfo),
      .rdata_o(cfo_ram_rdata)
  );

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (flush_i) begin
      rsp_valid_q <= 1'b0;
    end else if (serve_read) begin
      rsp_valid_q <= 1'b1;
    end else if (chan_rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve_read) begin
      first_q <= chan_req_i.first;
    end
  end

  always_comb begin
    chan_rsp_o = '0;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (lane_en_q[l][a]) begin
          chan_rsp_o.h[l][a] = chan_ram_rdata[l][a];
        end
      end
      if (layer_en_q[l]) begin
        chan_rsp_o.cfo[l] = cfo_ram_rdata[l];
        chan_rsp_o.slope.slope[l] = slope_q.slope[l];
      end
      chan_rsp_o.sums.rsrp[l] = rsrp_q[l];
      chan_rsp_o.sums.cfo[l]  = cfo_sum_q[l];
    end
    chan_rsp_o.first = first_q;
  end

  assign chan_rsp_valid_o = rsp_valid_q;

  assign idle_o = ((state_q == TintIdle) || (state_q == TintServe)) && !rsp_valid_q;

`ifndef SYNTHESIS
  response_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    chan_rsp_valid_o && !chan_rsp_ready_i |=> chan_rsp_valid_o && $stable(
      chan_rsp_o
  ))
  else $error("ckd_tint: response changed while stalled");

  chan_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chan_accept |-> (chan_i.prb < job_i.prb_count) && (3'(chan_i.position) < job_i.num_positions))
  else $error("ckd_tint: channel transfer outside the allocation");

  request_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    serve_read |-> (chan_req_i.prb < job_i.prb_count)
      && (3'(chan_req_i.segment) < job_i.num_positions))
  else $error("ckd_tint: request outside the allocation");

  last_position_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chan_accept && last_position_in |-> chan_i.prb == (job_start ? '0 : ready_prbs_q))
  else $error("ckd_tint: last position out of PRB order");

  positions_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chan_accept && !job_start |-> chan_i.position >= position_q)
  else $error("ckd_tint: positions out of order");

  one_ram_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {chan_accept, sweep_read, serve_read}
  ))
  else $error("ckd_tint: channel RAM accessed twice in one cycle");

  cfo_write_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfo_valid |-> !serve_read)
  else $error("ckd_tint: CFO RAM written during service");

  for (genvar l = 0; l < NumLayers; l++) begin : g_lane_check
    disabled_lane_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_q[3].valid && !beat_lane_en[l] |-> corr_masked[l] == '0 && power_masked[l] == '0)
    else $error("ckd_tint: disabled lane of layer %0d contributes a value", l);
    for (genvar a = 0; a < NumAntennas; a++) begin : g_response
      disabled_response_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        chan_rsp_valid_o && !lane_en_q[l][a] |-> chan_rsp_o.h[l][a] == '0)
      else $error("ckd_tint: disabled lane %0d/%0d in a response", l, a);
    end
  end

  // A slot holds two antennas in turn, so it may change only when an enabled
  // lane is loaded. The slots of a disabled layer hold for the whole job.
  for (genvar l = 0; l < NumLayers; l++) begin : g_held
    for (genvar h = 0; h < Held; h++) begin : g_slot
      cplx16_t current_past_q;
      cplx16_t previous_past_q;
      logic held_q;

      always_ff @(posedge clk_i) begin
        current_past_q <= current_q[l][h];
        previous_past_q <= previous_q[l][h];
        held_q <= rst_ni &&
            !(tag_q[0].valid && tag_q[0].load && lane_en_q[l][tag_q[0].beat+BeatWidth'(h)]);
      end

      operands_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q |-> current_q[l][h] == current_past_q && previous_q[l][h] == previous_past_q)
      else $error("ckd_tint: layer %0d slot %0d loaded for a disabled lane", l, h);
    end
  end

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {chan_valid_i, chan_req_valid_i, chan_rsp_ready_i}
  ))
  else $error("ckd_tint: handshake input is unknown");

  logic sweep_busy;
  logic cfo_slots_busy;

  always_comb begin
    sweep_busy = 1'b0;
    for (int unsigned stage = 0; stage < SweepStages; stage++) begin
      sweep_busy = sweep_busy || tag_q[stage].valid;
    end
    cfo_slots_busy = u_cfo.scale_slot_q.valid;
    for (int unsigned stage = 0; stage < $size(u_cfo.slot_q); stage++) begin
      cfo_slots_busy = cfo_slots_busy || u_cfo.slot_q[stage].valid;
    end
  end

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (state_q != TintCollect) && (state_q != TintDrain) && !sweep_busy &&
        !finish_valid_q && (finish_wait_q == '0) && !u_cfo.reduce_valid_q &&
        !u_cfo.cordic_in_valid_q && !u_cfo.serial_q && !cfo_slots_busy && !u_cfo.cfo_valid_q &&
        (u_cfo.cordic_flight_q == '0) && !rsp_valid_q)
  else $error("ckd_tint: idle while a sweep, a CFO or a response still holds work");
`endif

endmodule
