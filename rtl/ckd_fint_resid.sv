module ckd_fint_resid
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned ColumnWidth = 12,
    parameter int unsigned Slots = 8,
    parameter int unsigned Depth = 128
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                                            type2_i,
    input  logic                                            double_i,
    input  sc_t                                             first_sc_i,
    input  logic       [ MaxPositions-1:0][ColumnWidth-1:0] position_base_i,
    input  logic       [    MaxLayers-1:0]                  layer_en_i,
    input  logic       [  MaxAntennas-1:0]                  antenna_en_i,
    input  logic                                            resid_valid_i,
    output logic                                            resid_ready_o,
    input  resid_t                                          resid_i,
    input  logic       [  MaxAntennas-1:0]                  column_write_i,
    input  logic       [$clog2(Slots)-1:0]                  column_slot_i,
    // ramp-restored estimates of every layer at its two pilot REs of the column
    input  cplx16_t    [    MaxLayers-1:0][            1:0] column_slice_i,
    input  logic                                            column_done_i,
    output logic       [  ColumnWidth-1:0]                  floor_o,
    output logic                                            pass_done_o,
    output logic                                            resid_est_valid_o,
    input  logic                                            resid_est_ready_i,
    output resid_est_t                                      resid_est_o,
    output logic                                            idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned OffsetWidth = 3;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PilotSlots = 2;
  localparam int unsigned OutStages = 2;
  // floor(k / 12) as (k * 5462) >> 16 and floor(k / 6) as (k * 10923) >> 16, exact below 4096
  localparam int unsigned DivShift = 16;
  localparam int unsigned DivWidth = ScWidth + 14;
  localparam int unsigned PrbDivFactor = 5462;
  localparam int unsigned PilotDivFactor = 10923;
  localparam logic [CountWidth-1:0] ReadyLimit = CountWidth'(Depth - 2);

  // a layer's pilot REs in a column are its slot 0 and 1, told apart by one
  // subcarrier bit (bit 1 for type 1, bit 0 for type 2)
  typedef struct packed {
    resid_t re;
    logic [ColumnWidth-1:0] column;
    logic [OffsetWidth-1:0] offset;
    logic pilot_slot;
  } entry_t;

  typedef logic [NumLayers-1:0][NumAntennas-1:0] lane_mask_t;
  typedef cplx16_t [MaxLayers-1:0][PilotSlots-1:0] slice_t;

  localparam int unsigned SliceWidth = $bits(slice_t);

  lane_mask_t lane_en;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        lane_en[l][a] = layer_en_i[l] && antenna_en_i[a];
      end
    end
  end

  // input pipeline
  logic accept;
  logic ready_q;
  logic [2:0] in_valid_q;
  resid_t re1_q;
  resid_t re2_q;
  sc_t k1_q;
  prb_t prb2_q;
  logic [PilotIndexWidth-1:0] pilot2_q;
  logic [DivWidth-1:0] prb_product;
  logic [DivWidth-1:0] pilot_product;
  logic slot2_q;
  entry_t entry3_q;
  logic [CountWidth-1:0] fifo_count;
  logic [CountWidth-1:0] occupancy;
  logic fifo_in_ready;

  assign accept = resid_valid_i && ready_q;
  assign resid_ready_o = ready_q;
  assign occupancy = fifo_count + CountWidth'(in_valid_q[0]) + CountWidth'(in_valid_q[1])
      + CountWidth'(in_valid_q[2]) + CountWidth'(accept);

  // the delay buffer is sized so that this limit is reached only when ckd_cov stalls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      in_valid_q <= '0;
    end else if (flush_i) begin
      ready_q    <= 1'b1;
      in_valid_q <= '0;
    end else begin
      ready_q    <= (occupancy <= ReadyLimit);
      in_valid_q <= {in_valid_q[1:0], accept};
    end
  end

  // stage 1: allocation subcarrier
  always_ff @(posedge clk_i) begin
    if (accept) begin
      re1_q <= resid_i;
      k1_q  <= resid_i.sc - first_sc_i;
    end
  end

  // stage 2: PRB and pilot index
  assign prb_product   = DivWidth'(k1_q) * DivWidth'(PrbDivFactor);
  assign pilot_product = DivWidth'(k1_q) * DivWidth'(PilotDivFactor);

  always_ff @(posedge clk_i) begin
    if (in_valid_q[0]) begin
      re2_q <= re1_q;
      prb2_q <= prb_t'(prb_product >> DivShift);
      pilot2_q <= type2_i ? PilotIndexWidth'(pilot_product >> DivShift) : PilotIndexWidth'(k1_q >> 2);
      slot2_q <= type2_i ? k1_q[0] : k1_q[1];
    end
  end

  // stage 3: column and lowest column still needed
  prb_t chunk_prb;
  logic [PilotIndexWidth-1:0] chunk_pilot;
  logic [PilotIndexWidth-1:0] chunk_offset;

  assign chunk_prb = prb2_q & ~prb_t'(ChunkPrbs - 1);
  assign chunk_pilot = type2_i ? PilotIndexWidth'(chunk_prb) << 1 :
      (PilotIndexWidth'(chunk_prb) << 1) + PilotIndexWidth'(chunk_prb);
  assign chunk_offset = pilot2_q - chunk_pilot;

  always_ff @(posedge clk_i) begin
    if (in_valid_q[1]) begin
      entry3_q.re <= re2_q;
      entry3_q.column <= position_base_i[re2_q.position] + ColumnWidth'(pilot2_q);
      // the second symbol of a chunk reads the columns of the first again
      entry3_q.offset <= (double_i && !re2_q.second) ? OffsetWidth'(chunk_offset) : '0;
      entry3_q.pilot_slot <= slot2_q;
    end
  end

  // delay buffer
  logic   head_valid;
  logic   head_ready;
  entry_t head;

  ckd_fifo #(
      .T    (entry_t),
      .Depth(Depth)
  ) u_delay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_q[2]),
      .in_ready_o (fifo_in_ready),
      .in_i       (entry3_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_o      (head),
      .count_o    (fifo_count)
  );

  // columns written and the lowest column a waiting or later residual can read
  logic [ColumnWidth-1:0] written_q;
  logic [ColumnWidth-1:0] floor_q;
  logic [ColumnWidth-1:0] last_floor_q;
  logic [ColumnWidth-1:0] read_floor_q;
  logic advance;
  logic pop;
  logic [OutStages-1:0] out_valid_q;

  assign advance = !resid_est_valid_o || resid_est_ready_i;
  assign head_ready = advance && head_valid && (head.column < written_q);
  assign pop = head_valid && head_ready;
  assign pass_done_o = pop && head.re.last_of_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      floor_q      <= '0;
      last_floor_q <= '0;
    end else if (flush_i || pass_done_o) begin
      written_q    <= '0;
      floor_q      <= '0;
      last_floor_q <= '0;
    end else begin
      if (column_done_i) begin
        written_q <= written_q + 1'b1;
      end
      if (in_valid_q[2]) begin
        last_floor_q <= entry3_q.column - ColumnWidth'(entry3_q.offset);
      end
      // a popped residual reads its column one stage later and can stall there,
      // and while the buffer prefetches its head the floor holds, because the
      // newest entry's floor is above that of the older entries still inside
      if (out_valid_q[0]) begin
        floor_q <= read_floor_q;
      end else if (head_valid) begin
        floor_q <= head.column - ColumnWidth'(head.offset);
      end else if (fifo_count == '0) begin
        floor_q <= last_floor_q;
      end
    end
  end

  assign floor_o = floor_q;

  // column store, one bank per antenna
  resid_t [  OutStages-1:0] out_re_q;
  logic   [  SlotWidth-1:0] slot1_q;
  logic   [  OutStages-1:0] pilot_slot_q;
  slice_t [NumAntennas-1:0] column;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_store
    logic [SliceWidth-1:0] word;

    // read one word per access, so a macro is smaller than flops and a read mux
    ckd_ram_1r1w #(
        .Words   (Slots),
        .Width   (SliceWidth),
        .FlopBits(0)
    ) u_store (
        .clk_i    (clk_i),
        .wr_en_i  (column_write_i[a]),
        .wr_addr_i(column_slot_i),
        .wr_data_i(SliceWidth'(column_slice_i)),
        .rd_en_i  (advance && out_valid_q[0] && antenna_en_i[a]),
        .rd_addr_i(slot1_q),
        .rd_data_o(word)
    );

    assign column[a] = slice_t'(word);
  end

  // output pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else if (flush_i) begin
      out_valid_q <= '0;
    end else if (advance) begin
      out_valid_q <= {out_valid_q[OutStages-2:0], pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (pop) begin
        out_re_q[0] <= head.re;
        pilot_slot_q[0] <= head.pilot_slot;
        slot1_q <= head.column[SlotWidth-1:0];
        read_floor_q <= head.column - ColumnWidth'(head.offset);
      end
      for (int unsigned stage = 1; stage < OutStages; stage++) begin
        if (out_valid_q[stage-1]) begin
          out_re_q[stage] <= out_re_q[stage-1];
        end
      end
      for (int unsigned stage = 1; stage < OutStages; stage++) begin
        if (out_valid_q[stage-1]) begin
          pilot_slot_q[stage] <= pilot_slot_q[stage-1];
        end
      end
    end
  end

  // estimates of layers without a pilot at the RE are zero
  // The register file output holds while the stage is stalled, because it is
  // read only when the pipeline advances, so it drives the output directly.
  always_comb begin
    resid_est_o = '0;
    resid_est_o.re = out_re_q[OutStages-1];
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (lane_en[l][a] && out_re_q[OutStages-1].pilot[l].present) begin
          resid_est_o.h[l][a] = column[a][l][pilot_slot_q[OutStages-1]];
        end
      end
    end
  end

  assign resid_est_valid_o = out_valid_q[OutStages-1];

  assign idle_o = !(|in_valid_q) && (fifo_count == '0) && !(|out_valid_q);

`ifndef SYNTHESIS
  resid_est_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    resid_est_valid_o && !resid_est_ready_i |=> resid_est_valid_o && $stable(
      resid_est_o
  ))
  else $error("ckd_fint_resid: output changed while stalled");

  delay_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q[2] |-> fifo_in_ready)
  else $error("ckd_fint_resid: delay buffer full");

  column_below_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> head.column < written_q)
  else $error("ckd_fint_resid: residual read a column not yet written");

  chunk_offset_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_q[1] && double_i |-> chunk_offset < PilotIndexWidth'(3 * ChunkPrbs))
  else $error("ckd_fint_resid: pilot outside its chunk");

  subcarrier_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> resid_i.sc >= first_sc_i)
  else $error("ckd_fint_resid: residual below the allocation");

  for (genvar l = 0; l < NumLayers; l++) begin : g_lane_check
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      disabled_lane_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        resid_est_valid_o && !lane_en[l][a] |-> resid_est_o.h[l][a] == '0)
      else $error("ckd_fint_resid: disabled lane %0d/%0d carries an estimate", l, a);
    end
  end

  handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {resid_valid_i, resid_est_ready_i}
  ))
  else $error("ckd_fint_resid: handshake input is unknown");
`endif

endmodule
