module ckd_dmrs_jump_formal
  import ckd_dmrs_jump_pkg::*;
#(
    parameter int unsigned OffsetRange = 64,
    parameter bit CheckTable = 1'b1
) (
    input logic                         clk_i,
    input gold_state_t                  x2_start_i,
    input logic        [JumpStages-1:0] offset_i
);

  localparam int unsigned CountWidth = $clog2(OffsetRange + 1);
  localparam int unsigned Bound = OffsetRange + JumpStages + 4;
  localparam int unsigned CycleWidth = $clog2(Bound + 2);

  typedef logic [JumpStages-1:0] offset_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [CycleWidth-1:0] cycle_t;

  function automatic gold_state_t step_x1(gold_state_t state);
    return {state[0] ^ state[3], state[GoldWidth-1:1]};
  endfunction

  function automatic gold_state_t step_x2(gold_state_t state);
    return {state[0] ^ state[1] ^ state[2] ^ state[3], state[GoldWidth-1:1]};
  endfunction

  function automatic gold_state_t apply(jump_matrix_t matrix, gold_state_t state);
    gold_state_t result;
    for (int unsigned row = 0; row < GoldWidth; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  // reset in the first cycle, start in the second
  cycle_t cycle_q = '0;
  logic   rst_n;
  logic   start;

  always_ff @(posedge clk_i) begin
    if (cycle_q != cycle_t'(Bound + 1)) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_n = cycle_q != '0;
  assign start = cycle_q == cycle_t'(1);

  // jump logic under test, one x2 engine
  logic        done;
  gold_state_t jump_x1;
  gold_state_t jump_x2;

  ckd_dmrs_jump #(
      .Engines(1)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .flush_i  (1'b0),
      .start_i  (start),
      .offset_i (offset_i),
      .enable_i (1'b1),
      .x2_init_i(x2_start_i),
      .done_o   (done),
      .x1_o     (jump_x1),
      .x2_o     (jump_x2)
  );

  // serial stepper from the same state
  gold_state_t serial_x1_q;
  gold_state_t serial_x2_q;
  count_t      remaining_q;
  logic        started_q = 1'b0;
  logic        jump_done_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      serial_x1_q <= gold_state_t'(1);
      serial_x2_q <= x2_start_i;
      remaining_q <= count_t'(offset_i);
      started_q   <= 1'b1;
      jump_done_q <= 1'b0;
    end else begin
      if (remaining_q != '0) begin
        serial_x1_q <= step_x1(serial_x1_q);
        serial_x2_q <= step_x2(serial_x2_q);
        remaining_q <= remaining_q - 1'b1;
      end
      if (done) begin
        jump_done_q <= 1'b1;
      end
    end
  end

  // inputs are free in every cycle and are sampled only at the start
  always_comb begin
    if (start) begin
      assume (offset_i < offset_t'(OffsetRange));
    end
  end

  // jump-ahead equals serial stepping once both have finished
  always_ff @(posedge clk_i) begin
    if (started_q && jump_done_q && remaining_q == '0) begin
      assert (jump_x1 == serial_x1_q);
      assert (jump_x2 == serial_x2_q);
    end
    if (cycle_q == cycle_t'(Bound)) begin
      assert (started_q && jump_done_q && remaining_q == '0);
    end
  end

  // table: stage 0 is one step and stage k + 1 is stage k applied twice.
  // apply() is linear over GF(2), so the unit vectors stand for every state
  // and keep the parity logic away from the solver.
  if (CheckTable) begin : g_table_check
    for (genvar column = 0; column < GoldWidth; column++) begin : g_column
      localparam gold_state_t Unit = gold_state_t'(1) << column;

      gold_state_t [JumpStages-1:0] x1_once;
      gold_state_t [JumpStages-1:0] x1_twice;
      gold_state_t [JumpStages-1:0] x2_once;
      gold_state_t [JumpStages-1:0] x2_twice;

      for (genvar stage = 0; stage < JumpStages; stage++) begin : g_stage
        assign x1_once[stage]  = apply(X1Jump[stage], Unit);
        assign x1_twice[stage] = apply(X1Jump[stage], x1_once[stage]);
        assign x2_once[stage]  = apply(X2Jump[stage], Unit);
        assign x2_twice[stage] = apply(X2Jump[stage], x2_once[stage]);
      end

      always_comb begin
        assert (x1_once[0] == step_x1(Unit));
        assert (x2_once[0] == step_x2(Unit));
        for (int unsigned stage = 0; stage + 1 < JumpStages; stage++) begin
          assert (x1_once[stage+1] == x1_twice[stage]);
          assert (x2_once[stage+1] == x2_twice[stage]);
        end
      end
    end
  end

endmodule
