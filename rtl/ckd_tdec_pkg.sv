package ckd_tdec_pkg;

  import ckd_pkg::symbol_t;
  import ckd_pkg::cplx16_t;

  localparam int unsigned SampleWidth = 18;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned TwiddleTopWidth = 13;
  localparam int unsigned LengthWidth = 10;
  localparam int unsigned PointWidth = 12;
  localparam int unsigned StrideWidth = 12;
  localparam int unsigned MaxPoints = 3240;
  localparam int unsigned SinrWidth = 24;

  // stages ahead of the final radix-3 point: the 4s, the 2 and the 3s run from slot 0 up and
  // the 5s end at the last slot, with unused slots between them passing their input on
  localparam int unsigned SlotCount = 6;
  localparam int unsigned DigitCount = SlotCount + 1;
  // the only stage length at or below a write position is the 3 ahead of the point
  localparam int unsigned ShortLength = 3;

  typedef logic [2:0] radix_t;

  // radices a slot can take, bit r - 2 for radix r
  function automatic logic [3:0] slot_radices(int unsigned slot);
    case (slot)
      0: return 4'b0100;
      1, 2: return 4'b0111;
      5: return 4'b1010;
      default: return 4'b1111;
    endcase
  endfunction

  // longest length of a slot over the sizes that use the bank
  function automatic int unsigned bank_depth(int unsigned slot, int unsigned bank);
    case (slot)
      0: return (bank < 3) ? 810 : 0;
      1:
      case (bank)
        0: return 405;
        1: return 243;
        2: return 192;
        default: return 0;
      endcase
      2:
      case (bank)
        0, 1: return 135;
        2: return 48;
        default: return 0;
      endcase
      3: return 75;
      4: return 15;
      default: return 3;
    endcase
  endfunction

  // butterfly constants, round(2^16 x), and the sums and differences that the
  // exact rearrangement of the radix-5 products takes
  localparam logic signed [17:0] Sqrt3Half = 18'sd56756;
  localparam logic signed [17:0] CosHalfDiff = 18'sd36636;
  localparam logic signed [17:0] Sin1 = 18'sd62328;
  localparam logic signed [17:0] SinSum = 18'sd100849;
  localparam logic signed [17:0] SinDiff = 18'sd23807;

  // value times a constant, as a sum of shifted copies in canonical signed digits
  function automatic logic signed [39:0] times_constant(logic signed [21:0] value,
                                                        int signed constant);
    logic signed [39:0] product;
    int signed rest;
    product = '0;
    rest = constant;
    for (int unsigned shift = 0; shift < 20; shift++) begin
      if (rest[1:0] == 2'b01) begin
        product = product + (40'(value) <<< shift);
        rest = rest - 1;
      end else if (rest[1:0] == 2'b11) begin
        product = product - (40'(value) <<< shift);
        rest = rest + 1;
      end
      rest = rest >>> 1;
    end
    return product;
  endfunction

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } sample_t;

  // cos, s - c and c + s of a twiddle, the operands of a three-multiply rotation
  typedef struct packed {
    logic signed [SampleWidth-1:0] cosine;
    logic signed [SampleWidth:0]   minus;
    logic signed [SampleWidth:0]   plus;
  } twiddle_t;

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

  function automatic bit has_radix(int unsigned slot, int unsigned radix);
    logic [3:0] radices;
    radices = slot_radices(slot);
    return (radix >= 2) && (radix <= 5) && radices[radix-2];
  endfunction

  // cycles from the butterfly inputs to its outputs: with radix 3 or 5 built,
  // every radix of the slot registers its products
  function automatic int unsigned butterfly_latency(logic [3:0] radices);
    return ((radices & 4'b1010) != '0) ? 2 : 1;
  endfunction

  // words of a bank RAM, every bank being a macro
  function automatic int unsigned bank_words(int unsigned depth);
    return (depth < 2) ? 2 : depth;
  endfunction

  // rnd(value, shift) saturated to the sample width; the bits above the sample
  // are checked against its sign instead of comparing against the limits
  function automatic logic signed [SampleWidth-1:0] round_sat(logic signed [39:0] value,
                                                              int unsigned shift);
    logic signed [39:0] rounded;
    logic [39:SampleWidth-1] upper;
    rounded = (value + (40'sd1 <<< (shift - 1))) >>> shift;
    upper   = rounded[39:SampleWidth-1];
    if (!(&upper) && (|upper)) begin
      return rounded[39] ? -18'sd131072 : 18'sd131071;
    end
    return rounded[SampleWidth-1:0];
  endfunction

  // value >>> shift saturated to the sample width, for sums that already hold
  // the rounding constant
  function automatic logic signed [SampleWidth-1:0] shift_sat(logic signed [39:0] value,
                                                              int unsigned shift);
    logic signed [39:0] shifted;
    logic [39:SampleWidth-1] upper;
    shifted = value >>> shift;
    upper   = shifted[39:SampleWidth-1];
    if (!(&upper) && (|upper)) begin
      return shifted[39] ? -18'sd131072 : 18'sd131071;
    end
    return shifted[SampleWidth-1:0];
  endfunction

endpackage
