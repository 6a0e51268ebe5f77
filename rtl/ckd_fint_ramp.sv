module ckd_fint_ramp
  import ckd_pkg::*;
#(
    parameter cfg_t        Cfg         = CfgDefault,
    parameter int unsigned ColumnWidth = 12
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           type2_i,
    input  logic    [  MaxLayers-1:0][2:0] delta_i,
    input  logic    [  MaxLayers-1:0]      layer_en_i,
    input  logic    [            1:0]      first_antenna_i,
    input  logic    [            1:0]      last_antenna_i,
    input  slope_t                         slope_i,
    // the filter pipeline advances
    input  logic                           go_i,
    // a column opens, and its factor lookups and captures
    input  logic                           load_i,
    input  logic                           first_column_i,
    input  logic                           first_i,
    input  logic                           second_i,
    input  logic                           capture_i,
    // one filtered antenna of every layer
    input  logic                           valid_i,
    input  logic    [            1:0]      antenna_i,
    input  logic    [ColumnWidth-1:0]      column_i,
    input  cplx16_t [  MaxLayers-1:0]      filtered_i,
    output logic    [MaxAntennas-1:0]      write_o,
    output logic    [ColumnWidth-1:0]      column_o,
    output cplx16_t [  MaxLayers-1:0][1:0] slice_o,
    output logic                           done_o,
    output logic                           idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned AntennaWidth = 2;
  localparam int unsigned PilotSlots = 2;
  localparam int unsigned RotateStages = 2;
  // ramp phases are 24 bits, of which the rounded top 12 reach the sine table
  localparam int unsigned PhaseWidth = 24;
  localparam int unsigned StoredPhase = 12;
  localparam logic [PhaseWidth-1:0] PhaseRound = PhaseWidth'(1 << 7);

  // ramp phase of the two pilot REs of each layer in a column
  // Pilot slot s of a layer sits at k = spacing * m + delta + s * step, so the
  // phase slope * k is kept modulo 2^24 as a sum over columns, with the same
  // rounding as a phase formed from k at each residual.
  logic [NumLayers-1:0][PhaseWidth-1:0] ramp_step_q;
  logic [NumLayers-1:0][PilotSlots-1:0][PhaseWidth-1:0] ramp_offset_q;
  logic [NumLayers-1:0][PhaseWidth-1:0] ramp_next_q;
  logic [NumLayers-1:0][PilotSlots-1:0][StoredPhase-1:0] ramp_phase_q;
  logic ramp_lookup;

  assign ramp_lookup = first_i || second_i || capture_i;

  for (genvar l = 0; l < NumLayers; l++) begin : g_ramp
    logic [PhaseWidth-1:0] slope_phase;
    logic [PhaseWidth-1:0] base;

    assign slope_phase = unsigned'(slope_i.slope[l]);
    // phase at the column's first subcarrier, slope * spacing * m
    assign base = first_column_i ? '0 : ramp_next_q[l];

    // job constants once the slope is known
    always_ff @(posedge clk_i) begin
      ramp_step_q[l] <= type2_i ? (slope_phase << 2) + (slope_phase << 1) : slope_phase << 2;
      for (int unsigned p = 0; p < PilotSlots; p++) begin
        logic [2:0] offset;
        offset = delta_i[l] + (type2_i ? 3'(p) : 3'(2 * p));
        ramp_offset_q[l][p] <= (offset[0] ? slope_phase : '0) + (offset[1] ? slope_phase << 1 : '0)
            + (offset[2] ? slope_phase << 2 : '0) + PhaseRound;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_i && layer_en_i[l]) begin
        ramp_next_q[l] <= base + ramp_step_q[l];
        for (int unsigned p = 0; p < PilotSlots; p++) begin
          // the low bits only feed the rounding carry
          /* verilator lint_off UNUSEDSIGNAL */
          logic [PhaseWidth-1:0] phase;
          /* verilator lint_on UNUSEDSIGNAL */
          phase = base + ramp_offset_q[l][p];
          ramp_phase_q[l][p] <= phase[PhaseWidth-1-:StoredPhase];
        end
      end
    end
  end

  // ramp restore of each filtered antenna, written to the column store
  logic [RotateStages-1:0] rotate_valid_q;
  logic [RotateStages-1:0][AntennaWidth-1:0] rotate_antenna_q;
  logic [RotateStages-1:0][ColumnWidth-1:0] rotate_column_q;
  logic rotate_last;

  for (genvar l = 0; l < NumLayers; l++) begin : g_restore
    logic [PilotSlots-1:0] capture;

    assign capture = layer_en_i[l] ?
        {go_i && valid_i && (antenna_i == first_antenna_i), capture_i} : '0;

    ckd_fint_rotate u_rotate (
        .clk_i     (clk_i),
        .lookup_i  (ramp_lookup && layer_en_i[l]),
        .phase_i   (first_i ? ramp_phase_q[l][0] : ramp_phase_q[l][1]),
        .capture_i (capture),
        .direct_i  (antenna_i == first_antenna_i),
        .rotate_i  (go_i && layer_en_i[l] && (valid_i || rotate_valid_q[0])),
        .sample_i  (filtered_i[l]),
        .restored_o(slice_o[l])
    );
  end

  for (genvar l = NumLayers; l < MaxLayers; l++) begin : g_unused_layer
    assign slice_o[l] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_valid_q <= '0;
    end else if (flush_i) begin
      rotate_valid_q <= '0;
    end else if (go_i) begin
      rotate_valid_q <= {rotate_valid_q[RotateStages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      if (valid_i) begin
        rotate_antenna_q[0] <= antenna_i;
        rotate_column_q[0]  <= column_i;
      end
      for (int unsigned stage = 1; stage < RotateStages; stage++) begin
        if (rotate_valid_q[stage-1]) begin
          rotate_antenna_q[stage] <= rotate_antenna_q[stage-1];
          rotate_column_q[stage]  <= rotate_column_q[stage-1];
        end
      end
    end
  end

  assign rotate_last = (rotate_antenna_q[RotateStages-1] == last_antenna_i);

  always_comb begin
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      write_o[a] = go_i && rotate_valid_q[RotateStages-1]
          && (rotate_antenna_q[RotateStages-1] == AntennaWidth'(a)) && (a < NumAntennas);
    end
  end

  assign column_o = rotate_column_q[RotateStages-1];
  assign done_o   = go_i && rotate_valid_q[RotateStages-1] && rotate_last;
  assign idle_o   = !(|rotate_valid_q);

`ifndef SYNTHESIS
  one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(first_i && second_i))
  else $error("ckd_fint_ramp: two factor lookups of one table in the same cycle");

  strobes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {go_i, load_i, first_i, second_i, capture_i, valid_i}
  ))
  else $error("ckd_fint_ramp: control input is unknown");

  // factors of disabled layers hold
  for (genvar l = 0; l < NumLayers; l++) begin : g_held
    cplx16_t [PilotSlots-1:0] factor_past_q;
    logic held_q;

    always_ff @(posedge clk_i) begin
      factor_past_q <= g_restore[l].u_rotate.factor_q;
      held_q <= rst_ni && !layer_en_i[l];
    end

    factor_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> g_restore[l].u_rotate.factor_q == factor_past_q)
    else $error("ckd_fint_ramp: disabled layer %0d rotate factor moved", l);
  end
`endif

endmodule
