Numerics
========

Every datapath value in Chickadee-PUSCH is a two's complement or unsigned
integer with a fixed binary point. Each stage's formats, rounding and
saturation are given once below. A fixed-point model that follows them
matches the RTL bit for bit, and a double-precision model that replaces every
``rnd``, ``sat`` and table lookup by exact arithmetic runs the same
algorithm.

Notation
--------

Values are integers unless a format is named. ``Qm.n`` is a signed value with
``n`` fraction bits, ``UQm.n`` an unsigned one. A complex value is packed
``{q, i}`` with the I part in the low half, so the 16-bit I part of a grid RE
sits at the lower address.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Symbol
     - Meaning
   * - ``x >>> s``
     - Arithmetic shift right (floor).
   * - ``rnd(x, s)``
     - ``(x + 2^(s-1)) >>> s`` for s >= 1 (round half up), and ``x`` for s = 0.
   * - ``shr(x, s)``
     - ``rnd(x, s)`` for s >= 0, and the exact product ``x * 2^(-s)`` for s < 0.
   * - ``sat(x, N)``
     - Clamp to [-2^(N-1), 2^(N-1) - 1].
   * - ``usat(x, N)``
     - Clamp to [0, 2^N - 1].
   * - ``bitlen(v)``
     - For v >= 0, the number of bits of v (bitlen(0) = 0, bitlen(1) = 1).
   * - ``norm16(v)``
     - For v >= 1, the pair (m, b) with b = bitlen(v) and m = v >> (b - 16)
       for b > 16, m = v << (16 - b) otherwise, so that m[15] = 1 (truncation).
   * - ``mag(z)``
     - For a complex integer z, the bitwise OR of \|Re z\| and \|Im z\|.

Every rounding in this chapter is ``rnd`` or ``shr``, and it is applied to the
real and imaginary parts separately. A sum written without ``sat`` is exact in
the stated width, because its bound is shown. Wherever a sum could exceed its
width, ``sat`` is stated and must be implemented. The only modular arithmetic
is on phases, which wrap by definition. Every product is exact, so a product
wider than one 18 × 18 multiplier can be split across pipeline stages without
changing any result.

The reciprocal of a positive integer v is taken as ``(m, b) = norm16(v)`` and
``y = recip(m)``, which gives ``1/v ~ y * 2^(-15-b)``, exact when v is a
power of two.

Shared operators
----------------

The four operators below are built once (ckd_cmul, ckd_sincos, ckd_cordic and
ckd_recip) and are used by every unit.

**Complex multiply** ``ckd_cmul #(AWidth, BWidth, OutWidth, Shift)``. The result
is p = a·b, or a·conj(b) when ``conj_i`` is set. ``re = ar*br - ai*bi`` and
``im = ai*br + ar*bi`` (conjugate: ``re = ar*br + ai*bi``, ``im = ai*br -
ar*bi``) are formed exactly, then ``out = sat(rnd(re, Shift), OutWidth)`` and
likewise for im. It has two pipeline stages: the four products are registered,
then the add, round and saturate are registered. A stage enable ``en_i`` holds
every register when low. Below, ``cmul(a, b, OutWidth, Shift)`` and
``cmulc(a, b, OutWidth, Shift)`` name the plain and conjugate forms.

**Sine and cosine** ``ckd_sincos``. The phase p is 16-bit unsigned and a full
turn is 2^16. ``i = ((p + 32) >> 6) mod 1024``, the quadrant is ``q = i >> 8``
and ``j = i mod 256``. The table is ``T[k] = round(32767 * sin(pi*k/512))`` for
k = 0 to 256 (257 entries, round half away from zero). sin gives ``T[j]`` for
q = 0, ``T[256-j]`` for q = 1, ``-T[j]`` for q = 2 and ``-T[256-j]`` for q = 3.
cos uses ``ic = (i + 256) mod 1024`` with the same rule. Both outputs are
signed 16-bit Q1.15. The latency is 2 cycles. Below, ``rot(p)`` is the complex
value cos + j·sin of phase p.

**CORDIC** ``ckd_cordic``, vectoring mode. The inputs x and y are signed W bits
(a parameter) and the working width is W+2. If x < 0 then x <- -x, y <- -y and
z <- 2^15 (half a turn), otherwise z <- 0. For i = 0 to N-1 with N = 14: if
y >= 0 then { x <- x + (y >>> i); y <- y - (x_old >>> i); z <- z + A[i] },
else { x <- x - (y >>> i); y <- y + (x_old >>> i); z <- z - A[i] }, where
``A[i] = round(2^16 * atan(2^-i) / (2*pi))`` and z is kept modulo 2^16. The
outputs are the angle z (16 bits, full turn 2^16, read as signed for -pi to
pi) and the magnitude x (W+2 bits, with the uncompensated gain K = prod
sqrt(1 + 2^-2i), about 1.64676).

