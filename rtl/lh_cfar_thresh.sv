// Threshold compare 256 x X > ALPHA x S, exact
//
// The 16 x 67-bit product is built from four 16 x 17-bit partial products,
// which are added in pairs and then together, each add in its own stage. The
// compare follows in a fourth stage.
module lh_cfar_thresh
  import lh_pkg::*;
(
    input  logic                  i_clk,
    input  logic [  CFAR_X_W-1:0] i_x,
    input  logic [CFAR_SUM_W-1:0] i_sum,
    input  logic [   ALPHA_W-1:0] i_alpha,
    output logic                  o_pass
);

  localparam int CHUNK_W = 17;
  localparam int PART_W = ALPHA_W + CHUNK_W;
  localparam int PAIR_W = PART_W + CHUNK_W + 1;
  localparam int PROD_W = ALPHA_W + CFAR_SUM_W + 1;
  localparam int SUM_PAD_W = 4 * CHUNK_W;

  // Partial products
  logic [SUM_PAD_W-1:0] sum_padded;
  logic [3:0][PART_W-1:0] part_r;
  logic [CFAR_X_W-1:0] x1_r;

  assign sum_padded = SUM_PAD_W'(i_sum);

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 4; c++) begin
      part_r[c] <= PART_W'(i_alpha) * PART_W'(sum_padded[c*CHUNK_W+:CHUNK_W]);
    end
    x1_r <= i_x;
  end

  // Pair sums
  logic [1:0][PAIR_W-1:0] pair_r;
  logic [CFAR_X_W-1:0] x2_r;

  always_ff @(posedge i_clk) begin
    pair_r[0] <= PAIR_W'(part_r[0]) + (PAIR_W'(part_r[1]) << CHUNK_W);
    pair_r[1] <= PAIR_W'(part_r[2]) + (PAIR_W'(part_r[3]) << CHUNK_W);
    x2_r <= x1_r;
  end

  // Full product
  logic [  PROD_W-1:0] product_r;
  logic [CFAR_X_W-1:0] x3_r;

  always_ff @(posedge i_clk) begin
    product_r <= PROD_W'(pair_r[0]) + (PROD_W'(pair_r[1]) << (2 * CHUNK_W));
    x3_r <= x2_r;
  end

  // Compare
  always_ff @(posedge i_clk) begin
    o_pass <= ({PROD_W'(x3_r), ALPHA_FRAC_W'(0)} > {ALPHA_FRAC_W'(0), product_r});
  end

endmodule
