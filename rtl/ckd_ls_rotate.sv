module ckd_ls_rotate
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned LsWidth = 18,
    parameter int unsigned PhaseWidth = 24,
    parameter int unsigned DelayWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic advance_i,
    input logic [Cfg.NumLayers-1:0] layer_en_i,
    input logic [Cfg.NumLayers-1:0][Cfg.NumAntennas-1:0] lane_en_i,
    input logic dfts_i,
    input logic [(Cfg.NumLayers+1)/2-1:0][DelayWidth-1:0] delay_i,
    input logic [Cfg.NumLayers-1:0][PhaseWidth-1:0] slope_i,
    // entering RE
    input logic accept_i,
    input logic [MaxLayers-1:0] in_present_i,
    input sc_t in_k_i,
    input pass_e in_pass_i,
    input cplx16_t [MaxAntennas-1:0] in_re_i,
    input cplx16_t in_seq_value_i,
    // REs at stages 0 to 3
    input logic [3:0] valid_i,
    input logic [MaxLayers-1:0] stage0_present_i,
    input sc_t stage0_k_i,
    input pass_e stage0_pass_i,
    input logic [MaxLayers-1:0] stage1_present_i,
    input sc_t stage1_k_i,
    input pass_e stage1_pass_i,
    input cplx16_t [MaxAntennas-1:0] stage2_y_i,
    input pilot_qpsk_t [MaxLayers-1:0] stage2_pilot_i,
    input logic [MaxLayers-1:0] stage3_present_i,
    input logic [Cfg.NumAntennas-1:0][2*LsWidth-1:0] seq_ls_i,
    output logic [Cfg.NumLayers-1:0][Cfg.NumAntennas-1:0][2*LsWidth-1:0] rotated_o,
    output logic [Cfg.NumAntennas-1:0][2*LsWidth-1:0] seq_ls_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned RampWidth = 17;
  localparam int unsigned RampShift = 15;
  localparam int unsigned HalfPhase = PhaseWidth / 2;
  localparam int unsigned RotateWidth = 16;
  localparam int unsigned RotateSlots = (NumLayers + 1) / 2;
  localparam logic [PhaseWidth-1:0] PhaseRound = PhaseWidth'(1 << 7);
  localparam logic signed [RampWidth-1:0] RampUnity = RampWidth'(1 << RampShift);

  typedef logic [2*RampWidth-1:0] ramp_cplx_t;

  // grid values of the rotator stages, with two more for waiting second-layer values
  typedef struct packed {
    cplx16_t [MaxAntennas-1:0]   y;
    pilot_qpsk_t [MaxLayers-1:0] pilot;
  } late_t;

  logic advance;
  logic [RotateSlots-1:0] table_en;
  logic [RotateSlots-1:0][RotateWidth-1:0] table_phase;
  logic [RotateSlots-1:0][RotateWidth-1:0] ramp_cos;
  logic [RotateSlots-1:0][RotateWidth-1:0] ramp_sin;
  late_t [5:3] late_q;
  logic any_wait;
  logic long_wait;
  ramp_cplx_t [RotateSlots-1:0] ramp;
  logic [RotateSlots-1:0][NumAntennas-1:0][2*LsWidth-1:0] slot_out;

  assign advance = advance_i;

  always_comb begin
    any_wait  = 1'b0;
    long_wait = 1'b0;
    for (int unsigned slot = 0; slot < RotateSlots; slot++) begin
      any_wait  = any_wait || (delay_i[slot] != '0);
      long_wait = long_wait || (delay_i[slot] == 2'd2);
    end
  end

  // the waiting stages shift on every advance, like the waiting values' present bits
  always_ff @(posedge clk_i) begin
    if (advance && valid_i[2]) begin
      late_q[3].y     <= stage2_y_i;
      late_q[3].pilot <= stage2_pilot_i;
    end
    if (advance && any_wait) begin
      late_q[4] <= late_q[3];
    end
    if (advance && long_wait) begin
      late_q[5] <= late_q[4];
    end
  end

  // stages 4 to 6: ramp removal
  // pass 1 multiplies by exactly one, which the 17-bit operand can hold, so both
  // passes share the latency

  // Two layers share one rotator per antenna, and the slots share one table that reads
  // an angle per slot. A type 1 layer has a
  // pilot on every other RE and a type 2 layer on two of six, so the second layer's
  // values wait 1 or 2 slots when both layers have the same pilot REs, and then use REs
  // where the first has none. Every rotated value is then held to stage 8, the first
  // layer's for 2 slots and the second's for 2 minus its wait.
  typedef struct packed {
    logic  present;
    late_t grid;
  } rotate_in_t;

  for (genvar slot = 0; slot < RotateSlots; slot++) begin : g_slot
    localparam int unsigned First = 2 * slot;
    localparam int unsigned Second = 2 * slot + 1;
    localparam bit Paired = (Second < NumLayers);
    localparam bit SeqSlot = (NumLayers > 2) && (slot == RotateSlots - 1);

    rotate_in_t first_in;
    rotate_in_t second_in;
    logic take_second;
    logic [NumAntennas-1:0][2*LsWidth-1:0] hold1_q;
    logic [NumAntennas-1:0][2*LsWidth-1:0] hold2_q;

    // Layer choice at the input, four stages before the rotator. A waiting second-layer
    // value never meets a first-layer pilot, because such an RE is held back, and layers
    // with no wait have different pilot REs, so the second layer is chosen whenever its
    // value will be at the rotator.
    logic slot_en;
    logic take_second_in;
    sc_t second_k;
    pass_e second_pass;
    sc_t phase_k;
    logic [PhaseWidth-1:0] phase_slope;
    logic phase_unity;
    logic [HalfPhase-1:0] high_product;
    logic [PhaseWidth-1:0] phase_low_q;
    logic [HalfPhase-1:0] phase_high_q;
    // the low bits only feed the rounding carry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PhaseWidth-1:0] phase_full;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RotateWidth-1:0] rotate_phase_q;
    logic [3:0] unity_q;

    assign slot_en = layer_en_i[First] || (Paired && layer_en_i[Second%NumLayers]);

    if (Paired) begin : g_second_choice
      always_comb begin
        case (delay_i[slot])
          2'd1: begin
            take_second_in = valid_i[0] && stage0_present_i[Second];
            second_k = stage0_k_i;
            second_pass = stage0_pass_i;
          end
          2'd2: begin
            take_second_in = valid_i[1] && stage1_present_i[Second];
            second_k = stage1_k_i;
            second_pass = stage1_pass_i;
          end
          default: begin
            take_second_in = accept_i && in_present_i[Second] && layer_en_i[Second];
            second_k = in_k_i;
            second_pass = in_pass_i;
          end
        endcase
      end
    end else begin : g_first_choice
      assign take_second_in = 1'b0;
      assign second_k = '0;
      assign second_pass = PassEst1;
    end

    assign phase_k = take_second_in ? second_k : in_k_i;
    assign phase_slope = take_second_in ? slope_i[Second%NumLayers] : slope_i[First];
    assign phase_unity = take_second_in ? (second_pass != PassEst2) : (in_pass_i != PassEst2);

    // only the low 24 bits of slope * k matter, so the slope is split in halves
    assign high_product = HalfPhase'(phase_slope[PhaseWidth-1-:HalfPhase] * phase_k);
    assign phase_full = PhaseRound - phase_low_q - {phase_high_q, HalfPhase'(0)};

    always_ff @(posedge clk_i) begin
      if (advance && slot_en) begin
        unity_q <= {unity_q[2:0], phase_unity};
        rotate_phase_q <= phase_full[PhaseWidth-1-:RotateWidth];
      end
      if (advance && slot_en && !phase_unity) begin
        phase_low_q  <= phase_slope[HalfPhase-1:0] * phase_k;
        phase_high_q <= high_product;
      end
    end

    assign table_en[slot] = advance && slot_en;
    assign table_phase[slot] = rotate_phase_q;

    always_comb begin
      if (unity_q[3]) begin
        ramp[slot] = {RampWidth'(0), RampUnity};
      end else begin
        ramp[slot] = {RampWidth'($signed(ramp_sin[slot])), RampWidth'($signed(ramp_cos[slot]))};
      end
    end

    assign first_in.present = valid_i[3] && stage3_present_i[First];
    assign first_in.grid = late_q[3];

    if (Paired) begin : g_second
      rotate_in_t second_now;
      logic [2:1] wait_present_q;

      assign second_now.present = valid_i[3] && stage3_present_i[Second];
      assign second_now.grid = late_q[3];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_present_q <= '0;
        end else if (flush_i) begin
          wait_present_q <= '0;
        end else if (advance) begin
          wait_present_q <= {wait_present_q[1], second_now.present};
        end
      end

      always_comb begin
        case (delay_i[slot])
          2'd1: second_in = '{present: wait_present_q[1], grid: late_q[4]};
          2'd2: second_in = '{present: wait_present_q[2], grid: late_q[5]};
          default: second_in = second_now;
        endcase
      end
    end else begin : g_single
      assign second_in = '0;
    end

    assign take_second = second_in.present && !first_in.present;

    // ramp or sequence operand and its sums, shared by the slot's antennas
    logic seq_slot;
    logic slot_on;
    logic signed [RampWidth-1:0] b_re;
    logic signed [RampWidth:0] b_im;
    logic signed [RampWidth-1:0] b_re_q;
    logic signed [RampWidth:0] b_sum_q;
    logic signed [RampWidth:0] b_diff_q;

    assign seq_slot = SeqSlot && dfts_i;
    assign slot_on  = seq_slot ? (|lane_en_i[0]) : slot_en;

    // sequence pilots enter at the input, two stages ahead of the LS stage, and are conjugated
    always_comb begin
      if (seq_slot) begin
        b_re = RampWidth'(in_seq_value_i.i);
        b_im = -(RampWidth + 1)'(in_seq_value_i.q);
      end else begin
        b_re = $signed(ramp[slot][RampWidth-1:0]);
        b_im = (RampWidth + 1)'($signed(ramp[slot][2*RampWidth-1:RampWidth]));
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance && slot_on) begin
        b_re_q   <= b_re;
        b_sum_q  <= (RampWidth + 1)'(b_re) + b_im;
        b_diff_q <= b_im - (RampWidth + 1)'(b_re);
      end
    end

    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      logic seq_lane;
      logic lane_on;
      logic [2*LsWidth-1:0] ls_in;
      cplx16_t y;
      logic neg_i;
      logic neg_q;
      logic signed [LsWidth-1:0] yr;
      logic signed [LsWidth-1:0] yi;
      logic signed [LsWidth-1:0] qpsk_re;
      logic signed [LsWidth-1:0] qpsk_im;
      logic [2*LsWidth-1:0] operand_a;
      logic signed [LsWidth-1:0] a_re_q;
      logic signed [LsWidth-1:0] a_im_q;
      logic signed [LsWidth:0] a_sum_q;

      assign seq_lane = seq_slot;
      assign lane_on = seq_lane ? lane_en_i[0][a] :
          (lane_en_i[First][a] || (Paired && lane_en_i[Second%NumLayers][a]));
      assign y = take_second ? second_in.grid.y[a] : first_in.grid.y[a];
      assign neg_i = take_second ? second_in.grid.pilot[Second%NumLayers].neg_i :
          first_in.grid.pilot[First].neg_i;
      assign neg_q = take_second ? second_in.grid.pilot[Second%NumLayers].neg_q :
          first_in.grid.pilot[First].neg_q;
      assign yr = LsWidth'(y.i);
      assign yi = LsWidth'(y.q);

      // y * conj(p) for p = +-1 +-j
      assign qpsk_re = (neg_i ? -yr : yr) + (neg_q ? -yi : yi);
      assign qpsk_im = (neg_i ? -yi : yi) - (neg_q ? -yr : yr);
      assign ls_in = (slot == 0 && dfts_i) ? seq_ls_i[a] : {qpsk_im, qpsk_re};

      always_comb begin
        if (seq_lane) begin
          operand_a = {LsWidth'(in_re_i[a].q) << 1, LsWidth'(in_re_i[a].i) << 1};
        end else begin
          operand_a = ls_in;
        end
      end

      always_ff @(posedge clk_i) begin
        if (advance && lane_on) begin
          a_re_q <= $signed(operand_a[LsWidth-1:0]);
          a_im_q <= $signed(operand_a[2*LsWidth-1:LsWidth]);
          a_sum_q <= (LsWidth + 1)'($signed(
              operand_a[LsWidth-1:0]
          )) + (LsWidth + 1)'($signed(
              operand_a[2*LsWidth-1:LsWidth]
          ));
        end
      end

      ckd_cmul #(
          .AWidth     (LsWidth),
          .BWidth     (RampWidth),
          .OutWidth   (LsWidth),
          .Shift      (RampShift),
          .OperandSums(1'b1)
      ) u_ramp (
          .clk_i (clk_i),
          .en_i  (advance && lane_on),
          .conj_i(1'b0),
          .a_i   ({a_sum_q, a_im_q, a_re_q}),
          .b_i   ({b_diff_q, b_sum_q, b_re_q}),
          .p_o   (slot_out[slot][a])
      );

      always_ff @(posedge clk_i) begin
        if (advance && lane_on) begin
          hold1_q[a] <= slot_out[slot][a];
          hold2_q[a] <= hold1_q[a];
        end
      end
    end

    // values at stage 8
    assign rotated_o[First] = hold2_q;
    if (Paired) begin : g_second_out
      always_comb begin
        case (delay_i[slot])
          2'd1: rotated_o[Second%NumLayers] = hold1_q;
          2'd2: rotated_o[Second%NumLayers] = slot_out[slot];
          default: rotated_o[Second%NumLayers] = hold2_q;
        endcase
      end
    end
  end

  ckd_sincos #(
      .Angles(RotateSlots)
  ) u_sincos (
      .clk_i  (clk_i),
      .en_i   (table_en),
      .phase_i(table_phase),
      .cos_o  (ramp_cos),
      .sin_o  (ramp_sin)
  );

  assign seq_ls_o = slot_out[RotateSlots-1];

