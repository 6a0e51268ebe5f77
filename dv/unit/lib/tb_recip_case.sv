module tb_recip_case #(
    parameter string Name = "recip"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Latency = 5;
  localparam int unsigned ResetAt = 5000;
  localparam int unsigned Depths = Latency + 1;

  typedef struct packed {
    logic [15:0] x;
    logic [16:0] y;
  } vector_t;

  typedef struct packed {
    int unsigned index;
    int unsigned edges;
    logic [16:0] y;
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
  logic valid_in;
  int unsigned flushes[Depths];
  logic [Depths-1:0] occupied;
  logic [15:0] junk;
  logic loaded;
  logic finished;
  logic valid_out;
  logic [16:0] result;

  initial begin
    string directory;
    int file;
    vector_t vector;
    logic [15:0] field_x;
    logic [16:0] field_y;
    index = 0;
    checked = 0;
    edges = 0;
    cycle = 0;
    rst_n = 1'b1;
    enable = 1'b0;
    flush = 1'b0;
    flushes = '{default: 0};
    valid_in = 1'b0;
    junk = '0;
    finished = 1'b0;
    loaded = 1'b0;
    done_o = 1'b0;
    errors_o = 0;
    // a real falling edge, so the asynchronous reset is seen at time zero
    #1 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    file = $fopen({directory, "/", Name, ".hex"}, "r");
    if (file != 0) begin
      while ($fscanf(
          file, "%h %h", field_x, field_y
      ) == 2) begin
        vector.x = field_x;
        vector.y = field_y;
        vectors.push_back(vector);
      end
      $fclose(file);
    end
    loaded = (vectors.size() != 0);
    if (!loaded) begin
      $display("%s: no vectors in %s", Name, {directory, "/", Name, ".hex"});
      errors_o = 1;
      finished = 1'b1;
    end
  end

  ckd_recip u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (enable),
      .flush_i(flush),
      .valid_i(valid_in),
      .x_i    (valid_in ? vectors[index].x : junk),
      .valid_o(valid_out),
      .y_o    (result)
  );

  // depth 0 is an operand at the input, depth d one in valid stage d - 1
  assign occupied = {u_dut.valid_q, enable && valid_in};

  always @(posedge clk_i) begin
    if (loaded && !finished) begin
      cycle <= cycle + 1;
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
            if (result !== want.y || edges - want.edges != Latency) begin
              if (errors_o < 10) begin
                $display("%s: x %h got %h after %0d cycles, expected %h after %0d", Name,
                         vectors[want.index].x, result, edges - want.edges, want.y, Latency);
              end
              errors_o <= errors_o + 1;
            end
            checked  <= checked + 1;
            finished <= (checked + 1 == vectors.size());
          end
        end
        if (valid_in) begin
          pending.push_back('{index: index, edges: edges, y: vectors[index].y});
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
      valid_in <= ($urandom_range(3) != 0);
      junk <= 16'($urandom());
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
