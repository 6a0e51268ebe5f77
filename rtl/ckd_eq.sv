// The job, the grid tags and the weights carry fields for other units, and
// lanes past the ones built are not read.
/* verilator lint_off UNUSEDSIGNAL */
module ckd_eq
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic grid_valid_i,
    output logic grid_ready_o,
    input grid_t grid_i,
    input logic ptrs_ref_valid_i,
    output logic ptrs_ref_ready_o,
    input ptrs_ref_t ptrs_ref_i,
    input logic weights_valid_i,
    output logic weights_ready_o,
    input weights_t weights_i,
    output logic llr_valid_o,
    input logic llr_ready_i,
    output eq_t llr_o,
    output logic tdec_valid_o,
    input logic tdec_ready_i,
    output eq_t tdec_o,
    output logic [1:0] bank_busy_o,
    output logic idle_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned Banks = 2;
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned ExpWidth = 6;
  localparam int unsigned SinrWidth = 24;
  localparam int unsigned InvWidth = 16;
  localparam int unsigned TermWidth = 33;
  localparam int unsigned Depth = 11;
  localparam int unsigned SumWidth = 17;
  localparam int unsigned LayerWidth = $clog2(MaxLayers);
  localparam int unsigned Pairs = (NumLayers + 1) / 2;
  localparam int unsigned LaneWidth = NumAntennas * $bits(cplx16_t);
  localparam int unsigned PrbAddrWidth = $clog2(CarrierPrbs);
  localparam int unsigned PtrsEntries = 12;
  localparam int unsigned EntryWidth = $clog2(PtrsEntries);
  localparam int unsigned PhaseWidth = 24;
  localparam int unsigned EntryReaders = 8;

  if (NumLayers == 0 || NumLayers > MaxLayers || NumAntennas == 0 || NumAntennas > MaxAntennas)
  begin : g_size_check
    $error("ckd_eq: one to four antenna lanes and one to four layer lanes can be built");
  end

  // segment header; the mean bias terms serve DFT-s-OFDM
  typedef struct packed {
    logic [4:0] position_time2;
    logic [SinrWidth-1:0] mean_sinr;
    logic [ExpWidth-1:0] mean_inv_beta_exp;
    logic [InvWidth-1:0] mean_inv_beta;
  } header_t;

  // per RE tags that travel with the pipeline
  typedef struct packed {
    logic ptrs;
    logic ptrs_end;
    logic [LayerWidth-1:0] ptrs_layer;
    ptrs_port_t ptrs_port;
    logic neg_i;
    logic neg_q;
    logic [EntryWidth-1:0] entry;
    logic cpe_set;
    logic [MaxLayers-1:0] layer_data;
    logic keep;
    logic data;
    logic first;
    logic last;
    logic last_of_job;
    logic release_bank;
    logic load;
    symbol_t symbol;
    logic bank;
    logic slot;
  } tag_t;

  // the segment sums and slope are taken from the bank header at the output
  typedef struct packed {
    cplx16_t [MaxLayers-1:0] x;
    logic [MaxLayers-1:0][SinrWidth-1:0] sinr;
    symbol_t symbol;
    logic data;
    logic [MaxLayers-1:0] layer_data;
    logic last_of_symbol;
    logic last_of_job;
    logic release_bank;
    logic bank;
  } out_t;

  logic advance;
  logic accept;
  logic skid_ready;
  logic valid_in;
  tag_t tag_in;
  logic [Depth:0] valid_q;
  tag_t [Depth:0] tag_q;

  // bank state
  logic [Banks-1:0] busy_q;
  logic [Banks-1:0] complete_q;
  header_t [Banks-1:0] header_q;
  phase24_t [NumLayers-1:0] slope_q;
  logic [NumLayers-1:0][47:0] rsrp_q;
  logic [NumLayers-1:0][31:0] cfo_q;
  logic [NumLayers-1:0][39:0] sinr_q;
  slope_t job_slope;
  report_sums_t job_sums;
  logic weights_open_q;
  logic [LayerWidth-1:0] write_layer_q;
  logic write_busy;
  logic weights_fire;
  logic release_fire;
  logic release_bank_id;

  // a prb transfer is held for one cycle per layer, one meta word each
  assign write_busy = weights_valid_i && weights_open_q && !weights_i.header;
  assign weights_ready_o = weights_open_q &&
      (weights_i.header || (write_layer_q == LayerWidth'(MaxLayers - 1)));
  assign weights_fire = weights_valid_i && weights_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weights_open_q <= 1'b0;
      write_layer_q <= '0;
      busy_q <= '0;
      complete_q <= '0;
    end else if (flush_i) begin
      weights_open_q <= 1'b1;
      write_layer_q <= '0;
      busy_q <= '0;
      complete_q <= '0;
    end else begin
      weights_open_q <= 1'b1;
      if (write_busy) begin
        write_layer_q <= write_layer_q + 1'b1;
      end
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (release_fire && (release_bank_id == logic'(bank))) begin
          busy_q[bank] <= 1'b0;
          complete_q[bank] <= 1'b0;
        end
        if (weights_fire && (weights_i.bank == logic'(bank))) begin
          busy_q[bank] <= 1'b1;
          if (weights_i.header) begin
            complete_q[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // The slope is the job's own and the sums of the last header cover the
  // whole job, so one copy of each serves both banks.
  always_ff @(posedge clk_i) begin
    if (weights_fire && weights_i.header) begin
      header_q[weights_i.bank] <= '{
          position_time2: weights_i.position_time2,
          mean_sinr: weights_i.sinr[0],
          mean_inv_beta_exp: weights_i.inv_beta_exp[0],
          mean_inv_beta: weights_i.inv_beta[0]
      };
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        slope_q[layer] <= weights_i.slope.slope[layer];
        rsrp_q[layer]  <= weights_i.sums.rsrp[layer];
        cfo_q[layer]   <= weights_i.sums.cfo[layer];
        sinr_q[layer]  <= weights_i.sums.sinr[layer];
      end
    end
  end

  always_comb begin
    job_slope = '0;
    job_sums  = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      job_slope.slope[layer] = slope_q[layer];
      job_sums.rsrp[layer] = rsrp_q[layer];
      job_sums.cfo[layer] = cfo_q[layer];
      job_sums.sinr[layer] = sinr_q[layer];
    end
  end

  assign bank_busy_o = busy_q;

  // segment ordinal of the input position
  logic [MaxPositions-1:0] segment_mask;
  logic input_bank;
  logic later_symbol;

  always_comb begin
    segment_mask = '0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (job_i.symbol_map[symbol].data) begin
        segment_mask[job_i.symbol_map[symbol].position] = 1'b1;
      end
    end
  end

  always_comb begin
    input_bank = 1'b0;
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      if (position_t'(position) < grid_i.position) begin
        input_bank ^= segment_mask[position];
      end
    end
  end

  always_comb begin
    later_symbol = 1'b0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if ((symbol_t'(symbol) > grid_i.symbol) && job_i.symbol_map[symbol].data &&
          (job_i.symbol_map[symbol].position == grid_i.position)) begin
        later_symbol = 1'b1;
      end
    end
  end

  // subcarrier and prb counters
  logic [OffsetWidth-1:0] offset_q;
  prb_t prb_q;
  logic slot_q;
  logic [OffsetWidth-1:0] offset_now;
  prb_t prb_now;
  logic [1:0] cdm_group;
  logic residual;

  assign offset_now = grid_i.first ? '0 : offset_q;
  assign prb_now = grid_i.first ? '0 : prb_q;

  // cdm group of the subcarrier, type 1 by parity and type 2 by pairs
  always_comb begin
    if (job_i.dmrs_type2) begin
      case (offset_now)
        4'd0, 4'd1, 4'd6, 4'd7: cdm_group = 2'd0;
        4'd2, 4'd3, 4'd8, 4'd9: cdm_group = 2'd1;
        default: cdm_group = 2'd2;
      endcase
    end else begin
      cdm_group = {1'b0, offset_now[0]};
    end
  end
  assign residual = job_i.symbol_map[grid_i.symbol].dmrs && (cdm_group < job_i.cdm_no_data);

  // pt-rs transfers and their references
  logic is_ptrs;
  logic ptrs_re;
  logic ptrs_terminator;
  logic symbol_start;
  logic input_open;
  logic ptrs_open;
  logic cpe_measuring;
  logic cpe_ready;
  logic cpe_set_q;
  logic [LayerWidth-1:0] ptrs_layer_in;
  logic [EntryWidth-1:0] ptrs_entry;

  assign is_ptrs = (grid_i.pass == PassPtrs);
  assign ptrs_re = is_ptrs && !grid_i.last;
  assign ptrs_terminator = is_ptrs && grid_i.last;
  assign symbol_start = job_i.ptrs && !is_ptrs && grid_i.first;
  assign ptrs_layer_in = job_i.ptrs_port[grid_i.ptrs_port].layer;

  // The first RE of a data symbol in a PT-RS job waits for the symbol's cpe. A
  // PT-RS transfer is taken together with its reference, and only once the
  // angles of the previous PT-RS symbol are in the table.
  assign advance = skid_ready;
  assign input_open = advance && complete_q[input_bank];
  assign ptrs_open = input_open && is_ptrs && !cpe_measuring;
  assign grid_ready_o = is_ptrs ? ptrs_open && ptrs_ref_valid_i :
      input_open && (!symbol_start || cpe_ready);
  assign ptrs_ref_ready_o = ptrs_open && grid_valid_i;
  assign accept = grid_valid_i && grid_ready_o;

  always_comb begin
    tag_in = '0;
    tag_in.data = !residual && !is_ptrs;
    tag_in.keep = !residual || grid_i.last || grid_i.last_of_job || is_ptrs;
    tag_in.first = grid_i.first && !is_ptrs;
    tag_in.last = grid_i.last && !is_ptrs;
    tag_in.last_of_job = grid_i.last_of_job && !is_ptrs;
    tag_in.release_bank = grid_i.last && !later_symbol && !is_ptrs;
    tag_in.load = is_ptrs ? ptrs_re : (offset_now == '0);
    tag_in.symbol = grid_i.symbol;
    tag_in.bank = input_bank;
    tag_in.slot = (offset_now == '0) ? !slot_q : slot_q;
    tag_in.ptrs = is_ptrs;
    tag_in.ptrs_end = ptrs_terminator;
    tag_in.ptrs_layer = ptrs_layer_in;
    tag_in.ptrs_port = grid_i.ptrs_port;
    tag_in.neg_i = ptrs_ref_i.neg_i;
    tag_in.neg_q = ptrs_ref_i.neg_q;
    tag_in.entry = ptrs_entry;
    tag_in.cpe_set = symbol_start ? !cpe_set_q : cpe_set_q;
    tag_in.layer_data = grid_i.layer_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpe_set_q <= 1'b0;
    end else if (flush_i) begin
      cpe_set_q <= 1'b0;
    end else if (accept && symbol_start) begin
      cpe_set_q <= !cpe_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      prb_q <= '0;
      slot_q <= 1'b0;
    end else if (flush_i) begin
      offset_q <= '0;
      prb_q <= '0;
      slot_q <= 1'b0;
    end else if (accept && !is_ptrs) begin
      offset_q <= (offset_now == OffsetWidth'(SubcarriersPerPrb - 1)) ? '0 : offset_now + 1'b1;
      prb_q <= prb_now + prb_t'(offset_now == OffsetWidth'(SubcarriersPerPrb - 1));
      slot_q <= tag_in.slot;
    end
  end

  // tag pipeline
  assign valid_in = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Depth-1:0], valid_in};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      tag_q[0] <= tag_in;
      for (int unsigned stage = 1; stage <= Depth; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // stage enable of kept REs, per layer; a PT-RS RE steps only its port's layer
  logic [Depth:0] live;
  logic [Depth:0][NumLayers-1:0] lane;
  logic [Depth:0][NumLayers-1:0] step;

  always_comb begin
    for (int unsigned stage = 0; stage <= Depth; stage++) begin
      live[stage] = valid_q[stage] && tag_q[stage].keep;
      for (int unsigned layer = 0; layer < NumLayers; layer++) begin
        lane[stage][layer] = !tag_q[stage].ptrs || (!tag_q[stage].ptrs_end &&
            (tag_q[stage].ptrs_layer == LayerWidth'(layer)));
        step[stage][layer] = advance && live[stage] && job_i.layer_enable[layer] &&
            lane[stage][layer];
      end
    end
  end

  // weight rams per bank, the weights of a layer pair in one word
  logic read_now;
  logic ptrs_read;
  prb_t read_prb;
  logic [Pairs-1:0] pair_enable;
  cplx16_t [NumLayers-1:0][NumAntennas-1:0] read_weights[Banks];

  assign read_now  = accept && tag_in.load && !is_ptrs;
  assign ptrs_read = accept && ptrs_re;
  assign read_prb  = is_ptrs ? grid_i.prb : prb_now;

  always_comb begin
    pair_enable = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      pair_enable[layer/2] = pair_enable[layer/2] || job_i.layer_enable[layer];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam logic BankId = logic'(bank);

    for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
      localparam int unsigned PairLayers = (int'(NumLayers) > 2 * pair + 1) ? 2 : 1;
      localparam int unsigned PairWidth = PairLayers * LaneWidth;

      logic write;
      logic read;
      logic [PairWidth-1:0] write_pair;
      logic [PairWidth-1:0] read_pair;

      assign write = write_busy && (write_layer_q == '0) && (weights_i.bank == BankId) &&
          pair_enable[pair];
      assign read = (input_bank == BankId) && ((read_now && pair_enable[pair]) ||
          (ptrs_read && (ptrs_layer_in[LayerWidth-1:1] == (LayerWidth - 1)'(pair))));

      for (genvar layer = 0; layer < PairLayers; layer++) begin : g_layer
        assign write_pair[layer*LaneWidth+:LaneWidth] = weights_i.w[2*pair+layer][NumAntennas-1:0];
        assign read_weights[bank][2*pair+layer] = read_pair[layer*LaneWidth+:LaneWidth];
      end

      ckd_ram_sp #(
          .Words(CarrierPrbs),
          .Width(PairWidth)
      ) u_weight_ram (
          .clk_i  (clk_i),
          .req_i  (write || read),
          .we_i   (write),
          .addr_i (write ? PrbAddrWidth'(weights_i.prb) : PrbAddrWidth'(read_prb)),
          .wdata_i(write_pair),
          .rdata_o(read_pair)
      );
    end
  end

  // per-prb and PT-RS meta values
  logic [NumLayers-1:0][ExpWidth-1:0] w_exp;
  logic [PhaseWidth-1:0] ptrs_phase;
  logic [NumLayers-1:0][InvWidth-1:0] meta_inv_beta;
  phase16_t [NumLayers-1:0] layer_drift;
  logic [NumLayers-1:0][ExpWidth-1:0] meta_inv_beta_exp;
  logic [NumLayers-1:0][SinrWidth-1:0] meta_sinr;

  ckd_eq_meta #(
      .Layers    (NumLayers),
      .Entries   (PtrsEntries),
      .EntryWidth(EntryWidth),
      .LayerWidth(LayerWidth),
      .ExpWidth  (ExpWidth),
      .InvWidth  (InvWidth),
      .SinrWidth (SinrWidth),
      .PhaseWidth(PhaseWidth)
  ) u_meta (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .layer_enable_i  (job_i.layer_enable),
      .prb_start_i     (job_i.prb_start),
      .slope_i         (job_slope),
      .write_busy_i    (write_busy),
      .write_layer_i   (write_layer_q),
      .weights_i       (weights_i),
      .read_now_i      (read_now),
      .ptrs_read_i     (ptrs_read),
      .bank_i          (input_bank),
      .prb_i           (read_prb),
      .slot_i          (tag_in.slot),
      .symbol_i        (grid_i.symbol),
      .position_time2_i(header_q[input_bank].position_time2),
      .ptrs_layer_i    (ptrs_layer_in),
      .ptrs_entry_o    (ptrs_entry),
      .ptrs_sc_i       (grid_i.sc),
      .stage4_slot_i   (tag_q[4].slot),
      .stage4_ptrs_i   (tag_q[4].ptrs),
      .stage4_entry_i  (tag_q[4].entry),
      .stage6_slot_i   (tag_q[6].slot),
      .stage6_ptrs_i   (tag_q[6].ptrs),
      .stage6_entry_i  (tag_q[6].entry),
      .stage7_slot_i   (tag_q[7].slot),
      .stage7_ptrs_i   (tag_q[7].ptrs),
      .stage7_entry_i  (tag_q[7].entry),
      .output_slot_i   (tag_q[Depth].slot),
      .w_exp_o         (w_exp),
      .ptrs_phase_o    (ptrs_phase),
      .inv_beta_o      (meta_inv_beta),
      .drift_o         (layer_drift),
      .inv_beta_exp_o  (meta_inv_beta_exp),
      .sinr_o          (meta_sinr)
  );

  // grid and weight registers
  cplx16_t [NumAntennas-1:0] y0_q;
  cplx16_t [NumAntennas-1:0] y1_q;
  logic [NumAntennas-1:0][SumWidth-1:0] y_sum1_q;
  logic [NumAntennas-1:0][SumWidth-1:0] y_diff1_q;
  cplx16_t [NumLayers-1:0][NumAntennas-1:0] w1_q;
  logic [NumLayers-1:0] load_step;

  always_ff @(posedge clk_i) begin
    for (int unsigned antenna = 0; antenna < NumAntennas; antenna++) begin
      if (accept && job_i.antenna_enable[antenna]) begin
        y0_q[antenna] <= grid_i.re[antenna];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && live[0]) begin
      for (int unsigned antenna = 0; antenna < NumAntennas; antenna++) begin
        if (job_i.antenna_enable[antenna]) begin
          y1_q[antenna] <= y0_q[antenna];
          y_sum1_q[antenna] <= SumWidth'($signed(
              y0_q[antenna].i
          )) + SumWidth'($signed(
              y0_q[antenna].q
          ));
          y_diff1_q[antenna] <= SumWidth'($signed(
              y0_q[antenna].q
          )) - SumWidth'($signed(
              y0_q[antenna].i
          ));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      load_step[layer] = advance && valid_q[0] && tag_q[0].load && job_i.layer_enable[layer] &&
          lane[0][layer];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      for (int unsigned antenna = 0; antenna < NumAntennas; antenna++) begin
        if (load_step[layer] && job_i.antenna_enable[antenna]) begin
          w1_q[layer][antenna] <= read_weights[tag_q[0].bank][layer][antenna];
        end
      end
    end
  end

  // per-layer datapath; DFT-s-OFDM takes the segment mean of the bias terms
  cplx16_t [MaxLayers-1:0] x;
  logic [NumLayers-1:0][InvWidth-1:0] inv_beta;
  logic [NumLayers-1:0][ExpWidth-1:0] inv_beta_exp;
  logic [NumLayers-1:0][SinrWidth-1:0] sinr;
  phase16_t [NumLayers-1:0] layer_cpe;
  phase16_t [1:0][NumLayers-1:0] cpe_sets;

  always_comb begin
    inv_beta = meta_inv_beta;
    inv_beta_exp = meta_inv_beta_exp;
    sinr = meta_sinr;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      layer_cpe[layer] = '0;
      if (job_i.ptrs && !tag_q[6].ptrs) begin
        layer_cpe[layer] = cpe_sets[tag_q[6].cpe_set][layer];
      end
    end
    if (job_i.dfts) begin
      inv_beta[0] = header_q[tag_q[6].bank].mean_inv_beta;
      inv_beta_exp[0] = header_q[tag_q[7].bank].mean_inv_beta_exp;
      sinr[0] = header_q[tag_q[Depth].bank].mean_sinr;
    end
  end

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer_path
    logic [Depth:0] layer_step;
    logic phase_step;
    logic table_step;
    logic rotate_step;

    always_comb begin
      for (int unsigned stage = 0; stage <= Depth; stage++) begin
        layer_step[stage] = step[stage][layer];
      end
    end

    // every RE, dropped or not, advances the ramp accumulator
    assign phase_step = advance && valid_q[4] && job_i.layer_enable[layer] && lane[4][layer];
    assign table_step = advance && ((live[7] && lane[7][layer]) || (live[8] && lane[8][layer])) &&
        job_i.layer_enable[layer];
    assign rotate_step = advance && ((live[9] && lane[9][layer]) ||
        (live[10] && lane[10][layer])) && job_i.layer_enable[layer];

    ckd_eq_layer #(
        .Antennas (NumAntennas),
        .TermWidth(TermWidth),
        .Depth    (Depth)
    ) u_layer (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .flush_i         (flush_i),
        .step_i          (layer_step),
        .phase_step_i    (phase_step),
        .table_step_i    (table_step),
        .rotate_step_i   (rotate_step),
        .first_i         (tag_q[4].first),
        .ptrs_i          (tag_q[4].ptrs),
        .ptrs_phase_i    (ptrs_phase),
        .antenna_enable_i(job_i.antenna_enable[NumAntennas-1:0]),
        .w_i             (w1_q[layer]),
        .y_i             (y1_q),
        .y_sum_i         (y_sum1_q),
        .y_diff_i        (y_diff1_q),
        .w_exp_i         (w_exp[layer]),
        .inv_beta_i      (inv_beta[layer]),
        .inv_beta_exp_i  (inv_beta_exp[layer]),
        .drift_i         (layer_drift[layer]),
        .cpe_i           (layer_cpe[layer]),
        .slope_i         (job_slope.slope[layer]),
        .x_o             (x[layer])
    );
  end

  // unbuilt layers read as zero
  for (genvar layer = NumLayers; layer < MaxLayers; layer++) begin : g_unbuilt_layer
    assign x[layer] = '0;
  end

  // output, to the demapper or for DFT-s-OFDM to the transform decoder
  logic skid_valid;
  logic out_ready;
  out_t skid_in;
  out_t skid_out;

  assign out_ready = job_i.dfts ? tdec_ready_i : llr_ready_i;

  always_comb begin
    skid_in = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (job_i.layer_enable[layer] && tag_q[Depth].data) begin
        skid_in.x[layer] = x[layer];
        skid_in.sinr[layer] = sinr[layer];
      end
    end
    skid_in.symbol = tag_q[Depth].symbol;
    skid_in.data = tag_q[Depth].data;
    skid_in.layer_data = tag_q[Depth].layer_data;
    skid_in.last_of_symbol = tag_q[Depth].last;
    skid_in.last_of_job = tag_q[Depth].last_of_job;
    skid_in.release_bank = tag_q[Depth].release_bank;
    skid_in.bank = tag_q[Depth].bank;
  end

  ckd_skid #(
      .T(out_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (live[Depth] && !tag_q[Depth].ptrs),
      .in_ready_o (skid_ready),
      .in_i       (skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(out_ready),
      .out_o      (skid_out)
  );

  // the header of the last RE's bank stays until that RE releases the bank
  eq_t out_payload;

  always_comb begin
    out_payload = '0;
    out_payload.x = skid_out.x;
    out_payload.sinr = skid_out.sinr;
    out_payload.symbol = skid_out.symbol;
    out_payload.data = skid_out.data;
    out_payload.layer_data = skid_out.layer_data;
    out_payload.last_of_symbol = skid_out.last_of_symbol;
    out_payload.last_of_job = skid_out.last_of_job;
    if (skid_out.last_of_job) begin
      out_payload.sums  = job_sums;
      out_payload.slope = job_slope;
    end
  end

  assign llr_valid_o = skid_valid && !job_i.dfts;
  assign llr_o = out_payload;
  assign tdec_valid_o = skid_valid && job_i.dfts;
  assign tdec_o = out_payload;
  assign release_fire = skid_valid && out_ready && skid_out.release_bank;
  assign release_bank_id = skid_out.bank;

  // PT-RS correlation of the port's layer, angles, cpe table and interpolation
  logic term_valid;
  logic close;
  logic job_end;
  logic cpe_idle;

  assign term_valid = advance && valid_q[Depth] && tag_q[Depth].ptrs && !tag_q[Depth].ptrs_end;
  assign close = advance && valid_q[Depth] && tag_q[Depth].ptrs_end;
  assign job_end = skid_valid && out_ready && skid_out.last_of_job;

  ckd_eq_cpe #(
      .Layers(NumLayers)
  ) u_cpe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .clear_i         (job_end),
      .job_i           (job_i),
      .terminator_i    (accept && ptrs_terminator),
      .term_valid_i    (term_valid),
      .term_port_i     (tag_q[Depth].ptrs_port),
      .term_x_i        (x[tag_q[Depth].ptrs_layer]),
      .term_neg_i_i    (tag_q[Depth].neg_i),
      .term_neg_q_i    (tag_q[Depth].neg_q),
      .close_i         (close),
      .close_symbol_i  (tag_q[Depth].symbol),
      .request_i       (grid_valid_i && symbol_start),
      .request_symbol_i(grid_i.symbol),
      .request_set_i   (!cpe_set_q),
      .taken_i         (accept && symbol_start),
      .measuring_o     (cpe_measuring),
      .ready_o         (cpe_ready),
      .cpe_o           (cpe_sets),
      .idle_o          (cpe_idle)
  );

  // idle
  logic pipeline_empty;

  always_comb begin
    pipeline_empty = 1'b1;
    pipeline_empty = (valid_q == '0) && cpe_idle;
  end

  // a prb transfer half written into the meta words counts as work
  assign idle_o = pipeline_empty && !skid_valid && (busy_q == '0) && (write_layer_q == '0);

`ifndef SYNTHESIS
  grid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    grid_valid_i && !grid_ready_o |=> grid_valid_i && $stable(
      grid_i
  ))
  else $error("ckd_eq: grid transfer changed before it was taken");

  weights_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    weights_valid_i && !weights_ready_o |=> weights_valid_i && $stable(
      weights_i
  ))
  else $error("ckd_eq: weights transfer changed before it was taken");

  weights_into_complete_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    weights_fire |-> !complete_q[weights_i.bank])
  else $error("ckd_eq: weights written into a bank that is still in use");

  grid_needs_complete_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept |-> complete_q[input_bank])
  else $error("ckd_eq: RE taken before its bank was complete");

  subcarrier_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept && !is_ptrs |-> (32'(grid_i.sc) ==
      (32'(job_i.prb_start) + 32'(prb_now)) * SubcarriersPerPrb + 32'(offset_now)))
  else $error("ckd_eq: subcarrier out of order");

  prb_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept |-> ((is_ptrs ? grid_i.prb : prb_now) < job_i.prb_count))
  else $error("ckd_eq: PRB beyond the allocation");

  logic last_in_flight;

  always_comb begin
    last_in_flight = skid_valid && skid_out.last_of_job;
    for (int unsigned stage = 0; stage <= Depth; stage++) begin
      if (valid_q[stage] && tag_q[stage].last_of_job) begin
        last_in_flight = 1'b1;
      end
    end
  end

  sums_held_to_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    last_in_flight |-> !(weights_fire && weights_i.header))
  else $error("ckd_eq: report sums replaced while the job's last RE is in flight");

  slope_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    weights_fire && weights_i.header && (complete_q != '0) |->
      (weights_i.slope.slope[NumLayers-1:0] == slope_q))
  else $error("ckd_eq: segment header with a slope other than the job's");

  write_sequence_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (write_layer_q != '0) |-> weights_valid_i && !weights_i.header)
  else $error("ckd_eq: weights transfer left part way through its meta words");

  llr_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    llr_valid_o && !llr_ready_i |=> llr_valid_o && $stable(
      llr_o
  ))
  else $error("ckd_eq: output changed while stalled");

  tdec_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    tdec_valid_o && !tdec_ready_i |=> tdec_valid_o && $stable(
      tdec_o
  ))
  else $error("ckd_eq: transform decoder output changed while stalled");

  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_lane_checks
    disabled_layer_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_i.layer_enable[layer] |-> (skid_in.x[layer] == '0) &&
        (skid_in.sinr[layer] == '0))
    else $error("ckd_eq: disabled layer reaches the output");
  end

  for (genvar layer = NumLayers; layer < MaxLayers; layer++) begin : g_unbuilt_checks
    unbuilt_layer_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (skid_in.x[layer] == '0) && (skid_in.sinr[layer] == '0) &&
        (out_payload.slope.slope[layer] == '0) && (out_payload.sums.rsrp[layer] == '0) &&
        (out_payload.sums.cfo[layer] == '0) && (out_payload.sums.sinr[layer] == '0))
    else $error("ckd_eq: unbuilt layer reaches the output");

    unbuilt_layer_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      accept |-> !job_i.layer_enable[layer])
    else $error("ckd_eq: job enables layer %0d, which is not built", layer);
  end

  for (genvar antenna = NumAntennas; antenna < MaxAntennas; antenna++) begin : g_unbuilt_antenna
    unbuilt_antenna_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      accept |-> !job_i.antenna_enable[antenna])
    else $error("ckd_eq: job enables antenna %0d, which is not built", antenna);
  end

  // disabled antennas and layers hold their multiplier operands and products
  for (genvar antenna = 0; antenna < NumAntennas; antenna++) begin : g_antenna_held
    logic held_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && !job_i.antenna_enable[antenna];
    end

    disabled_antenna_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> $stable(
        y0_q[antenna]
    ) && $stable(
        y1_q[antenna]
    ) && $stable(
        y_sum1_q[antenna]
    ) && $stable(
        y_diff1_q[antenna]
    ))
    else $error("ckd_eq: disabled antenna multiplier operands moved");

    for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
      disabled_antenna_layer_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> $stable(
          w1_q[layer][antenna]
      ) && $stable(
          g_layer_path[layer].u_layer.shared_q[antenna]
      ) && $stable(
          g_layer_path[layer].u_layer.sum_product_q[antenna]
      ) && $stable(
          g_layer_path[layer].u_layer.diff_product_q[antenna]
      ))
      else $error("ckd_eq: disabled antenna multiplier operands moved in layer %0d", layer);
    end
  end

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer_held
    logic held_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && !job_i.layer_enable[layer];
    end

    disabled_layer_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> $stable(
        w1_q[layer]
    ) && $stable(
        g_layer_path[layer].u_layer.shared_q
    ) && $stable(
        g_layer_path[layer].u_layer.sum_product_q
    ) && $stable(
        g_layer_path[layer].u_layer.diff_product_q
    ) && $stable(
        g_layer_path[layer].u_layer.u_re_q
    ) && $stable(
        g_layer_path[layer].u_layer.u_im_q
    ) && $stable(
        g_layer_path[layer].u_layer.biased_re_q
    ) && $stable(
        g_layer_path[layer].u_layer.biased_im_q
    ) && $stable(
        g_layer_path[layer].u_layer.o_q
    ) && $stable(
        g_layer_path[layer].u_layer.rotate_cos_q
    ) && $stable(
        g_layer_path[layer].u_layer.rotate_sin_q
    ) && $stable(
        g_layer_path[layer].u_layer.rotate_both_q
    ))
    else $error("ckd_eq: disabled layer multiplier operands moved");
  end

  ptrs_ref_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ptrs_ref_valid_i && !ptrs_ref_ready_o |=> ptrs_ref_valid_i && $stable(
      ptrs_ref_i
  ))
  else $error("ckd_eq: PT-RS reference changed before it was taken");

  ptrs_ref_joined :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ptrs_ref_valid_i && ptrs_ref_ready_o |-> accept && is_ptrs)
  else $error("ckd_eq: PT-RS reference taken without its grid transfer");

  ptrs_ref_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept && is_ptrs |-> (ptrs_ref_i.symbol == grid_i.symbol) &&
      (ptrs_ref_i.last == grid_i.last) && (grid_i.last || (ptrs_ref_i.port == grid_i.ptrs_port)))
  else $error("ckd_eq: PT-RS reference out of step with the grid");

  ptrs_in_ptrs_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept && is_ptrs |-> job_i.ptrs && !job_i.dfts &&
      (grid_i.last || job_i.ptrs_port[grid_i.ptrs_port].symbols[grid_i.symbol]))
  else $error("ckd_eq: PT-RS transfer of a port or symbol without PT-RS");

  ptrs_subcarrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept && ptrs_re |-> (32'(grid_i.sc) ==
      (32'(job_i.prb_start) + 32'(grid_i.prb)) * SubcarriersPerPrb +
      32'(job_i.ptrs_port[grid_i.ptrs_port].re_offset)))
  else $error("ckd_eq: PT-RS RE off its port's subcarrier");

  ptrs_not_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    valid_q[Depth] && tag_q[Depth].ptrs |-> !tag_q[Depth].release_bank && !tag_q[Depth].last &&
      !tag_q[Depth].last_of_job && !tag_q[Depth].data)
  else $error("ckd_eq: PT-RS transfer would end a symbol or release a bank");

  // an entry is reused only after its RE has left the stages that read it
  logic [EntryReaders-1:1] entry_in_use;

  always_comb begin
    for (int unsigned stage = 1; stage < EntryReaders; stage++) begin
      entry_in_use[stage] = valid_q[stage] && tag_q[stage].ptrs && !tag_q[stage].ptrs_end &&
          (tag_q[stage].entry == u_meta.capture_entry_q);
    end
  end

  ptrs_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    u_meta.capture_q && u_meta.capture_ptrs_q |-> (entry_in_use == '0))
  else $error("ckd_eq: PT-RS entry rewritten while an RE still reads it");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (valid_q == '0) && !u_meta.meta_active_q && !u_skid.out_valid_q &&
        !u_skid.skid_valid_q && (busy_q == '0) && (complete_q == '0) && (write_layer_q == '0))
  else $error("ckd_eq: idle while an RE, a weights transfer or a bank still holds work");
`endif

endmodule