In rotation mode the inputs are x, y (W bits) and the angle z (16 bits, full
turn 2^16). If z read as signed is above 2^14 or below -2^14, then x <- -x,
y <- -y and z <- z - 2^15 (mod 2^16). For i = 0 to N-1: if z >= 0 (signed)
{ x <- x - (y_old >>> i); y <- y + (x_old >>> i); z <- z - A[i] } else
{ x <- x + (y_old >>> i); y <- y - (x_old >>> i); z <- z + A[i] }. The outputs
x and y are W+2 bits with the gain K uncompensated. Up to two iterations share
a pipeline stage.

**Reciprocal** ``ckd_recip``. The input x is unsigned 16-bit and normalised
(x[15] = 1, value X = x / 2^15 in [1, 2)). The seed index is ``s = x[14:9]`` and
the seed table is ``r0[s] = round(2^16 / (1 + (s + 0.5)/64))`` (64 entries of
16 bits). Then ``p = x * r0`` (32 bits), ``d = (2^32 - p + 2^15) >> 16``
(unsigned, about 2^15) and ``y = usat((r0 * d + 2^14) >> 15, 16)``. The one
exception is x = 2^15, which gives ``y = 2^16``, because the Newton step ends
four LSB short of 1.0 there. The output y is UQ1.16 in 17 bits (value 1/X, from
32768 to 2^16). Against 2^31 / x the error lies between -4.46 and +1.35 LSB, a
relative error below 7.1e-5, and is zero at x = 2^15. The seed lookup, the first
multiply and the second multiply are each a pipeline stage. The caller handles
exponents and zero.

Angles from the CORDIC are used only in vectoring mode in this release.

Grid, pilots and subcarrier numbering
-------------------------------------

A grid RE ``y_a(k)`` of antenna a is 16-bit I and 16-bit Q, two's complement,
integer units (full scale 2^15). The subcarrier index k counts from the first
subcarrier of the allocation, k = 0 to 12·N - 1 for an allocation of N PRBs,
and every phase ramp below uses this k.

