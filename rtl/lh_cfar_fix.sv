// Map cell to its fixed-point form X = P x 2^(4 - 2E), bits below 2^0 dropped
module lh_cfar_fix
  import lh_pkg::*;
#(
    localparam int BIAS_W = 11
) (
    input  logic        [  CELL_W-1:0] i_cell,
    input  logic signed [  BIAS_W-1:0] i_bias,
    output logic        [CFAR_X_W-1:0] o_x
);

  localparam int SIG_W = 24;
  localparam int FRAC_W = 23;
  localparam int EXP_FIELD_W = 8;
  localparam int AMOUNT_W = 6;

  logic [EXP_FIELD_W-1:0] exp_field;
  logic [SIG_W-1:0] significand;
  logic signed [BIAS_W-1:0] right;
  logic [CFAR_X_W-1:0] top;
  logic unused_sign;

  assign unused_sign = i_cell[CELL_W-1];

  // The significand is placed at the top of X and shifted right by
  // i_bias - exponent, where i_bias = 185 + 2E. A negative amount would need
  // more than 63 bits, which a map cell never does, so it is held at zero.
  always_comb begin
    exp_field = i_cell[CELL_W-2-:EXP_FIELD_W];
    significand = {exp_field != '0, i_cell[FRAC_W-1:0]};
    right = i_bias - BIAS_W'((exp_field == '0) ? EXP_FIELD_W'(1) : exp_field);
    top = {significand, (CFAR_X_W - SIG_W)'(0)};
    if (right <= 0) o_x = top;
    else if (right >= BIAS_W'(CFAR_X_W)) o_x = '0;
    else o_x = top >> AMOUNT_W'(right);
  end

endmodule
