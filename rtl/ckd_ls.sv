module ckd_ls
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   flush_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t   job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   grid_valid_i,
    output logic   grid_ready_o,
    // symbol and position ends are taken from the pilot entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  grid_t  grid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   pilot_valid_i,
    output logic   pilot_ready_o,
    input  pilot_t pilot_i,
    input  logic   slope_valid_i,
    output logic   slope_ready_o,
    input  slope_t slope_i,
    output logic   ls_valid_o,
    input  logic   ls_ready_i,
    output ls_t    ls_o,
    output logic   resid_valid_o,
    input  logic   resid_ready_i,
    output resid_t resid_o,
    output logic   idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned LsWidth = 18;
  localparam int unsigned PilotShift = 14;
  localparam int unsigned PhaseWidth = 24;
  localparam int unsigned Stages = 9;
  localparam int unsigned RotateSlots = (NumLayers + 1) / 2;
  localparam int unsigned DelayWidth = 2;
  localparam int unsigned Slots = 3 * ChunkPrbs;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned ChunkWidth = (ChunkPrbs > 1) ? $clog2(ChunkPrbs) : 1;
  localparam int unsigned RemWidth = 4;
  // floor(k / 12) as (k * 5462) >> 16, exact for k below 4096
  localparam int unsigned PrbDivFactor = 5462;
  localparam int unsigned PrbDivShift = 16;
  localparam int unsigned PrbDivWidth = ScWidth + 13;
  localparam logic [RemWidth-1:0] RemUpper = 4'd6;
  localparam logic [RemWidth-1:0] RemLowerEnd = 4'd5;
  localparam logic [RemWidth-1:0] RemUpperEnd = 4'd11;

  if ((ChunkPrbs & (ChunkPrbs - 1)) != 0) begin : g_chunk_check
    $error("ckd_ls needs ChunkPrbs to be a power of two");
  end

  typedef struct packed {
    logic [MaxLayers-1:0] present;
    sc_t k;
    logic second;
    position_t position;
    pass_e pass;
    logic last;
    logic last_of_pass;
  } tag_t;

  typedef struct packed {
    cplx16_t [MaxAntennas-1:0] y;
    pilot_qpsk_t [MaxLayers-1:0] pilot;
    cplx16_t seq_value;
    sc_t sc;
    symbol_t symbol;
  } raw_t;

  typedef struct packed {
    logic kprime;
    logic [SlotWidth-1:0] slot;
    logic [PilotIndexWidth-1:0] index;
    prb_t prb;
    logic emit;
  } pilot_pos_t;

  tag_t [Stages-1:0] tag_q;
  raw_t [2:0] raw_q;
  sc_t k_in;
  logic [MaxLayers-1:0] in_present;
  prb_t prb1_q;
  logic [PrbDivWidth-1:0] prb_product;
  prb_t prb2_q;
  logic [RemWidth-1:0] rem2_q;
  logic [RemWidth-1:0] rem_next;
  logic [NumAntennas-1:0][2*LsWidth-1:0] seq_ls;
  pilot_pos_t [Stages-1:3] pos_q;
  pilot_pos_t pos_next;
  logic [NumAntennas-1:0][2*LsWidth-1:0] seq_ls3_q;
  logic upper_half;
  logic [NumLayers-1:0][NumAntennas-1:0][2*LsWidth-1:0] rotated;
  cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] estimate;
  logic [PilotIndexWidth-1:0] emit_index_q;
  prb_t emit_prb_q;
  position_t emit_position_q;
  pass_e emit_pass_q;
  logic emit_last_q;
  logic emit_last_of_pass_q;
  ls_t ls_push;
  logic [1:0] cdm_group;
  logic [RemWidth-1:0] rem_half;
  logic resid_re;
  logic resid_last;
  resid_t resid_push;
  logic [ChunkWidth-1:0] chunk_prb;
  logic [SlotWidth-1:0] chunk_slot;

  // job constants
  logic type2_q;
  logic double_q;
  logic dfts_q;
  logic [1:0] cdm_no_data_q;
  sc_t first_sc_q;
  prb_t last_prb_q;
  position_t last_position_q;
  logic [RemWidth-1:0] last_resid_q;
  logic [NumLayers-1:0] layer_en_q;
  logic [NumLayers-1:0][NumAntennas-1:0] lane_en_q;
  logic [RotateSlots-1:0][DelayWidth-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type2_q         <= 1'b0;
      double_q        <= 1'b0;
      dfts_q          <= 1'b0;
      cdm_no_data_q   <= '0;
      first_sc_q      <= '0;
      last_prb_q      <= '0;
      last_position_q <= '0;
      last_resid_q    <= '0;
      layer_en_q      <= '0;
      lane_en_q       <= '0;
      delay_q         <= '0;
    end else begin
      type2_q         <= job_i.dmrs_type2;
      double_q        <= job_i.double_symbol;
      dfts_q          <= job_i.dfts;
      cdm_no_data_q   <= job_i.cdm_no_data;
      first_sc_q      <= (sc_t'(job_i.prb_start) << 3) + (sc_t'(job_i.prb_start) << 2);
      last_prb_q      <= job_i.prb_count - 1'b1;
      last_position_q <= position_t'(job_i.num_positions - 1'b1);
      // last residual RE of a PRB
      case ({
        job_i.dmrs_type2, job_i.cdm_no_data
      })
        3'b001:  last_resid_q <= 4'd10;
        3'b101:  last_resid_q <= 4'd7;
        3'b110:  last_resid_q <= 4'd9;
        default: last_resid_q <= 4'd11;
      endcase
      // the second layer of a rotator slot waits while it shares its REs with the first
      for (int unsigned slot = 0; slot < RotateSlots; slot++) begin
        delay_q[slot] <= '0;
        if (2 * slot + 1 < NumLayers && job_i.layer_enable[2*slot] &&
            job_i.layer_enable[2*slot+1] &&
            job_i.layer[2*slot].cdm_group == job_i.layer[2*slot+1].cdm_group) begin
          delay_q[slot] <= job_i.dmrs_type2 ? 2'd2 : 2'd1;
        end
      end
      for (int unsigned l = 0; l < NumLayers; l++) begin
        layer_en_q[l] <= job_i.layer_enable[l];
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          lane_en_q[l][a] <= job_i.layer_enable[l] && job_i.antenna_enable[a];
        end
      end
    end
  end

  // flow control
  logic advance;
  logic accept;
  logic slope_ok;
  logic ls_push_ready;
  logic resid_push_ready;
  logic slope_held_q;
  logic [NumLayers-1:0][PhaseWidth-1:0] slope_q;
  logic [Stages-1:0] valid_q;
  logic emit_q;

  // an RE whose first-layer pilot would meet a delayed second-layer value of the RE D
  // slots ahead waits one cycle; without bubbles the DMRS pattern keeps them apart
  logic slot_clash;

  always_comb begin
    slot_clash = 1'b0;
    for (int unsigned slot = 0; slot < RotateSlots; slot++) begin
      if (2 * slot + 1 < NumLayers && delay_q[slot] != '0) begin
        if (pilot_i.layer[2*slot].present && valid_q[delay_q[slot]-1] &&
            tag_q[delay_q[slot]-1].present[2*slot+1]) begin
          slot_clash = 1'b1;
        end
      end
    end
  end

  assign advance = ls_push_ready && resid_push_ready;
  assign slope_ok = ((grid_i.pass != PassEst2) || slope_held_q) && !slot_clash;
  assign accept = advance && grid_valid_i && pilot_valid_i && slope_ok;
  assign grid_ready_o = advance && pilot_valid_i && slope_ok;
  assign pilot_ready_o = advance && grid_valid_i && slope_ok;
  assign slope_ready_o = !slope_held_q;

  // slope, held through pass 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_held_q <= 1'b0;
    end else if (flush_i) begin
      slope_held_q <= 1'b0;
    end else if (slope_valid_i && slope_ready_o) begin
      slope_held_q <= 1'b1;
    end else if (accept && grid_i.pass == PassEst2 && grid_i.last_of_pass) begin
      slope_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      if (slope_valid_i && slope_ready_o && layer_en_q[l]) begin
        slope_q[l] <= unsigned'(slope_i.slope[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      emit_q  <= 1'b0;
    end else if (flush_i) begin
      valid_q <= '0;
      emit_q  <= 1'b0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], accept};
      emit_q  <= valid_q[Stages-1] && pos_q[Stages-1].emit && (!double_q || tag_q[Stages-1].second);
    end
  end

  // stage 0: input
  assign k_in = pilot_i.sc - first_sc_q;

  always_comb begin
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      in_present[l] = pilot_i.layer[l].present;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        tag_q[0].present[l] <= pilot_i.layer[l].present;
      end
      tag_q[0].k            <= k_in;
      tag_q[0].second       <= grid_i.second;
      tag_q[0].position     <= grid_i.position;
      tag_q[0].pass         <= grid_i.pass;
      tag_q[0].last         <= pilot_i.last;
      tag_q[0].last_of_pass <= grid_i.last_of_pass;
      raw_q[0].y            <= grid_i.re;
      raw_q[0].pilot        <= pilot_i.layer;
      raw_q[0].seq_value    <= pilot_i.seq_value;
      raw_q[0].sc           <= pilot_i.sc;
      raw_q[0].symbol       <= pilot_i.symbol;
    end
  end

  // stage 1: PRB index

  assign prb_product = PrbDivWidth'(tag_q[0].k) * PrbDivWidth'(PrbDivFactor);

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[0]) begin
      tag_q[1] <= tag_q[0];
      raw_q[1] <= raw_q[0];
      prb1_q   <= prb_t'(prb_product >> PrbDivShift);
    end
  end

  // stage 2: subcarrier within the PRB

  assign rem_next = RemWidth'(tag_q[1].k - ((sc_t'(prb1_q) << 3) + (sc_t'(prb1_q) << 2)));

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[1]) begin
      tag_q[2] <= tag_q[1];
      raw_q[2] <= raw_q[1];
      prb2_q   <= prb1_q;
      rem2_q   <= rem_next;
    end
  end

  // sequence pilots, layer 0 only. A DFT-s-OFDM job has one layer, so the last rotator
  // slot forms its LS values; 2y with the ramp shift of 15 rounds like y with 14.
  logic [NumAntennas-1:0][2*LsWidth-1:0] rotate_seq_ls;

  if (NumLayers < 3) begin : g_seq_own
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      ckd_cmul #(
          .AWidth  (16),
          .BWidth  (16),
          .OutWidth(LsWidth),
          .Shift   (PilotShift)
      ) u_seq (
          .clk_i (clk_i),
          .en_i  (advance && dfts_q && lane_en_q[0][a]),
          .conj_i(1'b1),
          .a_i   (raw_q[0].y[a]),
          .b_i   (raw_q[0].seq_value),
          .p_o   (seq_ls[a])
      );
    end
  end else begin : g_seq_shared
    assign seq_ls = rotate_seq_ls;
  end

  // stage 3: LS values and pilot position
  assign upper_half = (rem2_q >= RemUpper);
  // chunks start at multiples of ChunkPrbs from the first PRB
  assign chunk_prb  = (ChunkPrbs > 1) ? ChunkWidth'(prb2_q) : '0;
  assign chunk_slot = SlotWidth'(chunk_prb) << 1;

  always_comb begin
    pos_next.prb = prb2_q;
    if (type2_q) begin
      pos_next.kprime = tag_q[2].k[0];
      pos_next.index  = {prb2_q, upper_half};
      pos_next.emit   = (rem2_q == RemLowerEnd) || (rem2_q == RemUpperEnd);
      pos_next.slot   = chunk_slot + SlotWidth'(upper_half);
    end else begin
      pos_next.kprime = tag_q[2].k[1];
      pos_next.index  = PilotIndexWidth'(tag_q[2].k >> 2);
      pos_next.emit   = (tag_q[2].k[1:0] == 2'd3);
      pos_next.slot   = chunk_slot + SlotWidth'(chunk_prb) + SlotWidth'(rem2_q >> 2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[2]) begin
      tag_q[3] <= tag_q[2];
      pos_q[3] <= pos_next;
    end
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_seq_ls
    always_ff @(posedge clk_i) begin
      if (advance && valid_q[2] && dfts_q && tag_q[2].present[0] && lane_en_q[0][a]) begin
        seq_ls3_q[a] <= seq_ls[a];
      end
    end
  end

  // stages 4 to 8: ramp removal, and the sequence multiply of the last rotator slot
  ckd_ls_rotate #(
      .Cfg       (Cfg),
      .LsWidth   (LsWidth),
      .PhaseWidth(PhaseWidth),
      .DelayWidth(DelayWidth)
  ) u_rotate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .job_i           (job_i),
      .advance_i       (advance),
      .layer_en_i      (layer_en_q),
      .lane_en_i       (lane_en_q),
      .dfts_i          (dfts_q),
      .delay_i         (delay_q),
      .slope_i         (slope_q),
      .accept_i        (accept),
      .in_present_i    (in_present),
      .in_k_i          (k_in),
      .in_pass_i       (grid_i.pass),
      .in_re_i         (grid_i.re),
      .in_seq_value_i  (pilot_i.seq_value),
      .valid_i         (valid_q[3:0]),
      .stage0_present_i(tag_q[0].present),
      .stage0_k_i      (tag_q[0].k),
      .stage0_pass_i   (tag_q[0].pass),
      .stage1_present_i(tag_q[1].present),
      .stage1_k_i      (tag_q[1].k),
      .stage1_pass_i   (tag_q[1].pass),
      .stage2_y_i      (raw_q[2].y),
      .stage2_pilot_i  (raw_q[2].pilot),
      .stage3_present_i(tag_q[3].present),
      .seq_ls_i        (seq_ls3_q),
      .rotated_o       (rotated),
      .seq_ls_o        (rotate_seq_ls)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 4; stage < Stages; stage++) begin
      if (advance && valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
        pos_q[stage] <= pos_q[stage-1];
      end
    end
  end

  // stage 8: despreading

  for (genvar l = 0; l < MaxLayers; l++) begin : g_despread
    if (l < NumLayers) begin : g_used
      cplx16_t [NumAntennas-1:0] layer_estimate;

      ckd_ls_despread #(
          .Cfg    (Cfg),
          .LsWidth(LsWidth),
          .Slots  (Slots)
      ) u_despread (
          .clk_i(clk_i),
          .en_i(advance),
          .lane_en_i(lane_en_q[l]),
          .double_i(double_q),
          .read_i     (valid_q[Stages-2] && tag_q[Stages-2].present[l] && double_q &&
                       tag_q[Stages-2].second && pos_q[Stages-2].kprime),
          .read_slot_i(pos_q[Stages-2].slot),
          .valid_i(valid_q[Stages-1] && tag_q[Stages-1].present[l]),
          .kprime_i(pos_q[Stages-1].kprime),
          .second_i(tag_q[Stages-1].second),
          .slot_i(pos_q[Stages-1].slot),
          .v_i(rotated[l]),
          .est_o(layer_estimate)
      );

      for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
        if (a < NumAntennas) begin : g_antenna_used
          assign estimate[l][a] = layer_estimate[a];
        end else begin : g_antenna_unused
          assign estimate[l][a] = '0;
        end
      end
    end else begin : g_unused
      assign estimate[l] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[Stages-1]) begin
      emit_index_q        <= pos_q[Stages-1].index;
      emit_prb_q          <= pos_q[Stages-1].prb;
      emit_position_q     <= tag_q[Stages-1].position;
      emit_pass_q         <= tag_q[Stages-1].pass;
      emit_last_q         <= tag_q[Stages-1].last;
      emit_last_of_pass_q <= tag_q[Stages-1].last_of_pass;
    end
  end

  // LS output

  always_comb begin
    ls_push.h            = estimate;
    ls_push.index        = emit_index_q;
    ls_push.prb          = emit_prb_q;
    ls_push.position     = emit_position_q;
    ls_push.pass         = emit_pass_q;
    ls_push.first        = (emit_index_q == '0);
    ls_push.last         = emit_last_q;
    ls_push.last_of_pass = emit_last_of_pass_q;
  end

  ckd_skid #(
      .T(ls_t)
  ) u_ls_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (emit_q && advance),
      .in_ready_o (ls_push_ready),
      .in_i       (ls_push),
      .out_valid_o(ls_valid_o),
      .out_ready_i(ls_ready_i),
      .out_o      (ls_o)
  );

  // residual output, pass 2 REs of the CDM groups without data

  assign rem_half = upper_half ? rem2_q - RemUpper : rem2_q;
  assign cdm_group = type2_q ? 2'(rem_half >> 1) : {1'b0, tag_q[2].k[0]};
  assign resid_re = valid_q[2] && (tag_q[2].pass == PassEst2) && (cdm_group < cdm_no_data_q);
  assign resid_last = (prb2_q == last_prb_q) && (rem2_q == last_resid_q)
      && (!double_q || tag_q[2].second);

  always_comb begin
    resid_push.y            = raw_q[2].y;
    resid_push.pilot        = raw_q[2].pilot;
    resid_push.seq_value    = raw_q[2].seq_value;
    resid_push.sc           = raw_q[2].sc;
    resid_push.symbol       = raw_q[2].symbol;
    resid_push.second       = tag_q[2].second;
    resid_push.position     = tag_q[2].position;
    resid_push.last         = resid_last;
    resid_push.last_of_pass = resid_last && (tag_q[2].position == last_position_q);
  end

  ckd_skid #(
      .T(resid_t)
  ) u_resid_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (resid_re && advance),
      .in_ready_o (resid_push_ready),
      .in_i       (resid_push),
      .out_valid_o(resid_valid_o),
      .out_ready_i(resid_ready_i),
      .out_o      (resid_o)
  );

  assign idle_o = !(|valid_q) && !emit_q && !ls_valid_o && !resid_valid_o;