The pilot of layer l at a DMRS RE is a complex value ``p_l(k)`` in Q2.14, whose
nominal magnitude is sqrt(2). It already carries the cover codes w_f(k') and
w_t(l') of the layer.

* For a QPSK pilot the pilot stream carries two sign bits, and
  ``p = 2^14 * ((1 - 2*neg_i) + j*(1 - 2*neg_q))``. The 1/sqrt(2) of TS 38.211
  section 6.4.1.1.1.1 is not applied here and is folded into the data scale of
  the weight stage.
* For a DFT-s-OFDM job the pilot is the 16-bit complex sequence value from the
  sequence RAM. Firmware writes ``round(2^14 * sqrt(2) * r(n))`` per component,
  where r(n) is the low-PAPR sequence of TS 38.211 section 6.4.1.1.1.2 with its
  cover codes applied, so components stay inside 16 bits.

For layer l with CDM group offset Δ (the descriptor's ``delta``), pilot index
m covers two REs of one DMRS symbol, k' = 0 and 1:

.. list-table::
   :header-rows: 1
   :widths: 22 34 22 22

   * - DMRS type
     - REs of pilot m
     - Pilots per PRB
     - Pilot spacing
   * - 1 (Δ = 0, 1)
     - k = 4m + Δ and 4m + Δ + 2
     - 3 (M = 3N)
     - 4 subcarriers
   * - 2 (Δ = 0, 2, 4)
     - k = 6m + Δ and 6m + Δ + 1
     - 2 (M = 2N)
     - 6 subcarriers

M is the number of pilot indices in one DMRS symbol of the allocation. An RE
belongs to CDM group ``k mod 2`` (type 1) or ``(k mod 6) >> 1`` (type 2). It is
a residual RE when its CDM group is below ``cdm_no_data``, whether or not a
layer of the job uses that group. The other REs of a DMRS symbol carry data.

LS estimates and despreading
----------------------------

Both estimation passes compute, for every antenna a and every layer l whose
pilot is present at k, the LS value (Q17.0, 18 bits)::

    ls_la(k) = cmulc(y_a(k), p_l(k), 18, 14)

For a QPSK pilot this is the exact sum ``±yr ± yi`` and needs no multiplier.
For a DFT-s-OFDM pilot p is the 16-bit sequence value itself (pr, pi), and
the LS value is the full complex product::

    ls_re = sat(rnd(yr*pr + yi*pi, 14), 18)
    ls_im = sat(rnd(yi*pr - yr*pi, 14), 18)

The products are exact and each sum fits 33 bits. Only the real part with
``yr = yi = pr = pi = -2^15`` reaches 2^17 after the rounding, and it is
saturated to 2^17 - 1.

In pass 1 ``v = ls``. In pass 2 the layer's timing ramp is removed first::

    phi_l(k) = (slope_l * k) mod 2^24
    pr_l(k)  = ((2^7 - phi_l(k)) mod 2^24) >> 8
    v_la(k)  = cmul(ls_la(k), rot(pr_l(k)), 18, 15)

``phi_l`` is a 24-bit phase accumulator that adds ``slope_l`` once per
subcarrier and wraps. ``pr_l(k)`` is the 16-bit phase of ``-phi_l(k)``,
rounded.

The despread estimate of pilot m sums the n values v of that pilot, n = 2 for
single-symbol DMRS (k' = 0, 1) and n = 4 for a double-symbol pair (k' = 0, 1 in
both symbols). The sum is exact in 20 bits::

    d_la[m] = sat(rnd(sum of v, 2), 16)    single symbol
    d_la[m] = sat(rnd(sum of v, 3), 16)    double symbol

The estimate is 16-bit complex with the value ``H·(A_dmrs/A_data)/sqrt(2)``,
where H is the channel seen by a unit-power data symbol and A_dmrs/A_data is
the DMRS-to-data amplitude ratio. ckd_ls sends d to ckd_fint in both passes,
one LS transfer per pilot index m with every layer and antenna.

Timing slope (pass 1)
---------------------

For each layer, the correlation of neighbouring despread estimates is summed
over antennas, pilots and every DMRS position of the job::

    C_l = sum over positions, antennas a, m = 0 .. M-2 of
          cmulc(d_la[m+1], d_la[m], 33, 0)

Each term is at most 2^31 per part, and there are fewer than 2^14 terms, so
C_l is exact in 48 bits. It is then reduced to 16 bits and passed to the
CORDIC in vectoring mode with W = 16::

    s  = max(0, bitlen(mag(C_l)) - 15)
    x  = Re C_l >>> s,   y = Im C_l >>> s
    a  = cordic_vector(x, y).angle              (signed, full turn 2^16)
    slope_l = rnd(a * Ks, 8)                    (signed 24 bits, full turn 2^24)

Ks is 16384 for type 1 and 10923 for type 2 (2^16 divided by the pilot
spacing, rounded). When C_l = 0, ``slope_l = 0``. The slope is the phase
advance per subcarrier, held by ckd_ls and ckd_eq for the rest of the job.

FIR across pilots (pass 2)
--------------------------

The FIR filters the despread estimates of one DMRS position, per layer and
antenna, across the pilot index m. It has 7 taps with real Q1.15 coefficients
``c[set][t]``, t = 0 to 6 for the pilots m-3 to m+3, from the job's coefficient
bank. The set depends on the pilots inside the allocation on each side::

    set = 4 * min(m, 3) + min(M - 1 - m, 3)
    f_la[m] = sat(rnd(sum over t of c[set][t] * d_la[m + t - 3], 15), 16)

A pilot outside 0 to M-1 contributes zero. The accumulator is exact in 34
bits. The per-PRB estimate of PRB n (allocation-relative) is::

    type 1:  Hp_la[n] = f_la[3n + 1]
    type 2:  Hp_la[n] = sat(rnd(f_la[2n] + f_la[2n + 1], 1), 16)

Hp has the scale of d and has the timing ramp removed. ckd_fint sends one
channel transfer per PRB and position to ckd_tint.

Residuals and covariance
------------------------

For the residuals the filtered estimate f_la[m] of the layer's pilot m that
holds k gets its ramp back, and the pilot is applied (pass 2, every residual RE
of every DMRS symbol)::

    pa_l(k)   = ((phi_l(k) + 2^7) mod 2^24) >> 8
    fr_la(k)  = cmul(f_la[m], rot(pa_l(k)), 16, 15)
    e_a(k)    = sat(y_a(k) - sum over layers present at k of
                    cmul(fr_la(k), p_l(k), 18, 14), 16)

Because the estimate carries 1/sqrt(2) and the pilot sqrt(2), the product is
the received pilot in grid units. A residual RE of a CDM group that carries no
layer of the job gives ``e_a(k) = y_a(k)``.

ckd_cov accumulates, per PRB group g = (PRB - prb_start) >> cov_group_log2 and
for a <= b::

    q_ab(k) = cmulc(e_a(k), e_b(k), 27, 6)
    S_g,ab  = sum of q_ab over the residual REs of group g in every DMRS symbol

Each term is at most 2^25 per part and a group has at most 768 residual REs, so
S is exact in 36 bits, and the order of accumulation is free. The diagonal
terms are real and non-negative. The sample count of group g is ``c_g = R_prb *
N_g * N_sym``, where R_prb is 6·cdm_no_data (type 1) or 4·cdm_no_data (type 2),
N_g is the number of PRBs of the allocation in the group (the last group can be
short) and N_sym is the number of DMRS symbols of the job (a double-symbol
position counts twice). The mean is formed with the reciprocal::

    (mc, bc) = norm16(c_g),   yc = recip(mc)
    R_ab     = sat(rnd(S_g,ab * yc, 15 + bc), 32)
    R_aa     = min(R_aa + diag_load, 2^31 - 1)

R is in units of 2^6 grid LSB² (R_ab estimates E[e_a·conj(e_b)] / 64). The
descriptor field ``diag_load`` is unsigned 32 bits in the same units and is
added to each diagonal entry. ckd_cov serves ``diag[a] = R_aa`` (signed 32
bits, never negative) and ``offdiag[i] = {Im R_ab, Re R_ab}`` (two signed 32-bit
values) for (a, b) = (0,1), (0,2), (0,3), (1,2), (1,3), (2,3) at i = 0 to 5.
Entries of unused antennas are zero.

DMRS time, CFO and RSRP
-----------------------

A DMRS position's time is the midpoint of its symbols in half-symbol units,
``t = 2l`` for a single symbol at l and ``t = 2l + 1`` for the pair l, l+1. A
data symbol at l has ``t = 2l``. Each data symbol takes the position nearest in
time, and a tie goes to the earlier position. The segment map, the CFO
estimate and the derotation in ckd_eq use this time.

ckd_tint keeps Hp of every PRB and position. For P >= 2 positions at times
t_0 to t_(P-1), the CFO of PRB n and layer l is::

    c   = sum over antennas a, p = 0 .. P-2 of cmulc(Hp_p+1,la[n], Hp_p,la[n], 33, 0)
    s   = max(0, bitlen(mag(c)) - 15)
    a   = cordic_vector(Re c >>> s, Im c >>> s).angle        (a = 0 when c = 0)
    w_nl = sat(rnd(a * Kc, 16), 16)
    Kc  = round(2^16 * (P - 1) / (t_(P-1) - t_0))

c is exact in 38 bits. ``w_nl`` is the phase advance per half-symbol, signed
16 bits, full turn 2^16. Kc is a constant of the DMRS configuration. With one
position, ``w_nl = 0``. Note that with unequal spacings the sum over position
pairs weights them by amplitude, and the model does the same.

For the reports, ckd_tint forms per layer the RSRP sum
``sum over n, p, a of (Re Hp)² + (Im Hp)²`` (unsigned, exact in 48 bits) and
the CFO sum ``sum over n of w_nl`` (signed, exact in 32 bits).

Weights
-------

ckd_wgt solves each PRB n of segment s with the estimates Hp of the segment's
position and the loaded covariance R of the PRB's group.

**Data scale.** The descriptor field ``dmrs_scale`` (UQ1.15, the data-to-DMRS
amplitude ratio) is combined once per job with sqrt(2) to
``g = usat(rnd(dmrs_scale * 46341, 15), 17)`` (UQ2.15). Then::

    H_al = sat(rnd(Hp_la[n] * g, 15), 16)

H is the channel of a unit-power data symbol in grid units, a 4 × 4 complex
matrix (antennas by layers) whose unused rows and columns are zero.

**Matrix.** ``A = H·H^H + R``, formed exactly in 40 bits::

    A_ab = sum over l of cmulc(H_al, H_bl, 33, 0)  +  64 * R_ab

The solve reads the lower triangle, where ``R_ab = conj(R_ba)`` for a > b.

**Normalisation.** One exponent t per solve scales A by 2^-2t and H by
2^-t::

    t   = floor((bitlen(max_a A_aa) - 29) / 2)
    An  = sat(shr(A, 2t), 32)

The largest diagonal of An lies in [2^28, 2^30). t lies in -15 to 4, and
t = -15 only for A = 0. H is not rounded here. It enters the solve below with
8 - t >= 4 extra bits, because at 30 dB a rounded H would no longer match the
H inside A closely enough for 1 - beta.

**LDL.** A = L·D·L^H with L unit lower triangular is computed on the Schur
complement S, which starts as the lower triangle of An (32-bit, complex off the
diagonal, real on it). For k = 0 to 3:

1. The pivot is ``D_k = Re S_kk``. If D_k <= 0 the pivot is zero, and then
   ``Y_k = 0``, ``b_k = 0`` and every ``Lq_ik = 0``.
2. Otherwise the reciprocal is refined by one Newton step beyond ckd_recip,
   because an error of 2^-14 in a large pivot's reciprocal would move the
   smallest pivots by tens of percent at 30 dB::

       b_k = bitlen(D_k)
       Dn  = D_k << (31 - b_k)                  (bit 30 set)
       y   = usat(recip(Dn >> 15), 16)
       e   = 2^46 - Dn * y                      (signed, exact)
       Y_k = usat(y * 2^16 + rnd(y * e, 30), 32)

   ``1/D_k ~ Y_k * 2^(-31-b_k)``, so the pivot keeps its own exponent b_k and a
   32-bit mantissa.
3. The column of L for i > k, as a 24-bit mantissa with the column's own
   exponent f_k::

       s_k = 24 + ceil(b_k / 2)
       f_k = 7 + floor(b_k / 2)
       Lq_ik = sat(rnd(S_ik * Y_k, s_k), 24)    (L_ik = Lq_ik * 2^-f_k)

4. The Schur update for i >= j > k (real part only on the diagonal)::

       S_ij = sat(S_ij - rnd(Lq_ik * conj(S_jk), f_k), 32)

**Solve.** Per layer l, forward substitution gives Z = L^-1·H·2^-t with 8
fraction bits, and the back substitution gives X = An^-1·H·2^-t with 40
fraction bits::

    zq_il = sat(H_il * 2^(8-t) - sum over k < i of rnd(Lq_ik * zq_kl, f_k), 26)
    xq_il = sat(shr(zq_il * Y_i, b_i - 1)
                - sum over k > i of rnd(conj(Lq_ki) * xq_kl, f_i), 40)

The back substitution runs i = 3 down to 0. A zero pivot contributes nothing
to its own term.

**Bias.** ``beta_l = h_l^H A^-1 h_l`` is formed from Z, which is positive term
by term and needs no back substitution::

    P_il   = (Re zq_il)² + (Im zq_il)²
    beta_l = min(sum over i of rnd(shr(P_il, b_i - 7) * Y_i, 30), 2^24 - 1)

beta is UQ0.24 and below 1.

**Weights.** W = X^H, stored per layer as 16-bit mantissas with one exponent::

    sh_l  = max(0, bitlen(OR over a of mag(xq_al)) - 15)
    W_la  = sat(shr(Re xq_al, sh_l), 16) + j * sat(-shr(Im xq_al, sh_l), 16)
    E_l   = 40 + t - sh_l

The weight in grid units is ``W_la * 2^-E_l``. E_l lies in 0 to 44 and is
stored in 6 bits.

**SINR and inverse bias.** Per layer::

    om         = 2^24 - beta
    (mo, bo)   = norm16(om),   ro = recip(mo)
    sinr       = usat(shr(beta * ro, 7 + bo), 24)       (UQ16.8)
    (mb, bb)   = norm16(beta), ib = usat(recip(mb), 16) (beta >= 1)
    ib = 0, bb = 1                                      (beta = 0)

sinr is beta/(1 - beta). ``1/beta ~ ib * 2^(9-bb)``, stored as the 16-bit
mantissa ib and the exponent bb (1 to 24). The pivot seed y of the LDL and ib
keep 16 bits, so a reciprocal of 2^16 becomes 2^16 - 1 there.

**DFT-s-OFDM.** The single layer's bias is averaged over the segment's N PRBs
and the mean replaces every PRB's beta in the two formulas above::

    (mN, bN) = norm16(N),  yN = recip(mN)
    beta_seg = min(rnd((sum over n of beta_n) * yN, 15 + bN), 2^24 - 1)

ckd_wgt sends the mean with the segment header after the segment's last PRB,
and ckd_eq uses its ib, bb and sinr for every RE of the segment.

**Report sums.** Per layer, ckd_wgt adds the sinr of every PRB and segment
(sum exact in 40 bits), using the segment value for every PRB of a DFT-s-OFDM
segment.

Equalizer
---------

For a data RE at subcarrier k of data symbol l_d in segment s (position time
t_s), ckd_eq reads the weights of PRB k div 12 and computes per layer::

    acc_l = sum over antennas a of cmul(W_la, y_a(k), 33, 0)      (exact, 35 bits)
    u_l   = sat(shr(acc_l, E_l - 20), 24)                        (beta·x, Q3.20)
    o_l   = sat(shr(u_l * ib_l, bb_l - 1), 16)                   (x, Q3.12)

The products of antennas that are not in use are zero. The layer's timing ramp
and its CFO over the distance to the position are then removed in one
rotation::

    psi_l = (pr_l(k) - w_nl * (2*l_d - t_s)) mod 2^16
    x_l   = cmul(o_l, rot(psi_l), 16, 15)

``pr_l(k)`` is the phase defined for ckd_ls with the job's slope, and w_nl is
the CFO of the PRB. The output is 16-bit I and Q per layer in Q3.12, so a
unit-power constellation has an RMS of 2^12. Each RE carries the sinr of its
PRB (UQ16.8, 24 bits) per layer.

In a CP-OFDM job with PT-RS, a layer i whose ``ptrs_take`` names port p
subtracts that port's CPE at the data symbol, ``cpe_p(l_d)``, as a third
term::

    psi_l = (pr_l(k) - w_nl * (2*l_d - t_s) - cpe_p(l_d)) mod 2^16

A layer without a port, and every layer of a job without PT-RS, keeps the
rotation above unchanged.

For DFT-s-OFDM the same formulas run per subcarrier before the IDFT, with the
segment's ib, bb and sinr. ckd_tdec takes the Q3.12 values and delivers the
unitary IDFT, ``x(n) = (1/sqrt(M_sc)) * sum of X(k)·exp(j2πkn/M_sc)``, in Q3.12
to ckd_llr.

PT-RS phase
-----------

A PT-RS RE of port p in symbol l is equalized as a data RE of l with the
rotation without the CPE term, which gives ``x`` of the port's layer. With the
reference bits (neg_i, neg_q) of the RE, ``a = 1 - 2·neg_i`` and
``b = 1 - 2·neg_q``, the symbol's correlation is::

    c_r = sum over the port's PT-RS REs of (Re x · a + Im x · b)
    c_i = sum over the port's PT-RS REs of (Im x · a - Re x · b)

Each term is exact in 18 bits and a port has at most 137 REs in a symbol, so
the sums are exact in 26 bits and are kept as signed 32-bit values. The CPE
is the angle of c as for the CFO::

    s        = max(0, bitlen(mag(c)) - 15)
    cpe_p(l) = cordic_vector(c_r >>> s, c_i >>> s).angle      (0 when c = 0)

signed 16 bits, full turn 2^16. The reference points of port p in segment s
are the segment's DMRS symbols with a CPE of 0 and the port's PT-RS symbols
that belong to segment s with their measured CPE. For a data symbol l_d of
segment s, r0 is the latest reference point at or before l_d and r1 the
earliest at or after it. When both exist and differ::

    d           = (cpe_p(r1) - cpe_p(r0)) mod 2^16, read as signed 16 bits
    f           = round(2^15 · (l_d - r0) / (r1 - r0))            (UQ1.15, constant table)
    cpe_p(l_d)  = (cpe_p(r0) + rnd(d · f, 15)) mod 2^16

so the interpolation goes the shorter way round the circle, and a difference
of exactly half a turn goes the negative way. When l_d is itself a reference
point, or only one of r0 and r1 exists, ``cpe_p(l_d)`` is the CPE of that
reference point. The table f holds round half up values for the numerator 1
to 12 and the denominator 2 to 13, and needs no divide on signals.

LLR
---

ckd_llr computes max-log LLRs for the Gray mappings of TS 38.211 section 5.1.
An LLR is ``ln(P(b = 0) / P(b = 1))``, so a positive LLR means that bit 0 is
more likely. The output is a signed byte in Q5.2 (0.25 per LSB), clamped to
-127 to 127. For each RE and layer the Q_m LLRs are written in the order b(0)
to b(Q_m - 1).

**Levels.** For 16QAM, 64QAM and 256QAM (q = Q_m/2 bits per dimension) and for
QPSK (q = 1), the I component carries bits b(0), b(2), ... and the Q component
b(1), b(3), .... With the bits of one dimension named c_0 to c_(q-1) in that
order, the level is::

    T_q = 1,   T_j = 2^(q-j) - (1 - 2 c_j) * T_(j+1)   for j = q-1 down to 1
    level = (1 - 2 c_0) * T_1

which is an odd integer from -(2^q - 1) to 2^q - 1. A constellation point is
``(level_I + j·level_Q) / sqrt(Nm)`` with Nm = 2, 10, 42, 170 for QPSK, 16QAM,
64QAM and 256QAM.

**Scaling.** Per layer and RE the sinr is combined with 1/Nm into a gain g,
which is kept as a 12-bit mantissa mg and an exponent eg, and each component X
of the equalized value (Q3.12) is taken to level units (Q5.10)::

    g  = sinr * Kn                                      (exact, 39 bits)
    eg = bitlen(g) - 12,  mg = usat(shr(g, eg), 12)     for g >= 1
    eg = 0,               mg = 0                        for g = 0
    U  = sat(rnd(X * Kq, 15), 16)

    Kn = 32768, 6554, 1560, 386                (round(2^16/Nm))
    Kq = 11585, 25905, 53090, 106811           (round(2^13·sqrt(Nm)))

The values are listed for QPSK, 16QAM, 64QAM and 256QAM. mg lies in 2048 to
4095 for g >= 1 (a rounding that reaches 4096 is clamped), and eg in -11 to 27,
so the gain ``g * 2^-32 ~ mg * 2^(eg-32)`` keeps a relative error below 2^-12
at every SINR.

**Metric.** For bit c_j of a dimension, s0 and s1 are the levels nearest to U
among those with c_j = 0 and c_j = 1 (a tie can take either, the metric is the
same). Then::

    mt  = (s0 - s1) * (2*U - 1024*(s0 + s1))          (exact, 23 bits)
    LLR = min(max(rnd(mg * mt, 32 - eg), -127), 127)

mt is the difference of the squared distances to the two nearest levels in
units of 2^-10. The product ``mg * mt`` is exact in 35 bits and the shift
32 - eg lies in 5 to 43.

**pi/2-BPSK.** The one bit of symbol i is carried on (1 + j)/sqrt(2) rotated by
i·π/2, where i is the index of the symbol in the layer's codeword. For odd i the
equalized value (XI, XQ) is first replaced by (XQ, -XI). Then with Nm = 2 and
U_I, U_Q from both components, ``mt = 4 * (U_I + U_Q)`` and the LLR follows as
above. The sample count of a DFT-s-OFDM symbol is even, so the parity of i is
the parity of the sample index within its symbol.

Reports
-------

The completion record carries four values per layer, computed by ckd_llr from
the sums that travel with the data. Decibels are formed without a divide from
a leading-one position and a 128-entry table::

    dBq(v), v >= 1:
        b   = bitlen(v)
        m8  = v >> (b - 8) for b > 8, v << (8 - b) otherwise     (128 .. 255)
        dBq = rnd((b - 1) * 197283 + LG[m8 - 128], 8)
    LG[i] = round(2^16 * 10*log10(1 + (i + 0.5)/128)),   i = 0 .. 127
    dBq(0) = -32768

dBq(v) is 10·log10(v) in Q8.8, and 197283 is round(2^16·10·log10(2)).

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Field
     - Value
     - Unit
   * - ``sinr``
     - ``sat(dBq(sum of sinr) - dBq(N·N_seg) - 6165, 16)``
     - dB, Q8.8, mean of the linear SINR over PRBs and segments
   * - ``rsrp``
     - ``sat(dBq(RSRP sum) - dBq(N·P·N_ant) - 22348, 16)``
     - dB, Q8.8, relative to a complex RE of magnitude 2^15
   * - ``timing``
     - ``sat(rnd(-slope_l, 8), 16)``
     - T_c = 1/(480,000 · 4096) s of TS 38.211 section 4.1
   * - ``cfo``
     - ``sat(rnd(w_l * 28000, 15), 16)``
     - Hz

Here N is the PRB count, N_seg the number of segments, P the number of
positions and N_ant the antenna count. 6165 removes the 2^8 scale of sinr.
22348 adds 3.01 dB for the 1/sqrt(2) of the estimates and subtracts 90.31 dB
for full scale. The timing and CFO units assume the 30 kHz subcarrier spacing
of this release, so one slope LSB is 1/256 T_c and one CFO LSB is 28000/2^15
Hz per half-symbol of 0.5 ms/28. The mean CFO phase of layer l is::

    (mN, bN) = norm16(N),  yN = recip(mN)
    w_l = sat(rnd((sum over n of w_nl) * yN, 15 + bN), 16)

A positive timing value is a late arrival. The report fields of unused layers
are zero.

Special cases
-------------

**All-zero grid.** Every LS value, slope, estimate and residual is zero, so R
equals the diagonal loading and A = 64·diag_load·I. H is zero, so Z, X and beta
are zero. beta = 0 gives ib = 0, so every equalized value and LLR is zero, and
sinr is zero. The slope and CFO are zero because their correlations are zero.
RSRP and SINR report -128 dB.

**Rank deficiency and zero loading.** A pivot at or below zero is treated as a
zero pivot, its reciprocal is zero and its column of L is zero, so the solve
stays finite. With diag_load = 0 and an all-zero grid, A = 0, t = -15 and every
pivot is zero. X saturates at 40 bits when the smallest eigenvalue of An falls
below about 2^2, and R, in units of 64 grid LSB², is coarse when the noise is
small. The accuracy limits of use case 2 (SINR report within 0.5 dB of the
float model, and 99.5 % of LLR signs in agreement with it where its raw BER is
below 1 %) were met with the data of each layer received at an RMS of 2,048
LSB per antenna and with diag_load 4. Firmware should load the diagonal with at
least 4 units and with at least the expected noise power per antenna in units
of R.

**Saturated input.** Every stage saturates as stated. The sums that are stated
exact cannot overflow for any 16-bit grid.

Transform decoder
-----------------

ckd_tdec computes the unitary IDFT of each DFT-s-OFDM data symbol of M = 12·N
samples, N = 2^a·3^b·5^c, as a decimation-in-frequency sequence of radix-2, 3,
4 and 5 stages with twiddles from a table. Internal samples are 18-bit I and Q
(``sat(·, 18)`` below), and the input X(k) in Q3.12 enters as ``d(k) = 2·X(k)``.

**Stage plan.** M always holds the factors 4 and 3, which take the first and
the last stage. The stages run in this order: one radix-4 stage, floor(a/2)
radix-4 stages, one radix-2 stage when a is odd, b radix-3 stages, c radix-5
stages and one radix-3 stage. P is the number of stages.
Stage s has the radix R_s, the stride ``S_s`` (the product of the radices of the
stages before it, S_1 = 1) and the length ``L_s = M / (S_s·R_s)``.

**Stage.** Stage s works in place on the array d of M values. For every block
base B that is a multiple of R_s·L_s and every j from 0 to L_s - 1, the inputs
``x_r = d(B + r·L_s + j)``, r = 0 to R_s - 1, give the outputs y_m of the
butterfly below, and each is rotated back into ``d(B + m·L_s + j)``::

    u       = round(2^32 / M)
    v_s     = (S_s · u) mod 2^32
    theta   = (m · j · v_s) mod 2^32
    d(B + m·L_s + j) = sat(rnd(y_m · w(theta), 16), 18)

The complex product is exact before rounding. The twiddle w(theta) is
``cos + j·sin`` of the phase theta (full turn 2^32), read from a quarter-wave
table::

    i      = ((theta + 2^19) >> 20) mod 4096,   q = i >> 10,   k = i mod 1024
    T[k]   = round(2^16 · sin(pi·k / 2048)),   k = 0 .. 1024
    sin(i) = T[k], T[1024 - k], -T[k], -T[1024 - k]   for q = 0, 1, 2, 3
    cos(i) = sin((i + 1024) mod 4096)

The table and u are generated into ckd_tdec_twiddle_pkg, which holds T folded
at the octant as the pairs T[k] and T[1024 - k] for k = 0 to 512. For m = 0 or
j = 0 the twiddle is 2^16 and the rotation returns y_m unchanged.

**Butterflies.** The sums are exact, and every output is ``sat(rnd(·, 1), 18)``
or ``sat(rnd(·, 17), 18)`` as shown, applied to the real and imaginary parts.
For a complex Z, ``j·Z`` is ``(-Im Z, Re Z)``. The constants are Q1.16::

    radix 2:  y0 = rnd(x0 + x1, 1),  y1 = rnd(x0 - x1, 1)

    radix 4:  a = x0 + x2,  b = x0 - x2,  c = x1 + x3,  e = x1 - x3
              y0 = rnd(a + c, 1),    y1 = rnd(b + j·e, 1)
              y2 = rnd(a - c, 1),    y3 = rnd(b - j·e, 1)

    radix 3:  s = x1 + x2,  e = x1 - x2
              t  = 2^16·x0 - 2^15·s,   z = K3·e
              y0 = rnd(x0 + s, 1),  y1 = rnd(t + j·z, 17),  y2 = rnd(t - j·z, 17)

    radix 5:  a1 = x1 + x4,  a2 = x2 + x3,  b1 = x1 - x4,  b2 = x2 - x3
              r1 = 2^16·x0 + C1·a1 + C2·a2,   r2 = 2^16·x0 + C2·a1 + C1·a2
              i1 = S1·b1 + S2·b2,             i2 = S2·b1 - S1·b2
              y0 = rnd(x0 + a1 + a2, 1)
              y1 = rnd(r1 + j·i1, 17),  y4 = rnd(r1 - j·i1, 17)
              y2 = rnd(r2 + j·i2, 17),  y3 = rnd(r2 - j·i2, 17)

    K3 = 56756,  C1 = 20252,  C2 = -53020,  S1 = 62328,  S2 = 38521

These are round(2^16·x) of sqrt(3)/2, cos(2pi/5), cos(4pi/5), sin(2pi/5) and
sin(4pi/5). Because the sums are exact, any exact rearrangement gives the same
outputs. ckd_tdec forms C1·a1 + C2·a2 and C2·a1 + C1·a2 from
(C1 + C2)·(a1 + a2), where C1 + C2 = -2^15, and (C1 - C2)·(a1 - a2), and the
sine terms and the twiddle rotation from three products each. Every stage scales by 1/2, so a radix-4 stage keeps the RMS of a
noise-like signal, radix 2 lowers it by 3 dB, radix 3 by 1.2 dB, and radix 5
raises it by 1 dB.

**Output order and scale.** After the last stage, d(t) holds output sample n,
where t and n share the stage digits m_s (0 to R_s - 1)::

    t = sum over s of m_s · L_s,    n = sum over s of m_s · S_s

The unitary scale is applied once::

    G    = round(2^15 · 2^P / sqrt(M))                     (17 bits unsigned)
    x(n) = sat(rnd(d(t) · G, 16), 16)                      (Q3.12)

G is generated with u into the size table of ckd_tdec_twiddle_pkg, indexed by N.

**Accuracy.** For a unit-power QAM symbol the error power of x against the exact
unitary IDFT is below -55 dB for every N, and about -60 dB at worst, set mainly
by the 4,096-point twiddle phase. Inputs near full scale can saturate inside a
stage, as stated above.

Each output sample carries the symbol's sinr of layer 0, and the other layers
are zero.

Stream formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Stream
     - Values
   * - grid
     - y, 16-bit I and Q per antenna
   * - pilot
     - present, neg_i and neg_q per layer, and one 16-bit complex sequence value
       (Q2.14)
   * - LS
     - d, 16-bit complex per layer and antenna, for one pilot index m and its
       allocation-relative PRB
   * - slope
     - slope_l, signed 24 bits, full turn 2^24 per subcarrier
   * - residual
     - y and the pilots as received; after ckd_fint also fr per layer and antenna
   * - channel
     - Hp, 16-bit complex per layer and antenna, one PRB and position
   * - covariance
     - R with loading, 16 signed 32-bit values, units 2^6 grid LSB²
   * - weights
     - W (16-bit complex) and E_l (6 bits), ib (16 bits) and bb (6 bits), sinr
       (UQ16.8, 24 bits), w_nl (16 bits) per layer
   * - equalized
     - x_l, Q3.12 complex, and sinr (UQ16.8) per layer
   * - LLR
     - signed bytes, Q5.2, -127 to 127
