module ckd_sincos #(
    parameter int unsigned Angles = 1
) (
    input  logic                    clk_i,
    input  logic [Angles-1:0]       en_i,
    input  logic [Angles-1:0][15:0] phase_i,
    output logic [Angles-1:0][15:0] cos_o,
    output logic [Angles-1:0][15:0] sin_o
);

  localparam int unsigned TableSize = 257;
  localparam int unsigned PairSize = 129;
  localparam int unsigned MagnitudeWidth = 15;
  localparam int unsigned IndexWidth = 10;
  localparam logic [15:0] PhaseHalfStep = 16'd32;
  localparam logic [IndexWidth-1:0] QuarterTurn = 10'd256;
  localparam real Pi = 3.14159265358979323846;

  typedef logic [TableSize-1:0][MagnitudeWidth-1:0] table_t;
  typedef logic [PairSize-1:0][2*MagnitudeWidth-1:0] pair_table_t;

  // quarter wave, 32767 sin(pi k / 512) rounded half away from zero
  // elaboration evaluates both table functions into constants, so they never run in simulation
  /* verilator coverage_off */
  function automatic table_t build_table();
    table_t quarter;
    for (int unsigned k = 0; k < TableSize; k++) begin
      quarter[k] = MagnitudeWidth'(unsigned'(int'(32767.0 * $sin(Pi * real'(k) / 512.0))));
    end
    return quarter;
  endfunction

  localparam table_t Table = build_table();

  // first octant, entry m holding T[256 - m] above T[m]
  function automatic pair_table_t build_pairs();
    pair_table_t pairs;
    for (int unsigned m = 0; m < PairSize; m++) begin
      pairs[m] = {Table[TableSize-1-m], Table[m]};
    end
    return pairs;
  endfunction
  /* verilator coverage_on */

  localparam pair_table_t Pairs = build_pairs();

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

  function automatic logic [15:0] signed_value(sample_t sample);
    return sample.negative ? -{1'b0, sample.magnitude} : {1'b0, sample.magnitude};
  endfunction

  for (genvar angle = 0; angle < Angles; angle++) begin : g_angle
    // the low six bits only feed the rounding carry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [15:0] rounded_phase;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [IndexWidth-1:0] sin_index;
    logic [15:0] sin_out_q;
    logic [15:0] cos_out_q;

    assign rounded_phase = phase_i[angle] + PhaseHalfStep;
    assign sin_index = rounded_phase[15-:IndexWidth];

    if (Angles == 1) begin : g_quarter
      logic [IndexWidth-1:0] cos_index;
      sample_t sin_q;
      sample_t cos_q;

      assign cos_index = sin_index + QuarterTurn;

      // table lookup
      always_ff @(posedge clk_i) begin
        if (en_i[angle]) begin
          sin_q <= lookup(sin_index);
          cos_q <= lookup(cos_index);
        end
      end

      // sign
      always_ff @(posedge clk_i) begin
        if (en_i[angle]) begin
          sin_out_q <= signed_value(sin_q);
          cos_out_q <= signed_value(cos_q);
        end
      end
    end else begin : g_octant
      // One read of the octant table gives both magnitudes, because the cosine
      // entry of a quarter is always 256 minus the sine entry.
      logic [1:0] quadrant;
      logic [7:0] offset;
      logic beyond_octant;
      logic [7:0] pair_index;
      logic [2*MagnitudeWidth-1:0] pair_q;
      logic swap_q;
      logic sin_negative_q;
      logic cos_negative_q;
      logic [MagnitudeWidth-1:0] sin_magnitude;
      logic [MagnitudeWidth-1:0] cos_magnitude;

      assign quadrant = sin_index[IndexWidth-1-:2];
      assign offset = sin_index[7:0];
      assign beyond_octant = (offset > 8'd128);
      assign pair_index = beyond_octant ? 8'(9'd256 - {1'b0, offset}) : offset;

      // table lookup
      always_ff @(posedge clk_i) begin
        if (en_i[angle]) begin
          pair_q         <= Pairs[pair_index];
          swap_q         <= quadrant[0] ^ beyond_octant;
          sin_negative_q <= quadrant[1];
          cos_negative_q <= quadrant[1] ^ quadrant[0];
        end
      end

      // sign
      assign sin_magnitude = swap_q ? pair_q[2*MagnitudeWidth-1-:MagnitudeWidth] :
          pair_q[MagnitudeWidth-1:0];
      assign cos_magnitude = swap_q ? pair_q[MagnitudeWidth-1:0] :
          pair_q[2*MagnitudeWidth-1-:MagnitudeWidth];

      always_ff @(posedge clk_i) begin
        if (en_i[angle]) begin
          sin_out_q <= signed_value('{negative: sin_negative_q, magnitude: sin_magnitude});
          cos_out_q <= signed_value('{negative: cos_negative_q, magnitude: cos_magnitude});
        end
      end

`ifndef SYNTHESIS
      sample_t sin_expected;
      sample_t cos_expected;
      logic [2*MagnitudeWidth-1:0] pair_read;

      assign sin_expected = lookup(sin_index);
      assign cos_expected = lookup(sin_index + QuarterTurn);
      assign pair_read = Pairs[pair_index];

      octant_matches_quarter :
      assert property (@(posedge clk_i) en_i[angle] |->
        (sin_expected.negative == quadrant[1]) &&
        (cos_expected.negative == (quadrant[1] ^ quadrant[0])) &&
        ((quadrant[0] ^ beyond_octant) ?
          (pair_read == {sin_expected.magnitude, cos_expected.magnitude}) :
          (pair_read == {cos_expected.magnitude, sin_expected.magnitude})))
      else $error("ckd_sincos: octant read differs from the quarter table");
`endif
    end

    assign sin_o[angle] = sin_out_q;
    assign cos_o[angle] = cos_out_q;
  end

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown(en_i))
  else $error("ckd_sincos: enable is unknown");

  table_endpoints :
  assert property (@(posedge clk_i) (Table[0] == '0) && (Table[TableSize-1] == 15'd32767))
  else $error("ckd_sincos: table endpoints wrong");
`endif

endmodule
