// One lane of the reference divider: Y * conj(L) * R * G * W for one bin a
// clock. The real factor G * W * R is kept as a normalised 18-bit mantissa, the
// products with Y and conj(L) are exact, and the result leaves as a bin of its
// own: two 18-bit mantissas scaled so the larger lies in [2**15, 2**16], and an
// exponent in units of the engine output. Every product has its own stage.
module lh_refdiv_lane
  import lh_pkg::*;
(
    input logic i_clk,

    input lh_cplx_t                                 i_y,
    input lh_ref_sc_t                               i_ref,
    input logic       [NUM_SCALES-1:0][SCALE_W-1:0] i_scale,
    input logic       [      COEF_W:0]              i_weight,

    output lh_cplx_t                o_mant,
    output logic signed [EXP_W-1:0] o_exp
);

  localparam int MANT_W = 18;
  localparam int REXP_W = 4;
  localparam int K_W = SCALE_W + COEF_W + 1;
  localparam int LZ_W = 6;
  localparam int KN_W = MANT_W + 1;
  localparam int F_W = KN_W + MANT_W;
  localparam int T_W = DATA_W + KN_W;
  localparam int P_W = T_W + LEVEL_W + 1;
  localparam int LEN_W = 6;
  localparam int NORM_LEN = DATA_W - 2;
  localparam int F_EXP_BIAS = 12;
  localparam logic signed [EXP_W-1:0] ZERO_EXP = -8'sd128;

  // Round to nearest, ties to even, of value / 2**shift (shift >= 1)
  function automatic logic signed [63:0] round_shift(input logic signed [63:0] value,
                                                     input logic [5:0] shift);
    logic signed [63:0] floor_part;
    logic [63:0] rest;
    logic [63:0] half;
    floor_part = value >>> shift;
    rest = 64'(value) & ((64'd1 << shift) - 64'd1);
    half = 64'd1 << (shift - 6'd1);
    if (rest > half || (rest == half && floor_part[0])) return floor_part + 64'sd1;
    return floor_part;
  endfunction

  function automatic logic [LZ_W-1:0] leading_zeros(input logic [K_W-1:0] value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(K_W);
    for (int bit_index = 0; bit_index < K_W; bit_index++) begin
      if (value[bit_index]) count = LZ_W'(K_W - 1 - bit_index);
    end
    return count;
  endfunction

  function automatic logic [LEN_W-1:0] bit_length(input logic [P_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < P_W; bit_index++) begin
      if (value[bit_index]) length = LEN_W'(bit_index + 1);
    end
    return length;
  endfunction

  // Decode and table look-up
  logic [3:0] i_half;
  logic [3:0] q_half;
  logic [MANT_W-1:0] recip_mant;
  logic [REXP_W-1:0] recip_exp;

  // For an odd level, |L| >> 1 is the middle bits, inverted when negative
  assign i_half = i_ref.i[LEVEL_W-1] ? ~i_ref.i[4:1] : i_ref.i[4:1];
  assign q_half = i_ref.q[LEVEL_W-1] ? ~i_ref.q[4:1] : i_ref.q[4:1];

  lh_refdiv_recip_rom u_recip (
      .i_i_half(i_half),
      .i_q_half(q_half),
      .o_mant  (recip_mant),
      .o_exp   (recip_exp)
  );

  // Stage 1: operands
  lh_cplx_t y1_r;
  logic signed [LEVEL_W-1:0] li1_r, lq1_r;
  logic [SCALE_W-1:0] g1_r;
  logic [COEF_W:0] w1_r;
  logic [MANT_W-1:0] mant1_r;
  logic [REXP_W-1:0] rexp1_r;

  always_ff @(posedge i_clk) begin
    y1_r <= i_y;
    li1_r <= i_ref.i;
    lq1_r <= i_ref.q;
    g1_r <= i_scale[i_ref.code];
    w1_r <= i_weight;
    mant1_r <= recip_mant;
    rexp1_r <= recip_exp;
  end

  // Stage 2: K = G * W
  lh_cplx_t y2_r;
  logic signed [LEVEL_W-1:0] li2_r, lq2_r;
  logic [K_W-1:0] k2_r;
  logic [MANT_W-1:0] mant2_r;
  logic [REXP_W-1:0] rexp2_r;

  always_ff @(posedge i_clk) begin
    y2_r <= y1_r;
    li2_r <= li1_r;
    lq2_r <= lq1_r;
    k2_r <= K_W'(g1_r) * K_W'(w1_r);
    mant2_r <= mant1_r;
    rexp2_r <= rexp1_r;
  end

  // Stage 3: leading zeros of K
  lh_cplx_t y3_r;
  logic signed [LEVEL_W-1:0] li3_r, lq3_r;
  logic [K_W-1:0] k3_r;
  logic [LZ_W-1:0] lz3_r;
  logic [MANT_W-1:0] mant3_r;
  logic [REXP_W-1:0] rexp3_r;

  always_ff @(posedge i_clk) begin
    y3_r <= y2_r;
    li3_r <= li2_r;
    lq3_r <= lq2_r;
    k3_r <= k2_r;
    lz3_r <= leading_zeros(k2_r);
    mant3_r <= mant2_r;
    rexp3_r <= rexp2_r;
  end

  // Stage 4: K normalised to 18 bits, value k * 2**-(11 + lz)
  lh_cplx_t y4_r;
  logic signed [LEVEL_W-1:0] li4_r, lq4_r;
  logic [  KN_W-1:0] k4_r;
  logic [  LZ_W-1:0] lz4_r;
  logic [MANT_W-1:0] mant4_r;
  logic [REXP_W-1:0] rexp4_r;

  always_ff @(posedge i_clk) begin
    y4_r <= y3_r;
    li4_r <= li3_r;
    lq4_r <= lq3_r;
    k4_r <= KN_W'(round_shift(64'(k3_r << lz3_r), 6'(K_W - MANT_W)));
    lz4_r <= lz3_r;
    mant4_r <= mant3_r;
    rexp4_r <= rexp3_r;
  end

  // Stage 5: K * R mantissas
  lh_cplx_t y5_r;
  logic signed [LEVEL_W-1:0] li5_r, lq5_r;
  logic [F_W-1:0] f5_r;
  logic signed [EXP_W-1:0] x5_r;

  always_ff @(posedge i_clk) begin
    y5_r  <= y4_r;
    li5_r <= li4_r;
    lq5_r <= lq4_r;
    f5_r  <= F_W'(k4_r) * F_W'(mant4_r);
    x5_r  <= -EXP_W'(F_EXP_BIAS) - EXP_W'(lz4_r) - EXP_W'(rexp4_r);
  end

  // Stage 6: factor F normalised to 18 bits, one bit of shift at most
  lh_cplx_t y6_r;
  logic signed [LEVEL_W-1:0] li6_r, lq6_r;
  logic [KN_W-1:0] f6_r;
  logic signed [EXP_W-1:0] x6_r;

  always_ff @(posedge i_clk) begin
    y6_r  <= y5_r;
    li6_r <= li5_r;
    lq6_r <= lq5_r;
    if (f5_r[F_W-2]) begin
      f6_r <= KN_W'(round_shift(64'(f5_r), 6'(MANT_W)));
      x6_r <= x5_r + EXP_W'(1);
    end else begin
      f6_r <= KN_W'(round_shift(64'(f5_r), 6'(MANT_W - 1)));
      x6_r <= x5_r;
    end
  end

  // Stage 7: Y * F, exact
  logic signed [T_W-1:0] ti7_r, tq7_r;
  logic signed [LEVEL_W-1:0] li7_r, lq7_r;
  logic signed [EXP_W-1:0] x7_r;

  always_ff @(posedge i_clk) begin
    ti7_r <= T_W'(y6_r.i) * $signed({1'b0, f6_r});
    tq7_r <= T_W'(y6_r.q) * $signed({1'b0, f6_r});
    li7_r <= li6_r;
    lq7_r <= lq6_r;
    x7_r  <= x6_r;
  end

  // Stage 8: products with conj(L)
  logic signed [P_W-1:0] ii8_r, qq8_r, qi8_r, iq8_r;
  logic signed [EXP_W-1:0] x8_r;

  always_ff @(posedge i_clk) begin
    ii8_r <= P_W'(ti7_r) * P_W'(li7_r);
    qq8_r <= P_W'(tq7_r) * P_W'(lq7_r);
    qi8_r <= P_W'(tq7_r) * P_W'(li7_r);
    iq8_r <= P_W'(ti7_r) * P_W'(lq7_r);
    x8_r  <= x7_r;
  end

  // Stage 9: sums
  logic signed [P_W-1:0] pi9_r, pq9_r;
  logic signed [EXP_W-1:0] x9_r;

  always_ff @(posedge i_clk) begin
    pi9_r <= ii8_r + qq8_r;
    pq9_r <= qi8_r - iq8_r;
    x9_r  <= x8_r;
  end

  // Stage 10: magnitudes, ORed so their bit length is that of the larger
  logic signed [P_W-1:0] pi10_r, pq10_r;
  logic [P_W-1:0] mag10_r;
  logic signed [EXP_W-1:0] x10_r;

  always_ff @(posedge i_clk) begin
    pi10_r <= pi9_r;
    pq10_r <= pq9_r;
    mag10_r <= (pi9_r[P_W-1] ? P_W'(-pi9_r) : P_W'(pi9_r))
        | (pq9_r[P_W-1] ? P_W'(-pq9_r) : P_W'(pq9_r));
    x10_r <= x9_r;
  end

  // Stage 11: bit length
  logic signed [P_W-1:0] pi11_r, pq11_r;
  logic [LEN_W-1:0] len11_r;
  logic signed [EXP_W-1:0] x11_r;

  always_ff @(posedge i_clk) begin
    pi11_r  <= pi10_r;
    pq11_r  <= pq10_r;
    len11_r <= bit_length(mag10_r);
    x11_r   <= x10_r;
  end

  // Stage 12: mantissas with the larger magnitude in [2**15, 2**16]
  always_ff @(posedge i_clk) begin
    if (len11_r == '0) begin
      o_mant <= '0;
      o_exp  <= ZERO_EXP;
    end else if (len11_r > LEN_W'(NORM_LEN)) begin
      o_mant.i <= DATA_W'(round_shift(64'(pi11_r), 6'(len11_r - LEN_W'(NORM_LEN))));
      o_mant.q <= DATA_W'(round_shift(64'(pq11_r), 6'(len11_r - LEN_W'(NORM_LEN))));
      o_exp <= x11_r + EXP_W'(len11_r - LEN_W'(NORM_LEN));
    end else begin
      o_mant.i <= DATA_W'(pi11_r <<< (LEN_W'(NORM_LEN) - len11_r));
      o_mant.q <= DATA_W'(pq11_r <<< (LEN_W'(NORM_LEN) - len11_r));
      o_exp <= x11_r - EXP_W'(LEN_W'(NORM_LEN) - len11_r);
    end
  end

endmodule
