module ckd_cov
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic resid_est_valid_i,
    output logic resid_est_ready_o,
    // the symbol number and the end of each symbol are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input resid_est_t resid_est_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cov_req_valid_i,
    output logic cov_req_ready_o,
    input cov_req_t cov_req_i,
    output logic cov_rsp_valid_o,
    input logic cov_rsp_ready_i,
    output cov_rsp_t cov_rsp_o,
    output logic idle_o
);

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  // a one-PRB build still gets a two-word RAM and a one-bit group index
  localparam int unsigned Groups = (Cfg.MaxPrbs > 1) ? Cfg.MaxPrbs : 2;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned Pairs = 6;
  localparam int unsigned Values = MaxAntennas + 2 * Pairs;
  localparam int unsigned SumWidth = 36;
  localparam int unsigned WordBits = Values * SumWidth;
  localparam int unsigned WideBits = 512;
  localparam int unsigned ProductWidth = 27;
  localparam int unsigned SquareWidth = 31;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned ProductShift = 6;
  localparam int unsigned PartWidth = 17;
  localparam int unsigned PairProductWidth = 33;
  localparam int unsigned PairSumWidth = 34;
  localparam logic signed [PairSumWidth-1:0] PairHalf = PairSumWidth'(1 << (ProductShift - 1));
  localparam logic [PowerWidth-1:0] PowerHalf = PowerWidth'(1 << (ProductShift - 1));
  localparam int unsigned Stages = 7;
  // a solve takes a response every 25 to 32 cycles, which leaves time for 8 beats of 2 values
  localparam int unsigned NormLanes = 2;
  // k * 2731 >> 15 equals k / 12 for every 12-bit k
  localparam int unsigned PrbReciprocal = 2731;
  localparam int unsigned PrbShift = 15;
  localparam int unsigned PrbProductWidth = 2 * ScWidth;

  typedef enum logic [1:0] {
    CovAccumulate = 2'd0,
    CovFinish     = 2'd1,
    CovServe      = 2'd2
  } state_e;

  typedef struct packed {
    logic valid;
    logic [GroupWidth-1:0] group;
    logic new_run;
    logic last;
  } tag_t;

  typedef logic [Values-1:0][SumWidth-1:0] sum_word_t;

  // antenna pairs of the off-diagonal entries
  localparam logic [Pairs-1:0][1:0] PairFirst = {2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0};
  localparam logic [Pairs-1:0][1:0] PairSecond = {2'd3, 2'd3, 2'd2, 2'd3, 2'd2, 2'd1};

  state_e state_q;
  logic out_of_reset_q;

  // job constants
  logic dfts_q;
  logic double_q;
  sc_t first_sc_q;
  logic [2:0] group_log2_q;
  logic [GroupWidth-1:0] last_group_q;
  logic [GroupWidth-1:0] request_group;
  logic [MaxAntennas-1:0] antenna_en_q;
  logic [NumLayers-1:0][NumAntennas-1:0] lane_en_q;
  logic [Pairs-1:0] pair_en_q;
  logic [31:0] diag_load_q;
  logic [7:0] samples_per_prb_q;
  logic [4:0] last_group_prbs_q;

  // residual REs per PRB and DMRS symbols of the job
  logic [3:0] per_symbol;
  logic [3:0] symbols;
  prb_t last_prb;

  always_comb begin
    last_prb = job_i.prb_count - 1'b1;
    if (job_i.dmrs_type2) begin
      per_symbol = {job_i.cdm_no_data, 2'b00};
    end else begin
      per_symbol = {job_i.cdm_no_data, 2'b00} + {1'b0, job_i.cdm_no_data, 1'b0};
    end
    symbols = job_i.double_symbol ? {job_i.num_positions, 1'b0} : {1'b0, job_i.num_positions};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfts_q            <= 1'b0;
      double_q          <= 1'b0;
      first_sc_q        <= '0;
      group_log2_q      <= '0;
      last_group_q      <= '0;
      antenna_en_q      <= '0;
      lane_en_q         <= '0;
      pair_en_q         <= '0;
      diag_load_q       <= '0;
      samples_per_prb_q <= '0;
      last_group_prbs_q <= '0;
    end else begin
      dfts_q <= job_i.dfts;
      double_q <= job_i.double_symbol;
      first_sc_q <= (sc_t'(job_i.prb_start) << 3) + (sc_t'(job_i.prb_start) << 2);
      group_log2_q <= job_i.cov_group_log2;
      last_group_q <= GroupWidth'(last_prb >> job_i.cov_group_log2);
      last_group_prbs_q <= 5'(last_prb & ~(prb_t'('1) << job_i.cov_group_log2)) + 1'b1;
      samples_per_prb_q <= per_symbol * symbols;
      diag_load_q <= job_i.diag_load;
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        antenna_en_q[a] <= (a < NumAntennas) && job_i.antenna_enable[a];
      end
      for (int unsigned l = 0; l < NumLayers; l++) begin
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          lane_en_q[l][a] <= job_i.layer_enable[l] && job_i.antenna_enable[a];
        end
      end
      for (int unsigned i = 0; i < Pairs; i++) begin
        pair_en_q[i] <= (int'(PairSecond[i]) < NumAntennas) && job_i.antenna_enable[PairFirst[i]]
            && job_i.antenna_enable[PairSecond[i]];
      end
    end
  end

  // input
  logic accept;
  logic end_of_pass;
  tag_t [Stages-1:0] tag_q;
  tag_t tag_in;
  logic enter_serve;

  assign resid_est_ready_o = out_of_reset_q && (state_q != CovFinish);
  assign accept = resid_est_valid_i && resid_est_ready_o;
  // the last RE of either symbol of the last pair is marked, so the pass ends on the second
  assign end_of_pass = resid_est_i.re.last_of_pass && (!double_q || resid_est_i.re.second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CovAccumulate;
      out_of_reset_q <= 1'b0;
    end else if (flush_i) begin
      state_q        <= CovAccumulate;
      out_of_reset_q <= 1'b1;
    end else begin
      out_of_reset_q <= 1'b1;
      if (accept) begin
        state_q <= end_of_pass ? CovFinish : CovAccumulate;
      end else if (enter_serve) begin
        state_q <= CovServe;
      end
    end
  end

  // subcarrier and group
  sc_t k0_q;
  logic [PrbProductWidth-1:0] prb_product;
  prb_t prb1;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      k0_q <= resid_est_i.re.sc - first_sc_q;
    end
  end

  assign prb_product = PrbProductWidth'(k0_q) * PrbProductWidth'(PrbReciprocal);
  assign prb1 = prb_t'(prb_product >> PrbShift);

  always_comb begin
    tag_in.valid = accept;
    tag_in.group = '0;
    tag_in.new_run = 1'b0;
    tag_in.last = end_of_pass;
  end

  // residual e = y - sum of the layers' received pilots
  cplx16_t [MaxAntennas-1:0] residual;
  logic [MaxAntennas-1:0][PartWidth-1:0] residual_sum;
  logic [MaxAntennas-1:0][PartWidth-1:0] residual_diff;

  ckd_cov_resid #(
      .NumLayers  (NumLayers),
      .NumAntennas(NumAntennas),
      .resid_est_t(resid_est_t)
  ) u_resid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     ({tag_q[3].valid, tag_q[2].valid, tag_q[1].valid, tag_q[0].valid, accept}),
      .dfts_i      (dfts_q),
      .lane_en_i   (lane_en_q),
      .antenna_en_i(antenna_en_q),
      .entry_i     (resid_est_i),
      .residual_o  (residual),
      .sum_o       (residual_sum),
      .diff_o      (residual_diff)
  );

  // stages 5 and 6: products e_a conj(e_b)
  logic [Values-1:0][ProductWidth-1:0] product6;
  logic [MaxAntennas-1:0][SquareWidth-1:0] square_re_q;
  logic [MaxAntennas-1:0][SquareWidth-1:0] square_im_q;
  logic [MaxAntennas-1:0][ProductWidth-1:0] diagonal6_q;

  for (genvar a = 0; a < MaxAntennas; a++) begin : g_diagonal
    logic square_en;
    logic signed [15:0] residual_re;
    logic signed [15:0] residual_im;
    logic [PowerWidth-1:0] power;

    assign square_en = tag_q[4].valid && antenna_en_q[a];
    assign residual_re = residual[a].i;
    assign residual_im = residual[a].q;
    assign power = PowerWidth'(square_re_q[a]) + PowerWidth'(square_im_q[a]) + PowerHalf;

    always_ff @(posedge clk_i) begin
      if (square_en) begin
        square_re_q[a] <= SquareWidth'(residual_re * residual_re);
        square_im_q[a] <= SquareWidth'(residual_im * residual_im);
      end
    end

    // the rounded power stays below 2^26, so the saturation to 27 bits never acts
    always_ff @(posedge clk_i) begin
      if (tag_q[5].valid && antenna_en_q[a]) begin
        diagonal6_q[a] <= ProductWidth'(power >> ProductShift);
      end
    end

    assign product6[a] = diagonal6_q[a];
  end

  // e_a conj(e_b) from three products: with s = re + im and d = re - im of each residual,
  // re = b_re s_a - a_im d_b and im = b_re s_a - a_re s_b
  for (genvar i = 0; i < Pairs; i++) begin : g_pair
    logic pair_en;
    logic signed [15:0] a_re;
    logic signed [15:0] a_im;
    logic signed [15:0] b_re;
    logic signed [PartWidth-1:0] a_sum;
    logic signed [PartWidth-1:0] b_sum;
    logic signed [PartWidth-1:0] b_diff;
    logic signed [PairProductWidth-1:0] common_q;
    logic signed [PairProductWidth-1:0] re_part_q;
    logic signed [PairProductWidth-1:0] im_part_q;
    logic signed [PairSumWidth-1:0] sum_re;
    logic signed [PairSumWidth-1:0] sum_im;
    logic signed [PairSumWidth-1:0] scaled_re;
    logic signed [PairSumWidth-1:0] scaled_im;
    logic [ProductWidth-1:0] out_re_q;
    logic [ProductWidth-1:0] out_im_q;

    assign pair_en = pair_en_q[i] && (tag_q[4].valid || tag_q[5].valid);
    assign a_re = residual[PairFirst[i]].i;
    assign a_im = residual[PairFirst[i]].q;
    assign b_re = residual[PairSecond[i]].i;
    assign a_sum = $signed(residual_sum[PairFirst[i]]);
    assign b_sum = $signed(residual_sum[PairSecond[i]]);
    assign b_diff = $signed(residual_diff[PairSecond[i]]);

    always_ff @(posedge clk_i) begin
      if (pair_en) begin
        common_q  <= PairProductWidth'(b_re) * PairProductWidth'(a_sum);
        re_part_q <= PairProductWidth'(a_im) * PairProductWidth'(b_diff);
        im_part_q <= PairProductWidth'(a_re) * PairProductWidth'(b_sum);
      end
    end

    // the 34-bit sums fit the 27-bit output after the shift, so no saturation acts
    assign sum_re = PairSumWidth'(common_q) - PairSumWidth'(re_part_q);
    assign sum_im = PairSumWidth'(common_q) - PairSumWidth'(im_part_q);
    assign scaled_re = (sum_re + PairHalf) >>> ProductShift;
    assign scaled_im = (sum_im + PairHalf) >>> ProductShift;

    always_ff @(posedge clk_i) begin
      if (pair_en) begin
        out_re_q <= scaled_re[ProductWidth-1:0];
        out_im_q <= scaled_im[ProductWidth-1:0];
      end
    end

    assign product6[MaxAntennas+2*i]   = out_re_q;
    assign product6[MaxAntennas+2*i+1] = out_im_q;
  end

  // group runs
  logic have_group_q;
  logic [GroupWidth-1:0] group1;
  logic [GroupWidth-1:0] current_group_q;

  assign group1 = GroupWidth'(prb1 >> group_log2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q           <= '0;
      have_group_q    <= 1'b0;
      current_group_q <= '0;
    end else if (flush_i) begin
      tag_q           <= '0;
      have_group_q    <= 1'b0;
      current_group_q <= '0;
    end else begin
      tag_q[0] <= tag_in;
      tag_q[1] <= tag_q[0];
      for (int unsigned s = 2; s < Stages; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
      if (tag_q[0].valid) begin
        tag_q[1].group <= group1;
      end
      if (tag_q[1].valid) begin
        tag_q[2].new_run <= !have_group_q || (tag_q[1].group != current_group_q);
        current_group_q  <= tag_q[1].group;
        have_group_q     <= !tag_q[1].last;
      end
    end
  end

  // value lanes, disabled antennas forced to zero
  logic [Values-1:0] value_en;
  logic [Values-1:0][ProductWidth-1:0] product_masked;

  always_comb begin
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      value_en[a] = antenna_en_q[a];
    end
    for (int unsigned i = 0; i < Pairs; i++) begin
      value_en[MaxAntennas+2*i]   = pair_en_q[i];
      value_en[MaxAntennas+2*i+1] = pair_en_q[i];
    end
    for (int unsigned v = 0; v < Values; v++) begin
      product_masked[v] = value_en[v] ? product6[v] : '0;
    end
  end

  // covariance RAM ports
  logic ram_req;
  logic ram_we;
  logic [GroupWidth-1:0] ram_addr;
  sum_word_t ram_wdata;
  sum_word_t ram_rdata;
  logic run_read;
  logic write_fire;
  sum_word_t write_data;
  logic close_run;
  logic [GroupWidth-1:0] run_group_q;
  logic serve_request;
  logic serve_read;
  logic [Groups-1:0] visited_q;

  // a run reads its group only if an earlier run of this job wrote it
  assign run_read   = tag_q[5].valid && tag_q[5].new_run && visited_q[tag_q[5].group];
  // the sum of a closed run joins its earlier sum in the cycle the run closes, because
  // runs of at least two REs keep run reads away from that cycle
  assign write_fire = close_run;

  always_comb begin
    ram_req   = run_read || write_fire || serve_read;
    ram_we    = write_fire;
    ram_addr  = run_group_q;
    ram_wdata = write_data;
    if (run_read) begin
      ram_addr = tag_q[5].group;
    end else if (serve_read) begin
      ram_addr = request_group;
    end
  end

  logic [WordBits-1:0] ram_wdata_bits;
  logic [WordBits-1:0] ram_rdata_bits;

  assign ram_wdata_bits = ram_wdata;
  assign ram_rdata = ram_rdata_bits;

  // A word of 576 bits is split into 512 and 64 bits, which fill two 256-bit
  // macro columns and one 64-bit column with no bits left over.
  ckd_ram_sp #(
      .Words(Groups),
      .Width(WideBits)
  ) u_cov_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata_bits[WideBits-1:0]),
      .rdata_o(ram_rdata_bits[WideBits-1:0])
  );

  ckd_ram_sp #(
      .Words(Groups),
      .Width(WordBits - WideBits)
  ) u_cov_ram_narrow (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata_bits[WordBits-1:WideBits]),
      .rdata_o(ram_rdata_bits[WordBits-1:WideBits])
  );

  // earlier sum of the run's group
  logic old_read_q;
  sum_word_t old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_read_q <= 1'b0;
    end else if (flush_i) begin
      old_read_q <= 1'b0;
    end else begin
      old_read_q <= run_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[6].valid && tag_q[6].new_run) begin
      old_q <= old_read_q ? ram_rdata : '0;
    end
  end

  // running sum of the current group
  logic have_run_q;
  logic final_q;
  sum_word_t run_q;

  assign close_run = (tag_q[6].valid && tag_q[6].new_run && have_run_q) || final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_run_q <= 1'b0;
      final_q    <= 1'b0;
    end else if (flush_i) begin
      have_run_q <= 1'b0;
      final_q    <= 1'b0;
    end else begin
      final_q <= tag_q[6].valid && tag_q[6].last;
      if (tag_q[6].valid) begin
        have_run_q <= 1'b1;
      end else if (final_q) begin
        have_run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[6].valid) begin
      for (int unsigned v = 0; v < Values; v++) begin
        if (tag_q[6].new_run) begin
          run_q[v] <= SumWidth'($signed(product_masked[v]));
        end else begin
          run_q[v] <= run_q[v] + SumWidth'($signed(product_masked[v]));
        end
      end
      if (tag_q[6].new_run) begin
        run_group_q <= tag_q[6].group;
      end
    end
  end

  // groups written in this job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visited_q <= '0;
    end else if (flush_i) begin
      visited_q <= '0;
    end else begin
      if (enter_serve) begin
        visited_q <= '0;
      end else if (tag_q[5].valid && tag_q[5].new_run) begin
        visited_q[tag_q[5].group] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < Values; v++) begin
      write_data[v] = run_q[v] + old_q[v];
    end
  end

  // sample counts and their reciprocals
  logic [3:0] setup_q;
  logic [15:0] count_full_q;
  logic [15:0] count_last_q;
  logic [15:0] mantissa_full_q;
  logic [15:0] mantissa_last_q;
  logic [4:0] length_full_q;
  logic [4:0] length_last_q;
  logic recip_valid;
  logic recip_result;
  logic [16:0] recip_y;
  logic recip_second_q;
  logic recip_done_q;
  logic [16:0] inverse_full_q;
  logic [16:0] inverse_last_q;
  logic [4:0] full_zeros;
  logic [4:0] last_zeros;
  // sample counts are never zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic full_zero;
  logic last_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  ckd_lzc #(
      .Width(16)
  ) u_lzc_full (
      .value_i(count_full_q),
      .count_o(full_zeros),
      .zero_o (full_zero)
  );

  ckd_lzc #(
      .Width(16)
  ) u_lzc_last (
      .value_i(count_last_q),
      .count_o(last_zeros),
      .zero_o (last_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q        <= '0;
      recip_second_q <= 1'b0;
      recip_done_q   <= 1'b0;
    end else if (flush_i) begin
      setup_q        <= '0;
      recip_second_q <= 1'b0;
      recip_done_q   <= 1'b0;
    end else begin
      setup_q <= {setup_q[2:0], accept && end_of_pass};
      if (accept) begin
        recip_done_q   <= 1'b0;
        recip_second_q <= 1'b0;
      end else if (recip_result) begin
        recip_second_q <= 1'b1;
        recip_done_q   <= recip_second_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_q[0]) begin
      count_full_q <= 16'(samples_per_prb_q) << group_log2_q;
      count_last_q <= 16'(samples_per_prb_q) * 16'(last_group_prbs_q);
    end
    if (setup_q[1]) begin
      mantissa_full_q <= count_full_q << full_zeros;
      mantissa_last_q <= count_last_q << last_zeros;
      length_full_q   <= 5'd16 - full_zeros;
      length_last_q   <= 5'd16 - last_zeros;
    end
    if (recip_result) begin
      if (recip_second_q) begin
        inverse_last_q <= recip_y;
      end else begin
        inverse_full_q <= recip_y;
      end
    end
  end

  ckd_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .flush_i(flush_i),
      .valid_i(setup_q[2] || setup_q[3]),
      .x_i    (setup_q[2] ? mantissa_full_q : mantissa_last_q),
      .valid_o(recip_valid),
      .y_o    (recip_y)
  );

  assign recip_result = recip_valid && (state_q == CovFinish);

  logic pipeline_valid;

  always_comb begin
    pipeline_valid = 1'b0;
    for (int unsigned s = 0; s < Stages; s++) begin
      pipeline_valid = pipeline_valid || tag_q[s].valid;
    end
  end

  assign enter_serve = (state_q == CovFinish) && recip_done_q && !(|setup_q) && !recip_result
      && !pipeline_valid && !final_q;

  // covariance service
  logic serve_ready;
  logic serve_idle;

  // a residual in service starts the next job and wins the RAM
  assign cov_req_ready_o = serve_ready && !resid_est_valid_i;
  assign serve_request   = cov_req_valid_i && cov_req_ready_o;
  assign request_group   = GroupWidth'(cov_req_i.group);

  ckd_cov_norm #(
      .Values    (Values),
      .SumWidth  (SumWidth),
      .Antennas  (MaxAntennas),
      .Pairs     (Pairs),
      .Lanes     (NormLanes),
      .GroupWidth(GroupWidth),
      .cov_rsp_t (cov_rsp_t)
  ) u_norm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .enable_i      (state_q == CovServe),
      .request_i     (serve_request),
      .group_i       (request_group),
      .last_group_i  (request_group == last_group_q),
      .ready_o       (serve_ready),
      .read_o        (serve_read),
      .word_i        (ram_rdata),
      .inverse_full_i(inverse_full_q),
      .inverse_last_i(inverse_last_q),
      .length_full_i (length_full_q),
      .length_last_i (length_last_q),
      .diag_load_i   (diag_load_q),
      .antenna_en_i  (antenna_en_q),
      .pair_en_i     (pair_en_q),
      .rsp_valid_o   (cov_rsp_valid_o),
      .rsp_ready_i   (cov_rsp_ready_i),
      .rsp_o         (cov_rsp_o),
      .idle_o        (serve_idle)
  );

  // a group sum that waits in run_q for its write counts as work
  assign idle_o = (state_q != CovFinish) && !pipeline_valid && !have_run_q && serve_idle;

