module ckd_tdec_twiddle
  import ckd_tdec_pkg::*;
  import ckd_tdec_twiddle_pkg::*;
#(
    parameter int unsigned Slot = 0
) (
    input  logic                           clk_i,
    input  logic                           en_i,
    input  logic     [TwiddleTopWidth-1:0] theta_i,
    output twiddle_t                       twiddle_o
);

  localparam int unsigned IndexWidth = 12;
  localparam int unsigned OctantWidth = 10;
  localparam int unsigned AddrWidth = $clog2(PairEntries);

  typedef logic [2*SineWidth-1:0] pair_t;
  typedef pair_t pair_table_t[PairEntries];

  // entries that the slot never reads are left zero, so its table shrinks
  function automatic pair_table_t slot_pairs(int unsigned slot);
    pair_table_t pairs;
    for (int unsigned k = 0; k < PairEntries; k++) begin
      pairs[k] = pair_used(slot, k) ? Pair[k] : '0;
    end
    return pairs;
  endfunction

  localparam pair_table_t SlotPair = slot_pairs(Slot);

  // 4,096-step index, rounded from the top 13 phase bits
  logic [TwiddleTopWidth-1:0] theta_q;
  logic [IndexWidth-1:0] index;
  logic [OctantWidth-1:0] offset;

  assign index  = theta_q[TwiddleTopWidth-1:1] + IndexWidth'(theta_q[0]);
  assign offset = index[OctantWidth-1:0];

  // octant fold: past 512 the pair is read at 1024 - k and swapped
  logic [AddrWidth-1:0] addr_q;
  logic swap_q;
  logic [1:0] quadrant_q;
  logic [1:0] quadrant_read_q;
  logic swap_read_q;
  pair_t pair_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      theta_q <= theta_i;

      quadrant_q <= index[IndexWidth-1:OctantWidth];
      swap_q <= offset > OctantWidth'(PairEntries - 1);
      addr_q <= (offset > OctantWidth'(PairEntries - 1)) ?
          AddrWidth'(11'd1024 - {1'b0, offset}) : offset;

      quadrant_read_q <= quadrant_q;
      swap_read_q <= swap_q;
      pair_q <= SlotPair[addr_q];
    end
  end

  // quadrant signs, sin(i) from T[k] and cos(i) from T[1024 - k]
  logic signed [SampleWidth-1:0] low;
  logic signed [SampleWidth-1:0] high;

  assign low = $signed(
      {1'b0, swap_read_q ? pair_q[2*SineWidth-1:SineWidth] : pair_q[SineWidth-1:0]}
  );
  assign high = $signed(
      {1'b0, swap_read_q ? pair_q[SineWidth-1:0] : pair_q[2*SineWidth-1:SineWidth]}
  );

  logic signed [SampleWidth-1:0] cosine;
  logic signed [SampleWidth-1:0] sine;

  always_comb begin
    case (quadrant_read_q)
      2'd0: begin
        sine   = low;
        cosine = high;
      end
      2'd1: begin
        sine   = high;
        cosine = -low;
      end
      2'd2: begin
        sine   = -low;
        cosine = -high;
      end
      default: begin
        sine   = -high;
        cosine = low;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      twiddle_o.cosine <= cosine;
      twiddle_o.minus  <= (SampleWidth + 1)'(sine) - (SampleWidth + 1)'(cosine);
      twiddle_o.plus   <= (SampleWidth + 1)'(sine) + (SampleWidth + 1)'(cosine);
    end
  end

endmodule
