module tb_cordic_case #(
    parameter int unsigned Width = 16,
    parameter bit Rotate = 1'b0,
    parameter bit Folded = 1'b0,
    parameter string Name = "cordic",
    parameter string File = Name
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Latency = 8;
  localparam int unsigned ResetAt = 5000;
  localparam int unsigned Depths = Latency + 1;

  typedef struct packed {
    logic [Width-1:0] x;
    logic [Width-1:0] y;
    logic [15:0]      z;
    logic [Width+1:0] x_out;
    logic [Width+1:0] y_out;
    logic [15:0]      z_out;
  } vector_t;

  typedef logic [2*Width+19:0] result_t;

  typedef struct packed {
    int unsigned index;
    int unsigned edges;
    result_t result;
  } pending_t;

  vector_t vectors[$];
  pending_t pending[$];
  int unsigned index;
  int unsigned checked;
  int unsigned edges;
  int unsigned cycle;
  logic rst_n;
  logic enable;
  logic flush;
  logic valid_want;
  logic valid_in;
  int unsigned flushes[Depths];
  logic [Depths-1:0] occupied;
  logic [63:0] junk;
  vector_t current;
  logic loaded;
  logic finished;
  logic valid_out;
  logic [Width+1:0] x_result;
  logic [Width+1:0] y_result;
  logic [15:0] z_result;
  logic busy;
  result_t result;

  initial begin
    string directory;
    int file;
    vector_t vector;
    logic [Width-1:0] field_x;
    logic [Width-1:0] field_y;
    logic [15:0] field_z;
    logic [Width+1:0] field_x_out;
    logic [Width+1:0] field_y_out;
    logic [15:0] field_z_out;
    index = 0;
    checked = 0;
    edges = 0;
    cycle = 0;
    rst_n = 1'b1;
    enable = 1'b0;
    flush = 1'b0;
    flushes = '{default: 0};
    valid_want = 1'b0;
    junk = '0;
    finished = 1'b0;
    loaded = 1'b0;
    done_o = 1'b0;
    errors_o = 0;
    // a real falling edge, so the asynchronous reset is seen at time zero
    #1 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    file = $fopen({directory, "/", File, ".hex"}, "r");
    if (file != 0) begin
      while ($fscanf(
          file,
          "%h %h %h %h %h %h",
          field_x,
          field_y,
          field_z,
          field_x_out,
          field_y_out,
          field_z_out
      ) == 6) begin
        vector.x = field_x;
        vector.y = field_y;
        vector.z = field_z;
        vector.x_out = field_x_out;
        vector.y_out = field_y_out;
        vector.z_out = field_z_out;
        vectors.push_back(vector);
      end
      $fclose(file);
    end
    loaded = (vectors.size() != 0);
    if (!loaded) begin
      $display("%s: no vectors in %s", Name, {directory, "/", File, ".hex"});
      errors_o = 1;
      finished = 1'b1;
    end
  end

  assign current = loaded ? vectors[index] : '0;

  ckd_cordic #(
      .Width (Width),
      .Rotate(Rotate),
      .Folded(Folded)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (enable),
      .flush_i(flush),
      .valid_i(valid_in),
      .x_i    (valid_in ? current.x : junk[Width-1:0]),
      .y_i    (valid_in ? current.y : junk[2*Width-1:Width]),
      .z_i    (valid_in ? current.z : junk[2*Width+:16]),
      .valid_o(valid_out),
      .x_o    (x_result),
      .y_o    (y_result),
      .z_o    (z_result),
      .busy_o (busy)
  );

  assign result = {x_result, y_result, z_result};

  // Depth 0 is an operand at the input, depth d one in valid stage d - 1, or in step d - 1
  // of the folded CORDIC, which takes an operand only while it is free.
  if (Folded) begin : g_folded_depth
    for (genvar step = 0; step < Latency - 1; step++) begin : g_step
      assign occupied[step+1] = u_dut.g_folded.busy_q && (u_dut.g_folded.step_q == step);
    end
    assign occupied[Latency] = u_dut.g_folded.done_q;
    assign valid_in = valid_want && !u_dut.g_folded.busy_q;
  end else begin : g_pipeline_depth
    assign occupied[Latency:1] = u_dut.g_pipeline.valid_q;
    assign valid_in = valid_want;
  end

  assign occupied[0] = enable && valid_in;

  always @(posedge clk_i) begin
    if (loaded && !finished) begin
      cycle <= cycle + 1;
      if (rst_n && (busy != (pending.size() != 0))) begin
        if (errors_o < 10) begin
          $display("%s: busy %0d with %0d inputs in flight", Name, busy, pending.size());
        end
        errors_o <= errors_o + 1;
      end
      if (rst_n && flush) begin
        // a flush drops what is in flight, which is sent again
        for (int depth = 0; depth < Depths; depth++) begin
          if (occupied[depth]) flushes[depth] <= flushes[depth] + 1;
        end
        if (pending.size() != 0) begin
          index <= pending[0].index;
        end
        pending.delete();
      end else if (rst_n && enable) begin
        edges <= edges + 1;
        if (valid_out) begin
          if (pending.size() == 0) begin
            $display("%s: result without an input", Name);
            errors_o <= errors_o + 1;
          end else begin
            pending_t want;
            want = pending.pop_front();
            if (result !== want.result || edges - want.edges != Latency) begin
              if (errors_o < 10) begin
                $display("%s: vector %0d got %h after %0d cycles, expected %h after %0d", Name,
                         want.index, result, edges - want.edges, want.result, Latency);
              end
              errors_o <= errors_o + 1;
            end
            checked  <= checked + 1;
            finished <= (checked + 1 == vectors.size());
          end
        end
        if (valid_in) begin
          pending.push_back('{index: index, edges: edges,
                            result: {current.x_out, current.y_out, current.z_out}});
          index <= (index + 1 == vectors.size()) ? 0 : index + 1;
        end
      end

      // a reset in mid-traffic drops what is in flight, which is sent again
      if (cycle == 3 || cycle == ResetAt + 2) begin
        rst_n <= 1'b1;
      end else if (cycle == ResetAt) begin
        rst_n <= 1'b0;
        if (pending.size() != 0) begin
          index <= pending[0].index;
        end
        pending.delete();
      end
      enable <= ($urandom_range(7) != 0);
      flush <= ($urandom_range(31) == 0);
      valid_want <= ($urandom_range(3) != 0);
      junk <= {$urandom(), $urandom()};
    end
  end

  always @(posedge clk_i) begin
    if (finished && !done_o) begin
      automatic int unsigned missed = 0;
      automatic string counts = "";
      for (int depth = 0; depth < Depths; depth++) begin
        counts = $sformatf("%s %0d", counts, flushes[depth]);
        if (flushes[depth] == 0) begin
          $display("%s: no flush with an operand at depth %0d", Name, depth);
          missed++;
        end
      end
      done_o   <= 1'b1;
      errors_o <= errors_o + missed;
      $display("%s %s: %0d vectors, %0d mismatches, flushes by depth%s",
               (errors_o + missed == 0) ? "PASS" : "FAIL", Name, checked, errors_o + missed,
               counts);
    end
  end

endmodule