`ifndef SYNTHESIS
  write_without_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_run |-> !run_read)
  else $error("ckd_cov: a run of one RE met the write of the run before it");

  serve_without_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) serve_read |-> !run_read && !write_fire)
  else $error("ckd_cov: service read while accumulating");

  residual_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> (resid_est_i.re.sc - first_sc_q)
      < ((sc_t'(job_i.prb_count) << 3) + (sc_t'(job_i.prb_count) << 2)))
  else $error("ckd_cov: residual outside the allocation");

  for (genvar i = 0; i < Pairs; i++) begin : g_pair_check
    pair_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_q[5].valid && pair_en_q[i] |->
        g_pair[i].scaled_re == PairSumWidth'($signed(
        g_pair[i].scaled_re[ProductWidth-1:0]
    )) && g_pair[i].scaled_im == PairSumWidth'($signed(
        g_pair[i].scaled_im[ProductWidth-1:0]
    )))
    else $error("ckd_cov: pair product %0d wider than its sum lane", i);
  end

  for (genvar v = 0; v < Values; v++) begin : g_lane_check
    disabled_lane_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_q[6].valid && !value_en[v] |-> product_masked[v] == '0)
    else $error("ckd_cov: disabled antenna value %0d contributes", v);
  end

  // products of unused antennas, compared with their values one cycle earlier
  for (genvar a = 0; a < NumAntennas; a++) begin : g_held
    logic [2*SquareWidth+ProductWidth-1:0] square_state;
    logic [2*SquareWidth+ProductWidth-1:0] square_past_q;
    logic held_q;

    assign square_state = {square_re_q[a], square_im_q[a], diagonal6_q[a]};

    always_ff @(posedge clk_i) begin
      square_past_q <= square_state;
      held_q <= rst_ni && !antenna_en_q[a];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> square_state == square_past_q)
    else $error("%m: square of a disabled antenna moved");
  end

  for (genvar i = 0; i < Pairs; i++) begin : g_pair_held
    logic [3*PairProductWidth+2*ProductWidth-1:0] pair_state;
    logic [3*PairProductWidth+2*ProductWidth-1:0] pair_past_q;
    logic held_q;

    assign pair_state = {
      g_pair[i].common_q,
      g_pair[i].re_part_q,
      g_pair[i].im_part_q,
      g_pair[i].out_re_q,
      g_pair[i].out_im_q
    };

    always_ff @(posedge clk_i) begin
      pair_past_q <= pair_state;
      held_q <= rst_ni && !((32'(PairSecond[i]) < NumAntennas) &&
          antenna_en_q[PairFirst[i]] && antenna_en_q[PairSecond[i]]);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> pair_state == pair_past_q)
    else $error("%m: pair product of a disabled antenna moved");
  end

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {resid_est_valid_i, cov_req_valid_i, cov_rsp_ready_i}
  ))
  else $error("ckd_cov: handshake input is unknown");

  logic norm_busy;

  always_comb begin
    norm_busy = u_norm.busy_q || u_norm.word_load_q || u_norm.beat_active_q || u_norm.rsp_valid_q;
    for (int unsigned stage = 0; stage < $size(u_norm.tag_q); stage++) begin
      norm_busy = norm_busy || u_norm.tag_q[stage].valid;
    end
  end

  // reciprocal operands owed a result since the last flush
  logic [2:0] recip_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_owed_q <= '0;
    end else if (flush_i) begin
      recip_owed_q <= '0;
    end else begin
      recip_owed_q <= recip_owed_q + 3'(u_recip.valid_i) - 3'(recip_valid);
    end
  end

  recip_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid |-> (recip_owed_q != '0) && (state_q == CovFinish))
  else $error("ckd_cov: reciprocal result of an operand from before the last flush");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (state_q != CovFinish) && !pipeline_valid && (setup_q == '0) && !final_q &&
        !have_run_q && !norm_busy)
  else $error("ckd_cov: idle while a residual, a reciprocal or a response still holds work");
`endif

endmodule
