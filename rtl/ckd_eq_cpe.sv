// only the pt-rs and symbol fields of the job are read here
/* verilator lint_off UNUSEDSIGNAL */
module ckd_eq_cpe
  import ckd_pkg::*;
#(
    parameter int unsigned Layers = MaxLayers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic clear_i,
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic terminator_i,
    input logic term_valid_i,
    input ptrs_port_t term_port_i,
    input cplx16_t term_x_i,
    input logic term_neg_i_i,
    input logic term_neg_q_i,
    input logic close_i,
    input symbol_t close_symbol_i,
    input logic request_i,
    input symbol_t request_symbol_i,
    input logic request_set_i,
    input logic taken_i,
    output logic measuring_o,
    output logic ready_o,
    output phase16_t [1:0][Layers-1:0] cpe_o,
    output logic idle_o
);

  localparam int unsigned TermWidth = 18;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned CordicWidth = 16;
  localparam int unsigned KeptBits = 15;
  localparam int unsigned CountWidth = $clog2(SumWidth + 1);
  localparam int unsigned LayerWidth = $clog2(MaxLayers);
  localparam int unsigned FractionWidth = 16;
  localparam int unsigned ProductWidth = 33;

  typedef logic [SymbolsPerSlot-1:0][SymbolsPerSlot-1:0][FractionWidth-1:0] fraction_table_t;

  // round(2^15 * n / d), half up, for 1 <= n < d <= 13
  function automatic fraction_table_t build_fractions();
    fraction_table_t fractions;
    fractions = '0;
    for (int unsigned d = 2; d < SymbolsPerSlot; d++) begin
      for (int unsigned n = 1; n < d; n++) begin
        fractions[d][n] = FractionWidth'(((n << 16) + d) / (2 * d));
      end
    end
    return fractions;
  endfunction

  localparam fraction_table_t Fraction = build_fractions();

  // correlation terms
  logic term_valid_q;
  ptrs_port_t term_port_q;
  logic signed [TermWidth-1:0] term_re_q;
  logic signed [TermWidth-1:0] term_im_q;
  logic signed [TermWidth-1:0] x_re;
  logic signed [TermWidth-1:0] x_im;
  logic signed [TermWidth-1:0] re_a;
  logic signed [TermWidth-1:0] im_a;
  logic signed [TermWidth-1:0] re_b;
  logic signed [TermWidth-1:0] im_b;

  assign x_re = TermWidth'($signed(term_x_i.i));
  assign x_im = TermWidth'($signed(term_x_i.q));
  assign re_a = term_neg_i_i ? -x_re : x_re;
  assign im_a = term_neg_i_i ? -x_im : x_im;
  assign re_b = term_neg_q_i ? -x_re : x_re;
  assign im_b = term_neg_q_i ? -x_im : x_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else if (flush_i) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= term_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_i) begin
      term_port_q <= term_port_i;
      term_re_q   <= re_a + im_b;
      term_im_q   <= im_a - re_b;
    end
  end

  // angle sequence states
  typedef enum logic [2:0] {
    AngleIdle,
    AngleSelect,
    AngleNorm,
    AngleVector,
    AngleWait
  } angle_state_e;

  angle_state_e angle_state_q;
  logic pending_q;
  symbol_t angle_symbol_q;
  ptrs_port_t angle_port_q;
  logic [MaxPtrsPorts-1:0] close_ports;
  logic [MaxPtrsPorts-1:0] angle_ports;
  logic close_any;
  ptrs_port_t close_first;
  logic angle_more;
  ptrs_port_t angle_next;
  logic angle_write;

  // the ports measured in a symbol are visited in order, skipping the others
  always_comb begin
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      close_ports[port] = job_i.ptrs_port[port].enable &&
          job_i.ptrs_port[port].symbols[close_symbol_i];
      angle_ports[port] = job_i.ptrs_port[port].enable &&
          job_i.ptrs_port[port].symbols[angle_symbol_q];
    end
  end

  always_comb begin
    close_any   = 1'b0;
    close_first = '0;
    angle_more  = 1'b0;
    angle_next  = '0;
    for (int port = MaxPtrsPorts - 1; port >= 0; port--) begin
      if (close_ports[port]) begin
        close_any   = 1'b1;
        close_first = ptrs_port_t'(port);
      end
      if (angle_ports[port] && (ptrs_port_t'(port) > angle_port_q)) begin
        angle_more = 1'b1;
        angle_next = ptrs_port_t'(port);
      end
    end
  end

  // per-port sums
  logic signed [MaxPtrsPorts-1:0][SumWidth-1:0] sum_re_q;
  logic signed [MaxPtrsPorts-1:0][SumWidth-1:0] sum_im_q;
  logic sums_clear;

  assign sums_clear = (close_i && !close_any) || (angle_write && !angle_more);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (flush_i || sums_clear) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (term_valid_q) begin
      sum_re_q[term_port_q] <= sum_re_q[term_port_q] + SumWidth'(term_re_q);
      sum_im_q[term_port_q] <= sum_im_q[term_port_q] + SumWidth'(term_im_q);
    end
  end

  // magnitude and shift of the selected port's sum
  logic signed [SumWidth-1:0] norm_re_q;
  logic signed [SumWidth-1:0] norm_im_q;
  logic [SumWidth-1:0] magnitude_q;
  logic [SumWidth-1:0] select_re;
  logic [SumWidth-1:0] select_im;
  logic [CountWidth-1:0] leading;
  logic [CountWidth-1:0] length;
  logic [CountWidth-1:0] shift_q;
  logic zero_q;
  logic magnitude_zero;

  assign select_re = sum_re_q[angle_port_q];
  assign select_im = sum_im_q[angle_port_q];

  always_ff @(posedge clk_i) begin
    if (angle_state_q == AngleSelect) begin
      norm_re_q <= select_re;
      norm_im_q <= select_im;
      magnitude_q <= (select_re[SumWidth-1] ? -select_re : select_re) |
          (select_im[SumWidth-1] ? -select_im : select_im);
    end
  end

  ckd_lzc #(
      .Width(SumWidth)
  ) u_lzc (
      .value_i(magnitude_q),
      .count_o(leading),
      .zero_o (magnitude_zero)
  );

  assign length = CountWidth'(SumWidth) - leading;

  always_ff @(posedge clk_i) begin
    if (angle_state_q == AngleNorm) begin
      shift_q <= (length > CountWidth'(KeptBits)) ? length - CountWidth'(KeptBits) : '0;
      zero_q  <= magnitude_zero;
    end
  end

  // shared vectoring cordic, one port at a time
  logic cordic_start;
  logic cordic_valid;
  logic [15:0] cordic_angle;
  logic cordic_busy;
  // the magnitude outputs are not needed for the angle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CordicWidth+1:0] cordic_x;
  logic [CordicWidth+1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CordicWidth-1:0] vector_x;
  logic [CordicWidth-1:0] vector_y;

  assign cordic_start = (angle_state_q == AngleVector) && !zero_q;
  assign vector_x = CordicWidth'(norm_re_q >>> shift_q);
  assign vector_y = CordicWidth'(norm_im_q >>> shift_q);

  ckd_cordic #(
      .Width (CordicWidth),
      .Rotate(1'b0),
      .Folded(1'b1)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .flush_i(flush_i),
      .valid_i(cordic_start),
      .x_i    (vector_x),
      .y_i    (vector_y),
      .z_i    ('0),
      .valid_o(cordic_valid),
      .x_o    (cordic_x),
      .y_o    (cordic_y),
      .z_o    (cordic_angle),
      .busy_o (cordic_busy)
  );

  // angle sequence
  phase16_t angle_value;

  assign angle_write = ((angle_state_q == AngleVector) && zero_q) ||
      ((angle_state_q == AngleWait) && cordic_valid);
  assign angle_value = zero_q ? '0 : phase16_t'(cordic_angle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_state_q <= AngleIdle;
      pending_q <= 1'b0;
      angle_symbol_q <= '0;
      angle_port_q <= '0;
    end else if (flush_i) begin
      angle_state_q <= AngleIdle;
      pending_q <= 1'b0;
      angle_symbol_q <= '0;
      angle_port_q <= '0;
    end else begin
      if (terminator_i) begin
        pending_q <= 1'b1;
      end
      case (angle_state_q)
        AngleIdle: begin
          if (close_i) begin
            angle_state_q <= close_any ? AngleSelect : AngleIdle;
            angle_symbol_q <= close_symbol_i;
            angle_port_q <= close_first;
            pending_q <= close_any;
          end
        end
        AngleSelect: begin
          angle_state_q <= AngleNorm;
        end
        AngleNorm: begin
          angle_state_q <= AngleVector;
        end
        default: begin
          if (angle_write) begin
            angle_state_q <= angle_more ? AngleSelect : AngleIdle;
            angle_port_q <= angle_next;
            pending_q <= angle_more;
          end else if (angle_state_q == AngleVector) begin
            angle_state_q <= AngleWait;
          end
        end
      endcase
    end
  end

  assign measuring_o = pending_q;

  // cpe table, one entry per symbol and port
  // unpacked, so that a simulator drops a write through a symbol index of 14 or 15
  phase16_t [MaxPtrsPorts-1:0] table_q[SymbolsPerSlot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '{default: '0};
    end else if (flush_i || clear_i) begin
      table_q <= '{default: '0};
    end else if (angle_write) begin
      table_q[angle_symbol_q][angle_port_q] <= angle_value;
    end
  end

  // Interpolation, one layer per cycle through four stages: reference points,
  // table read and fraction, the one multiply, the sum.
  logic interpolation_active_q;
  logic point_valid_q;
  logic step_valid_q;
  logic product_valid_q;
  logic [LayerWidth-1:0] interpolation_layer_q;
  symbol_t interpolation_symbol_q;
  logic interpolation_set_q;
  logic ready_q;
  logic interpolation_start;
  logic interpolation_busy;
  logic issue;
  logic [LayerWidth-1:0] issue_layer;
  symbol_t issue_symbol;

  // a symbol is interpolated once, from its request until its last layer is written
  assign interpolation_busy = interpolation_active_q || point_valid_q || step_valid_q || product_valid_q;
  assign interpolation_start = request_i && !ready_q && !interpolation_busy && !pending_q && !flush_i;
  assign issue = interpolation_start || interpolation_active_q;
  assign issue_layer = interpolation_start ? '0 : interpolation_layer_q;
  assign issue_symbol = interpolation_start ? request_symbol_i : interpolation_symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interpolation_active_q <= 1'b0;
      interpolation_layer_q  <= '0;
    end else if (flush_i) begin
      interpolation_active_q <= 1'b0;
      interpolation_layer_q  <= '0;
    end else if (issue) begin
      interpolation_active_q <= (issue_layer != LayerWidth'(MaxLayers - 1));
      interpolation_layer_q  <= issue_layer + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (interpolation_start) begin
      interpolation_symbol_q <= request_symbol_i;
      interpolation_set_q <= request_set_i;
    end
  end

  // reference points of the layer's port in the symbol's segment
  ptrs_port_t issue_port;
  position_t issue_segment;
  symbol_mask_t reference;
  logic issue_take;
  logic has_earlier;
  logic has_later;
  symbol_t earlier;
  symbol_t later;

  assign issue_port = job_i.ptrs_take_port[issue_layer];
  assign issue_segment = job_i.symbol_map[issue_symbol].position;
  assign issue_take = job_i.ptrs_take[issue_layer] && job_i.layer_enable[issue_layer];

  always_comb begin
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      reference[symbol] = (job_i.symbol_map[symbol].dmrs ||
          job_i.ptrs_port[issue_port].symbols[symbol]) &&
          (job_i.symbol_map[symbol].position == issue_segment);
    end
  end

  always_comb begin
    has_earlier = 1'b0;
    has_later = 1'b0;
    earlier = '0;
    later = '0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (reference[symbol] && (symbol_t'(symbol) <= issue_symbol)) begin
        has_earlier = 1'b1;
        earlier = symbol_t'(symbol);
      end
    end
    for (int symbol = SymbolsPerSlot - 1; symbol >= 0; symbol--) begin
      if (reference[symbol] && (symbol_t'(symbol) >= issue_symbol)) begin
        has_later = 1'b1;
        later = symbol_t'(symbol);
      end
    end
  end

  logic [LayerWidth-1:0] point_layer_q;
  logic point_take_q;
  ptrs_port_t point_port_q;
  symbol_t point_symbol_q;
  logic point_has_earlier_q;
  logic point_has_later_q;
  symbol_t point_earlier_q;
  symbol_t point_later_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
    end else if (flush_i) begin
      point_valid_q <= 1'b0;
    end else begin
      point_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      point_layer_q <= issue_layer;
      point_take_q <= issue_take;
      point_port_q <= issue_port;
      point_symbol_q <= issue_symbol;
      point_has_earlier_q <= has_earlier;
      point_has_later_q <= has_later;
      point_earlier_q <= earlier;
      point_later_q <= later;
    end
  end

  // table read; a dmrs reference point has a cpe of 0
  phase16_t cpe_earlier;
  phase16_t cpe_later;
  logic between;
  symbol_t span;
  symbol_t offset;

  assign cpe_earlier = job_i.symbol_map[point_earlier_q].dmrs ? '0 :
      table_q[point_earlier_q][point_port_q];
  assign cpe_later = job_i.symbol_map[point_later_q].dmrs ? '0 :
      table_q[point_later_q][point_port_q];
  assign between = point_has_earlier_q && point_has_later_q && (point_earlier_q != point_later_q);
  assign span = point_later_q - point_earlier_q;
  assign offset = point_symbol_q - point_earlier_q;

  logic [LayerWidth-1:0] step_layer_q;
  phase16_t base_q;
  phase16_t difference_q;
  logic [FractionWidth-1:0] fraction_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
    end else if (flush_i) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= point_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid_q) begin
      step_layer_q <= point_layer_q;
      if (!point_take_q) begin
        base_q <= '0;
      end else if (point_has_earlier_q) begin
        base_q <= cpe_earlier;
      end else if (point_has_later_q) begin
        base_q <= cpe_later;
      end else begin
        base_q <= '0;
      end
      difference_q <= (point_take_q && between) ? cpe_later - cpe_earlier : '0;
      fraction_q   <= between ? Fraction[span][offset] : '0;
    end
  end

  logic [LayerWidth-1:0] product_layer_q;
  phase16_t product_base_q;
  logic signed [ProductWidth-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else if (flush_i) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= step_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_q) begin
      product_layer_q <= step_layer_q;
      product_base_q <= base_q;
      product_q <= ProductWidth'(difference_q) * $signed({1'b0, fraction_q});
    end
  end

  // Per-layer cpe of the two symbols that can be in flight. The interpolation
  // steps through all four layers whatever the lanes built, and the values of
  // unbuilt layers are dropped here.
  phase16_t rounded;
  phase16_t [1:0][Layers-1:0] cpe_q;
  logic interpolation_done;

  assign rounded = phase16_t'((product_q + ProductWidth'(1 << 14)) >>> 15);
  assign interpolation_done = product_valid_q && (product_layer_q == LayerWidth'(MaxLayers - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpe_q <= '0;
    end else if (flush_i || clear_i) begin
      cpe_q <= '0;
    end else begin
      for (int unsigned layer = 0; layer < Layers; layer++) begin
        if (product_valid_q && (product_layer_q == LayerWidth'(layer))) begin
          cpe_q[interpolation_set_q][layer] <= product_base_q + rounded;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (flush_i) begin
      ready_q <= 1'b0;
    end else if (taken_i) begin
      ready_q <= 1'b0;
    end else if (interpolation_done) begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;
  assign cpe_o = cpe_q;
  assign idle_o = !pending_q && !term_valid_q && (angle_state_q == AngleIdle) && !issue &&
      !interpolation_busy;

`ifndef SYNTHESIS
  close_after_terminator :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    close_i |-> pending_q && (angle_state_q == AngleIdle))
  else $error("ckd_eq_cpe: PT-RS symbol closed without its terminator or during an angle");

  one_symbol_measured :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) terminator_i |-> !pending_q)
  else $error("ckd_eq_cpe: PT-RS terminator while the previous symbol is measured");

  no_term_during_angles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    term_valid_q |-> (angle_state_q == AngleIdle))
  else $error("ckd_eq_cpe: PT-RS RE summed while the angles are taken");

  interpolation_after_angles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    interpolation_start |-> (angle_state_q == AngleIdle) && !term_valid_q)
  else $error("ckd_eq_cpe: interpolation started while a PT-RS symbol is measured");

  cordic_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) cordic_start |-> !cordic_busy)
  else $error("ckd_eq_cpe: CORDIC started while busy");

  taken_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) taken_i |-> ready_q)
  else $error("ckd_eq_cpe: symbol taken earlier its CPE was ready");

  sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    angle_state_q == AngleNorm |-> (length <= CountWidth'(27)))
  else $error("ckd_eq_cpe: correlation sum beyond its stated bound");

  fraction_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    point_valid_q && between |-> (offset != '0) && (offset < span))
  else $error("ckd_eq_cpe: interpolation outside its reference points");
`endif

endmodule