`ifndef SYNTHESIS
  for (genvar slot = 0; slot < RotateSlots; slot++) begin : g_slot_check
    localparam bit SeqSlot = (NumLayers > 2) && (slot == RotateSlots - 1);

    logic [3:0] take_second_in_q;

    always_ff @(posedge clk_i) begin
      if (advance) begin
        take_second_in_q <= {take_second_in_q[2:0], g_slot[slot].take_second_in};
      end
    end

    rotator_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> !(g_slot[slot].first_in.present && g_slot[slot].second_in.present &&
          !(SeqSlot && dfts_i)))
    else $error("ckd_ls_rotate: rotator slot %0d asked for two layers at once", slot);

    ramp_for_layer :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      advance && !(SeqSlot && dfts_i) &&
        (g_slot[slot].first_in.present || g_slot[slot].second_in.present)
        |-> g_slot[slot].take_second == take_second_in_q[3])
    else $error("ckd_ls_rotate: rotator slot %0d looked up the other layer's ramp", slot);
  end

  for (genvar slot = 0; slot < RotateSlots; slot++) begin : g_held
    localparam int unsigned First = 2 * slot;
    localparam int unsigned Second = 2 * slot + 1;
    localparam bit Paired = (Second < NumLayers);
    localparam bit SeqSlot = (NumLayers > 2) && (slot == RotateSlots - 1);

    logic layers_used;
    logic seq_used;
    logic [1:0] phase_unused_q;
    logic [1:0] slot_unused_q;
    logic [PhaseWidth-1:0] phase_low_past_q;
    logic [HalfPhase-1:0] phase_high_past_q;
    logic [RotateWidth-1:0] rotate_phase_past_q;
    logic signed [RampWidth-1:0] b_re_past_q;
    logic signed [RampWidth:0] b_sum_past_q;
    logic signed [RampWidth:0] b_diff_past_q;

    assign layers_used = job_i.layer_enable[First] || (Paired && job_i.layer_enable[Second]);
    assign seq_used = SeqSlot && job_i.dfts;

    always_ff @(posedge clk_i) begin
      phase_low_past_q <= g_slot[slot].phase_low_q;
      phase_high_past_q <= g_slot[slot].phase_high_q;
      rotate_phase_past_q <= g_slot[slot].rotate_phase_q;
      b_re_past_q <= g_slot[slot].b_re_q;
      b_sum_past_q <= g_slot[slot].b_sum_q;
      b_diff_past_q <= g_slot[slot].b_diff_q;
      phase_unused_q <= {phase_unused_q[0], rst_ni && !layers_used};
      slot_unused_q <= {
        slot_unused_q[0],
        rst_ni && !(seq_used ? job_i.layer_enable[0] && (|job_i.antenna_enable[NumAntennas-1:0]) : layers_used)
      };
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) &phase_unused_q |->
        g_slot[slot].phase_low_q == phase_low_past_q &&
        g_slot[slot].phase_high_q == phase_high_past_q &&
        g_slot[slot].rotate_phase_q == rotate_phase_past_q)
    else $error("%m: ramp phase of unused layers moved");

    assert property (@(posedge clk_i) disable iff (!rst_ni) &slot_unused_q |->
        g_slot[slot].b_re_q == b_re_past_q && g_slot[slot].b_sum_q == b_sum_past_q &&
        g_slot[slot].b_diff_q == b_diff_past_q)
    else $error("%m: rotator operand of unused layers moved");

    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      logic lane_used;
      logic [1:0] lane_unused_q;
      logic signed [LsWidth-1:0] a_re_past_q;
      logic signed [LsWidth-1:0] a_im_past_q;
      logic signed [LsWidth:0] a_sum_past_q;
      logic [2:0][LsWidth+RampWidth:0] product_past_q;
      logic [2:0][LsWidth+RampWidth:0] product;

      assign lane_used = job_i.antenna_enable[a] &&
          (seq_used ? job_i.layer_enable[0] : layers_used);
      assign product = {
        g_slot[slot].g_antenna[a].u_ramp.g_three.common_q,
        g_slot[slot].g_antenna[a].u_ramp.g_three.re_part_q,
        g_slot[slot].g_antenna[a].u_ramp.g_three.im_part_q
      };

      always_ff @(posedge clk_i) begin
        a_re_past_q <= g_slot[slot].g_antenna[a].a_re_q;
        a_im_past_q <= g_slot[slot].g_antenna[a].a_im_q;
        a_sum_past_q <= g_slot[slot].g_antenna[a].a_sum_q;
        product_past_q <= product;
        lane_unused_q <= {lane_unused_q[0], rst_ni && !lane_used};
      end

      assert property (@(posedge clk_i) disable iff (!rst_ni) &lane_unused_q |->
          g_slot[slot].g_antenna[a].a_re_q == a_re_past_q &&
          g_slot[slot].g_antenna[a].a_im_q == a_im_past_q &&
          g_slot[slot].g_antenna[a].a_sum_q == a_sum_past_q && product == product_past_q)
      else $error("%m: rotator operand of an unused lane moved");
    end
  end
`endif

endmodule
