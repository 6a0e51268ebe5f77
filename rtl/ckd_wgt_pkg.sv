package ckd_wgt_pkg;

  import ckd_pkg::*;

  localparam int unsigned Size = 4;
  localparam int unsigned OffEntries = 6;
  localparam int unsigned DiagWidth = 32;
  localparam int unsigned LWidth = 24;
  localparam int unsigned ZWidth = 26;
  localparam int unsigned XWidth = 40;
  localparam int unsigned RecipWidth = 32;
  localparam int unsigned PivotExpWidth = 6;
  localparam int unsigned NormWidth = 6;
  localparam int unsigned BetaWidth = 24;
  localparam int unsigned SinrWidth = 24;
  localparam int unsigned ScaleWidth = 17;
  localparam int unsigned BetaSumWidth = 33;
  localparam int unsigned SinrSumWidth = 40;
  localparam int unsigned MeanWidth = BetaSumWidth + 1 + 18;
  localparam int unsigned BetaLzcWidth = $clog2(BetaWidth + 2);
  localparam int unsigned SinrShiftWidth = 7;

  typedef struct packed {
    logic signed [DiagWidth-1:0] im;
    logic signed [DiagWidth-1:0] re;
  } c32_t;

  typedef struct packed {
    logic signed [LWidth-1:0] im;
    logic signed [LWidth-1:0] re;
  } c24_t;

  typedef struct packed {
    logic signed [ZWidth-1:0] im;
    logic signed [ZWidth-1:0] re;
  } c26_t;

  typedef struct packed {
    logic signed [XWidth-1:0] im;
    logic signed [XWidth-1:0] re;
  } c40_t;

  // request order and segment flags of one solve
  typedef struct packed {
    logic bank;
    prb_t prb;
    position_t position;
    logic first;
    logic last_prb;
    logic last_segment;
  } tag_t;

  // fields that ride with a solve through every stage
  typedef struct packed {
    tag_t tag;
    phase16_t [MaxLayers-1:0] cfo;
    logic signed [NormWidth-1:0] t;
  } pass_t;

  // build to ldl: the normalised matrix, with the strictly lower triangle
  // kept in the order (1,0) (2,0) (3,0) (2,1) (3,1) (3,2)
  typedef struct packed {
    pass_t pass;
    logic [Size-1:0][DiagWidth-1:0] diag;
    c32_t [OffEntries-1:0] off;
  } matrix_t;

  // ldl to substitutions: the factor
  typedef struct packed {
    pass_t pass;
    c24_t [OffEntries-1:0] lq;
    logic [Size-1:0][RecipWidth-1:0] y;
    logic [Size-1:0][PivotExpWidth-1:0] b;
  } factor_t;

  // substitutions to out: X and the bias of each layer
  typedef struct packed {
    pass_t pass;
    c40_t [MaxAntennas-1:0][MaxLayers-1:0] xq;
    logic [MaxLayers-1:0][BetaWidth-1:0] beta;
  } result_t;

  // index of (i, j), i > j, in the lower triangle order above
  function automatic logic [2:0] off_index(logic [1:0] i, logic [1:0] j);
    if (j == 2'd0) begin
      return 3'(i) - 3'd1;
    end else if (j == 2'd1) begin
      return 3'(i) + 3'd1;
    end
    return 3'd5;
  endfunction

  // column shift s_k and row shift f_k of a pivot with bit length b
  function automatic logic [PivotExpWidth-1:0] column_shift(logic [PivotExpWidth-1:0] b);
    return PivotExpWidth'(24) + ((b + 1'b1) >> 1);
  endfunction

  function automatic logic [PivotExpWidth-1:0] row_shift(logic [PivotExpWidth-1:0] b);
    return PivotExpWidth'(7) + (b >> 1);
  endfunction

  // 16-bit reciprocal mantissa, where the exact 2^16 of an input of 1.0
  // becomes 2^16 - 1
  function automatic logic [15:0] inverse_clamp(logic [16:0] y);
    return y[16] ? 16'hffff : y[15:0];
  endfunction

  // the job as seen by the lanes built, with the enables of the others cleared
  function automatic job_t built_lanes(job_t job, int unsigned antennas, int unsigned layers);
    job_t lanes;
    lanes = job;
    lanes.antenna_enable = job.antenna_enable & MaxAntennas'((1 << antennas) - 1);
    lanes.layer_enable = job.layer_enable & MaxLayers'((1 << layers) - 1);
    return lanes;
  endfunction

endpackage
