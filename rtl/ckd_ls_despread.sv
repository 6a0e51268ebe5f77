module ckd_ls_despread
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned LsWidth = 18,
    parameter int unsigned Slots = 6
) (
    input  logic                                         clk_i,
    input  logic                                         en_i,
    input  logic    [Cfg.NumAntennas-1:0]                lane_en_i,
    input  logic                                         double_i,
    input  logic                                         read_i,
    input  logic    [  $clog2(Slots)-1:0]                read_slot_i,
    input  logic                                         valid_i,
    input  logic                                         kprime_i,
    input  logic                                         second_i,
    input  logic    [  $clog2(Slots)-1:0]                slot_i,
    input  logic    [Cfg.NumAntennas-1:0][2*LsWidth-1:0] v_i,
    output cplx16_t [Cfg.NumAntennas-1:0]                est_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned PairWidth = LsWidth + 1;
  localparam int unsigned SumWidth = LsWidth + 2;
  localparam int unsigned EstWidth = 16;
  localparam int unsigned SingleShift = 2;
  localparam int unsigned DoubleShift = 3;
  localparam int unsigned WordWidth = NumAntennas * 2 * PairWidth;

  typedef logic signed [LsWidth-1:0] ls_part_t;
  typedef logic signed [PairWidth-1:0] pair_part_t;
  typedef logic signed [SumWidth-1:0] sum_part_t;
  typedef logic signed [EstWidth-1:0] est_part_t;

  localparam sum_part_t EstMax = sum_part_t'((1 << (EstWidth - 1)) - 1);
  localparam sum_part_t EstMin = -sum_part_t'(1 << (EstWidth - 1));

  function automatic est_part_t round_saturate(sum_part_t value, int unsigned shift);
    sum_part_t rounded;
    rounded = (value + (sum_part_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > EstMax) begin
      return EstMax[EstWidth-1:0];
    end else if (rounded < EstMin) begin
      return EstMin[EstWidth-1:0];
    end
    return rounded[EstWidth-1:0];
  endfunction

  logic [NumAntennas-1:0][2*LsWidth-1:0] first_q;
  typedef logic [NumAntennas-1:0][1:0][PairWidth-1:0] pair_word_t;

  pair_word_t pair;
  pair_word_t stored;
  logic [WordWidth-1:0] read_word;
  logic write;
  cplx16_t [NumAntennas-1:0] est_q;

  // first RE of the pair
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      if (en_i && valid_i && !kprime_i && lane_en_i[a]) begin
        first_q[a] <= v_i[a];
      end
    end
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_pair
    for (genvar part = 0; part < 2; part++) begin : g_part
      assign pair[a][part] = unsigned'(pair_part_t'(ls_part_t'(first_q[a][part*LsWidth+:LsWidth]))
          + pair_part_t'(ls_part_t'(v_i[a][part*LsWidth+:LsWidth])));
    end
  end

  // first symbol of a double-symbol pair
  assign write = en_i && valid_i && kprime_i && double_i && !second_i;

  ckd_ram_1r1w #(
      .Words(Slots),
      .Width(WordWidth)
  ) u_chunk (
      .clk_i    (clk_i),
      .wr_en_i  (write),
      .wr_addr_i(slot_i),
      .wr_data_i(WordWidth'(pair)),
      .rd_en_i  (en_i && read_i),
      .rd_addr_i(read_slot_i),
      .rd_data_o(read_word)
  );

  assign stored = pair_word_t'(read_word);

  // despread estimate
  for (genvar a = 0; a < NumAntennas; a++) begin : g_estimate
    always_ff @(posedge clk_i) begin
      if (en_i && valid_i && kprime_i && (!double_i || second_i) && lane_en_i[a]) begin
        if (double_i) begin
          est_q[a].i <= round_saturate(
              sum_part_t'(pair_part_t'(pair[a][0])) + sum_part_t'(pair_part_t'(stored[a][0])),
              DoubleShift
          );
          est_q[a].q <= round_saturate(
              sum_part_t'(pair_part_t'(pair[a][1])) + sum_part_t'(pair_part_t'(stored[a][1])),
              DoubleShift
          );
        end else begin
          est_q[a].i <= round_saturate(sum_part_t'(pair_part_t'(pair[a][0])), SingleShift);
          est_q[a].q <= round_saturate(sum_part_t'(pair_part_t'(pair[a][1])), SingleShift);
        end
      end
    end

    // a disabled antenna lane reads as zero
    assign est_o[a] = lane_en_i[a] ? est_q[a] : '0;
  end

`ifndef SYNTHESIS
  slot_in_range :
  assert property (@(posedge clk_i) write |-> 32'(slot_i) < Slots)
  else $error("ckd_ls_despread: chunk slot out of range");

  read_before_use :
  assert property (@(posedge clk_i) en_i && read_i |-> double_i)
  else $error("ckd_ls_despread: chunk read outside double-symbol DMRS");
`endif

endmodule
