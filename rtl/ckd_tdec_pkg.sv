package ckd_tdec_pkg;

  import ckd_pkg::symbol_t;
  import ckd_pkg::cplx16_t;

  localparam int unsigned SampleWidth = 18;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned LengthWidth = 11;
  localparam int unsigned PointWidth = 12;
  localparam int unsigned StrideWidth = 12;
  localparam int unsigned SlotCount = 15;
  localparam int unsigned FixedFourSlot = 0;
  localparam int unsigned FixedThreeSlot = 14;
  localparam int unsigned StageOutPosition = 9;

  // stage order of the decomposition, first stage first
  localparam int unsigned SlotRadix[SlotCount] = '{4, 4, 4, 4, 4, 2, 3, 3, 3, 3, 3, 5, 5, 5, 3};
  localparam int unsigned SlotMaxLength[SlotCount] = '{
      810,
      192,
      48,
      12,
      3,
      405,
      243,
      81,
      27,
      9,
      3,
      75,
      15,
      3,
      1
  };

  // butterfly constants, round(2^16 x)
  localparam logic signed [17:0] Sqrt3Half = 18'sd56756;
  localparam logic signed [17:0] Cos1 = 18'sd20252;
  localparam logic signed [17:0] Cos2 = -18'sd53020;
  localparam logic signed [17:0] Sin1 = 18'sd62328;
  localparam logic signed [17:0] Sin2 = 18'sd38521;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } sample_t;

  localparam int unsigned MaxPoints = 3240;
  localparam int unsigned SinrWidth = 24;

  // one data symbol or one tag-only transfer, in input order
  typedef struct packed {
    symbol_t symbol;
    logic [SinrWidth-1:0] sinr;
    logic data;
    logic last_of_symbol;
    logic last_of_job;
  } entry_t;

  typedef struct packed {
    cplx16_t x;
    symbol_t symbol;
    logic [SinrWidth-1:0] sinr;
    logic data;
    logic last_of_symbol;
    logic last_of_job;
  } out_record_t;

  // shift right then sat to the sample width; the caller has added the rounding half
  function automatic logic signed [SampleWidth-1:0] shift_sat(logic signed [39:0] value,
                                                              int unsigned shift);
    logic signed [39:0] rounded;
    rounded = value >>> shift;
    if (rounded > 40'sd131071) begin
      return 18'sd131071;
    end else if (rounded < -40'sd131072) begin
      return -18'sd131072;
    end
    return $signed(rounded[SampleWidth-1:0]);
  endfunction

  function automatic logic signed [39:0] half(int unsigned shift);
    return 40'sd1 <<< (shift - 1);
  endfunction

  function automatic int unsigned butterfly_latency(int unsigned radix);
    case (radix)
      3: return 3;
      5: return 4;
      default: return 1;
    endcase
  endfunction

endpackage
