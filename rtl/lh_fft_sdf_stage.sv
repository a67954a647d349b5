// Four-lane radix-2 single-path delay-feedback stage of the shared engine.
// The first DELAY beats of every 2 x DELAY period fill the feedback line, the
// next DELAY beats meet the stored beats in the butterfly, send the halved sum
// on and store the halved difference, which leaves during the next fill phase.
// TRIVIAL stages rotate the second half of the upper sub-block by -j first.
module lh_fft_sdf_stage
  import lh_pkg::*;
#(
    parameter int DELAY   = 128,
    parameter bit TRIVIAL = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_first,
    input  lh_cplx_t [LANES-1:0] i_data,
    output logic                 o_valid,
    output logic                 o_first,
    output lh_cplx_t [LANES-1:0] o_data
);

  localparam int PHASE_BIT = $clog2(DELAY);

  logic [BEAT_W-1:0] count_r;
  logic [BEAT_W-1:0] pos;
  logic butterfly;
  logic rotate;
  lh_cplx_t [LANES-1:0] line_out;
  lh_cplx_t [LANES-1:0] line_in;
  lh_cplx_t [LANES-1:0] sum;
  logic [LANES-1:0] wraps;
  logic line_out_valid;

  // Halve with round to nearest, ties to even, keeping the carry for the checks
  function automatic logic signed [DATA_W:0] halve(logic signed [DATA_W:0] value);
    logic signed [DATA_W:0] shifted;
    shifted = value >>> 1;
    return shifted + (DATA_W + 1)'(value[0] && value[1]);
  endfunction

  // Position in the block
  assign pos = (i_valid && i_first) ? '0 : count_r;
  assign butterfly = pos[PHASE_BIT];

  if (TRIVIAL) begin : g_trivial
    assign rotate = butterfly && pos[PHASE_BIT+1];
  end else begin : g_plain
    assign rotate = 1'b0;
  end

  // Butterfly, with -j folded into the operand choice
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [DATA_W:0] sum_i;
      logic signed [DATA_W:0] sum_q;
      logic signed [DATA_W:0] diff_i;
      logic signed [DATA_W:0] diff_q;
      if (rotate) begin
        sum_i  = (DATA_W + 1)'(line_out[lane].i) + (DATA_W + 1)'(i_data[lane].q);
        sum_q  = (DATA_W + 1)'(line_out[lane].q) - (DATA_W + 1)'(i_data[lane].i);
        diff_i = (DATA_W + 1)'(line_out[lane].i) - (DATA_W + 1)'(i_data[lane].q);
        diff_q = (DATA_W + 1)'(line_out[lane].q) + (DATA_W + 1)'(i_data[lane].i);
      end else begin
        sum_i  = (DATA_W + 1)'(line_out[lane].i) + (DATA_W + 1)'(i_data[lane].i);
        sum_q  = (DATA_W + 1)'(line_out[lane].q) + (DATA_W + 1)'(i_data[lane].q);
        diff_i = (DATA_W + 1)'(line_out[lane].i) - (DATA_W + 1)'(i_data[lane].i);
        diff_q = (DATA_W + 1)'(line_out[lane].q) - (DATA_W + 1)'(i_data[lane].q);
      end
      sum_i = halve(sum_i);
      sum_q = halve(sum_q);
      diff_i = halve(diff_i);
      diff_q = halve(diff_q);
      sum[lane].i = sum_i[DATA_W-1:0];
      sum[lane].q = sum_q[DATA_W-1:0];
      wraps[lane] = (sum_i[DATA_W] != sum_i[DATA_W-1]) || (sum_q[DATA_W] != sum_q[DATA_W-1])
          || (diff_i[DATA_W] != diff_i[DATA_W-1]) || (diff_q[DATA_W] != diff_q[DATA_W-1]);
      if (butterfly) begin
        line_in[lane].i = diff_i[DATA_W-1:0];
        line_in[lane].q = diff_q[DATA_W-1:0];
      end else begin
        line_in[lane] = i_data[lane];
      end
    end
  end

  // Position and feedback line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= pos + 1'b1;
    end
  end

  lh_fft_delay #(
      .DELAY(DELAY),
      .WIDTH($bits(line_in))
  ) u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (line_in),
      .o_valid(line_out_valid),
      .o_data (line_out)
  );

  // Output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= butterfly ? i_valid : line_out_valid;
      o_first <= butterfly && i_valid && (pos == BEAT_W'(DELAY));
    end
  end

  always_ff @(posedge i_clk) o_data <= butterfly ? sum : line_out;

`ifndef SYNTHESIS
  // A butterfly pairs two beats of the same block
  assert property (@(posedge i_clk) disable iff (!i_rst_n) butterfly |-> (i_valid == line_out_valid))
  else $error("sdf stage %0d: butterfly pairs a valid and an invalid beat", DELAY);

  // Halving keeps every component inside the 18-bit range
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (butterfly && i_valid) |-> (wraps == '0))
  else $error("sdf stage %0d: butterfly overflow", DELAY);
`endif

endmodule
