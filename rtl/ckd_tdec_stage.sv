module ckd_tdec_stage
  import ckd_tdec_pkg::*;
  import ckd_tdec_twiddle_pkg::*;
#(
    parameter int unsigned Radix = 4,
    parameter int unsigned MaxLength = 12
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      advance_i,
    input  logic                      active_i,
    input  logic    [LengthWidth-1:0] length_i,
    input  logic    [ PhaseWidth-1:0] step_i,
    input  logic                      in_valid_i,
    input  sample_t                   in_i,
    output logic                      out_valid_o,
    output sample_t                   out_o
);

  localparam int unsigned Banks = Radix - 1;
  localparam int unsigned AddrWidth = (MaxLength > 1) ? $clog2(MaxLength) : 1;
  localparam int unsigned PhaseIndexWidth = 3;
  localparam int unsigned Butterfly = butterfly_latency(Radix);
  // results are written back WritePosition advances after the read, which is too late
  // for a stage of that length or less, so such a short stage writes its inputs at once
  // and keeps its results in flops instead
  localparam int unsigned WritePosition = 2 + Butterfly;
  localparam int unsigned ShortLength = (MaxLength < WritePosition) ? MaxLength : WritePosition;
  localparam int unsigned ShortAddrWidth = (ShortLength > 1) ? $clog2(ShortLength) : 1;
  localparam int unsigned MultiplyPosition = 7;
  localparam int unsigned OutPosition = StageOutPosition;
  localparam int unsigned SineAddrWidth = 11;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PhaseIndexWidth-1:0] phase_index_t;

  typedef struct packed {
    logic valid;
    logic out_ok;
    phase_index_t phase;
    addr_t index;
  } tag_t;

  localparam phase_index_t LastPhase = phase_index_t'(Radix - 1);

  // slot counters
  addr_t index_q;
  phase_index_t phase_q;
  logic primed_q;
  logic fire;
  tag_t tag_in;

  assign fire = advance_i && in_valid_i && active_i;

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
        phase_q <= (phase_q == LastPhase) ? '0 : phase_q + 1'b1;
      end else begin
        index_q <= index_q + 1'b1;
      end
      if (phase_q == LastPhase) begin
        primed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    tag_in.valid  = in_valid_i && active_i;
    tag_in.out_ok = primed_q || (phase_q == LastPhase);
    tag_in.phase  = phase_q;
    tag_in.index  = index_q;
  end

  // tag and input pipeline
  tag_t tag_q[1:OutPosition];
  sample_t x_q[1:WritePosition];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 1; position <= OutPosition; position++) begin
        tag_q[position] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned position = 1; position <= OutPosition; position++) begin
        tag_q[position] <= '0;
      end
    end else if (advance_i && active_i) begin
      tag_q[1] <= tag_in;
      for (int unsigned position = 2; position <= OutPosition; position++) begin
        tag_q[position] <= tag_q[position-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && active_i) begin
      x_q[1] <= in_i;
      for (int unsigned position = 2; position <= WritePosition; position++) begin
        x_q[position] <= x_q[position-1];
      end
    end
  end

  // delay banks, bank b holds input phase b and then result b + 1
  sample_t bank_q[Banks];
  sample_t butterfly_y[Radix];
  sample_t butterfly_x[Radix];
  sample_t short_result_q[Banks][ShortLength];
  logic short_stage;
  // out_ok is read at the output only
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t write_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_tag   = tag_q[WritePosition];
  assign short_stage = (length_i <= LengthWidth'(WritePosition));

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam phase_index_t BankPhase = phase_index_t'(bank);
    logic read;
    logic load;
    logic write;
    addr_t write_addr;
    sample_t write_data;
    sample_t read_data;

    always_comb begin
      if (short_stage) begin
        read = tag_in.valid && (tag_in.phase == LastPhase);
        load = tag_q[1].valid && (tag_q[1].phase == LastPhase);
        write = tag_in.valid && (tag_in.phase == BankPhase);
        write_addr = tag_in.index;
        write_data = in_i;
      end else begin
        read = tag_in.valid && ((tag_in.phase == BankPhase) || (tag_in.phase == LastPhase));
        load = tag_q[1].valid && ((tag_q[1].phase == BankPhase) || (tag_q[1].phase == LastPhase));
        write = write_tag.valid &&
            ((write_tag.phase == BankPhase) || (write_tag.phase == LastPhase));
        write_addr = write_tag.index;
        write_data = (write_tag.phase == LastPhase) ? butterfly_y[bank+1] : x_q[WritePosition];
      end
    end

    ckd_ram_1r1w #(
        .Words(MaxLength),
        .Width($bits(sample_t))
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (advance_i && active_i && write),
        .wr_addr_i(write_addr),
        .wr_data_i(write_data),
        .rd_en_i  (advance_i && active_i && read),
        .rd_addr_i(tag_in.index),
        .rd_data_o(read_data)
    );

    always_ff @(posedge clk_i) begin
      if (advance_i && active_i && load) begin
        bank_q[bank] <= read_data;
      end
      if (advance_i && active_i && short_stage && write_tag.valid &&
          (write_tag.phase == LastPhase)) begin
        short_result_q[bank][ShortAddrWidth'(write_tag.index)] <= butterfly_y[bank+1];
      end
    end

    assign butterfly_x[bank] = bank_q[bank];
  end

  assign butterfly_x[Radix-1] = x_q[2];

  ckd_tdec_bfly #(
      .Radix(Radix)
  ) u_bfly (
      .clk_i(clk_i),
      .en_i (advance_i && active_i),
      .x_i  (butterfly_x),
      .y_o  (butterfly_y)
  );

  // delayed results of earlier groups
  sample_t pass_q[3:WritePosition];
  sample_t pass_pick;
  sample_t short_pick;

  always_comb begin
    pass_pick = x_q[2];
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (tag_q[2].phase == phase_index_t'(bank)) begin
        pass_pick = bank_q[bank];
      end
    end
  end

  always_comb begin
    short_pick = butterfly_y[0];
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (write_tag.phase == phase_index_t'(bank)) begin
        short_pick = short_result_q[bank][ShortAddrWidth'(write_tag.index)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && active_i) begin
      pass_q[3] <= pass_pick;
      for (int unsigned position = 4; position <= WritePosition; position++) begin
        pass_q[position] <= pass_q[position-1];
      end
    end
  end

  // pre-twiddle sample
  sample_t z_q[WritePosition+1:MultiplyPosition];

  always_ff @(posedge clk_i) begin
    if (advance_i && active_i) begin
      if (write_tag.phase == LastPhase) begin
        z_q[WritePosition+1] <= butterfly_y[0];
      end else if (short_stage) begin
        z_q[WritePosition+1] <= short_pick;
      end else begin
        z_q[WritePosition+1] <= pass_q[WritePosition];
      end
      for (
          int unsigned position = WritePosition + 2; position <= MultiplyPosition; position++
      ) begin
        z_q[position] <= z_q[position-1];
      end
    end
  end

  // twiddle phase m j v
  logic [PhaseWidth-1:0] multiple_q[Radix];
  logic [PhaseWidth-1:0] theta_q;
  logic [PhaseWidth-1:0] theta_now;
  logic [PhaseWidth-1:0] multiple_pick;

  always_ff @(posedge clk_i) begin
    multiple_q[0] <= '0;
    for (int unsigned multiple = 1; multiple < Radix; multiple++) begin
      multiple_q[multiple] <= step_i * multiple;
    end
  end

  // phase p emits result p + 1, the last phase result 0
  always_comb begin
    multiple_pick = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (phase_q == phase_index_t'(bank)) begin
        multiple_pick = multiple_q[bank+1];
      end
    end
  end

  assign theta_now = (index_q == '0) ? '0 : theta_q + multiple_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q <= '0;
    end else if (clear_i) begin
      theta_q <= '0;
    end else if (fire) begin
      theta_q <= theta_now;
    end
  end

  // table lookup
  logic [PhaseWidth-1:19] theta1_q;
  logic [1:0] quadrant2_q;
  logic [SineAddrWidth-1:0] sine_addr2_q;
  logic [SineAddrWidth-1:0] cosine_addr2_q;
  logic [1:0] quadrant3_q;
  logic [SineWidth-1:0] sine3_q;
  logic [SineWidth-1:0] cosine3_q;
  sample_t twiddle_q[4:MultiplyPosition];
  logic [11:0] table_index;

  assign table_index = theta1_q[31:20] + 12'(theta1_q[19]);

  always_ff @(posedge clk_i) begin
    if (advance_i && active_i) begin
      theta1_q <= theta_now[PhaseWidth-1:19];

      quadrant2_q <= table_index[11:10];
      sine_addr2_q <= table_index[10] ? 11'd1024 - {1'b0, table_index[9:0]} :
          {1'b0, table_index[9:0]};
      cosine_addr2_q <= table_index[10] ? {1'b0, table_index[9:0]} :
          11'd1024 - {1'b0, table_index[9:0]};

      quadrant3_q <= quadrant2_q;
      sine3_q <= Sine[sine_addr2_q];
      cosine3_q <= Sine[cosine_addr2_q];

      twiddle_q[4].q <= quadrant3_q[1] ? -$signed({1'b0, sine3_q}) : $signed({1'b0, sine3_q});
      twiddle_q[4].i <= (quadrant3_q == 2'd1 || quadrant3_q == 2'd2) ? -$signed(
          {1'b0, cosine3_q}
      ) : $signed(
          {1'b0, cosine3_q}
      );
      for (int unsigned position = 5; position <= MultiplyPosition; position++) begin
        twiddle_q[position] <= twiddle_q[position-1];
      end
    end
  end

  // rotation
  logic signed [2*SampleWidth-1:0] product_q[4];
  sample_t rotated_q;
  sample_t bypass_q;
  logic bypass_valid_q;

  always_ff @(posedge clk_i) begin
    if (advance_i && active_i) begin
      product_q[0] <= z_q[MultiplyPosition].i * twiddle_q[MultiplyPosition].i;
      product_q[1] <= z_q[MultiplyPosition].q * twiddle_q[MultiplyPosition].q;
      product_q[2] <= z_q[MultiplyPosition].i * twiddle_q[MultiplyPosition].q;
      product_q[3] <= z_q[MultiplyPosition].q * twiddle_q[MultiplyPosition].i;
      rotated_q.i  <= shift_sat(40'(product_q[0]) - 40'(product_q[1]) + half(16), 16);
      rotated_q.q  <= shift_sat(40'(product_q[2]) + 40'(product_q[3]) + half(16), 16);
    end
  end

  // bypass when the job does not use this stage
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

  assign out_valid_o = active_i ? (tag_q[OutPosition].valid && tag_q[OutPosition].out_ok) :
      bypass_valid_q;
  assign out_o = active_i ? rotated_q : bypass_q;

`ifndef SYNTHESIS
  length_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire |-> (length_i != '0) && (length_i <= LengthWidth'(MaxLength)))
  else $error("ckd_tdec_stage: stage length out of range");

  short_result_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire && short_stage |-> (length_i <= LengthWidth'(ShortLength)))
  else $error("ckd_tdec_stage: short stage longer than its result flops");
`endif

endmodule
