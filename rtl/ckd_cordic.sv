module ckd_cordic #(
    parameter int unsigned Width = 16,
    parameter bit Rotate = 1'b0,
    parameter bit Folded = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             flush_i,
    input  logic             valid_i,
    input  logic [Width-1:0] x_i,
    input  logic [Width-1:0] y_i,
    // vectoring mode starts from a zero angle and ignores z_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     15:0] z_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             valid_o,
    output logic [Width+1:0] x_o,
    output logic [Width+1:0] y_o,
    output logic [     15:0] z_o,
    // an angle in flight or its result not yet out
    output logic             busy_o
);

  localparam int unsigned Iterations = 14;
  localparam int unsigned IterationsPerStage = 2;
  localparam int unsigned Stages = Iterations / IterationsPerStage;
  localparam int unsigned WorkWidth = Width + 2;
  localparam logic [15:0] HalfTurn = 16'h8000;
  localparam logic signed [15:0] EighthTurn = 16'sh4000;
  localparam real Pi = 3.14159265358979323846;

  typedef struct packed {
    logic signed [WorkWidth-1:0] x;
    logic signed [WorkWidth-1:0] y;
    logic [15:0]                 z;
  } state_t;

  typedef logic [Iterations-1:0][15:0] angle_table_t;

  // round(2^16 atan(2^-i) / (2 pi))
  function automatic angle_table_t build_angles();
    angle_table_t angles;
    for (int unsigned i = 0; i < Iterations; i++) begin
      angles[i] = 16'(unsigned'(int'(65536.0 * $atan($pow(2.0, -real'(i))) / (2.0 * Pi))));
    end
    return angles;
  endfunction

  localparam angle_table_t Angle = build_angles();

  function automatic state_t iterate(state_t current, logic [3:0] i);
    state_t next;
    logic   counterclockwise;
    if (Rotate) begin
      counterclockwise = !current.z[15];
    end else begin
      counterclockwise = current.y[WorkWidth-1];
    end
    if (counterclockwise) begin
      next.x = current.x - (current.y >>> i);
      next.y = current.y + (current.x >>> i);
      next.z = current.z - Angle[i];
    end else begin
      next.x = current.x + (current.y >>> i);
      next.y = current.y - (current.x >>> i);
      next.z = current.z + Angle[i];
    end
    return next;
  endfunction

  logic signed [WorkWidth-1:0] x_extended;
  logic signed [WorkWidth-1:0] y_extended;
  logic flip;
  state_t start;

  assign x_extended = WorkWidth'($signed(x_i));
  assign y_extended = WorkWidth'($signed(y_i));

  // fold into the right half plane
  if (Rotate) begin : g_rotate_fold
    assign flip = ($signed(z_i) > EighthTurn) || ($signed(z_i) < -EighthTurn);
    assign start.z = flip ? (z_i ^ HalfTurn) : z_i;
  end else begin : g_vector_fold
    assign flip = x_i[Width-1];
    assign start.z = flip ? HalfTurn : '0;
  end

  assign start.x = flip ? -x_extended : x_extended;
  assign start.y = flip ? -y_extended : y_extended;

  if (Folded) begin : g_folded
    localparam int unsigned StepWidth = $clog2(Stages);
    localparam logic [StepWidth-1:0] LastStep = StepWidth'(Stages - 1);

    logic busy_q;
    logic done_q;
    logic [StepWidth-1:0] step_q;
    state_t state_q;
    state_t first;
    state_t second;

    // two micro-rotations per cycle on one set of registers
    assign first  = iterate(state_q, {step_q, 1'b0});
    assign second = iterate(first, {step_q, 1'b1});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= 1'b0;
        done_q <= 1'b0;
        step_q <= '0;
      end else if (flush_i) begin
        busy_q <= 1'b0;
        done_q <= 1'b0;
      end else if (en_i) begin
        done_q <= busy_q && (step_q == LastStep);
        if (valid_i) begin
          busy_q <= 1'b1;
          step_q <= '0;
        end else if (busy_q) begin
          busy_q <= (step_q != LastStep);
          step_q <= step_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && valid_i) begin
        state_q <= start;
      end else if (en_i && busy_q) begin
        state_q <= second;
      end
    end

    assign valid_o = done_q;
    assign busy_o = busy_q || done_q;
    assign x_o = $unsigned(state_q.x);
    assign y_o = $unsigned(state_q.y);
    assign z_o = state_q.z;
  end else begin : g_pipeline
    logic [Stages:0] valid_q;
    state_t state_q[Stages+1];

    // the flush clears the valid bits only
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else if (flush_i) begin
        valid_q <= '0;
      end else if (en_i) begin
        valid_q <= {valid_q[Stages-1:0], valid_i};
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && valid_i) begin
        state_q[0] <= start;
      end
    end

    // two micro-rotations per stage
    for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
      state_t first;
      state_t second;

      assign first  = iterate(state_q[stage], 4'(IterationsPerStage * stage));
      assign second = iterate(first, 4'(IterationsPerStage * stage + 1));

      always_ff @(posedge clk_i) begin
        if (en_i && valid_q[stage]) begin
          state_q[stage+1] <= second;
        end
      end
    end

    assign valid_o = valid_q[Stages];
    assign busy_o = |valid_q;
    assign x_o = $unsigned(state_q[Stages].x);
    assign y_o = $unsigned(state_q[Stages].y);
    assign z_o = state_q[Stages].z;
  end

`ifndef SYNTHESIS
  control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({en_i, flush_i, valid_i}))
  else $error("ckd_cordic: enable, flush or valid is unknown");

  // operands owed a result since the last flush
  localparam int unsigned OwedWidth = $clog2(Stages + 2);

  logic [OwedWidth-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush_i) begin
      owed_q <= '0;
    end else if (en_i) begin
      owed_q <= owed_q + OwedWidth'(valid_i) - OwedWidth'(valid_o);
    end
  end

  result_after_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> owed_q != '0)
  else $error("ckd_cordic: result with no operand since the last flush");

  busy_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == (owed_q != '0))
  else $error("ckd_cordic: busy differs from the operands in flight");

  if (!Rotate) begin : g_vector_checks
    magnitude_positive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !x_o[WorkWidth-1])
    else $error("ckd_cordic: vectoring magnitude went negative");
  end

  if (Folded) begin : g_folded_checks
    start_while_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) en_i && valid_i |-> !g_folded.busy_q)
    else $error("ckd_cordic: folded start while busy");
  end
`endif

endmodule
