// Four-lane twiddle multiplier of the shared engine. SPATIAL rotates lane k by
// exp(-j 2 pi t k / 1024) at input beat t. Otherwise it follows a radix-2^2
// stage pair of span SPAN and rotates beat m = k1 SPAN/2 + k2 SPAN/4 + n of
// every SPAN-beat sub-block by exp(-j 2 pi n (k1 + 2 k2) / SPAN) on every lane.
// It takes four stages: twiddle index, table read, products, sum and round.
module lh_fft_rotator
  import lh_pkg::*;
#(
    parameter int SPAN    = 256,
    parameter bit SPATIAL = 1'b0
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

  localparam int STAGES = 4;
  localparam int PROD_W = 2 * DATA_W;
  localparam int TWIDDLE_FRAC = 16;
  localparam int SUB_W = (SPAN > 4) ? $clog2(SPAN / 4) : 1;
  localparam int STEP = FFT_N / SPAN;

  logic [BEAT_W-1:0] count_r;
  logic [BEAT_W-1:0] pos;
  logic [LANES-1:0][BIN_W-1:0] index;
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] first_r;
  logic [LANES-1:0][BIN_W-1:0] index_r;
  lh_cplx_t [LANES-1:0] data_index_r;
  lh_cplx_t [LANES-1:0] data_table_r;
  lh_cplx_t [LANES-1:0] twiddle;
  lh_cplx_t [LANES-1:0] twiddle_r;
  logic signed [PROD_W-1:0] prod_ii_r[LANES];
  logic signed [PROD_W-1:0] prod_qq_r[LANES];
  logic signed [PROD_W-1:0] prod_iq_r[LANES];
  logic signed [PROD_W-1:0] prod_qi_r[LANES];
  logic [LANES-1:0] wraps;
  lh_cplx_t [LANES-1:0] result;

  // Round a product sum to 18 bits, to nearest with ties to even
  function automatic logic signed [PROD_W-TWIDDLE_FRAC:0] round_product(
      logic signed [PROD_W:0] value);
    logic signed [PROD_W-TWIDDLE_FRAC:0] kept;
    logic [TWIDDLE_FRAC-1:0] rest;
    logic up;
    kept = value[PROD_W:TWIDDLE_FRAC];
    rest = value[TWIDDLE_FRAC-1:0];
    up   = rest[TWIDDLE_FRAC-1] && ((|rest[TWIDDLE_FRAC-2:0]) || kept[0]);
    return kept + (PROD_W - TWIDDLE_FRAC + 1)'(up);
  endfunction

  // Twiddle index
  assign pos = (i_valid && i_first) ? '0 : count_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] factor;
      logic [BIN_W-1:0] n;
      if (SPATIAL) begin
        factor = 2'(lane);
        n = BIN_W'(pos);
      end else begin
        factor = {pos[SUB_W], pos[SUB_W+1]};
        n = BIN_W'(pos[SUB_W-1:0]);
      end
      index[lane] = BIN_W'(STEP) * ((factor[0] ? n : '0) + (factor[1] ? (n << 1) : '0));
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    lh_fft_twiddle u_twiddle (
        .i_index  (index_r[lane]),
        .o_twiddle(twiddle[lane])
    );
  end

  // Sum and round
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [PROD_W-TWIDDLE_FRAC:0] rounded_i;
      logic signed [PROD_W-TWIDDLE_FRAC:0] rounded_q;
      rounded_i = round_product((PROD_W + 1)'(prod_ii_r[lane]) - (PROD_W + 1)'(prod_qq_r[lane]));
      rounded_q = round_product((PROD_W + 1)'(prod_iq_r[lane]) + (PROD_W + 1)'(prod_qi_r[lane]));
      result[lane].i = rounded_i[DATA_W-1:0];
      result[lane].q = rounded_q[DATA_W-1:0];
      wraps[lane] = (rounded_i != (PROD_W - TWIDDLE_FRAC + 1)'(result[lane].i))
          || (rounded_q != (PROD_W - TWIDDLE_FRAC + 1)'(result[lane].q));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= '0;
      first_r <= '0;
    end else begin
      count_r <= pos + 1'b1;
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      first_r <= {first_r[STAGES-2:0], i_valid && i_first};
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= index;
    data_index_r <= i_data;

    twiddle_r <= twiddle;
    data_table_r <= data_index_r;

    for (int lane = 0; lane < LANES; lane++) begin
      prod_ii_r[lane] <= data_table_r[lane].i * twiddle_r[lane].i;
      prod_qq_r[lane] <= data_table_r[lane].q * twiddle_r[lane].q;
      prod_iq_r[lane] <= data_table_r[lane].i * twiddle_r[lane].q;
      prod_qi_r[lane] <= data_table_r[lane].q * twiddle_r[lane].i;
    end

    o_data <= result;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_first = first_r[STAGES-1];

`ifndef SYNTHESIS
  // A rotation never takes a component past 18 bits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-2] |-> (wraps == '0))
  else $error("rotator %0d: product overflow", SPAN);
`endif

endmodule
