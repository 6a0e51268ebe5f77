module ckd_tdec_bfly
  import ckd_tdec_pkg::*;
#(
    parameter int unsigned Radix = 4
) (
    input  logic    clk_i,
    input  logic    en_i,
    input  sample_t x_i [Radix],
    output sample_t y_o [Radix]
);

  typedef logic signed [39:0] wide_t;

  function automatic wide_t widen(logic signed [SampleWidth-1:0] value);
    return wide_t'(value);
  endfunction

  if (Radix == 2) begin : g_radix2

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y_o[0].i <= shift_sat(widen(x_i[0].i) + widen(x_i[1].i) + half(1), 1);
        y_o[0].q <= shift_sat(widen(x_i[0].q) + widen(x_i[1].q) + half(1), 1);
        y_o[1].i <= shift_sat(widen(x_i[0].i) - widen(x_i[1].i) + half(1), 1);
        y_o[1].q <= shift_sat(widen(x_i[0].q) - widen(x_i[1].q) + half(1), 1);
      end
    end

  end else if (Radix == 4) begin : g_radix4
    wide_t ar, ai, br, bi, cr, ci, dr, di;

    assign ar = widen(x_i[0].i) + widen(x_i[2].i);
    assign ai = widen(x_i[0].q) + widen(x_i[2].q);
    assign br = widen(x_i[0].i) - widen(x_i[2].i);
    assign bi = widen(x_i[0].q) - widen(x_i[2].q);
    assign cr = widen(x_i[1].i) + widen(x_i[3].i);
    assign ci = widen(x_i[1].q) + widen(x_i[3].q);
    assign dr = widen(x_i[1].i) - widen(x_i[3].i);
    assign di = widen(x_i[1].q) - widen(x_i[3].q);

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y_o[0].i <= shift_sat(ar + cr + half(1), 1);
        y_o[0].q <= shift_sat(ai + ci + half(1), 1);
        y_o[1].i <= shift_sat(br - di + half(1), 1);
        y_o[1].q <= shift_sat(bi + dr + half(1), 1);
        y_o[2].i <= shift_sat(ar - cr + half(1), 1);
        y_o[2].q <= shift_sat(ai - ci + half(1), 1);
        y_o[3].i <= shift_sat(br + di + half(1), 1);
        y_o[3].q <= shift_sat(bi - dr + half(1), 1);
      end
    end

  end else if (Radix == 3) begin : g_radix3
    // pre-adds
    wide_t x0r_q, x0i_q, sr_q, si_q, dr_q, di_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        x0r_q <= widen(x_i[0].i);
        x0i_q <= widen(x_i[0].q);
        sr_q  <= widen(x_i[1].i) + widen(x_i[2].i);
        si_q  <= widen(x_i[1].q) + widen(x_i[2].q);
        dr_q  <= widen(x_i[1].i) - widen(x_i[2].i);
        di_q  <= widen(x_i[1].q) - widen(x_i[2].q);
      end
    end

    // products
    wide_t y0r_q, y0i_q, tr_q, ti_q, ur_q, ui_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y0r_q <= x0r_q + sr_q + half(1);
        y0i_q <= x0i_q + si_q + half(1);
        tr_q  <= (x0r_q <<< 16) - (sr_q <<< 15) + half(17);
        ti_q  <= (x0i_q <<< 16) - (si_q <<< 15) + half(17);
        ur_q  <= dr_q * wide_t'(Sqrt3Half);
        ui_q  <= di_q * wide_t'(Sqrt3Half);
      end
    end

    // post-adds
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y_o[0].i <= shift_sat(y0r_q, 1);
        y_o[0].q <= shift_sat(y0i_q, 1);
        y_o[1].i <= shift_sat(tr_q - ui_q, 17);
        y_o[1].q <= shift_sat(ti_q + ur_q, 17);
        y_o[2].i <= shift_sat(tr_q + ui_q, 17);
        y_o[2].q <= shift_sat(ti_q - ur_q, 17);
      end
    end

  end else if (Radix == 5) begin : g_radix5
    // pre-adds
    wide_t x0r_q, x0i_q, a1r_q, a1i_q, a2r_q, a2i_q, b1r_q, b1i_q, b2r_q, b2i_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        x0r_q <= widen(x_i[0].i);
        x0i_q <= widen(x_i[0].q);
        a1r_q <= widen(x_i[1].i) + widen(x_i[4].i);
        a1i_q <= widen(x_i[1].q) + widen(x_i[4].q);
        a2r_q <= widen(x_i[2].i) + widen(x_i[3].i);
        a2i_q <= widen(x_i[2].q) + widen(x_i[3].q);
        b1r_q <= widen(x_i[1].i) - widen(x_i[4].i);
        b1i_q <= widen(x_i[1].q) - widen(x_i[4].q);
        b2r_q <= widen(x_i[2].i) - widen(x_i[3].i);
        b2i_q <= widen(x_i[2].q) - widen(x_i[3].q);
      end
    end

    // products
    wide_t y0r_q, y0i_q, x0r_p, x0i_p;
    wide_t [3:0] pr_q;
    wide_t [3:0] pi_q;
    wide_t [3:0] qr_q;
    wide_t [3:0] qi_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y0r_q   <= x0r_q + a1r_q + a2r_q + half(1);
        y0i_q   <= x0i_q + a1i_q + a2i_q + half(1);
        x0r_p   <= (x0r_q <<< 16) + half(17);
        x0i_p   <= (x0i_q <<< 16) + half(17);
        pr_q[0] <= a1r_q * wide_t'(Cos1);
        pi_q[0] <= a1i_q * wide_t'(Cos1);
        pr_q[1] <= a2r_q * wide_t'(Cos2);
        pi_q[1] <= a2i_q * wide_t'(Cos2);
        pr_q[2] <= a1r_q * wide_t'(Cos2);
        pi_q[2] <= a1i_q * wide_t'(Cos2);
        pr_q[3] <= a2r_q * wide_t'(Cos1);
        pi_q[3] <= a2i_q * wide_t'(Cos1);
        qr_q[0] <= b1r_q * wide_t'(Sin1);
        qi_q[0] <= b1i_q * wide_t'(Sin1);
        qr_q[1] <= b2r_q * wide_t'(Sin2);
        qi_q[1] <= b2i_q * wide_t'(Sin2);
        qr_q[2] <= b1r_q * wide_t'(Sin2);
        qi_q[2] <= b1i_q * wide_t'(Sin2);
        qr_q[3] <= b2r_q * wide_t'(Sin1);
        qi_q[3] <= b2i_q * wide_t'(Sin1);
      end
    end

    // real and imaginary sums
    wide_t y0r_s, y0i_s, r1r_q, r1i_q, r2r_q, r2i_q, i1r_q, i1i_q, i2r_q, i2i_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y0r_s <= y0r_q;
        y0i_s <= y0i_q;
        r1r_q <= x0r_p + pr_q[0] + pr_q[1];
        r1i_q <= x0i_p + pi_q[0] + pi_q[1];
        r2r_q <= x0r_p + pr_q[2] + pr_q[3];
        r2i_q <= x0i_p + pi_q[2] + pi_q[3];
        i1r_q <= qr_q[0] + qr_q[1];
        i1i_q <= qi_q[0] + qi_q[1];
        i2r_q <= qr_q[2] - qr_q[3];
        i2i_q <= qi_q[2] - qi_q[3];
      end
    end

    // outputs
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        y_o[0].i <= shift_sat(y0r_s, 1);
        y_o[0].q <= shift_sat(y0i_s, 1);
        y_o[1].i <= shift_sat(r1r_q - i1i_q, 17);
        y_o[1].q <= shift_sat(r1i_q + i1r_q, 17);
        y_o[2].i <= shift_sat(r2r_q - i2i_q, 17);
        y_o[2].q <= shift_sat(r2i_q + i2r_q, 17);
        y_o[3].i <= shift_sat(r2r_q + i2i_q, 17);
        y_o[3].q <= shift_sat(r2i_q - i2r_q, 17);
        y_o[4].i <= shift_sat(r1r_q + i1i_q, 17);
        y_o[4].q <= shift_sat(r1i_q - i1r_q, 17);
      end
    end

  end else begin : g_radix_check
    $error("ckd_tdec_bfly supports radix 2, 3, 4 and 5");
  end

endmodule
