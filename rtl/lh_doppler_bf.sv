// Single-delay feedback butterfly of the Doppler FFT
//
// In the first half of each 2D-sample block the input goes into the delay line
// and the stored differences of the previous block leave. In the second half
// the stage sends a + b on and keeps a - b. A first stage of a radix-2^2 pair
// rotates the second half of the differences by -j, and an inactive stage
// passes its input straight through, which is how shorter frames skip the
// leading stages.
module lh_doppler_bf #(
    parameter  int DELAY   = 16,
    parameter  int IN_W    = 19,
    parameter  bit ROTATE  = 1'b0,
    parameter  int COUNT_W = 20,
    localparam int OUT_W   = IN_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_adv,
    input  logic                      i_active,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [COUNT_W-1:0] i_count,
    input  logic                      i_gen,
    output logic signed [  OUT_W-1:0] o_re,
    output logic signed [  OUT_W-1:0] o_im,
    output logic        [COUNT_W-1:0] o_count,
    output logic                      o_gen
);

  localparam int SLOT_W = (DELAY > 1) ? $clog2(DELAY) : 1;
  localparam int HALF_BIT = $clog2(DELAY);

  logic [SLOT_W-1:0] slot;
  logic second_half;
  logic rotate;
  logic signed [OUT_W-1:0] in_re;
  logic signed [OUT_W-1:0] in_im;
  logic signed [OUT_W-1:0] held_re;
  logic signed [OUT_W-1:0] held_im;
  logic signed [OUT_W-1:0] sum_re;
  logic signed [OUT_W-1:0] sum_im;
  logic signed [OUT_W-1:0] keep_re;
  logic signed [OUT_W-1:0] keep_im;
  logic signed [OUT_W-1:0] out_re_nxt;
  logic signed [OUT_W-1:0] out_im_nxt;

  if (DELAY > 1) begin : g_slot
    assign slot = i_count[SLOT_W-1:0];
  end else begin : g_slot_one
    assign slot = '0;
  end

  assign second_half = i_count[HALF_BIT];
  assign in_re = OUT_W'(i_re);
  assign in_im = OUT_W'(i_im);

  lh_doppler_delay #(
      .DEPTH(DELAY),
      .WIDTH(2 * OUT_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_adv  (i_adv && i_active),
      .i_slot (slot),
      .i_wdata({keep_im, keep_re}),
      .o_rdata({held_im, held_re})
  );

  // Butterfly
  always_comb begin
    if (second_half) begin
      sum_re  = held_re + in_re;
      sum_im  = held_im + in_im;
      keep_re = held_re - in_re;
      keep_im = held_im - in_im;
    end else begin
      sum_re  = held_re;
      sum_im  = held_im;
      keep_re = in_re;
      keep_im = in_im;
    end
  end

  // Trivial -j rotation, only ever on stored differences, so the negation
  // works on the delay output and not on the adder
  if (ROTATE) begin : g_rotate
    assign rotate = !second_half && i_count[HALF_BIT-1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  always_comb begin
    if (!i_active) begin
      out_re_nxt = in_re;
      out_im_nxt = in_im;
    end else if (rotate) begin
      out_re_nxt = held_im;
      out_im_nxt = -held_re;
    end else begin
      out_re_nxt = sum_re;
      out_im_nxt = sum_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      o_re <= out_re_nxt;
      o_im <= out_im_nxt;
      o_count <= i_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_gen <= 1'b0;
    else if (i_adv) o_gen <= i_gen;
  end

endmodule
