module ckd_dmrs
  import ckd_pkg::*;
  import ckd_dmrs_jump_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  job_t        job_i,
    input  logic        pilot_cmd_valid_i,
    output logic        pilot_cmd_ready_o,
    // last flags are not needed, the PRB range closes each command
    /* verilator lint_off UNUSEDSIGNAL */
    input  gather_cmd_t pilot_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        seq_fill_valid_i,
    output logic        seq_fill_ready_o,
    input  seq_fill_t   seq_fill_i,
    output logic        pilot_valid_o,
    input  logic        pilot_ready_i,
    output pilot_t      pilot_o,
    output logic        ptrs_ref_valid_o,
    input  logic        ptrs_ref_ready_i,
    output ptrs_ref_t   ptrs_ref_o,
    output logic        idle_o
);

  localparam int unsigned Layers = Cfg.NumLayers;
  localparam int unsigned Engines = 2 * Layers;
  localparam int unsigned ChunkWidth = $clog2(ChunkPrbs) > 0 ? $clog2(ChunkPrbs) : 1;
  localparam int unsigned ScInPrbWidth = 4;
  localparam int unsigned PositionCycles = 32;
  localparam int unsigned BitsPerBlock = 4;
  // largest DFT-s-OFDM allocation, 270 PRBs of 6 values in words of 8
  localparam int unsigned MaxDftsPrbs = 270;
  localparam int unsigned SeqWords = (6 * MaxDftsPrbs + 7) / 8;
  localparam int unsigned SeqWordWidth = $clog2(SeqWords);
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned SeqValueWidth = 11;

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [ScInPrbWidth-1:0] sc_in_prb_t;

  typedef enum logic [1:0] {
    PrepIdle,
    PrepCinit,
    PrepJump,
    PrepReady
  } prep_state_e;

  // command capture and positioning
  prep_state_e                     prep_state_q;
  symbol_t                         prep_symbol_q;
  logic                            prep_pair_q;
  logic                            prep_capture_q;
  logic                            cmd_accept;
  logic                            ptrs_cmd;
  logic                            ptrs_cmd_ready;
  logic                            ptrs_busy;
  logic                            cinit_valid;
  logic                            jump_done;
  logic                            handoff;
  logic                            seq_ok;

  // sequence banks: single-symbol commands take the banks in turn, a pair takes both
  logic                            dfts_q;
  logic        [ SeqWordWidth-1:0] seq_last_word_q;
  logic        [SeqValueWidth-1:0] seq_values;
  logic                            cmd_bank_q;
  logic                            emit_bank_q;
  logic        [              1:0] seq_full;
  logic                            seq_busy;

  assign seq_values = (SeqValueWidth'(job_i.prb_count) << 2) +
      (SeqValueWidth'(job_i.prb_count) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfts_q <= 1'b0;
      seq_last_word_q <= '0;
    end else begin
      dfts_q <= job_i.dfts;
      seq_last_word_q <= SeqWordWidth'((seq_values - 1'b1) >> LaneWidth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_bank_q  <= 1'b0;
      emit_bank_q <= 1'b0;
    end else if (flush_i) begin
      cmd_bank_q  <= 1'b0;
      emit_bank_q <= 1'b0;
    end else if (handoff) begin
      cmd_bank_q  <= cmd_bank_q ^ (dfts_q && !prep_pair_q);
      emit_bank_q <= cmd_bank_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q   <= PrepIdle;
      prep_symbol_q  <= '0;
      prep_pair_q    <= 1'b0;
      prep_capture_q <= 1'b0;
    end else if (flush_i) begin
      prep_state_q <= PrepIdle;
    end else begin
      unique case (prep_state_q)
        PrepIdle: begin
          if (cmd_accept) begin
            prep_state_q   <= PrepCinit;
            prep_symbol_q  <= pilot_cmd_i.symbol;
            prep_pair_q    <= pilot_cmd_i.pair;
            prep_capture_q <= pilot_cmd_i.pass == PassEst1 && pilot_cmd_i.position == '0;
          end
        end
        PrepCinit: begin
          if (cinit_valid) begin
            prep_state_q <= PrepJump;
          end
        end
        PrepJump: begin
          if (jump_done) begin
            prep_state_q <= PrepReady;
          end
        end
        PrepReady: begin
          if (handoff) begin
            prep_state_q <= PrepIdle;
          end
        end
      endcase
    end
  end

  // c_init and start bit
  gold_state_t [ MaxLayers-1:0][1:0] cinit;
  logic        [JumpStages-1:0]      offset;

  ckd_dmrs_cinit #(
      .Cfg(Cfg)
  ) u_cinit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .job_i   (job_i),
      .start_i (cmd_accept),
      .symbol_i(pilot_cmd_i.symbol),
      .valid_o (cinit_valid),
      .cinit_o (cinit),
      .offset_o(offset)
  );

  // jump ahead, engine 2k + s holds layer k at symbol s of the pair
  gold_state_t [Engines-1:0] jump_init;
  gold_state_t [Engines-1:0] jump_x2;
  gold_state_t               jump_x1;
  logic        [Engines-1:0] jump_enable;

  for (genvar layer = 0; layer < Layers; layer++) begin : g_engine
    for (genvar symbol = 0; symbol < 2; symbol++) begin : g_symbol
      assign jump_init[2*layer+symbol] = cinit[layer][symbol];
      assign jump_enable[2*layer+symbol] = job_i.layer_enable[layer] &&
          (symbol == 0 || prep_pair_q);
    end
  end

  ckd_dmrs_jump #(
      .Engines(Engines)
  ) u_jump (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .start_i  (cinit_valid && prep_state_q == PrepCinit),
      .offset_i (offset),
      .enable_i (jump_enable),
      .x2_init_i(jump_init),
      .done_o   (jump_done),
      .x1_o     (jump_x1),
      .x2_o     (jump_x2)
  );

  // emission over the PRB range
  logic       emit_valid_q;
  symbol_t    emit_symbol_q;
  logic       emit_pair_q;
  logic       emit_capture_q;
  sc_t        sc_q;
  sc_in_prb_t sc_in_prb_q;
  prb_t       prb_q;
  prb_t       prb_last_q;
  chunk_t     chunk_index_q;
  sc_t        chunk_sc_q;
  prb_t       chunk_prb_q;
  logic       second_q;
  logic       skid_ready;
  logic       b_ready;
  logic       emit_fire;
  logic       prb_end;
  logic       last_prb;
  logic       chunk_end;
  logic       entry_last;
  sc_t        first_sc;

  assign emit_fire = emit_valid_q && b_ready;
  assign prb_end = sc_in_prb_q == sc_in_prb_t'(SubcarriersPerPrb - 1);
  assign last_prb = prb_q == prb_last_q;
  assign chunk_end = prb_end && (chunk_index_q == chunk_t'(ChunkPrbs - 1) || last_prb);
  assign entry_last = prb_end && last_prb && (!emit_pair_q || second_q);
  // a pair waits for the previous pair to release both banks
  assign seq_ok = !dfts_q || (prep_pair_q ? ((&seq_full) && !emit_valid_q) : seq_full[cmd_bank_q]);

  assign handoff = prep_state_q == PrepReady && seq_ok &&
      (!emit_valid_q || (emit_fire && entry_last));
  assign first_sc = (sc_t'(job_i.prb_start) << 3) + (sc_t'(job_i.prb_start) << 2);

  // a PT-RS command waits for the estimation pilots ahead of it, so the store is complete
  assign ptrs_cmd = pilot_cmd_i.pass == PassPtrs;
  assign pilot_cmd_ready_o = prep_state_q == PrepIdle &&
      (!ptrs_cmd || (ptrs_cmd_ready && !emit_valid_q));
  assign cmd_accept = pilot_cmd_valid_i && pilot_cmd_ready_o && !ptrs_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q   <= 1'b0;
      emit_symbol_q  <= '0;
      emit_pair_q    <= 1'b0;
      emit_capture_q <= 1'b0;
      sc_q           <= '0;
      sc_in_prb_q    <= '0;
      prb_q          <= '0;
      prb_last_q     <= '0;
      chunk_index_q  <= '0;
      chunk_sc_q     <= '0;
      chunk_prb_q    <= '0;
      second_q       <= 1'b0;
    end else if (flush_i) begin
      emit_valid_q <= 1'b0;
    end else if (handoff) begin
      emit_valid_q   <= 1'b1;
      emit_symbol_q  <= prep_symbol_q;
      emit_pair_q    <= prep_pair_q;
      emit_capture_q <= prep_capture_q;
      sc_q           <= first_sc;
      sc_in_prb_q    <= '0;
      prb_q          <= job_i.prb_start;
      prb_last_q     <= job_i.prb_start + job_i.prb_count - 1'b1;
      chunk_index_q  <= '0;
      chunk_sc_q     <= first_sc;
      chunk_prb_q    <= job_i.prb_start;
      second_q       <= 1'b0;
    end else if (emit_fire) begin
      if (entry_last) begin
        emit_valid_q <= 1'b0;
      end else if (!prb_end) begin
        sc_q        <= sc_q + 1'b1;
        sc_in_prb_q <= sc_in_prb_q + 1'b1;
      end else if (emit_pair_q && chunk_end && !second_q) begin
        // replay the chunk on the second symbol of the pair
        second_q      <= 1'b1;
        sc_q          <= chunk_sc_q;
        sc_in_prb_q   <= '0;
        prb_q         <= chunk_prb_q;
        chunk_index_q <= '0;
      end else begin
        sc_q          <= sc_q + 1'b1;
        sc_in_prb_q   <= '0;
        prb_q         <= prb_q + 1'b1;
        chunk_index_q <= chunk_end ? '0 : chunk_index_q + 1'b1;
        if (chunk_end) begin
          second_q    <= 1'b0;
          chunk_sc_q  <= sc_q + 1'b1;
          chunk_prb_q <= prb_q + 1'b1;
        end
      end
    end
  end

  // cdm group pattern within the PRB
  sc_in_prb_t                 sc_in_half;
  logic                       block_end;
  logic       [MaxLayers-1:0] present;
  logic       [MaxLayers-1:0] kprime;

  assign sc_in_half = sc_in_prb_q >= sc_in_prb_t'(SubcarriersPerPrb / 2) ?
      sc_in_prb_q - sc_in_prb_t'(SubcarriersPerPrb / 2) : sc_in_prb_q;

  always_comb begin
    if (job_i.dmrs_type2) begin
      block_end = sc_in_half == sc_in_prb_t'(SubcarriersPerPrb / 2 - 1);
    end else begin
      block_end = sc_in_prb_q[0];
    end
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      present[layer] = 1'b0;
      kprime[layer]  = 1'b0;
      if (layer < Layers && job_i.layer_enable[layer]) begin
        if (job_i.dmrs_type2) begin
          present[layer] = sc_in_half == sc_in_prb_t'(job_i.layer[layer].delta) ||
              sc_in_half == sc_in_prb_t'(job_i.layer[layer].delta) + 1'b1;
          kprime[layer] = sc_in_half == sc_in_prb_t'(job_i.layer[layer].delta) + 1'b1;
        end else begin
          present[layer] = sc_in_prb_q[0] == job_i.layer[layer].delta[0] &&
              job_i.layer[layer].delta[2:1] == 2'b00;
          kprime[layer] = sc_in_prb_q[1];
        end
      end
    end
  end

  // gold generators step once per block of 2 subcarriers (type 1) or 6 (type 2),
  // so every cdm group in the block reads the same bits; in type 2 the k' = 1
  // pilot takes the upper pair
  logic [MaxLayers-1:0][BitsPerBlock-1:0] gold_bits;
  gold_state_t [MaxLayers-1:0][1:0] load_x2;

  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_load
    for (genvar symbol = 0; symbol < 2; symbol++) begin : g_symbol
      if (layer < Layers) begin : g_lane
        assign load_x2[layer][symbol] = jump_x2[2*layer+symbol];
      end else begin : g_absent
        assign load_x2[layer][symbol] = '0;
      end
    end
  end

  ckd_dmrs_gold #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (handoff),
      .load_pair_i(prep_pair_q),
      .enable_i   (job_i.layer_enable),
      .x1_i       (jump_x1),
      .x2_i       (load_x2),
      .advance_i  (emit_fire && block_end),
      .second_i   (second_q),
      .wide_i     (job_i.dmrs_type2),
      .bits_o     (gold_bits)
  );

  // qpsk signs with the w_f and w_t covers
  pilot_t                 pilot_d;
  logic   [MaxLayers-1:0] upper;
  logic   [MaxLayers-1:0] flip;

  always_comb begin
    pilot_d        = '0;
    pilot_d.sc     = sc_q;
    pilot_d.symbol = emit_symbol_q + symbol_t'(second_q);
    pilot_d.second = second_q;
    pilot_d.last   = entry_last;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      upper[layer] = job_i.dmrs_type2 && kprime[layer];
      flip[layer] = (job_i.layer[layer].wf_neg && kprime[layer]) ^
          (job_i.layer[layer].wt_neg && second_q);
      pilot_d.layer[layer].present = present[layer];
      pilot_d.layer[layer].neg_i = present[layer] && !dfts_q &&
          ((upper[layer] ? gold_bits[layer][2] : gold_bits[layer][0]) ^ flip[layer]);
      pilot_d.layer[layer].neg_q = present[layer] && !dfts_q &&
          ((upper[layer] ? gold_bits[layer][3] : gold_bits[layer][1]) ^ flip[layer]);
    end
  end

  logic b_valid_q;
  pilot_t b_pilot_q;
  logic b_seq_q;
  logic b_bank_q;
  logic [LaneWidth-1:0] b_lane_q;
  pilot_t pilot_out;

  // sequence pilots: the RAM word is read at the first value it holds and stays on the
  // RAM output while stage b takes its values, so each word is read once per symbol
  // the comb makes the lowest bit redundant
  /* verilator lint_off UNUSEDSIGNAL */
  sc_t k;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seq_bank;
  logic seq_read;
  logic [1:0] seq_release;
  cplx16_t seq_value;

  assign k = sc_q - first_sc;
  assign seq_bank = emit_pair_q ? second_q : emit_bank_q;
  assign seq_read = emit_fire && dfts_q && present[0] && (k[LaneWidth:1] == '0);

  always_comb begin
    seq_release = '0;
    if (emit_fire && entry_last && dfts_q) begin
      if (emit_pair_q) begin
        seq_release = 2'b11;
      end else begin
        seq_release[emit_bank_q] = 1'b1;
      end
    end
  end

  ckd_dmrs_seq #(
      .Words(SeqWords)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .enable_i     (dfts_q),
      .last_word_i  (seq_last_word_q),
      .fill_valid_i (seq_fill_valid_i),
      .fill_ready_o (seq_fill_ready_o),
      .fill_i       (seq_fill_i),
      .full_o       (seq_full),
      .busy_o       (seq_busy),
      .release_i    (seq_release),
      .read_i       (seq_read),
      .read_bank_i  (seq_bank),
      .read_word_i  (SeqWordWidth'(k[ScWidth-1:LaneWidth+1])),
      .select_bank_i(b_bank_q),
      .select_lane_i(b_lane_q),
      .value_o      (seq_value)
  );

  // stage b meets the RAM output
  assign b_ready = !b_valid_q || skid_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (flush_i) begin
      b_valid_q <= 1'b0;
    end else if (b_ready) begin
      b_valid_q <= emit_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_fire) begin
      b_pilot_q <= pilot_d;
      b_seq_q   <= dfts_q && present[0];
      b_bank_q  <= seq_bank;
      b_lane_q  <= k[LaneWidth:1];
    end
  end

  always_comb begin
    pilot_out = b_pilot_q;
    pilot_out.seq_value = b_seq_q ? seq_value : '0;
  end

  // output skid, so the consumer's ready drives only the skid and not the
  // generator enables
  ckd_skid #(
      .T(pilot_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (b_valid_q),
      .in_ready_o (skid_ready),
      .in_i       (pilot_out),
      .out_valid_o(pilot_valid_o),
      .out_ready_i(pilot_ready_i),
      .out_o      (pilot_o)
  );

  // PT-RS references of the first DMRS symbol, {neg_i, neg_q} without covers
  logic [MaxLayers-1:0][1:0] uncovered;

  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      uncovered[layer] = upper[layer] ? {gold_bits[layer][2], gold_bits[layer][3]} :
          {gold_bits[layer][0], gold_bits[layer][1]};
    end
  end

  ckd_dmrs_ptrs #(
      .Cfg(Cfg)
  ) u_ptrs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .job_i         (job_i),
      .capture_i     (emit_fire && emit_capture_q && !second_q),
      .capture_prb_i (prb_q - job_i.prb_start),
      .capture_sc_i  (sc_in_prb_q),
      .capture_bits_i(uncovered),
      .cmd_valid_i   (pilot_cmd_valid_i && ptrs_cmd && prep_state_q == PrepIdle && !emit_valid_q),
      .cmd_ready_o   (ptrs_cmd_ready),
      .cmd_symbol_i  (pilot_cmd_i.symbol),
      .ref_valid_o   (ptrs_ref_valid_o),
      .ref_ready_i   (ptrs_ref_ready_i),
      .ref_o         (ptrs_ref_o),
      .busy_o        (ptrs_busy)
  );

  logic pilot_idle;

  assign pilot_idle = prep_state_q == PrepIdle && !emit_valid_q && !b_valid_q && !pilot_valid_o &&
      !seq_busy;
  assign idle_o = pilot_idle && !ptrs_busy;

