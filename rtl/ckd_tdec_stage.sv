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
  localparam int unsigned WritePosition = 1 + butterfly_latency(slot_radices(Slot));
  // only a registered butterfly writes late enough to need the short-stage path
  localparam bit CanBeShort = WritePosition >= ShortLength;
  localparam int unsigned InputDepth = CanBeShort ? 2 + ShortLength : WritePosition;
  localparam int unsigned MultiplyPosition = 4;
  localparam int unsigned OutPosition = MultiplyPosition + 1;
  localparam int unsigned FlopBankWords = 32;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [2:0] phase_t;

  typedef struct packed {
    logic   valid;
    logic   out_ok;
    phase_t phase;
    index_t index;
  } tag_t;

  // job shape
  phase_t last_phase;
  logic   short_stage;

  assign last_phase  = phase_t'(radix_i - 1'b1);
  assign short_stage = CanBeShort && (length_i <= LengthWidth'(WritePosition));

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
  tag_t tag_q[1:WritePosition];
  logic [OutPosition:WritePosition+1] valid_q;
  sample_t x_q[1:InputDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 1; position <= WritePosition; position++) begin
        tag_q[position] <= '0;
      end
      valid_q <= '0;
    end else if (clear_i) begin
      for (int unsigned position = 1; position <= WritePosition; position++) begin
        tag_q[position] <= '0;
      end
      valid_q <= '0;
    end else if (step_on) begin
      tag_q[1] <= tag_in;
      for (int unsigned position = 2; position <= WritePosition; position++) begin
        tag_q[position] <= tag_q[position-1];
      end
      valid_q[WritePosition+1] <= tag_q[WritePosition].valid && tag_q[WritePosition].out_ok;
      for (int unsigned position = WritePosition + 2; position <= OutPosition; position++) begin
        valid_q[position] <= valid_q[position-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      x_q[1] <= in_i;
      for (int unsigned position = 2; position <= InputDepth; position++) begin
        x_q[position] <= x_q[position-1];
      end
    end
  end

  // tags at the write position and the two before it
  // out_ok is read at the output only
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t write_tag;
  tag_t result_read_tag;
  tag_t result_load_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t write_input;

  assign write_tag   = tag_q[WritePosition];
  assign write_input = x_q[WritePosition];

  if (CanBeShort) begin : g_result_tags
    assign result_read_tag = tag_q[WritePosition-2];
    assign result_load_tag = tag_q[WritePosition-1];
  end else begin : g_no_result_tags
    assign result_read_tag = '0;
    assign result_load_tag = '0;
  end

  // Delay banks: bank b holds input phase b and then result b + 1, both written at the write
  // position. In a short stage (length 3) the results are read back two positions before the
  // write position instead of at the input, and the input of the last bank is taken from the
  // input pipeline, because neither is in its bank yet when the input tag needs it.
  sample_t bank_q[Banks];
  sample_t butterfly_y[5];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam phase_t BankPhase = phase_t'(bank);
    localparam int unsigned Words = bank_words(bank_depth(Slot, bank));
    localparam int unsigned AddrWidth = $clog2(Words);

    logic used;
    logic forwarded;
    logic input_read;
    logic result_read;
    logic load;
    logic write;
    logic [AddrWidth-1:0] read_addr;
    sample_t write_data;
    sample_t read_data;

    assign used = BankPhase < last_phase;
    assign forwarded = short_stage && (BankPhase == last_phase - 1'b1);

    always_comb begin
      if (short_stage) begin
        input_read = tag_in.valid && (tag_in.phase == last_phase) && !forwarded;
        result_read = result_read_tag.valid && (result_read_tag.phase == BankPhase);
        load = (tag_q[1].valid && (tag_q[1].phase == last_phase) && !forwarded) ||
            (result_load_tag.valid && (result_load_tag.phase == BankPhase));
      end else begin
        input_read = tag_in.valid && ((tag_in.phase == BankPhase) || (tag_in.phase == last_phase));
        result_read = 1'b0;
        load = tag_q[1].valid && ((tag_q[1].phase == BankPhase) || (tag_q[1].phase == last_phase));
      end
      write = write_tag.valid && ((write_tag.phase == BankPhase) || (write_tag.phase == last_phase));
      read_addr = result_read ? AddrWidth'(result_read_tag.index) : AddrWidth'(tag_in.index);
      write_data = (write_tag.phase == last_phase) ? butterfly_y[bank+1] : write_input;
    end

    // Banks shallower than the smallest register file stay in flops, because
    // every macro leaks 128.9 uW whatever its size.
    ckd_ram_1r1w #(
        .Words(Words),
        .Width($bits(sample_t)),
        .FlopBits((Words < FlopBankWords) ? Words * $bits(sample_t) : 0)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (step_on && used && write),
        .wr_addr_i(AddrWidth'(write_tag.index)),
        .wr_data_i(write_data),
        .rd_en_i  (step_on && used && (input_read || result_read)),
        .rd_addr_i(read_addr),
        .rd_data_o(read_data)
    );

    always_ff @(posedge clk_i) begin
      if (step_on && used && load) begin
        bank_q[bank] <= read_data;
      end
    end

`ifndef SYNTHESIS
    one_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      step_on && used |-> !(input_read && result_read))
    else $error("ckd_tdec_stage: two reads of bank %0d in one cycle", bank);

    index_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      step_on && used && write |-> (32'(write_tag.index) < Words))
    else $error("ckd_tdec_stage: index past the depth of bank %0d", bank);
`endif
  end

  // butterfly, with the current input as x(R-1)
  sample_t current;
  sample_t butterfly_x[5];

  assign current = x_q[2];

  always_comb begin
    for (int unsigned input_index = 0; input_index < 5; input_index++) begin
      if (radix_t'(input_index) == last_phase) begin
        butterfly_x[input_index] = current;
      end else if (CanBeShort && short_stage && (radix_t'(input_index) == last_phase - 1'b1)) begin
        butterfly_x[input_index] = x_q[InputDepth];
      end else if (input_index < Banks) begin
        butterfly_x[input_index] = bank_q[input_index];
      end else begin
        butterfly_x[input_index] = '0;
      end
    end
  end

  ckd_tdec_bfly #(
      .HasTwo  (HasTwo),
      .HasThree(HasThree),
      .HasFour (HasFour),
      .HasFive (HasFive)
  ) u_bfly (
      .clk_i  (clk_i),
      .en_i   (step_on),
      .radix_i(radix_i),
      .x_i    (butterfly_x),
      .y_o    (butterfly_y)
  );



  // results of earlier groups, read at the input and delayed to the write position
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

  if (WritePosition > 2) begin : g_pass
    sample_t pass_q;

    always_ff @(posedge clk_i) begin
      if (step_on) begin
        pass_q <= pass_pick;
      end
    end

    assign pass_out = pass_q;
  end else begin : g_no_pass
    assign pass_out = pass_pick;
  end

  always_comb begin
    short_pick = bank_q[0];
    for (int unsigned bank = 1; bank < Banks; bank++) begin
      if (write_tag.phase == phase_t'(bank)) begin
        short_pick = bank_q[bank];
      end
    end
  end

  // pre-twiddle sample, entering after the write position
  sample_t z_new;
  sample_t z_q;
  sample_t z_last;
  logic signed [SampleWidth:0] z_sum_q;

  always_comb begin
    if (write_tag.phase == last_phase) begin
      z_new = butterfly_y[0];
    end else if (short_stage) begin
      z_new = short_pick;
    end else begin
      z_new = pass_out;
    end
  end

  // a combinational butterfly writes one cycle earlier
  if (WritePosition + 1 < MultiplyPosition) begin : g_z_delay
    sample_t z_delay_q;

    always_ff @(posedge clk_i) begin
      if (step_on) begin
        z_delay_q <= z_new;
      end
    end

    assign z_last = z_delay_q;
  end else begin : g_z_direct
    assign z_last = z_new;
  end

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      z_q <= z_last;
      z_sum_q <= (SampleWidth + 1)'(z_last.i) + (SampleWidth + 1)'(z_last.q);
    end
  end

  // twiddle phase m j v
  // out_ok is read at the output only
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t theta_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PhaseWidth-1:0] theta_q;
  logic [PhaseWidth-1:0] multiple_q;
  logic [PhaseWidth-1:0] increment;
  logic [PhaseWidth-1:0] theta_now;
  logic theta_step;

  assign theta_tag  = tag_in;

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

  twiddle_t twiddle;

  ckd_tdec_twiddle #(
      .Slot(Slot)
  ) u_twiddle (
      .clk_i    (clk_i),
      .en_i     (step_on),
      .theta_i  (theta_now[PhaseWidth-1:PhaseWidth-TwiddleTopWidth]),
      .twiddle_o(twiddle)
  );

  // rotation in three products: k1 = c (zr + zi), k2 = zr (s - c), k3 = zi (c + s)
  logic signed [2*SampleWidth:0] k1_q;
  logic signed [2*SampleWidth:0] k2_q;
  logic signed [2*SampleWidth:0] k3_q;
  sample_t rotated;

  always_ff @(posedge clk_i) begin
    if (step_on) begin
      k1_q <= twiddle.cosine * z_sum_q;
      k2_q <= z_q.i * twiddle.minus;
      k3_q <= z_q.q * twiddle.plus;
    end
  end

  // The sums are not registered here, because the next active stage registers its input
  // before any arithmetic.
  assign rotated.i = round_sat(40'(k1_q) - 40'(k3_q), 16);
  assign rotated.q = round_sat(40'(k1_q) + 40'(k2_q), 16);

  // a stage the job does not use passes its input through
  assign out_valid_o = active_i ? valid_q[OutPosition] : in_valid_i;
  assign out_o = active_i ? rotated : in_i;

`ifndef SYNTHESIS
  length_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire |-> (length_i != '0) && (length_i <= LengthWidth'(MaxLength)))
  else $error("ckd_tdec_stage: stage length out of range");

  radix_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fire |-> has_radix(
      Slot, int'(radix_i)
  ))
  else $error("ckd_tdec_stage: radix %0d not built in slot %0d", radix_i, Slot);

  short_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire && short_stage |-> (length_i == LengthWidth'(ShortLength)))
  else $error("ckd_tdec_stage: short stage of a length other than %0d", ShortLength);
`endif

endmodule
