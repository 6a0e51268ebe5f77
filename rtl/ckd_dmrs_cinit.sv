module ckd_dmrs_cinit
  import ckd_pkg::*;
  import ckd_dmrs_jump_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    // only the c_init and start fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                              job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              start_i,
    input  symbol_t                           symbol_i,
    output logic                              valid_o,
    output gold_state_t [ MaxLayers-1:0][1:0] cinit_o,
    output logic        [JumpStages-1:0]      offset_o
);

  localparam int unsigned Layers = Cfg.NumLayers;
  localparam int unsigned Stages = 3;
  localparam int unsigned SymbolTermWidth = 9;
  localparam int unsigned NidWidth = 16;
  localparam int unsigned LowWidth = NidWidth + 1;
  localparam int unsigned HighWidth = GoldWidth - LowWidth;
  localparam int unsigned ProductWidth = SymbolTermWidth + HighWidth;
  localparam int unsigned CrbSumWidth = CrbWidth;
  localparam int unsigned GoldOffset = 1600;

  typedef logic [SymbolTermWidth-1:0] symbol_term_t;
  typedef logic [HighWidth-1:0] high_t;
  typedef logic [LowWidth-1:0] low_t;
  typedef logic [JumpStages-1:0] offset_t;

  logic [Stages-1:0] valid_q;

  // pipeline valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // symbol term 14 n_s + l + 1
  symbol_term_t symbol_term_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      symbol_term_q <= (symbol_term_t'(job_i.slot_number) << 4) -
          (symbol_term_t'(job_i.slot_number) << 1) + symbol_term_t'(symbol_i) + 1'b1;
    end
  end

  // start bit past the 1600 offset, 12 bits per CRB for type 1 and 8 for type 2
  logic    [CrbSumWidth-1:0] crb_q;
  offset_t                   scaled_q;
  offset_t                   offset_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      crb_q <= job_i.carrier_start + CrbSumWidth'(job_i.prb_start);
    end
    if (valid_q[0]) begin
      if (job_i.dmrs_type2) begin
        scaled_q <= offset_t'(crb_q) << 3;
      end else begin
        scaled_q <= (offset_t'(crb_q) << 3) + (offset_t'(crb_q) << 2);
      end
    end
    if (valid_q[1]) begin
      offset_q <= scaled_q + offset_t'(GoldOffset);
    end
  end

  assign offset_o = offset_q;

  // per layer c_init
  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_layer
    if (layer < Layers) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      job_layer_t                params;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                      lane_en;
      logic                      nscid_bar;
      logic                      lambda_high;
      logic       [NidWidth-1:0] nid;

      assign params  = job_i.layer[layer];
      assign lane_en = job_i.layer_enable[layer];

      // lambda-bar and n-bar_SCID
      always_comb begin
        nscid_bar   = params.nscid;
        lambda_high = 1'b0;
        if (job_i.cdm_scramble_en) begin
          nscid_bar   = params.nscid ^ (params.cdm_group == 2'd1);
          lambda_high = params.cdm_group[1];
        end
        nid = nscid_bar ? params.nid1 : params.nid0;
      end

      // c_init is taken modulo 2^31, so only the low 14 bits of the product
      // reach it and the 17 low bits never carry into them
      high_t product;
      high_t nid_term_q;
      low_t low_q;
      logic lambda_q;
      high_t product_q;
      high_t nid_term_d_q;
      low_t low_d_q;
      logic lambda_d_q;
      high_t [1:0] high_q;
      low_t low_out_q;

      assign product = high_t'(ProductWidth'(symbol_term_q) * ProductWidth'(nid_term_q));

      always_ff @(posedge clk_i) begin
        if (start_i && lane_en) begin
          nid_term_q <= {nid[HighWidth-2:0], 1'b1};
          low_q      <= {nid, nscid_bar};
          lambda_q   <= lambda_high;
        end
        if (valid_q[0] && lane_en) begin
          product_q    <= product;
          nid_term_d_q <= nid_term_q;
          low_d_q      <= low_q;
          lambda_d_q   <= lambda_q;
        end
        if (valid_q[1] && lane_en) begin
          high_q[0] <= product_q + high_t'(lambda_d_q);
          high_q[1] <= product_q + nid_term_d_q + high_t'(lambda_d_q);
          low_out_q <= low_d_q;
        end
      end

      assign cinit_o[layer][0] = {high_q[0], low_out_q};
      assign cinit_o[layer][1] = {high_q[1], low_out_q};

    end else begin : g_absent
      assign cinit_o[layer] = '0;
    end
  end

`ifndef SYNTHESIS
  // disabled layers hold their multiplier operands and results
  for (genvar layer = 0; layer < Layers; layer++) begin : g_held
    high_t       nid_term_past_q;
    high_t       product_past_q;
    high_t [1:0] high_past_q;
    logic        held_q;

    always_ff @(posedge clk_i) begin
      nid_term_past_q <= g_layer[layer].g_lane.nid_term_q;
      product_past_q  <= g_layer[layer].g_lane.product_q;
      high_past_q     <= g_layer[layer].g_lane.high_q;
      held_q          <= rst_ni && !job_i.layer_enable[layer];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |->
        g_layer[layer].g_lane.nid_term_q == nid_term_past_q &&
        g_layer[layer].g_lane.product_q == product_past_q &&
        g_layer[layer].g_lane.high_q == high_past_q)
    else $error("%m: disabled layer multiplier operands moved");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> valid_q == '0)
  else $error("%m: c_init started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> offset_o <= offset_t'(
      GoldOffset + 12 * (MaxCarrierStart + CarrierPrbs - 1)))
  else $error("%m: start bit out of range");
`endif

endmodule
