// Conversion of an unsigned power to IEEE-754 binary32
//
// A cell stands for value * 2^scale. The pipeline finds the leading one,
// picks the right shift that leaves 24 significant bits (or fewer for a
// subnormal result), shifts with round and sticky bits, and rounds to nearest
// even. Zero gives +0.0 and a result past the largest finite value gives
// +infinity. With SUBNORMAL_EN off a result below 2^-126 gives +0.0, and with
// SATURATE_EN on an overflow gives the largest finite value.
module lh_float #(
    parameter int VALUE_W = 62,
    parameter int EXP2_W = 10,
    parameter int TAG_W = 8,
    parameter bit SUBNORMAL_EN = 1'b1,
    parameter bit SATURATE_EN = 1'b0,
    localparam int FLOAT_W = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic        [VALUE_W-1:0] i_value,
    input  logic signed [ EXP2_W-1:0] i_scale,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic        [FLOAT_W-1:0] o_data,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int MANT_W = 24;
  localparam int POS_W = $clog2(VALUE_W);
  localparam int EXP_FIELD_W = 8;
  localparam int BIAS = 127;
  localparam int SUB_SHIFT = BIAS + MANT_W - 2;
  localparam int AMOUNT_W = 7;
  localparam int E_W = EXP2_W + 2;
  localparam logic [FLOAT_W-1:0] FLOAT_INF = 32'h7F80_0000;
  localparam logic [FLOAT_W-1:0] FLOAT_MAX = 32'h7F7F_FFFF;
  // A right shift past VALUE_W leaves only sticky bits, so any larger shift
  // is cut to VALUE_W + 1
  localparam int SHIFT_MAX = VALUE_W + 1;

  logic [4:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[3:0], i_valid};
  end

  // Stage 1: input
  logic [VALUE_W-1:0] value1_r;
  logic signed [EXP2_W-1:0] scale1_r;
  logic [TAG_W-1:0] tag1_r;

  always_ff @(posedge i_clk) begin
    value1_r <= i_value;
    scale1_r <= i_scale;
    tag1_r   <= i_tag;
  end

  // Stage 2: leading one
  logic [POS_W-1:0] lead;
  logic [POS_W-1:0] lead2_r;
  logic zero2_r;
  logic [VALUE_W-1:0] value2_r;
  logic signed [EXP2_W-1:0] scale2_r;
  logic [TAG_W-1:0] tag2_r;

  always_comb begin
    lead = '0;
    for (int b = 0; b < VALUE_W; b++) begin
      if (value1_r[b]) lead = POS_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    lead2_r  <= lead;
    zero2_r  <= (value1_r == '0);
    value2_r <= value1_r;
    scale2_r <= scale1_r;
    tag2_r   <= tag1_r;
  end

  // Stage 3: exponent and shift
  logic signed [E_W-1:0] biased;
  logic signed [E_W-1:0] normal_shift;
  logic signed [E_W-1:0] sub_shift;
  logic signed [E_W-1:0] shift;
  logic subnormal;
  logic signed [E_W-1:0] biased3_r;
  logic subnormal3_r;
  logic right3_r;
  logic [AMOUNT_W-1:0] amount3_r;
  logic zero3_r;
  logic [VALUE_W-1:0] value3_r;
  logic [TAG_W-1:0] tag3_r;

  always_comb begin
    biased = E_W'(lead2_r) + E_W'(scale2_r) + E_W'(BIAS);
    normal_shift = E_W'(lead2_r) - E_W'(MANT_W - 1);
    sub_shift = -E_W'(SUB_SHIFT) - E_W'(scale2_r);
    subnormal = (biased <= 0);
    shift = (subnormal && SUBNORMAL_EN) ? sub_shift : normal_shift;
  end

  always_ff @(posedge i_clk) begin
    biased3_r <= biased;
    subnormal3_r <= subnormal;
    right3_r <= (shift > 0);
    if (shift > E_W'(SHIFT_MAX)) amount3_r <= AMOUNT_W'(SHIFT_MAX);
    else if (shift > 0) amount3_r <= AMOUNT_W'(shift);
    else amount3_r <= AMOUNT_W'(-shift);
    zero3_r  <= zero2_r;
    value3_r <= value2_r;
    tag3_r   <= tag2_r;
  end

  // Stage 4: align with round and sticky bits
  logic [MANT_W-1:0] wide;
  logic [MANT_W-1:0] shifted;
  logic [VALUE_W-1:0] dropped_mask;
  logic round_bit;
  logic sticky_bit;
  logic [MANT_W-1:0] mant4_r;
  logic round4_r;
  logic sticky4_r;
  logic signed [E_W-1:0] biased4_r;
  logic subnormal4_r;
  logic zero4_r;
  logic [TAG_W-1:0] tag4_r;

  always_comb begin
    wide = MANT_W'(value3_r << amount3_r);
    shifted = MANT_W'(value3_r >> amount3_r);
    dropped_mask = ~({VALUE_W{1'b1}} << amount3_r);
    round_bit = 1'b0;
    sticky_bit = 1'b0;
    if (right3_r) begin
      round_bit  = |(value3_r & (VALUE_W'(1) << (amount3_r - 1'b1)));
      sticky_bit = |(value3_r & (dropped_mask >> 1));
    end
  end

  always_ff @(posedge i_clk) begin
    mant4_r <= right3_r ? shifted : wide;
    round4_r <= round_bit;
    sticky4_r <= sticky_bit;
    biased4_r <= biased3_r;
    subnormal4_r <= subnormal3_r;
    zero4_r <= zero3_r;
    tag4_r <= tag3_r;
  end

  // Stage 5: round and pack
  logic [MANT_W:0] rounded;
  logic signed [E_W-1:0] exp_field;
  logic [FLOAT_W-1:0] packed_cell;

  always_comb begin
    rounded = {1'b0, mant4_r} +
        (MANT_W + 1)'(lh_round_pkg::round_up_even(mant4_r[0], round4_r, sticky4_r));
    if (subnormal4_r) exp_field = rounded[MANT_W-1] ? E_W'(1) : E_W'(0);
    else if (rounded[MANT_W]) exp_field = biased4_r + 1'b1;
    else exp_field = biased4_r;

    if (zero4_r || (subnormal4_r && !SUBNORMAL_EN)) packed_cell = '0;
    else if (!subnormal4_r && exp_field >= E_W'(255))
      packed_cell = SATURATE_EN ? FLOAT_MAX : FLOAT_INF;
    else if (rounded[MANT_W]) packed_cell = {1'b0, exp_field[EXP_FIELD_W-1:0], rounded[MANT_W-1:1]};
    else packed_cell = {1'b0, exp_field[EXP_FIELD_W-1:0], rounded[MANT_W-2:0]};
  end

  always_ff @(posedge i_clk) begin
    o_data <= packed_cell;
    o_tag  <= tag4_r;
  end

  assign o_valid = valid_r[4];

  if (SHIFT_MAX >= 2 ** AMOUNT_W) begin : g_width_check
    $error("lh_float: VALUE_W must be below %0d", 2 ** AMOUNT_W - 1);
  end

endmodule
