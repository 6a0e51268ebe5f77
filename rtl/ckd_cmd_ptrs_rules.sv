module ckd_cmd_ptrs_rules
  import ckd_pkg::*;
#(
    parameter int unsigned QmSumWidth = 6
) (
    // only the allocation, layer and pt-rs fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MaxLayers-1:0] layer_enable_i,
    input logic [MaxStreams-1:0][QmSumWidth-1:0] qm_sum_i,

    output logic [ErrPtrsAllocation:ErrPtrsWaveform] error_flags_o,
    output logic ptrs_o,
    output job_ptrs_port_t [MaxPtrsPorts-1:0] port_o,
    output logic [MaxPtrsPorts-1:0][2:0] port_time_density_o,
    output logic [MaxPtrsPorts-1:0][QmSumWidth-1:0] port_qm_sum_o,
    output logic [MaxLayers-1:0] take_o,
    output ptrs_port_t [MaxLayers-1:0] take_port_o,
    output job_ptrs_dfts_t dfts_o,
    output logic [2:0] dfts_time_density_o
);

  localparam int unsigned CountWidth = PrbWidth + 1;
  localparam int unsigned SubcarrierDiffWidth = 5;
  localparam int unsigned LastSubcarrier = SubcarriersPerPrb - 1;

  // port view: stream of the port's layer and delta of that layer
  logic [MaxPtrsPorts-1:0] enable;
  logic [MaxPtrsPorts-1:0][1:0] stream;
  logic [MaxPtrsPorts-1:0][2:0] delta;
  logic [MaxPtrsPorts-1:0] density4;

  always_comb begin
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      enable[port] = desc_i.ptrs_port[port].enable;
      stream[port] = desc_i.layer[desc_i.ptrs_port[port].layer].stream;
      delta[port] = desc_i.layer[desc_i.ptrs_port[port].layer].delta;
      density4[port] = desc_i.ptrs_port[port].freq_density == 3'd4;
    end
  end

  // take bits of the layers in use
  logic [MaxLayers-1:0] take;

  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      take[layer] = layer_enable_i[layer] && desc_i.ptrs_take[layer].take;
    end
  end

  // per-port rules
  logic port_layer_bad;
  logic port_shared;
  logic freq_density_bad;
  logic time_density_bad;
  logic rb_offset_bad;
  logic re_offset_bad;
  logic re_shared;

  always_comb begin
    port_layer_bad = 1'b0;
    port_shared = 1'b0;
    freq_density_bad = 1'b0;
    time_density_bad = 1'b0;
    rb_offset_bad = 1'b0;
    re_offset_bad = 1'b0;
    re_shared = 1'b0;
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      logic [2:0] remainder;
      logic [2:0] rb_limit;
      logic [SubcarrierDiffWidth-1:0] offset_diff;
      logic re_ok;

      // k_ref^RB below N_RB mod K, or below K when K divides N_RB
      remainder = density4[port] ? {1'b0, desc_i.prb_count[1:0]} : {2'b0, desc_i.prb_count[0]};
      if (remainder != '0) begin
        rb_limit = remainder;
      end else begin
        rb_limit = density4[port] ? 3'd4 : 3'd2;
      end

      // k_ref^RE on a dmrs subcarrier of the layer's cdm group
      offset_diff = SubcarrierDiffWidth'(desc_i.ptrs_port[port].re_offset) -
          SubcarrierDiffWidth'(delta[port]);
      if (desc_i.dmrs_type2) begin
        re_ok = offset_diff inside {5'd0, 5'd1, 5'd6, 5'd7};
      end else begin
        re_ok = !offset_diff[0];
      end
      re_ok = re_ok && (desc_i.ptrs_port[port].re_offset <= 4'(LastSubcarrier));

      port_layer_bad |= enable[port] && !layer_enable_i[desc_i.ptrs_port[port].layer];
      freq_density_bad |= enable[port] &&
          !(desc_i.ptrs_port[port].freq_density inside {3'd2, 3'd4});
      time_density_bad |= enable[port] &&
          !(desc_i.ptrs_port[port].time_density inside {3'd1, 3'd2, 3'd4});
      rb_offset_bad |= enable[port] && (desc_i.ptrs_port[port].rb_offset >= rb_limit);
      re_offset_bad |= enable[port] && !re_ok;

      for (int unsigned other = port + 1; other < MaxPtrsPorts; other++) begin
        port_shared |= enable[port] && enable[other] &&
            (desc_i.ptrs_port[other].layer == desc_i.ptrs_port[port].layer);
        re_shared |= enable[port] && enable[other] && (stream[other] == stream[port]) &&
            (desc_i.ptrs_port[other].re_offset == desc_i.ptrs_port[port].re_offset);
      end
    end
  end

  // a layer takes an enabled port of its own stream
  logic take_bad;

  always_comb begin
    take_bad = 1'b0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      ptrs_port_t named;
      named = desc_i.ptrs_take[layer].port;
      take_bad |= take[layer] && (!enable[named] || (stream[named] != desc_i.layer[layer].stream));
    end
  end

  // dft-s-ofdm group pattern and the PRBs it needs
  logic pattern_ok;
  logic [2:0] pattern_prbs;

  always_comb begin
    case ({
      desc_i.ptrs_dfts.groups, desc_i.ptrs_dfts.samples
    })
      {4'd2, 4'd2} : pattern_ok = 1'b1;
      {4'd2, 4'd4} : pattern_ok = 1'b1;
      {4'd4, 4'd2} : pattern_ok = 1'b1;
      {4'd4, 4'd4} : pattern_ok = 1'b1;
      {4'd8, 4'd4} : pattern_ok = 1'b1;
      default: pattern_ok = 1'b0;
    endcase
    if (desc_i.ptrs_dfts.groups == 4'd8) begin
      pattern_prbs = 3'd4;
    end else if ((desc_i.ptrs_dfts.groups == 4'd4) && (desc_i.ptrs_dfts.samples == 4'd4)) begin
      pattern_prbs = 3'd2;
    end else begin
      pattern_prbs = 3'd1;
    end
  end

  always_comb begin
    error_flags_o = '0;
    error_flags_o[ErrPtrsWaveform] = desc_i.dfts ? ((enable != '0) || (take != '0)) :
        desc_i.ptrs_dfts.enable;
    error_flags_o[ErrPtrsPortLayer] = port_layer_bad;
    error_flags_o[ErrPtrsPortShared] = port_shared;
    error_flags_o[ErrPtrsFreqDensity] = freq_density_bad;
    error_flags_o[ErrPtrsTimeDensity] = time_density_bad ||
        (desc_i.ptrs_dfts.enable && !(desc_i.ptrs_dfts.time_density inside {3'd1, 3'd2}));
    error_flags_o[ErrPtrsRbOffset] = rb_offset_bad;
    error_flags_o[ErrPtrsReOffset] = re_offset_bad;
    error_flags_o[ErrPtrsReShared] = re_shared;
    error_flags_o[ErrPtrsTake] = take_bad;
    error_flags_o[ErrPtrsPattern] = desc_i.ptrs_dfts.enable && !pattern_ok;
    error_flags_o[ErrPtrsAllocation] = desc_i.ptrs_dfts.enable &&
        (desc_i.prb_count < PrbWidth'(pattern_prbs));
  end

  // decoded ports; the symbol masks follow once the dmrs symbols are known
  always_comb begin
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      logic [CountWidth-1:0] rounded;

      port_o[port] = '0;
      port_time_density_o[port] = '0;
      port_qm_sum_o[port] = '0;

      // ceil((N_RB - k_ref^RB) / K)
      rounded = CountWidth'(desc_i.prb_count) - CountWidth'(desc_i.ptrs_port[port].rb_offset) +
          (density4[port] ? CountWidth'(3) : CountWidth'(1));

      if (enable[port]) begin
        port_o[port].enable = 1'b1;
        port_o[port].layer  = desc_i.ptrs_port[port].layer;
        port_o[port].stream = stream[port];
        for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
          port_o[port].own_layers[layer] = layer_enable_i[layer] &&
              (desc_i.layer[layer].stream == stream[port]);
        end
        port_o[port].density4 = density4[port];
        port_o[port].re_offset = desc_i.ptrs_port[port].re_offset;
        port_o[port].rb_offset = desc_i.ptrs_port[port].rb_offset[1:0];
        port_o[port].prbs = density4[port] ? prb_t'(rounded >> 2) : prb_t'(rounded >> 1);
        port_time_density_o[port] = desc_i.ptrs_port[port].time_density;
        port_qm_sum_o[port] = qm_sum_i[stream[port]];
      end
    end
  end

  assign ptrs_o = !desc_i.dfts && (enable != '0);

  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      take_o[layer] = take[layer];
      take_port_o[layer] = take[layer] ? desc_i.ptrs_take[layer].port : '0;
    end
  end

  always_comb begin
    dfts_o = '0;
    dfts_time_density_o = '0;
    if (desc_i.dfts && desc_i.ptrs_dfts.enable) begin
      dfts_o.enable = 1'b1;
      dfts_o.groups = desc_i.ptrs_dfts.groups;
      dfts_o.samples = desc_i.ptrs_dfts.samples[2:0];
      dfts_o.cover_index = desc_i.ptrs_dfts.cover_index;
      dfts_o.nid = desc_i.ptrs_nid;
      dfts_time_density_o = desc_i.ptrs_dfts.time_density;
    end
  end

endmodule
