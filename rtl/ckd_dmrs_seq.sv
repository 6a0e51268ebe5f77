module ckd_dmrs_seq
  import ckd_pkg::*;
#(
    parameter int unsigned Words = 203,
    localparam int unsigned WordWidth = $clog2(Words),
    localparam int unsigned LaneWidth = $clog2(BeatBits / 32)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic enable_i,
    input logic [WordWidth-1:0] last_word_i,

    input  logic      fill_valid_i,
    output logic      fill_ready_o,
    input  seq_fill_t fill_i,

    // a bank is full once its symbol is written, until it is released
    output logic [1:0] full_o,
    output logic       busy_o,
    input  logic [1:0] release_i,

    input logic                 read_i,
    input logic                 read_bank_i,
    input logic [WordWidth-1:0] read_word_i,

    input  logic                    select_bank_i,
    input  logic    [LaneWidth-1:0] select_lane_i,
    output cplx16_t                 value_o
);

  // fill, one beat per word, banks in turn
  logic fill_bank_q;
  logic [WordWidth-1:0] fill_word_q;
  logic [1:0] full_q;
  logic fill_take;
  logic fill_end;

  assign fill_ready_o = enable_i && !full_q[fill_bank_q];
  assign fill_take = fill_valid_i && fill_ready_o && !flush_i;
  assign fill_end = fill_take && (fill_word_q == last_word_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_bank_q <= 1'b0;
      fill_word_q <= '0;
      full_q <= '0;
    end else if (flush_i) begin
      fill_bank_q <= 1'b0;
      fill_word_q <= '0;
      full_q <= '0;
    end else begin
      if (fill_end) begin
        fill_bank_q <= !fill_bank_q;
        fill_word_q <= '0;
      end else if (fill_take) begin
        fill_word_q <= fill_word_q + 1'b1;
      end
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (fill_end && (fill_bank_q == (bank != 0))) begin
          full_q[bank] <= 1'b1;
        end else if (release_i[bank]) begin
          full_q[bank] <= 1'b0;
        end
      end
    end
  end

  assign full_o = full_q;
  assign busy_o = (full_q != '0) || (fill_word_q != '0);

  // banks
  logic [1:0][BeatBits-1:0] rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    localparam logic Bank = (bank != 0);
    logic write;
    logic read;

    assign write = fill_take && (fill_bank_q == Bank);
    assign read  = read_i && (read_bank_i == Bank);

    ckd_ram_sp #(
        .Words(Words),
        .Width(BeatBits)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (write ? fill_word_q : read_word_i),
        .wdata_i(fill_i.data),
        .rdata_o(rdata[bank])
    );
  end

  // the read word stays on the RAM output until the next read of its bank
  assign value_o = rdata[select_bank_i][{select_lane_i, 5'b0}+:32];

`ifndef SYNTHESIS
  read_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> full_q[read_bank_i])
  else $error("ckd_dmrs_seq: read of a bank that is not full");

  write_read_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_take && read_i |-> (fill_bank_q != read_bank_i))
  else $error("ckd_dmrs_seq: fill and read meet on one bank");

  read_in_symbol :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> read_word_i <= last_word_i)
  else $error("ckd_dmrs_seq: read past the last word of the symbol");

  release_full_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_i & ~full_q) == '0)
  else $error("ckd_dmrs_seq: release of a bank that is not full");

  fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> !$isunknown(
      fill_i
  ) && enable_i)
  else $error("ckd_dmrs_seq: fill for a CP-OFDM job or with unknown data");
`endif

endmodule