`ifndef SYNTHESIS
  ls_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ls_valid_o && !ls_ready_i |=> ls_valid_o && $stable(
      ls_o
  ))
  else $error("ckd_ls: LS output changed while stalled");

  resid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    resid_valid_o && !resid_ready_i |=> resid_valid_o && $stable(
      resid_o
  ))
  else $error("ckd_ls: residual output changed while stalled");

  streams_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (pilot_i.sc == grid_i.sc) && (pilot_i.second == grid_i.second))
  else $error("ckd_ls: grid and pilot entries out of step");

  estimation_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grid_valid_i |-> grid_i.pass != PassData)
  else $error("ckd_ls: detection data on the estimation stream");

  slope_before_pass2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && grid_i.pass == PassEst2 |-> slope_held_q)
  else $error("ckd_ls: pass 2 RE without a slope");

  subcarrier_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> k_in < ((sc_t'(job_i.prb_count) << 3) + (sc_t'(job_i.prb_count) << 2)))
  else $error("ckd_ls: subcarrier outside the allocation");

  for (genvar l = 0; l < MaxLayers; l++) begin : g_lane_check
    for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
      disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ls_valid_o && !(job_i.layer_enable[l] && job_i.antenna_enable[a]) |-> ls_o.h[l][a] == '0)
      else $error("ckd_ls: disabled lane %0d/%0d contributes a value", l, a);
    end
  end

  // operands of unused lanes, compared with their values one cycle earlier once the job
  // has left the lane unused for two cycles
  for (genvar l = 0; l < NumLayers; l++) begin : g_slope_held
    logic [PhaseWidth-1:0] slope_past_q;
    logic [1:0] unused_q;

    always_ff @(posedge clk_i) begin
      slope_past_q <= slope_q[l];
      unused_q <= {unused_q[0], rst_ni && !job_i.layer_enable[l]};
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) &unused_q |-> slope_q[l] == slope_past_q)
    else $error("%m: slope of a disabled layer moved");
  end

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {grid_valid_i, pilot_valid_i, slope_valid_i, ls_ready_i, resid_ready_i}
  ))
  else $error("ckd_ls: handshake input is unknown");
`endif

