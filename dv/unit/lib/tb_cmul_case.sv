module tb_cmul_case #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter int unsigned OutWidth = 16,
    parameter int unsigned Shift = 15,
    parameter string Name = "cmul"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned Latency = 2;

  typedef struct packed {
    logic                  conj;
    logic [2*AWidth-1:0]   a;
    logic [2*BWidth-1:0]   b;
    logic [2*OutWidth-1:0] p;
  } vector_t;

  vector_t vectors[$];
  vector_t current;
  logic [2*OutWidth-1:0] expected[$];
  int unsigned index;
  int unsigned checked;
  logic enable;
  logic loaded;
  logic finished;
  logic [2*OutWidth-1:0] product;

  // vector file from the reference model
  initial begin
    string directory;
    int file;
    vector_t vector;
    logic field_conj;
    logic [2*AWidth-1:0] field_a;
    logic [2*BWidth-1:0] field_b;
    logic [2*OutWidth-1:0] field_p;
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
          file, "%h %h %h %h", field_conj, field_a, field_b, field_p
      ) == 4) begin
        vector.conj = field_conj;
        vector.a = field_a;
        vector.b = field_b;
        vector.p = field_p;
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

  ckd_cmul #(
      .AWidth  (AWidth),
      .BWidth  (BWidth),
      .OutWidth(OutWidth),
      .Shift   (Shift)
  ) u_dut (
      .clk_i (clk_i),
      .en_i  (enable),
      .conj_i(current.conj),
      .a_i   (current.a),
      .b_i   (current.b),
      .p_o   (product)
  );

  // the output seen at an enabled edge belongs to the input Latency enabled edges back
  always @(posedge clk_i) begin
    if (loaded && !finished) begin
      if (enable) begin
        expected.push_back(current.p);
        if (expected.size() > Latency) begin
          logic [2*OutWidth-1:0] want;
          want = expected.pop_front();
          if (product !== want) begin
            if (errors_o < 10) begin
              $display("%s: vector %0d got %h expected %h", Name, checked, product, want);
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
