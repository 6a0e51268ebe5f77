module tb_sincos_case #(
    parameter string Name = "sincos"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Latency = 2;

  typedef struct packed {
    logic [15:0] phase;
    logic [15:0] cos;
    logic [15:0] sin;
  } vector_t;

  vector_t vectors[$];
  vector_t current;
  logic [31:0] expected[$];
  int unsigned index;
  int unsigned checked;
  logic enable;
  logic loaded;
  logic finished;
  logic [15:0] cos_value;
  logic [15:0] sin_value;

  initial begin
    string directory;
    int file;
    vector_t vector;
    logic [15:0] field_phase;
    logic [15:0] field_cos;
    logic [15:0] field_sin;
    index = 0;
    checked = 0;
    enable = 1'b0;
    finished = 1'b0;
    loaded = 1'b0;
    done_o = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("vectors=%s", directory)) directory = ".";
    file = $fopen({directory, "/", Name, ".hex"}, "r");
    if (file != 0) begin
      while ($fscanf(
          file, "%h %h %h", field_phase, field_cos, field_sin
      ) == 3) begin
        vector.phase = field_phase;
        vector.cos   = field_cos;
        vector.sin   = field_sin;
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

  assign current = loaded ? vectors[index] : '0;

  ckd_sincos u_dut (
      .clk_i  (clk_i),
      .en_i   (enable),
      .phase_i(current.phase),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  always @(posedge clk_i) begin
    if (loaded && !finished) begin
      if (enable) begin
        expected.push_back({current.cos, current.sin});
        if (expected.size() > Latency) begin
          logic [31:0] want;
          want = expected.pop_front();
          if ({cos_value, sin_value} !== want) begin
            if (errors_o < 10) begin
              $display("%s: vector %0d got %h %h expected %h %h", Name, checked, cos_value,
                       sin_value, want[31:16], want[15:0]);
            end
            errors_o <= errors_o + 1;
          end
          checked  <= checked + 1;
          finished <= (checked + 1 == vectors.size());
        end
        index <= (index + 1 == vectors.size()) ? 0 : index + 1;
      end
      enable <= ($urandom_range(3) != 0);
    end
  end

  always @(posedge clk_i) begin
    if (finished && !done_o) begin
      done_o <= 1'b1;
      $display("%s %s: %0d vectors, %0d mismatches", (errors_o == 0) ? "PASS" : "FAIL", Name,
               checked, errors_o);
    end
  end

endmodule
