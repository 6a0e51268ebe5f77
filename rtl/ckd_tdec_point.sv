module ckd_tdec_point
  import ckd_tdec_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    clear_i,
    input  logic    advance_i,
    input  logic    in_valid_i,
    input  sample_t in_i,
    output logic    out_valid_o,
    output sample_t out_o
);

  localparam int unsigned Radix = 3;
  localparam int unsigned Butterfly = butterfly_latency(4'b0010);
  // the results are picked straight from the butterfly, which registers its products
  localparam int unsigned SelectPosition = Butterfly;
  localparam int unsigned OutPosition = SelectPosition + 1;

  typedef struct packed {
    logic valid;
    logic out_ok;
    logic [1:0] phase;
  } tag_t;

  // group counter
  logic [1:0] phase_q;
  logic primed_q;
  logic fire;

  assign fire = advance_i && in_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      primed_q <= 1'b0;
    end else if (clear_i) begin
      phase_q  <= '0;
      primed_q <= 1'b0;
    end else if (fire) begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
      if (phase_q == 2'd2) begin
        primed_q <= 1'b1;
      end
    end
  end

  tag_t tag_q[1:OutPosition];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 1; position <= OutPosition; position++) begin
        tag_q[position] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned position = 1; position <= OutPosition; position++) begin
        tag_q[position] <= '0;
      end
    end else if (advance_i) begin
      tag_q[1] <= '{valid: in_valid_i, out_ok: primed_q || (phase_q == 2'd2), phase: phase_q};
      for (int unsigned position = 2; position <= OutPosition; position++) begin
        tag_q[position] <= tag_q[position-1];
      end
    end
  end

  // Collect three samples. The first two stay in place until the next group starts, which is
  // no earlier than the advance that registers the products of this one.
  sample_t hold_q[Radix];

  always_ff @(posedge clk_i) begin
    if (fire) begin
      hold_q[phase_q] <= in_i;
    end
  end

  sample_t butterfly_x[5];
  sample_t butterfly_y[5];

  always_comb begin
    butterfly_x = '{default: '0};
    for (int unsigned index = 0; index < Radix; index++) begin
      butterfly_x[index] = hold_q[index];
    end
  end

  ckd_tdec_bfly #(
      .HasTwo  (1'b0),
      .HasThree(1'b1),
      .HasFour (1'b0),
      .HasFive (1'b0)
  ) u_bfly (
      .clk_i  (clk_i),
      .en_i   (advance_i),
      .radix_i(radix_t'(Radix)),
      .x_i    (butterfly_x),
      .y_o    (butterfly_y)
  );

  // serialize the results
  sample_t result_q[2];
  // out_ok is read at the output only
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t select_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign select_tag = tag_q[SelectPosition];

  always_ff @(posedge clk_i) begin
    if (advance_i && select_tag.valid && select_tag.phase == 2'd2) begin
      result_q[0] <= butterfly_y[1];
      result_q[1] <= butterfly_y[2];
    end
    if (advance_i) begin
      case (select_tag.phase)
        2'd0: out_o <= result_q[0];
        2'd1: out_o <= result_q[1];
        default: out_o <= butterfly_y[0];
      endcase
    end
  end

  assign out_valid_o = tag_q[OutPosition].valid && tag_q[OutPosition].out_ok;

endmodule
