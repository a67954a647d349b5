// First two radix-2 stages of the shared engine, across the lanes. Lane l
// holds sample t + 256 l, so a 4-point transform over the lanes leaves bin
// group k on lane k, ready for the rotation by exp(-j 2 pi t k / 1024).
module lh_fft_spatial
  import lh_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_first,
    input  lh_cplx_t [LANES-1:0] i_data,
    output logic                 o_valid,
    output logic                 o_first,
    output lh_cplx_t [LANES-1:0] o_data
);

  logic [1:0] valid_r;
  logic [1:0] first_r;
  lh_cplx_t [LANES-1:0] pair_r;
  lh_cplx_t [LANES-1:0] pair;
  lh_cplx_t [LANES-1:0] group;

  // Halved sum or difference, round to nearest with ties to even
  function automatic logic signed [DATA_W-1:0] half_sum(
      logic signed [DATA_W-1:0] a, logic signed [DATA_W-1:0] b, logic subtract);
    logic signed [DATA_W:0] value;
    logic signed [DATA_W:0] shifted;
    value = subtract ? ((DATA_W + 1)'(a) - (DATA_W + 1)'(b)) : ((DATA_W + 1)'(a) + (DATA_W + 1)'(b));
    shifted = value >>> 1;
    shifted = shifted + (DATA_W + 1)'(value[0] && value[1]);
    return shifted[DATA_W-1:0];
  endfunction

  // Stage one pairs lanes 0 and 2, 1 and 3
  always_comb begin
    pair[0].i = half_sum(i_data[0].i, i_data[2].i, 1'b0);
    pair[0].q = half_sum(i_data[0].q, i_data[2].q, 1'b0);
    pair[1].i = half_sum(i_data[1].i, i_data[3].i, 1'b0);
    pair[1].q = half_sum(i_data[1].q, i_data[3].q, 1'b0);
    pair[2].i = half_sum(i_data[0].i, i_data[2].i, 1'b1);
    pair[2].q = half_sum(i_data[0].q, i_data[2].q, 1'b1);
    pair[3].i = half_sum(i_data[1].i, i_data[3].i, 1'b1);
    pair[3].q = half_sum(i_data[1].q, i_data[3].q, 1'b1);
  end

  // Stage two, with -j applied to the odd difference
  always_comb begin
    group[0].i = half_sum(pair_r[0].i, pair_r[1].i, 1'b0);
    group[0].q = half_sum(pair_r[0].q, pair_r[1].q, 1'b0);
    group[2].i = half_sum(pair_r[0].i, pair_r[1].i, 1'b1);
    group[2].q = half_sum(pair_r[0].q, pair_r[1].q, 1'b1);
    group[1].i = half_sum(pair_r[2].i, pair_r[3].q, 1'b0);
    group[1].q = half_sum(pair_r[2].q, pair_r[3].i, 1'b1);
    group[3].i = half_sum(pair_r[2].i, pair_r[3].q, 1'b1);
    group[3].q = half_sum(pair_r[2].q, pair_r[3].i, 1'b0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
      first_r <= {first_r[0], i_valid && i_first};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair;
    o_data <= group;
  end

  assign o_valid = valid_r[1];
  assign o_first = first_r[1];

endmodule
