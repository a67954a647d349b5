// Doppler FFT, single-path radix-2^2 delay feedback for 128, 256 or 512 points
//
// Nine butterflies with delays 256 down to 1 grow the word by one bit each, so
// the output is the unscaled transform of the input and never overflows. A 512-point
// frame uses a leading radix-2 stage, 256 points start at the pair (128, 64),
// and 128 points run stage 64 as a lone radix-2 stage. Every slot carries its
// input count, which drives the stage controls, and the bins of a block leave
// in bit-reversed order starting M - 1 slots after its first sample.
module lh_doppler_fft
  import lh_pkg::*;
#(
    parameter  int IN_W    = 21,
    parameter  int COUNT_W = 20,
    localparam int OUT_W   = IN_W + 9
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_adv,
    input  lh_flen_e                  i_flen,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [COUNT_W-1:0] i_count,
    input  logic                      i_gen,
    output logic signed [  OUT_W-1:0] o_re,
    output logic signed [  OUT_W-1:0] o_im,
    output logic        [COUNT_W-1:0] o_count,
    output logic                      o_gen
);

  localparam int NUM_BF = 9;

  // Stage inputs, index s feeds the butterfly with delay 2^(8-s)
  logic signed [OUT_W-1:0] bf_re[NUM_BF+1];
  logic signed [OUT_W-1:0] bf_im[NUM_BF+1];
  logic [COUNT_W-1:0] bf_count[NUM_BF+1];
  logic bf_gen[NUM_BF+1];

  logic signed [OUT_W-1:0] mul_re[NUM_BF];
  logic signed [OUT_W-1:0] mul_im[NUM_BF];
  logic [COUNT_W-1:0] mul_count[NUM_BF];
  logic mul_gen[NUM_BF];

  assign bf_re[0] = OUT_W'(i_re);
  assign bf_im[0] = OUT_W'(i_im);
  assign bf_count[0] = i_count;
  assign bf_gen[0] = i_gen;

  for (genvar s = 0; s < NUM_BF; s++) begin : g_stage
    localparam int DELAY = 1 << (NUM_BF - 1 - s);
    localparam int W = IN_W + s;
    localparam bit ROTATE = (s % 2) == 1;
    localparam bit MULTIPLY = (s % 2) == 0 && s < NUM_BF - 1;

    logic active;
    logic signed [W:0] out_re;
    logic signed [W:0] out_im;
    logic [COUNT_W-1:0] out_count;
    logic out_gen;

    if (DELAY == 256) begin : g_active_512
      assign active = (i_flen == FLEN_512);
    end else if (DELAY == 128) begin : g_active_256
      assign active = (i_flen != FLEN_128);
    end else begin : g_active_all
      assign active = 1'b1;
    end

    lh_doppler_bf #(
        .DELAY  (DELAY),
        .IN_W   (W),
        .ROTATE (ROTATE),
        .COUNT_W(COUNT_W)
    ) u_bf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_adv  (i_adv),
        .i_active(active),
        .i_re   (W'(bf_re[s])),
        .i_im   (W'(bf_im[s])),
        .i_count(bf_count[s]),
        .i_gen  (bf_gen[s]),
        .o_re   (out_re),
        .o_im   (out_im),
        .o_count(out_count),
        .o_gen  (out_gen)
    );

    if (MULTIPLY) begin : g_mul
      logic signed [W:0] rot_re;
      logic signed [W:0] rot_im;

      lh_doppler_twmul #(
          .STAGE  (DELAY),
          .W      (W + 1),
          .COUNT_W(COUNT_W)
      ) u_twmul (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_adv  (i_adv),
          .i_flen (i_flen),
          .i_re   (out_re),
          .i_im   (out_im),
          .i_count(out_count),
          .i_gen  (out_gen),
          .o_re   (rot_re),
          .o_im   (rot_im),
          .o_count(mul_count[s]),
          .o_gen  (mul_gen[s])
      );

      assign mul_re[s] = OUT_W'(rot_re);
      assign mul_im[s] = OUT_W'(rot_im);
    end else begin : g_pass
      assign mul_re[s] = OUT_W'(out_re);
      assign mul_im[s] = OUT_W'(out_im);
      assign mul_count[s] = out_count;
      assign mul_gen[s] = out_gen;
    end

    assign bf_re[s+1] = mul_re[s];
    assign bf_im[s+1] = mul_im[s];
    assign bf_count[s+1] = mul_count[s];
    assign bf_gen[s+1] = mul_gen[s];
  end

  assign o_re = bf_re[NUM_BF];
  assign o_im = bf_im[NUM_BF];
  assign o_count = bf_count[NUM_BF];
  assign o_gen = bf_gen[NUM_BF];

endmodule