`ifndef SYNTHESIS
  // pilots emitted for the command in progress
  int unsigned emitted_q;
  int unsigned cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= 0;
      cycles_q  <= 0;
    end else begin
      if (flush_i || handoff) begin
        emitted_q <= 0;
      end else if (emit_fire) begin
        emitted_q <= emitted_q + 1;
      end
      if (cmd_accept) begin
        cycles_q <= 1;
      end else if (prep_state_q != PrepIdle && prep_state_q != PrepReady) begin
        cycles_q <= cycles_q + 1;
      end
    end
  end

  logic stalled;
  logic [MaxLayers-1:0] disabled_clear;

  assign stalled = pilot_valid_o && !pilot_ready_i && !flush_i;

  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_disabled
    assign disabled_clear[layer] = (layer < Layers && job_i.layer_enable[layer]) ||
        pilot_o.layer[layer] == '0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> pilot_valid_o && $stable(
      pilot_o
  ))
  else $error("%m: pilot changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_fire && entry_last |->
      emitted_q + 1 == SubcarriersPerPrb * 32'(job_i.prb_count) * (emit_pair_q ? 32'd2 : 32'd1))
  else $error("%m: pilot count of a command differs from its RE positions");
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_valid_q |->
      sc_q >= first_sc &&
      32'(sc_q) < SubcarriersPerPrb * (32'(job_i.prb_start) + 32'(job_i.prb_count)))
  else $error("%m: pilot outside the PRB range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_valid_o |-> &disabled_clear)
  else $error("%m: a disabled layer has a pilot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_valid_o && !dfts_q |-> pilot_o.seq_value == '0)
  else $error("%m: sequence value in a CP-OFDM job");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pilot_valid_o && dfts_q |-> pilot_o.layer[0].neg_i == 1'b0 && pilot_o.layer[0].neg_q == 1'b0)
  else $error("%m: QPSK signs in a DFT-s-OFDM job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) jump_done |-> cycles_q <= PositionCycles)
  else $error("%m: layers positioned later than %0d cycles", PositionCycles);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_cmd_valid_i |->
      pilot_cmd_i.pass != PassData)
  else $error("%m: pilot command for a data pass");
`endif

`ifndef SYNTHESIS
  // gate lemmas, proven on the unit alone
  dmrs_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !pilot_valid_o)
  else $error("ckd_dmrs: pilot valid while idle");

  dmrs_ptrs_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !ptrs_ref_valid_o)
  else $error("ckd_dmrs: PT-RS reference valid while idle");

  dmrs_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && !pilot_cmd_valid_i && !seq_fill_valid_i |=> idle_o)
  else $error("ckd_dmrs: left idle without input");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (prep_state_q == PrepIdle) && (u_cinit.valid_q == '0) && !u_jump.busy_q &&
        !u_jump.done_q && !emit_valid_q && !b_valid_q && !u_skid.out_valid_q &&
        !u_skid.skid_valid_q && (u_seq.full_q == '0) && (u_seq.fill_word_q == '0) &&
        !u_ptrs.send_busy_q && !u_ptrs.capture_q && !u_ptrs.u_skid.out_valid_q &&
        !u_ptrs.u_skid.skid_valid_q)
  else $error("ckd_dmrs: idle while a command, a pilot or a sequence bank still holds work");
`endif

endmodule
