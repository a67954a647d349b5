// One output of a beamformer stage: four complex terms times the twiddles of
// one grid bin, T[(n (bin + 8)) mod 16] for term n, summed exactly and
// divided by 2^16 with rounding to nearest even. Operands and twiddles are
// registered, then the products and the sum take a stage each, and the
// rounding sits behind the sum register. A tag rides along with each output,
// and the whole pipeline holds while i_advance is low.
module lh_aoa_dot
  import lh_aoa_pkg::*;
#(
    parameter int IN_W  = SNAP_W,
    parameter int OUT_W = AZ_W,
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_advance,

    input logic                                i_valid,
    input logic [   GRID_W-1:0]                i_bin,
    input logic [ARRAY_DIM-1:0][1:0][IN_W-1:0] i_x,
    input logic [    TAG_W-1:0]                i_tag,

    output logic                    o_valid,
    output logic        [TAG_W-1:0] o_tag,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int PROD_W = IN_W + TWIDDLE_W;
  localparam int SUM_W = PROD_W + $clog2(2 * ARRAY_DIM);

  function automatic logic signed [SUM_W-1:0] round_twiddle(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] whole;
    logic [TWIDDLE_FRAC_W-1:0] frac;
    logic up;
    whole = sum >>> TWIDDLE_FRAC_W;
    frac = sum[TWIDDLE_FRAC_W-1:0];
    up = frac[TWIDDLE_FRAC_W-1] && ((|frac[TWIDDLE_FRAC_W-2:0]) || whole[0]);
    return whole + SUM_W'(up);
  endfunction

  // Twiddle look-ups
  logic signed [ARRAY_DIM-1:0][TWIDDLE_W-1:0] twiddle_re, twiddle_im;

  for (genvar term = 0; term < ARRAY_DIM; term++) begin : g_twiddle
    logic [GRID_W-1:0] twiddle_index;

    // The (-1)^n of the grid start at -1 is the +8 in the index
    assign twiddle_index = GRID_W'(term * (32'(i_bin) + 8));

    lh_aoa_twiddle_rom u_rom (
        .i_index(twiddle_index),
        .o_re   (twiddle_re[term]),
        .o_im   (twiddle_im[term])
    );
  end

  // Stage 1: operands
  logic op_valid_r;
  logic [TAG_W-1:0] op_tag_r;
  logic signed [IN_W-1:0] x_re_r[ARRAY_DIM];
  logic signed [IN_W-1:0] x_im_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] twiddle_re_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] twiddle_im_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    if (i_valid && i_advance) begin
      for (int n = 0; n < ARRAY_DIM; n++) begin
        x_re_r[n] <= $signed(i_x[n][0]);
        x_im_r[n] <= $signed(i_x[n][1]);
        twiddle_re_r[n] <= twiddle_re[n];
        twiddle_im_r[n] <= twiddle_im[n];
      end
      op_tag_r <= i_tag;
    end
  end

  // Stage 2: products
  logic prod_valid_r;
  logic [TAG_W-1:0] prod_tag_r;
  logic signed [PROD_W-1:0] rr_r[ARRAY_DIM];
  logic signed [PROD_W-1:0] ii_r[ARRAY_DIM];
  logic signed [PROD_W-1:0] ri_r[ARRAY_DIM];
  logic signed [PROD_W-1:0] ir_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int n = 0; n < ARRAY_DIM; n++) begin
        rr_r[n] <= x_re_r[n] * twiddle_re_r[n];
        ii_r[n] <= x_im_r[n] * twiddle_im_r[n];
        ri_r[n] <= x_re_r[n] * twiddle_im_r[n];
        ir_r[n] <= x_im_r[n] * twiddle_re_r[n];
      end
      prod_tag_r <= op_tag_r;
    end
  end

  // Stage 3: exact sums
  logic sum_valid_r;
  logic [TAG_W-1:0] sum_tag_r;
  logic signed [SUM_W-1:0] sum_re_r, sum_im_r;

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int n = 0; n < ARRAY_DIM; n++) begin
      sum_re = sum_re + SUM_W'(rr_r[n]) - SUM_W'(ii_r[n]);
      sum_im = sum_im + SUM_W'(ri_r[n]) + SUM_W'(ir_r[n]);
    end
    if (i_advance) begin
      sum_re_r  <= sum_re;
      sum_im_r  <= sum_im;
      sum_tag_r <= prod_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      op_valid_r   <= 1'b0;
      prod_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else if (i_advance) begin
      op_valid_r   <= i_valid;
      prod_valid_r <= op_valid_r;
      sum_valid_r  <= prod_valid_r;
    end
  end

  // Rounding
  logic signed [SUM_W-1:0] round_re, round_im;

  assign round_re = round_twiddle(sum_re_r);
  assign round_im = round_twiddle(sum_im_r);

  assign o_valid  = sum_valid_r;
  assign o_tag    = sum_tag_r;
  assign o_re     = OUT_W'(round_re);
  assign o_im     = OUT_W'(round_im);

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_advance |=> $stable(
      o_valid
  ) && $stable(
      o_tag
  ) && $stable(
      o_re
  ) && $stable(
      o_im
  ));
  // The Numerics section bounds every rounded output to OUT_W bits
  a_output_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_valid |-> SUM_W'(o_re) == round_re && SUM_W'(o_im) == round_im);
`endif

endmodule
