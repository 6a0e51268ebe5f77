module tb_stream_case #(
    parameter type T = logic [31:0],
    parameter int unsigned Depth = 4,
    parameter bit Skid = 1'b0,
    parameter string Name = "fifo"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned Capacity = Skid ? 2 : Depth;
  localparam bit ExactValid = Skid || (Depth * Width <= 4096);
  localparam int unsigned Cycles = 12000;
  localparam int unsigned ResetAt = 7000;
  localparam int unsigned StreamFrom = 11000;
  localparam int unsigned StreamCycles = Cycles - StreamFrom;

  T model[$];
  T in_data;
  T out_data;
  logic rst_n;
  logic armed;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic out_valid;
  logic out_ready;
  logic [$clog2(Depth+1)-1:0] count;
  int unsigned cycle;
  int unsigned delivered;
  int unsigned streamed;
  int unsigned fullest;
  int unsigned in_percent;
  int unsigned out_percent;

  function automatic T random_payload();
    logic [Width+63:0] bits;
    bits = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      bits = (bits << 32) | (Width + 64)'($urandom());
    end
    return T'(bits[Width-1:0]);
  endfunction

  if (Skid) begin : g_skid
    ckd_skid #(
        .T(T)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_i       (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_o      (out_data)
    );
    assign count = ($clog2(Depth + 1))'(model.size());
  end else begin : g_fifo
    ckd_fifo #(
        .T    (T),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_i       (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_o      (out_data),
        .count_o    (count)
    );
  end

  initial begin
    cycle = 0;
    delivered = 0;
    streamed = 0;
    fullest = 0;
    rst_n = 1'b1;
    flush = 1'b0;
    armed = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    in_percent = 50;
    out_percent = 50;
    done_o = 1'b0;
    errors_o = 0;
    // a real falling edge, so the asynchronous reset is seen at time zero
    #1 rst_n = 1'b0;
  end

  task automatic fail(string message);
    if (errors_o < 10) $display("%s: cycle %0d: %s", Name, cycle, message);
    errors_o++;
  endtask

  always @(posedge clk_i) begin
    if (!done_o) begin
      cycle <= cycle + 1;

      // scoreboard
      if (rst_n) begin
        if (in_ready !== (armed && model.size() < Capacity))
          fail("in_ready disagrees with occupancy");
        if (32'(count) != model.size())
          fail($sformatf("count %0d, model %0d", count, model.size()));
        if (ExactValid && (out_valid !== (model.size() != 0))) fail("out_valid disagrees");
        if (out_valid && model.size() == 0) fail("out_valid while empty");
        if (out_valid && model.size() != 0 && out_data !== model[0]) begin
          fail($sformatf("data %h, expected %h", out_data, model[0]));
        end
        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
          delivered++;
          if (cycle >= StreamFrom) streamed++;
        end
        if (in_valid && in_ready) model.push_back(in_data);
        if (model.size() > fullest) fullest = model.size();
        if (flush) model.delete();
      end else if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        fail("handshake active in reset");
      end
      armed = rst_n;

      // traffic mix changes every 500 cycles, then a full-rate stretch
      if (cycle % 500 == 0) begin
        in_percent  = $urandom_range(100, 10);
        out_percent = $urandom_range(100, 10);
      end
      if (cycle >= StreamFrom) begin
        in_percent  = 100;
        out_percent = 100;
      end

      if (!in_valid || in_ready || flush) begin
        in_valid <= ($urandom_range(99) < in_percent);
        in_data  <= random_payload();
      end
      out_ready <= ($urandom_range(99) < out_percent);
      flush <= (cycle < StreamFrom) && ($urandom_range(999) == 0);

      // reset in mid-traffic, with traffic offered in the first cycle after it
      if (cycle == 3 || cycle == ResetAt + 2) begin
        rst_n <= 1'b1;
        in_valid <= 1'b1;
        out_ready <= 1'b1;
      end else if (cycle == ResetAt) begin
        rst_n <= 1'b0;
        in_valid <= 1'b0;
        model.delete();
      end

      if (cycle == Cycles) begin
        if (delivered < Cycles / 8) fail($sformatf("only %0d transfers", delivered));
        if (fullest != Capacity) fail($sformatf("never full, at most %0d entries", fullest));
        if (Capacity >= 2 && streamed + 4 < StreamCycles) begin
          fail($sformatf("%0d transfers in %0d full-rate cycles", streamed, StreamCycles));
        end
        done_o <= 1'b1;
        $display("%s %s: %0d transfers, %0d at full rate, %0d errors",
                 (errors_o == 0) ? "PASS" : "FAIL", Name, delivered, streamed, errors_o);
      end
    end
  end

endmodule
