module ckd_dmrs_gold
  import ckd_pkg::*;
  import ckd_dmrs_jump_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned BitsPerBlock = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          load_i,
    input  logic                                          load_pair_i,
    input  logic        [MaxLayers-1:0]                   enable_i,
    input  gold_state_t                                   x1_i,
    input  gold_state_t [MaxLayers-1:0][             1:0] x2_i,
    input  logic                                          advance_i,
    input  logic                                          second_i,
    input  logic                                          wide_i,
    output logic        [MaxLayers-1:0][BitsPerBlock-1:0] bits_o
);

  localparam int unsigned Layers = Cfg.NumLayers;
  localparam int unsigned NarrowSteps = 2;
  localparam int unsigned WideSteps = 4;

  // x1 and x2 recursions of TS 38.211 section 5.2.1, several steps at once
  function automatic gold_state_t step_x1(gold_state_t state, int unsigned steps);
    gold_state_t value = state;
    for (int unsigned step = 0; step < steps; step++) begin
      value = {value[0] ^ value[3], value[GoldWidth-1:1]};
    end
    return value;
  endfunction

  function automatic gold_state_t step_x2(gold_state_t state, int unsigned steps);
    gold_state_t value = state;
    for (int unsigned step = 0; step < steps; step++) begin
      value = {value[0] ^ value[1] ^ value[2] ^ value[3], value[GoldWidth-1:1]};
    end
    return value;
  endfunction

  // x1, one state per symbol of a pair
  gold_state_t [1:0] x1_q;

  for (genvar symbol = 0; symbol < 2; symbol++) begin : g_x1
    always_ff @(posedge clk_i) begin
      if (load_i && (symbol == 0 || load_pair_i)) begin
        x1_q[symbol] <= x1_i;
      end else if (advance_i && second_i == symbol[0]) begin
        x1_q[symbol] <= wide_i ? step_x1(x1_q[symbol], WideSteps) :
            step_x1(x1_q[symbol], NarrowSteps);
      end
    end
  end

  // x2 per layer and symbol; disabled layers hold
  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_layer
    if (layer < Layers) begin : g_lane
      gold_state_t [1:0] x2_q;

      for (genvar symbol = 0; symbol < 2; symbol++) begin : g_symbol
        always_ff @(posedge clk_i) begin
          if (enable_i[layer]) begin
            if (load_i && (symbol == 0 || load_pair_i)) begin
              x2_q[symbol] <= x2_i[layer][symbol];
            end else if (advance_i && second_i == symbol[0]) begin
              x2_q[symbol] <= wide_i ? step_x2(x2_q[symbol], WideSteps) :
                  step_x2(x2_q[symbol], NarrowSteps);
            end
          end
        end
      end

      assign bits_o[layer] = x1_q[second_i][BitsPerBlock-1:0] ^ x2_q[second_i][BitsPerBlock-1:0];

    end else begin : g_absent
      assign bits_o[layer] = '0;
    end
  end

`ifndef SYNTHESIS
  // disabled layers hold their generators
  for (genvar layer = 0; layer < Layers; layer++) begin : g_held
    gold_state_t [1:0] x2_past_q;
    logic              held_q;

    always_ff @(posedge clk_i) begin
      x2_past_q <= g_layer[layer].g_lane.x2_q;
      held_q    <= rst_ni && !enable_i[layer];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q |-> g_layer[layer].g_lane.x2_q == x2_past_q)
    else $error("%m: disabled layer generator moved");
  end
`endif

endmodule
