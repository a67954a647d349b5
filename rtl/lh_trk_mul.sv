// Pipelined signed multiplier of the tracker. Each operand is split at LO_W
// into a signed high part and an unsigned low part, the four partial products
// (each at most 18 x 18 with the default widths) are registered, and their sum
// is registered in the next stage, so the product of i_a and i_b is on
// o_product two clocks after they are applied. A new pair can be applied
// every clock.
module lh_trk_mul #(
    parameter  int A_W  = 35,
    parameter  int B_W  = 35,
    parameter  int LO_W = 17,
    localparam int P_W  = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_product
);

  localparam int A_HIGH_W = A_W - LO_W;
  localparam int B_HIGH_W = B_W - LO_W;
  localparam int LOW_W = LO_W + 1;
  localparam int HH_W = A_HIGH_W + B_HIGH_W;
  localparam int HL_W = A_HIGH_W + LOW_W;
  localparam int LH_W = LOW_W + B_HIGH_W;
  localparam int LL_W = 2 * LO_W;

  // Operand halves, the low halves zero-extended to stay positive
  logic signed [A_HIGH_W-1:0] a_high;
  logic signed [B_HIGH_W-1:0] b_high;
  logic signed [LOW_W-1:0] a_low;
  logic signed [LOW_W-1:0] b_low;

  assign a_high = i_a[A_W-1:LO_W];
  assign b_high = i_b[B_W-1:LO_W];
  assign a_low  = {1'b0, i_a[LO_W-1:0]};
  assign b_low  = {1'b0, i_b[LO_W-1:0]};

  // Partial products
  logic signed [HH_W-1:0] high_high_r;
  logic signed [HL_W-1:0] high_low_r;
  logic signed [LH_W-1:0] low_high_r;
  logic [LL_W-1:0] low_low_r;

  always_ff @(posedge i_clk) begin
    high_high_r <= a_high * b_high;
    high_low_r  <= a_high * b_low;
    low_high_r  <= a_low * b_high;
    low_low_r   <= i_a[LO_W-1:0] * i_b[LO_W-1:0];
  end

  // Sum. The outer products do not overlap, so they are concatenated and the
  // two cross products are added on top.
  always_ff @(posedge i_clk) begin
    o_product <= $signed({high_high_r, low_low_r}) + (P_W'(high_low_r) <<< LO_W) +
        (P_W'(low_high_r) <<< LO_W);
  end

  if (A_W <= LO_W || B_W <= LO_W) begin : g_width_check
    $error("lh_trk_mul: each operand must be wider than LO_W");
  end

endmodule
