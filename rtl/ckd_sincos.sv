module ckd_sincos (
    input  logic        clk_i,
    input  logic        en_i,
    input  logic [15:0] phase_i,
    output logic [15:0] cos_o,
    output logic [15:0] sin_o
);

  localparam int unsigned TableSize = 257;
  localparam int unsigned MagnitudeWidth = 15;
  localparam int unsigned IndexWidth = 10;
  localparam logic [15:0] PhaseHalfStep = 16'd32;
  localparam logic [IndexWidth-1:0] QuarterTurn = 10'd256;
  localparam real Pi = 3.14159265358979323846;

  typedef logic [TableSize-1:0][MagnitudeWidth-1:0] table_t;

  // quarter wave, 32767 sin(pi k / 512) rounded half away from zero
  function automatic table_t build_table();
    table_t quarter;
    for (int unsigned k = 0; k < TableSize; k++) begin
      quarter[k] = MagnitudeWidth'(unsigned'(int'(32767.0 * $sin(Pi * real'(k) / 512.0))));
    end
    return quarter;
  endfunction

  localparam table_t Table = build_table();

  typedef struct packed {
    logic                      negative;
    logic [MagnitudeWidth-1:0] magnitude;
  } sample_t;

  function automatic sample_t lookup(logic [IndexWidth-1:0] index);
    logic [1:0] quadrant;
    logic [8:0] entry;
    quadrant = index[IndexWidth-1-:2];
    entry = quadrant[0] ? (9'd256 - {1'b0, index[7:0]}) : {1'b0, index[7:0]};
    return '{negative: quadrant[1], magnitude: Table[entry]};
  endfunction

  // the low six bits only feed the rounding carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] rounded_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexWidth-1:0] sin_index;
  logic [IndexWidth-1:0] cos_index;
  sample_t sin_q;
  sample_t cos_q;
  logic [15:0] sin_out_q;
  logic [15:0] cos_out_q;

  assign rounded_phase = phase_i + PhaseHalfStep;
  assign sin_index = rounded_phase[15-:IndexWidth];
  assign cos_index = sin_index + QuarterTurn;

  // table lookup
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sin_q <= lookup(sin_index);
      cos_q <= lookup(cos_index);
    end
  end

  // sign
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sin_out_q <= sin_q.negative ? -{1'b0, sin_q.magnitude} : {1'b0, sin_q.magnitude};
      cos_out_q <= cos_q.negative ? -{1'b0, cos_q.magnitude} : {1'b0, cos_q.magnitude};
    end
  end

  assign sin_o = sin_out_q;
  assign cos_o = cos_out_q;

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown(en_i))
  else $error("ckd_sincos: enable is unknown");

  table_endpoints :
  assert property (@(posedge clk_i) (Table[0] == '0) && (Table[TableSize-1] == 15'd32767))
  else $error("ckd_sincos: table endpoints wrong");
`endif

endmodule
