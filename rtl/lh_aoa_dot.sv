// One output of a beamformer stage: four complex terms times the twiddles of
// one grid bin, T[(n (bin + 8)) mod 16] for term n, summed exactly and
// divided by 2^16 with rounding to nearest even. TERMS of the four terms come
// in per clock, from i_first to i_last, and the exact sum is accumulated over
// them, so a narrow instance trades clocks for multipliers. Operands, products
// and the sum take a stage each, the rounding sits behind the sum register,
// and the whole pipeline holds while i_advance is low.
module lh_aoa_dot
  import lh_aoa_pkg::*;
#(
    parameter  int IN_W   = SNAP_W,
    parameter  int OUT_W  = AZ_W,
    parameter  int TAG_W  = 1,
    parameter  int TERMS  = ARRAY_DIM,
    localparam int TERM_W = $clog2(ARRAY_DIM)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_advance,

    input logic                             i_valid,
    input logic                             i_first,
    input logic                             i_last,
    input logic [TERM_W-1:0]                i_term,
    input logic [GRID_W-1:0]                i_bin,
    input logic [ TERMS-1:0][1:0][IN_W-1:0] i_x,
    input logic [ TAG_W-1:0]                i_tag,

    output logic                    o_valid,
    output logic        [TAG_W-1:0] o_tag,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam bit FOLDED = TERMS < ARRAY_DIM;
  localparam int PROD_W = IN_W + TWIDDLE_W;
  localparam int SUM_W = PROD_W + $clog2(2 * ARRAY_DIM);

  function automatic logic signed [SUM_W-1:0] round_twiddle(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] whole;
    logic up;
    whole = sum >>> TWIDDLE_FRAC_W;
    up = lh_round_pkg::round_up_even(whole[0], sum[TWIDDLE_FRAC_W-1], |sum[TWIDDLE_FRAC_W-2:0]);
    return whole + SUM_W'(up);
  endfunction

  // Twiddle look-ups
  logic signed [TERMS-1:0][TWIDDLE_W-1:0] twiddle_re, twiddle_im;

  for (genvar slot = 0; slot < TERMS; slot++) begin : g_twiddle
    logic [GRID_W-1:0] twiddle_index;

    // The (-1)^n of the grid start at -1 is the +8 in the index
    assign twiddle_index = GRID_W'((32'(i_term) + slot) * (32'(i_bin) + 8));

    lh_aoa_twiddle_rom u_rom (
        .i_index(twiddle_index),
        .o_re   (twiddle_re[slot]),
        .o_im   (twiddle_im[slot])
    );
  end

  // Stage 1: operands
  logic op_valid_r;
  logic op_first_r;
  logic op_last_r;
  logic [TAG_W-1:0] op_tag_r;
  logic signed [IN_W-1:0] x_re_r[TERMS];
  logic signed [IN_W-1:0] x_im_r[TERMS];
  logic signed [TWIDDLE_W-1:0] twiddle_re_r[TERMS];
  logic signed [TWIDDLE_W-1:0] twiddle_im_r[TERMS];

  always_ff @(posedge i_clk) begin
    if (i_valid && i_advance) begin
      for (int n = 0; n < TERMS; n++) begin
        x_re_r[n] <= $signed(i_x[n][0]);
        x_im_r[n] <= $signed(i_x[n][1]);
        twiddle_re_r[n] <= twiddle_re[n];
        twiddle_im_r[n] <= twiddle_im[n];
      end
      op_first_r <= i_first;
      op_last_r  <= i_last;
      op_tag_r   <= i_tag;
    end
  end

  // Stage 2: products
  logic prod_valid_r;
  logic prod_first_r;
  logic prod_last_r;
  logic [TAG_W-1:0] prod_tag_r;
  logic signed [PROD_W-1:0] rr_r[TERMS];
  logic signed [PROD_W-1:0] ii_r[TERMS];
  logic signed [PROD_W-1:0] ri_r[TERMS];
  logic signed [PROD_W-1:0] ir_r[TERMS];

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      for (int n = 0; n < TERMS; n++) begin
        rr_r[n] <= x_re_r[n] * twiddle_re_r[n];
        ii_r[n] <= x_im_r[n] * twiddle_im_r[n];
        ri_r[n] <= x_re_r[n] * twiddle_im_r[n];
        ir_r[n] <= x_im_r[n] * twiddle_re_r[n];
      end
      prod_first_r <= op_first_r;
      prod_last_r  <= op_last_r;
      prod_tag_r   <= op_tag_r;
    end
  end

  // Stage 3: exact sums
  logic sum_valid_r;
  logic [TAG_W-1:0] sum_tag_r;
  logic signed [SUM_W-1:0] sum_re_r, sum_im_r;

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    sum_re = FOLDED && !prod_first_r ? sum_re_r : '0;
    sum_im = FOLDED && !prod_first_r ? sum_im_r : '0;
    for (int n = 0; n < TERMS; n++) begin
      sum_re = sum_re + SUM_W'(rr_r[n]) - SUM_W'(ii_r[n]);
      sum_im = sum_im + SUM_W'(ri_r[n]) + SUM_W'(ir_r[n]);
    end
    if (prod_valid_r && i_advance) begin
      sum_re_r <= sum_re;
      sum_im_r <= sum_im;
      if (prod_last_r) sum_tag_r <= prod_tag_r;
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
      sum_valid_r  <= prod_valid_r && prod_last_r;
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
  // Terms summed into the output under way
  logic [TERM_W:0] terms_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) terms_seen_r <= '0;
    else if (prod_valid_r && i_advance)
      terms_seen_r <= prod_last_r ? '0 : terms_seen_r + (TERM_W + 1)'(TERMS);
  end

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
  // Every output sums the four terms once, from a first term to a last
  a_term_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      prod_valid_r |-> prod_first_r == (terms_seen_r == '0));
  a_term_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      prod_valid_r && prod_last_r |-> 32'(terms_seen_r) + TERMS == ARRAY_DIM);
`endif

endmodule
