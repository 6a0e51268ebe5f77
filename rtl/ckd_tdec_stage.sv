module ckd_tdec_stage
  import ckd_tdec_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      advance_i,
    input  logic                      active_i,
    input  radix_t                    radix_i,
    input  logic    [LengthWidth-1:0] length_i,
    input  logic    [ PhaseWidth-1:0] step_i,
    input  logic                      in_valid_i,
    input  sample_t                   in_i,
    output logic                      out_valid_o,
    output sample_t                   out_o
);

  localparam bit HasTwo = has_radix(Slot, 2);
  localparam bit HasThree = has_radix(Slot, 3);
  localparam bit HasFour = has_radix(Slot, 4);
  localparam bit HasFive = has_radix(Slot, 5);
  localparam int unsigned Banks = HasFive ? 4 : (HasFour ? 3 : (HasThree ? 2 : 1));
  localparam int unsigned MaxLength = bank_depth(Slot, 0);
  localparam int unsigned IndexWidth = $clog2(MaxLength);
  localparam int unsigned MaxWrite = HasFive ? 6 : (HasThree ? 5 : 3);
  localparam int unsigned MinWrite = (HasTwo || HasFour) ? 3 : (HasThree ? 5 : 6);
  localparam int unsigned ThetaPosition = 3;
  localparam int unsigned MultiplyPosition = 7;
  localparam int unsigned OutPosition = StageOutPosition;
  localparam int unsigned ShortIndexWidth = $clog2(ShortLength);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [2:0] phase_t;
  typedef logic [2:0] position_t;

  typedef struct packed {
    logic   valid;
    logic   out_ok;
    phase_t phase;
    index_t index;
  } tag_t;

  // job shape
  phase_t last_phase;
  position_t write_position;
  logic short_stage;

  assign last_phase = phase_t'(radix_i - 1'b1);
  assign write_position = position_t'(2 + butterfly_latency(int'(radix_i)));
  assign short_stage = (length_i <= LengthWidth'(write_position));

  // slot counters
  index_t index_q;
  phase_t phase_q;
  logic   primed_q;
  logic   fire;
  logic   step_on;
  tag_t   tag_in;

  assign fire = advance_i && in_valid_i && active_i;
  assign step_on = advance_i && active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q  <= '0;
      phase_q  <= '0;
      primed_q <= 1'b0;
    end else if (clear_i) begin
      index_q  <= '0;
      phase_q  <= '0;
      primed_q <= 1'b0;
    end else if (fire) begin
      if (LengthWidth'(index_q) == length_i - 1'b1) begin
        index_q <= '0;
        phase_q <= (phase_q == last_phase) ? '0 : phase_q + 1'b1;
      end else begin
        index_q <= index_q + 1'b1;
      end
      if (phase_q == last_phase) begin
        primed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    tag_in.valid  = in_valid_i && active_i;
    tag_in.out_ok = primed_q || (phase_q == last_phase);
    tag_in.phase  = phase_q;
    tag_in.index  = index_q;
  end

  // tag and input pipeline
  tag_t tag_q[1:MaxWrite];
  logic [OutPosition:MaxWrite+1] valid_q;
  sample_t x_q[1:MaxWrite];
  // out_ok is read at the output only
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t write_tag;
  tag_t theta_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t write_input;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 1; position <= MaxWrite; position++) begin
        tag_q[position] <= '0;
      end
      valid_q <= '0;
    end else if (clear_i) begin
      for (int unsigned position = 1; position <= MaxWrite; position++) begin
        tag_q[position] <= '0;
      end
      valid_q <= '0;
    end else if (step_on) begin
      tag_q[1] <= tag_in;
      for (int unsigned position = 2; position <= MaxWrite; position++) begin
        tag_q[position] <= tag_q[position-1];
      end
      valid_q[MaxWrite+1] <= tag_q[MaxWrite].valid && tag_q[MaxWrite].out_ok;
      for (int unsigned position = MaxWrite + 2; position <= OutPosition; position++) begin
        valid_q[position] <= valid_q[position-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      x_q[1] <= in_i;
      for (int unsigned position = 2; position <= MaxWrite; position++) begin
        x_q[position] <= x_q[position-1];
      end
    end
  end

  always_comb begin
    write_tag   = tag_q[MaxWrite];
    write_input = x_q[MaxWrite];
    for (int unsigned position = MinWrite; position < MaxWrite; position++) begin
      if (write_position == position_t'(position)) begin
        write_tag   = tag_q[position];
        write_input = x_q[position];
      end
    end
  end

  // delay banks, bank b holds input phase b and then result b + 1
  sample_t bank_q[Banks];
  sample_t result[5];
  sample_t short_result_q[Banks][ShortLength];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam phase_t BankPhase = phase_t'(bank);
    localparam int unsigned Words = bank_words(bank_depth(Slot, bank));
    localparam int unsigned AddrWidth = $clog2(Words);

    logic used;
    logic read;
    logic load;
    logic write;
    logic [AddrWidth-1:0] write_addr;
    sample_t write_data;
    sample_t read_data;

    assign used = BankPhase < last_phase;

    always_comb begin
      if (short_stage) begin
        read = tag_in.valid && (tag_in.phase == last_phase);
        load = tag_q[1].valid && (tag_q[1].phase == last_phase);
        write = tag_in.valid && (tag_in.phase == BankPhase);
        write_addr = AddrWidth'(tag_in.index);
        write_data = in_i;
      end else begin
        read = tag_in.valid && ((tag_in.phase == BankPhase) || (tag_in.phase == last_phase));
        load = tag_q[1].valid && ((tag_q[1].phase == BankPhase) || (tag_q[1].phase == last_phase));
        write = write_tag.valid &&
            ((write_tag.phase == BankPhase) || (write_tag.phase == last_phase));
        write_addr = AddrWidth'(write_tag.index);
        write_data = (write_tag.phase == last_phase) ? result[bank+1] : write_input;
      end
    end

    ckd_ram_1r1w #(
        .Words(Words),
        .Width($bits(sample_t))
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (step_on && used && write),
        .wr_addr_i(write_addr),
        .wr_data_i(write_data),
        .rd_en_i  (step_on && used && read),
        .rd_addr_i(AddrWidth'(tag_in.index)),
        .rd_data_o(read_data)
    );

    always_ff @(posedge clk_i) begin
      if (step_on && used && load) begin
        bank_q[bank] <= read_data;
      end
      if (step_on && used && short_stage && write_tag.valid && (write_tag.phase == last_phase)) begin
        short_result_q[bank][ShortIndexWidth'(write_tag.index)] <= result[bank+1];
      end
    end

`ifndef SYNTHESIS
    index_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      step_on && used && (read || write) |->
        (32'(tag_in.index) < Words) && (32'(write_tag.index) < Words))
    else $error("ckd_tdec_stage: index past the depth of bank %0d", bank);
`endif
  end

  // butterflies, only the job's radix is clocked
  sample_t current;
  sample_t radix4_y[4];
  sample_t radix3_y[3];
  sample_t radix5_y[5];

  assign current = x_q[2];

  if (HasTwo || HasFour) begin : g_radix4
    sample_t x[4];
    logic two;

    assign two = (radix_i == radix_t'(2));

    always_comb begin
      x[0] = bank_q[0];
      x[1] = two ? current : bank_q[1%Banks];
      x[2] = two ? '0 : bank_q[2%Banks];
      x[3] = two ? '0 : current;
    end

    ckd_tdec_bfly4 u_bfly (
        .clk_i(clk_i),
        .en_i (step_on && (radix_i == radix_t'(4) || two)),
        .x_i  (x),
        .y_o  (radix4_y)
    );
  end else begin : g_no_radix4
    assign radix4_y = '{default: '0};
  end

  if (HasThree) begin : g_radix3
    sample_t x[3];

    always_comb begin
      x[0] = bank_q[0];
      x[1] = bank_q[1%Banks];
      x[2] = current;
    end

    ckd_tdec_bfly3 u_bfly (
        .clk_i(clk_i),
        .en_i (step_on && (radix_i == radix_t'(3))),
        .x_i  (x),
        .y_o  (radix3_y)
    );
  end else begin : g_no_radix3
    assign radix3_y = '{default: '0};
  end

  if (HasFive) begin : g_radix5
    sample_t x[5];

    always_comb begin
      for (int unsigned input_index = 0; input_index < 4; input_index++) begin
        x[input_index] = bank_q[input_index%Banks];
      end
      x[4] = current;
    end

    ckd_tdec_bfly5 u_bfly (
        .clk_i(clk_i),
        .en_i (step_on && (radix_i == radix_t'(5))),
        .x_i  (x),
        .y_o  (radix5_y)
    );
  end else begin : g_no_radix5
    assign radix5_y = '{default: '0};
  end

  always_comb begin
    for (int unsigned output_index = 0; output_index < 5; output_index++) begin
      result[output_index] = '0;
    end
    case (radix_i)
      radix_t'(2): begin
        result[0] = radix4_y[0];
        result[1] = radix4_y[2];
      end
      radix_t'(3): begin
        for (int unsigned output_index = 0; output_index < 3; output_index++) begin
          result[output_index] = radix3_y[output_index];
        end
      end
      radix_t'(4): begin
        for (int unsigned output_index = 0; output_index < 4; output_index++) begin
          result[output_index] = radix4_y[output_index];
        end
      end
      default: begin
        result = radix5_y;
      end
    endcase
  end

  // results of earlier groups read back from the banks
  sample_t pass_q[3:MaxWrite];
  sample_t pass_pick;
  sample_t pass_out;
  sample_t short_pick;

  always_comb begin
    pass_pick = current;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (tag_q[2].phase == phase_t'(bank)) begin
        pass_pick = bank_q[bank];
      end
    end
  end

  always_comb begin
    pass_out = pass_q[MaxWrite];
    for (int unsigned position = MinWrite; position < MaxWrite; position++) begin
      if (write_position == position_t'(position)) begin
        pass_out = pass_q[position];
      end
    end
  end

  always_comb begin
    short_pick = result[0];
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (write_tag.phase == phase_t'(bank)) begin
        short_pick = short_result_q[bank][ShortIndexWidth'(write_tag.index)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      pass_q[3] <= pass_pick;
      for (int unsigned position = 4; position <= MaxWrite; position++) begin
        pass_q[position] <= pass_q[position-1];
      end
    end
  end

  // pre-twiddle sample, entering at the write position
  sample_t z_new;
  sample_t z_q[MinWrite+1:MultiplyPosition];

  always_comb begin
    if (write_tag.phase == last_phase) begin
      z_new = result[0];
    end else if (short_stage) begin
      z_new = short_pick;
    end else begin
      z_new = pass_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      for (int unsigned position = MinWrite + 1; position <= MultiplyPosition; position++) begin
        if (write_position == position_t'(position - 1)) begin
          z_q[position] <= z_new;
        end else if (position > MinWrite + 1) begin
          z_q[position] <= z_q[position-1];
        end
      end
    end
  end

  // twiddle phase m j v, from the tag at ThetaPosition
  logic [PhaseWidth-1:0] theta_q;
  logic [PhaseWidth-1:0] multiple_q;
  logic [PhaseWidth-1:0] increment;
  logic [PhaseWidth-1:0] theta_now;
  logic theta_step;

  assign theta_tag  = tag_q[ThetaPosition];
  assign theta_step = step_on && theta_tag.valid;

  // phase p emits result p + 1, the last phase result 0
  always_comb begin
    if (theta_tag.phase == last_phase) begin
      increment = '0;
    end else if (theta_tag.phase == '0) begin
      increment = step_i;
    end else begin
      increment = multiple_q;
    end
  end

  assign theta_now = (theta_tag.index == '0) ? '0 : theta_q + increment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q <= '0;
      multiple_q <= '0;
    end else if (clear_i) begin
      theta_q <= '0;
      multiple_q <= '0;
    end else if (theta_step) begin
      theta_q <= theta_now;
      if (LengthWidth'(theta_tag.index) == length_i - 1'b1) begin
        multiple_q <= increment + step_i;
      end
    end
  end

  sample_t twiddle;

  ckd_tdec_twiddle u_twiddle (
      .clk_i    (clk_i),
      .en_i     (step_on),
      .theta_i  (theta_now[PhaseWidth-1:PhaseWidth-TwiddleTopWidth]),
      .twiddle_o(twiddle)
  );

  // rotation
  logic signed [2*SampleWidth-1:0] product_q[4];
  sample_t rotated_q;

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      product_q[0] <= z_q[MultiplyPosition].i * twiddle.i;
      product_q[1] <= z_q[MultiplyPosition].q * twiddle.q;
      product_q[2] <= z_q[MultiplyPosition].i * twiddle.q;
      product_q[3] <= z_q[MultiplyPosition].q * twiddle.i;
      rotated_q.i  <= round_sat(40'(product_q[0]) - 40'(product_q[1]), 16);
      rotated_q.q  <= round_sat(40'(product_q[2]) + 40'(product_q[3]), 16);
    end
  end

  // bypass when the job does not use this stage
  sample_t bypass_q;
  logic bypass_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_valid_q <= 1'b0;
    end else if (clear_i) begin
      bypass_valid_q <= 1'b0;
    end else if (advance_i && !active_i) begin
      bypass_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && !active_i) begin
      bypass_q <= in_i;
    end
  end

  assign out_valid_o = active_i ? valid_q[OutPosition] : bypass_valid_q;
  assign out_o = active_i ? rotated_q : bypass_q;

`ifndef SYNTHESIS
  length_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire |-> (length_i != '0) && (length_i <= LengthWidth'(MaxLength)))
  else $error("ckd_tdec_stage: stage length out of range");

  radix_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire |-> (radix_i >= radix_t'(2)) && (radix_i <= radix_t'(5)) && has_radix(
      Slot, int'(radix_i)
  ))
  else $error("ckd_tdec_stage: radix %0d not built in slot %0d", radix_i, Slot);

  short_result_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire && short_stage |-> (length_i <= LengthWidth'(ShortLength)))
  else $error("ckd_tdec_stage: short stage longer than its result flops");
`endif

endmodule
