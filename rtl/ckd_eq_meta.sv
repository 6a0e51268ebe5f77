module ckd_eq_meta
  import ckd_pkg::*;
#(
    parameter int unsigned Layers = MaxLayers,
    parameter int unsigned Entries = 12,
    parameter int unsigned EntryWidth = $clog2(Entries),
    parameter int unsigned LayerWidth = $clog2(MaxLayers),
    parameter int unsigned ExpWidth = 6,
    parameter int unsigned InvWidth = 16,
    parameter int unsigned SinrWidth = 24,
    parameter int unsigned PhaseWidth = 24,
    parameter int unsigned PositionWidth = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic [MaxLayers-1:0] layer_enable_i,
    input prb_t prb_start_i,
    input slope_t slope_i,
    // weights transfer, one meta word per cycle
    input logic write_busy_i,
    input logic [LayerWidth-1:0] write_layer_i,
    // only the bank, the prb and the per-layer scalars are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input weights_t weights_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // entering RE
    input logic read_now_i,
    input logic ptrs_read_i,
    input logic bank_i,
    input prb_t prb_i,
    input logic slot_i,
    input symbol_t symbol_i,
    input logic [PositionWidth-1:0] position_time2_i,
    input logic [LayerWidth-1:0] ptrs_layer_i,
    input sc_t ptrs_sc_i,
    output logic [EntryWidth-1:0] ptrs_entry_o,
    // REs at the stages that take the values
    input logic stage4_slot_i,
    input logic stage4_ptrs_i,
    input logic [EntryWidth-1:0] stage4_entry_i,
    input logic stage6_slot_i,
    input logic stage6_ptrs_i,
    input logic [EntryWidth-1:0] stage6_entry_i,
    input logic stage7_slot_i,
    input logic stage7_ptrs_i,
    input logic [EntryWidth-1:0] stage7_entry_i,
    input logic output_slot_i,
    output logic [Layers-1:0][ExpWidth-1:0] w_exp_o,
    output logic [PhaseWidth-1:0] ptrs_phase_o,
    output logic [Layers-1:0][InvWidth-1:0] inv_beta_o,
    output phase16_t [Layers-1:0] drift_o,
    output logic [Layers-1:0][ExpWidth-1:0] inv_beta_exp_o,
    output logic [Layers-1:0][SinrWidth-1:0] sinr_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned MetaWords = CarrierPrbs * MaxLayers;
  localparam int unsigned MetaAddrWidth = $clog2(MetaWords);
  localparam int unsigned DistanceWidth = 7;

  // per-prb values of one layer; the cfo becomes its drift over the
  // distance to the position when it is read
  typedef struct packed {
    phase16_t cfo;
    logic [SinrWidth-1:0] sinr;
    logic [ExpWidth-1:0] inv_beta_exp;
    logic [InvWidth-1:0] inv_beta;
    logic [ExpWidth-1:0] w_exp;
  } meta_t;

  // per-RE values of the port's layer for a PT-RS RE, which has a PRB of its own
  typedef struct packed {
    logic [PhaseWidth-1:0] phase;
    phase16_t drift;
    logic [ExpWidth-1:0] inv_beta_exp;
    logic [InvWidth-1:0] inv_beta;
    logic [ExpWidth-1:0] w_exp;
  } ptrs_meta_t;

  // meta word of the layer being written
  meta_t write_meta;
  meta_t read_meta  [Banks];

  assign write_meta = '{
          cfo: weights_i.cfo[write_layer_i],
          sinr: weights_i.sinr[write_layer_i],
          inv_beta_exp: weights_i.inv_beta_exp[write_layer_i],
          inv_beta: weights_i.inv_beta[write_layer_i],
          w_exp: weights_i.w_exp[write_layer_i]
      };

  // meta read sequence, one layer per cycle from the prb's first RE on
  logic meta_active_q;
  logic [LayerWidth-1:0] meta_layer_q;
  logic meta_bank_q;
  prb_t meta_prb_q;
  logic meta_slot_q;
  logic signed [DistanceWidth-1:0] meta_distance_q;
  logic meta_read;
  logic [LayerWidth-1:0] meta_layer;
  logic meta_bank;
  logic [MetaAddrWidth-1:0] meta_read_addr;
  logic signed [DistanceWidth-1:0] read_distance;

  assign meta_layer = ptrs_read_i ? ptrs_layer_i : read_now_i ? '0 : meta_layer_q;
  assign meta_bank = (read_now_i || ptrs_read_i) ? bank_i : meta_bank_q;
  assign meta_read = ptrs_read_i || ((read_now_i || meta_active_q) && layer_enable_i[meta_layer]);
  assign meta_read_addr = (read_now_i || ptrs_read_i) ? MetaAddrWidth'({prb_i, meta_layer}) :
      MetaAddrWidth'({meta_prb_q, meta_layer});
  assign read_distance = $signed({2'b00, symbol_i, 1'b0}) - $signed({2'b00, position_time2_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_active_q <= 1'b0;
      meta_layer_q  <= '0;
    end else if (flush_i) begin
      meta_active_q <= 1'b0;
      meta_layer_q  <= '0;
    end else if (read_now_i || meta_active_q) begin
      meta_active_q <= (meta_layer != LayerWidth'(MaxLayers - 1));
      meta_layer_q  <= meta_layer + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_now_i) begin
      meta_bank_q <= bank_i;
      meta_prb_q <= prb_i;
      meta_slot_q <= slot_i;
      meta_distance_q <= read_distance;
    end
  end

  // meta rams, one per weight bank
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam logic BankId = logic'(bank);

    logic meta_write;
    logic meta_bank_read;

    assign meta_write = write_busy_i && (weights_i.bank == BankId) && layer_enable_i[write_layer_i];
    assign meta_bank_read = meta_read && (meta_bank == BankId);

    ckd_ram_sp #(
        .Words(MetaWords),
        .Width($bits(meta_t))
    ) u_meta_ram (
        .clk_i  (clk_i),
        .req_i  (meta_write || meta_bank_read),
        .we_i   (meta_write),
        .addr_i (meta_write ? MetaAddrWidth'({weights_i.prb, write_layer_i}) : meta_read_addr),
        .wdata_i(write_meta),
        .rdata_o(read_meta[bank])
    );
  end

  // Per-prb values sit in two slots that alternate by prb. The 12 REs of the
  // prb in between span the stages below the last, so the prb two back has
  // left the pipeline when a slot is loaded again.
  meta_t [Slots-1:0][Layers-1:0] meta_q;

  // Meta words land one cycle after their read, the last layer's in time for
  // the exponent shift of the prb's first RE. The cfo is registered and then
  // multiplied by the distance, which is the same for every RE of the prb.
  logic capture_q;
  logic [LayerWidth-1:0] capture_layer_q;
  logic capture_bank_q;
  logic capture_slot_q;
  logic signed [DistanceWidth-1:0] capture_distance_q;
  logic drift_valid_q;
  logic [LayerWidth-1:0] drift_layer_q;
  logic drift_slot_q;
  logic signed [DistanceWidth-1:0] drift_distance_q;
  phase16_t drift_cfo_q;
  meta_t captured;
  phase16_t drift;
  logic capture_ptrs_q;
  logic [EntryWidth-1:0] capture_entry_q;
  logic drift_ptrs_q;
  logic [EntryWidth-1:0] drift_entry_q;
  logic [EntryWidth-1:0] ptrs_entry_q;
  sc_t ptrs_k_q;
  // unpacked, so that a simulator drops a write through an entry index past the last entry
  // instead of writing beyond the array
  ptrs_meta_t ptrs_meta_q[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      drift_valid_q <= 1'b0;
    end else if (flush_i) begin
      capture_q <= 1'b0;
      drift_valid_q <= 1'b0;
    end else begin
      capture_q <= meta_read;
      drift_valid_q <= capture_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_read) begin
      capture_layer_q <= meta_layer;
      capture_bank_q <= meta_bank;
      capture_slot_q <= read_now_i ? slot_i : meta_slot_q;
      capture_distance_q <= (read_now_i || ptrs_read_i) ? read_distance : meta_distance_q;
      capture_ptrs_q <= ptrs_read_i;
      capture_entry_q <= ptrs_entry_q;
    end
    if (ptrs_read_i) begin
      ptrs_k_q <= ptrs_sc_i - sc_t'(prb_start_i * SubcarriersPerPrb);
    end
  end

  assign captured = read_meta[capture_bank_q];

  assign drift = 16'(drift_cfo_q * drift_distance_q);

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      if (capture_q && !capture_ptrs_q && (capture_layer_q == LayerWidth'(layer))) begin
        meta_q[capture_slot_q][layer].sinr <= captured.sinr;
        meta_q[capture_slot_q][layer].inv_beta_exp <= captured.inv_beta_exp;
        meta_q[capture_slot_q][layer].inv_beta <= captured.inv_beta;
        meta_q[capture_slot_q][layer].w_exp <= captured.w_exp;
      end
      if (drift_valid_q && !drift_ptrs_q && (drift_layer_q == LayerWidth'(layer))) begin
        meta_q[drift_slot_q][layer].cfo <= drift;
      end
    end
    if (capture_q) begin
      drift_cfo_q <= captured.cfo;
      drift_layer_q <= capture_layer_q;
      drift_slot_q <= capture_slot_q;
      drift_distance_q <= capture_distance_q;
      drift_ptrs_q <= capture_ptrs_q;
      drift_entry_q <= capture_entry_q;
    end
  end

  // A PT-RS RE keeps its port layer's values in an entry of its own, because
  // its neighbours sit in other PRBs. The ramp phase of its subcarrier is
  // formed here with one multiply instead of the accumulator of a data symbol.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptrs_entry_q <= '0;
    end else if (flush_i) begin
      ptrs_entry_q <= '0;
    end else if (ptrs_read_i) begin
      ptrs_entry_q <= (ptrs_entry_q == EntryWidth'(Entries - 1)) ? '0 : ptrs_entry_q + 1'b1;
    end
  end

  assign ptrs_entry_o = ptrs_entry_q;

  always_ff @(posedge clk_i) begin
    if (capture_q && capture_ptrs_q) begin
      ptrs_meta_q[capture_entry_q].w_exp <= captured.w_exp;
      ptrs_meta_q[capture_entry_q].inv_beta <= captured.inv_beta;
      ptrs_meta_q[capture_entry_q].inv_beta_exp <= captured.inv_beta_exp;
      ptrs_meta_q[capture_entry_q].phase <=
          PhaseWidth'(slope_i.slope[capture_layer_q]) * PhaseWidth'(ptrs_k_q);
    end
    if (drift_valid_q && drift_ptrs_q) begin
      ptrs_meta_q[drift_entry_q].drift <= drift;
    end
  end

  // values of the stage that takes them
  always_comb begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      w_exp_o[layer] = meta_q[stage4_slot_i][layer].w_exp;
      inv_beta_o[layer] = meta_q[stage6_slot_i][layer].inv_beta;
      drift_o[layer] = meta_q[stage6_slot_i][layer].cfo;
      inv_beta_exp_o[layer] = meta_q[stage7_slot_i][layer].inv_beta_exp;
      sinr_o[layer] = meta_q[output_slot_i][layer].sinr;
      if (stage4_ptrs_i) begin
        w_exp_o[layer] = ptrs_meta_q[stage4_entry_i].w_exp;
      end
      if (stage6_ptrs_i) begin
        inv_beta_o[layer] = ptrs_meta_q[stage6_entry_i].inv_beta;
        drift_o[layer] = ptrs_meta_q[stage6_entry_i].drift;
      end
      if (stage7_ptrs_i) begin
        inv_beta_exp_o[layer] = ptrs_meta_q[stage7_entry_i].inv_beta_exp;
      end
    end
  end

  assign ptrs_phase_o = ptrs_meta_q[stage4_entry_i].phase;

`ifndef SYNTHESIS
  meta_sequence_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) read_now_i |-> !meta_active_q)
  else $error("ckd_eq_meta: prb started before the previous meta words were read");
`endif

endmodule