`ifndef SYNTHESIS
  // gate lemmas, proven on the unit alone
  ls_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !ls_valid_o && !resid_valid_o)
  else $error("ckd_ls: output valid while idle");

  ls_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && !(grid_valid_i && pilot_valid_i) |=> idle_o)
  else $error("ckd_ls: left idle without input");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (valid_q == '0) && !emit_q && !u_ls_skid.out_valid_q &&
        !u_ls_skid.skid_valid_q && !u_resid_skid.out_valid_q && !u_resid_skid.skid_valid_q)
  else $error("ckd_ls: idle while an RE or an output still holds work");

  // last entry of the second estimation pass in and out, and entries taken after it
  logic est_end_in_q;
  logic est_late_q;
  logic est_end_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_end_in_q  <= 1'b0;
      est_late_q    <= 1'b0;
      est_end_out_q <= 1'b0;
    end else if (flush_i) begin
      est_end_in_q  <= 1'b0;
      est_late_q    <= 1'b0;
      est_end_out_q <= 1'b0;
    end else begin
      if (grid_valid_i && grid_ready_o && (grid_i.pass == PassEst2) && grid_i.last_of_pass) begin
        est_end_in_q <= 1'b1;
      end
      if (grid_valid_i && grid_ready_o && est_end_in_q) begin
        est_late_q <= 1'b1;
      end
      if (ls_valid_o && ls_ready_i && (ls_o.pass == PassEst2) && ls_o.last_of_pass) begin
        est_end_out_q <= 1'b1;
      end
    end
  end

  ls_end_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_end_out_q |-> est_end_in_q)
  else $error("ckd_ls: last estimate of the pass out before its grid entry");

  ls_est_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    est_end_out_q && !est_late_q |-> !ls_valid_o && !(|valid_q) && !emit_q)
  else $error("ckd_ls: estimate after the last one of the pass");
`endif

`ifndef SYNTHESIS
  // gate lemma on the slope, proven on the unit alone
  logic slope_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_in_q <= 1'b0;
    end else if (flush_i) begin
      slope_in_q <= 1'b0;
    end else if (slope_valid_i && slope_ready_o) begin
      slope_in_q <= 1'b1;
    end
  end

  ls_slope_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_end_in_q |-> slope_in_q)
  else $error("ckd_ls: last entry of the second pass taken before the slope");
`endif

endmodule
