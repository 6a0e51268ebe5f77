module ckd_dmrs_jump
  import ckd_dmrs_jump_pkg::*;
#(
    parameter int unsigned Engines = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         start_i,
    input  logic        [JumpStages-1:0] offset_i,
    input  logic        [   Engines-1:0] enable_i,
    input  gold_state_t [   Engines-1:0] x2_init_i,
    output logic                         done_o,
    output gold_state_t                  x1_o,
    output gold_state_t [   Engines-1:0] x2_o
);

  localparam int unsigned StageWidth = $clog2(JumpStages);
  localparam gold_state_t X1Init = gold_state_t'(1);

  typedef logic [StageWidth-1:0] stage_t;

  function automatic gold_state_t apply(jump_matrix_t matrix, gold_state_t state);
    gold_state_t result;
    for (int unsigned row = 0; row < GoldWidth; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  logic                    busy_q;
  logic                    done_q;
  stage_t                  stage_q;
  logic   [JumpStages-1:0] offset_q;
  logic   [   Engines-1:0] enable_q;
  logic                    last_stage;
  logic                    take;

  assign last_stage = stage_q == stage_t'(JumpStages - 1);
  assign take = busy_q && offset_q[stage_q];

  // stage sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      stage_q  <= '0;
      offset_q <= '0;
      enable_q <= '0;
    end else if (flush_i) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      stage_q <= '0;
    end else begin
      done_q <= busy_q && last_stage;
      if (start_i) begin
        busy_q   <= 1'b1;
        stage_q  <= '0;
        offset_q <= offset_i;
        enable_q <= enable_i;
      end else if (busy_q) begin
        busy_q  <= !last_stage;
        stage_q <= last_stage ? '0 : stage_q + 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // state moves only on stages whose offset bit is set
  gold_state_t x1_q;
  gold_state_t [Engines-1:0] x2_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x1_q <= X1Init;
    end else if (take) begin
      x1_q <= apply(X1Jump[stage_q], x1_q);
    end
  end

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    always_ff @(posedge clk_i) begin
      if (start_i && enable_i[engine]) begin
        x2_q[engine] <= x2_init_i[engine];
      end else if (take && enable_q[engine]) begin
        x2_q[engine] <= apply(X2Jump[stage_q], x2_q[engine]);
      end
    end
  end

  assign x1_o = x1_q;
  assign x2_o = x2_q;

`ifndef SYNTHESIS
  // serial reference, stepped one bit at a time from the same start
  function automatic gold_state_t serial(gold_state_t state, int unsigned steps, bit second);
    gold_state_t value = state;
    for (int unsigned step = 0; step < steps; step++) begin
      if (second) begin
        value = {value[0] ^ value[1] ^ value[2] ^ value[3], value[GoldWidth-1:1]};
      end else begin
        value = {value[0] ^ value[3], value[GoldWidth-1:1]};
      end
    end
    return value;
  endfunction

  gold_state_t serial_x1_q;
  gold_state_t [Engines-1:0] serial_x2_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      serial_x1_q <= serial(X1Init, 32'(offset_i), 1'b0);
      for (int unsigned engine = 0; engine < Engines; engine++) begin
        serial_x2_q[engine] <= enable_i[engine] ? serial(x2_init_i[engine], 32'(offset_i), 1'b1) :
            '0;
      end
    end
  end

  logic [Engines-1:0] engine_match;
  for (genvar engine = 0; engine < Engines; engine++) begin : g_match
    assign engine_match[engine] = !enable_q[engine] || x2_q[engine] == serial_x2_q[engine];
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> x1_q == serial_x1_q)
  else $error("%m: x1 jump differs from serial stepping");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> &engine_match)
  else $error("%m: x2 jump differs from serial stepping");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q)
  else $error("%m: jump started while busy");
`endif

endmodule
