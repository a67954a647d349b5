// Channel map cell conversion
//
// A Doppler FFT output (I and Q at the frame exponent less two) becomes a
// 32-bit block floating point cell with 12-bit mantissas rounded to nearest,
// ties to even, at the smallest exponent of at least -128 that keeps both
// mantissas in range. We find that exponent by comparing each part with the
// limits of every candidate shift, so the carry of a rounding into 2048 is
// already covered, then shift once and round. Four stages, no stall.
module lh_mapx_cell
  import lh_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input lh_chan_value_t             i_value,
    input logic signed    [EXP_W-1:0] i_frame_exp,
    input logic           [TAG_W-1:0] i_tag,

    output logic              o_valid,
    output logic [CELL_W-1:0] o_cell,
    output logic [ TAG_W-1:0] o_tag
);

  localparam int VW = CHAN_VALUE_W;
  localparam int MW = CHAN_MANT_W;
  localparam int SHIFT_LO = -(MW - 1);
  localparam int SHIFT_HI = VW - MW + 1;
  localparam int NUM_SHIFTS = SHIFT_HI - SHIFT_LO + 1;
  localparam int SEL_W = $clog2(NUM_SHIFTS);
  localparam int WIDE_W = VW + MW - 1;
  localparam int AMOUNT_W = $clog2(WIDE_W);
  localparam int SE_W = 11;
  localparam int E_MIN = -128;
  localparam int E_MAX = 127;

  // Limits of a part for a right shift s (left for s below zero)
  function automatic logic signed [VW+1:0] upper_limit(int s);
    if (s <= 0) return (VW + 2)'((longint'(1) << (MW - 1 + s)) - 1);
    return (VW + 2)'((longint'(1) << (MW - 1 + s)) - (longint'(1) << (s - 1)) - 1);
  endfunction

  function automatic logic signed [VW+1:0] lower_limit(int s);
    if (s <= 0) return (VW + 2)'(-(longint'(1) << (MW - 1 + s)));
    return (VW + 2)'(-(longint'(1) << (MW - 1 + s)) - (longint'(1) << (s - 1)));
  endfunction

  function automatic logic part_fits(logic signed [VW-1:0] part, int s);
    return (VW + 2)'(part) <= upper_limit(s) && (VW + 2)'(part) >= lower_limit(s);
  endfunction

  // Stage 1: which shifts keep each part in range
  logic s1_valid_r;
  logic [NUM_SHIFTS-1:0] s1_fits_r;
  logic s1_zero_r;
  lh_chan_value_t s1_value_r;
  logic signed [SE_W-1:0] s1_exp_base_r;
  logic signed [SE_W-1:0] s1_amount_min_r;
  logic [TAG_W-1:0] s1_tag_r;
  logic signed [SE_W-1:0] f;

  assign f = SE_W'(i_frame_exp) - SE_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < NUM_SHIFTS; k++) begin
        s1_fits_r[k] <= part_fits(i_value.i, k + SHIFT_LO) && part_fits(i_value.q, k + SHIFT_LO);
      end
      s1_zero_r <= (i_value.i == '0) && (i_value.q == '0);
      s1_value_r <= i_value;
      s1_exp_base_r <= f + SE_W'(SHIFT_LO);
      s1_amount_min_r <= SE_W'(E_MIN - SHIFT_LO) - f;
      s1_tag_r <= i_tag;
    end
  end

  // Stage 2: smallest fitting shift, then the clamp at E = -128. A shift
  // is kept as its amount, s - SHIFT_LO, from here on.
  logic [SEL_W-1:0] first_fit;
  logic s2_valid_r;
  logic s2_zero_r;
  logic [AMOUNT_W-1:0] s2_amount_r;
  logic signed [SE_W-1:0] s2_exp_r;
  lh_chan_value_t s2_value_r;
  logic [TAG_W-1:0] s2_tag_r;

  always_comb begin
    first_fit = SEL_W'(NUM_SHIFTS - 1);
    for (int k = NUM_SHIFTS - 1; k >= 0; k--) begin
      if (s1_fits_r[k]) first_fit = SEL_W'(k);
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  // The wide form holds the part times 2^(MW - 1), so every shift is a right
  // shift by s + MW - 1, which a clamp beyond the width turns into a shift
  // to the sign
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      if ($signed(SE_W'(first_fit)) >= s1_amount_min_r) begin
        s2_amount_r <= AMOUNT_W'(first_fit);
        s2_exp_r    <= s1_exp_base_r + SE_W'(first_fit);
      end else begin
        s2_amount_r <= (s1_amount_min_r > SE_W'(WIDE_W - 1)) ? AMOUNT_W'(WIDE_W - 1)
                                                            : AMOUNT_W'(s1_amount_min_r);
        s2_exp_r <= SE_W'(E_MIN);
      end
      s2_zero_r  <= s1_zero_r;
      s2_value_r <= s1_value_r;
      s2_tag_r   <= s1_tag_r;
    end
  end

  // Stage 3: shift, keeping the guard bit and the sticky bits
  function automatic logic [MW+1:0] shift_part(logic signed [VW-1:0] part,
                                               logic [AMOUNT_W-1:0] amount);
    logic signed [WIDE_W:0] wide;
    logic [MW-1:0] floor_value;
    logic [WIDE_W:0] below;
    logic guard;
    logic sticky;
    wide = {part, {(MW - 1) {1'b0}}, 1'b0};
    floor_value = MW'(wide >>> (amount + 1));
    below = wide & ~({(WIDE_W + 1) {1'b1}} << (amount + 1));
    guard = below[amount];
    sticky = |(below & ~({(WIDE_W + 1) {1'b1}} << amount));
    return {floor_value, guard, sticky};
  endfunction

  logic s3_valid_r;
  logic s3_zero_r;
  logic [MW+1:0] s3_i_r;
  logic [MW+1:0] s3_q_r;
  logic signed [SE_W-1:0] s3_exp_r;
  logic [TAG_W-1:0] s3_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_i_r    <= shift_part(s2_value_r.i, s2_amount_r);
      s3_q_r    <= shift_part(s2_value_r.q, s2_amount_r);
      s3_zero_r <= s2_zero_r;
      s3_exp_r  <= s2_exp_r;
      s3_tag_r  <= s2_tag_r;
    end
  end

  // Stage 4: round to nearest, ties to even
  function automatic logic [MW-1:0] round_part(logic [MW+1:0] shifted);
    logic [MW-1:0] whole;
    logic guard;
    logic sticky;
    {whole, guard, sticky} = shifted;
    return whole + MW'(guard && (sticky || whole[0]));
  endfunction

  logic [MW-1:0] cell_i;
  logic [MW-1:0] cell_q;
  logic [EXP_W-1:0] cell_exp;

  assign cell_i   = round_part(s3_i_r);
  assign cell_q   = round_part(s3_q_r);
  assign cell_exp = s3_zero_r ? EXP_W'(E_MIN) : EXP_W'(s3_exp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      o_cell <= {cell_exp, cell_q, cell_i};
      o_tag  <= s3_tag_r;
    end
  end

`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_exp_r <= SE_W'(E_MAX))
  else $error("lh_mapx_cell: cell exponent above 127");

  a_shift_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> s1_fits_r[NUM_SHIFTS-1])
  else $error("lh_mapx_cell: no shift keeps the mantissas in range");
`endif

endmodule
