// Twiddle multiplier after a Doppler FFT stage pair
//
// The twiddle is looked up from the slot count and registered with the data,
// the four partial products are registered next, and the last stage forms the
// sums and rounds them back to the data width, ties to even. Slots that need
// no rotation, and every slot of a stage the frame size leaves out, multiply
// by exactly 1.0.
module lh_doppler_twmul
  import lh_pkg::*;
  import lh_doppler_twiddle_pkg::*;
#(
    parameter int STAGE   = 64,
    parameter int W       = 22,
    parameter int COUNT_W = 20
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_adv,
    input  lh_flen_e                  i_flen,
    input  logic signed [      W-1:0] i_re,
    input  logic signed [      W-1:0] i_im,
    input  logic        [COUNT_W-1:0] i_count,
    input  logic                      i_gen,
    output logic signed [      W-1:0] o_re,
    output logic signed [      W-1:0] o_im,
    output logic        [COUNT_W-1:0] o_count,
    output logic                      o_gen
);

  localparam int FRAC_W = 16;
  localparam int PROD_W = W + TW_W;
  localparam int SUM_W = PROD_W + 1;
  localparam logic [2*TW_W-1:0] TW_ONE = {TW_W'(0), TW_W'(1 << FRAC_W)};

  logic [2*TW_W-1:0] twiddle;

  // Twiddle lookup
  if (STAGE == 256) begin : g_tw_512
    always_comb begin
      if (i_flen == FLEN_512 && !i_count[8]) twiddle = tw_512(i_count[7:0]);
      else twiddle = TW_ONE;
    end
  end else begin : g_tw_pair
    // A radix-2^2 pair spanning 4P slots applies W(4P)^(e p) to the quarter
    // q of its block, with e = 2, 1, 3, 0 for q = 0 to 3. At 128 points the
    // stage pair ending at 64 is a lone radix-2 stage instead.
    localparam int P_W = $clog2(STAGE);
    localparam int K_W = P_W + 2;

    logic [P_W-1:0] p;
    logic [1:0] q;
    logic [K_W-1:0] k;

    assign p = i_count[P_W-1:0];
    assign q = i_count[P_W+1:P_W];

    always_comb begin
      if (STAGE == 64 && i_flen == FLEN_128) begin
        k = q[0] ? '0 : K_W'({p, 1'b0});
      end else begin
        case (q)
          2'd0: k = K_W'({p, 1'b0});
          2'd1: k = K_W'(p);
          2'd2: k = K_W'(p) + {p, 1'b0};
          default: k = '0;
        endcase
      end
    end

    if (STAGE == 64) begin : g_rom_256
      assign twiddle = tw_256(k);
    end else if (STAGE == 16) begin : g_rom_64
      assign twiddle = tw_64(k);
    end else begin : g_rom_16
      assign twiddle = tw_16(k);
    end
  end

  // Stage 1: operands
  logic signed [W-1:0] a_re_r;
  logic signed [W-1:0] a_im_r;
  logic signed [TW_W-1:0] tw_re_r;
  logic signed [TW_W-1:0] tw_im_r;
  logic [COUNT_W-1:0] a_count_r;
  logic a_gen_r;

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      a_re_r <= i_re;
      a_im_r <= i_im;
      tw_re_r <= twiddle[TW_W-1:0];
      tw_im_r <= twiddle[2*TW_W-1:TW_W];
      a_count_r <= i_count;
    end
  end

  // Stage 2: partial products
  logic signed [PROD_W-1:0] rr_r;
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] ri_r;
  logic signed [PROD_W-1:0] ir_r;
  logic [COUNT_W-1:0] b_count_r;
  logic b_gen_r;

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      rr_r <= a_re_r * tw_re_r;
      ii_r <= a_im_r * tw_im_r;
      ri_r <= a_re_r * tw_im_r;
      ir_r <= a_im_r * tw_re_r;
      b_count_r <= a_count_r;
    end
  end

  // Stage 3: sums and rounding
  function automatic logic signed [W-1:0] round_even(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-FRAC_W-1:0] whole;
    logic half;
    logic above;
    whole = value[SUM_W-1:FRAC_W];
    half  = value[FRAC_W-1];
    above = |value[FRAC_W-2:0];
    if (half && (above || whole[0])) whole = whole + 1'b1;
    return W'(whole);
  endfunction

  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  assign sum_re = SUM_W'(rr_r) - SUM_W'(ii_r);
  assign sum_im = SUM_W'(ri_r) + SUM_W'(ir_r);

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      o_re <= round_even(sum_re);
      o_im <= round_even(sum_im);
      o_count <= b_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_gen_r <= 1'b0;
      b_gen_r <= 1'b0;
      o_gen   <= 1'b0;
    end else if (i_adv) begin
      a_gen_r <= i_gen;
      b_gen_r <= a_gen_r;
      o_gen   <= b_gen_r;
    end
  end

endmodule
