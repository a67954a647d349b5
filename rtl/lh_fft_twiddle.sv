// Twiddle exp(-j 2 pi m / 1024) from the first-octant table by symmetry
module lh_fft_twiddle
  import lh_pkg::*;
(
    input  logic     [BIN_W-1:0] i_index,
    output lh_cplx_t             o_twiddle
);

  localparam int OCTANT = FFT_N / 8;
  localparam int OCTANT_W = $clog2(OCTANT);
  localparam int MAG_W = 17;
  // cos(pi / 4) in the table format, for the reflected index 128
  localparam logic [MAG_W-1:0] DIAGONAL = MAG_W'(46341);

  logic [2:0] octant;
  logic [OCTANT_W:0] offset;
  logic [OCTANT_W:0] reflected;
  logic diagonal;
  logic [MAG_W-1:0] table_cos;
  logic [MAG_W-1:0] table_sin;
  logic [MAG_W-1:0] base_cos;
  logic [MAG_W-1:0] base_sin;
  logic [MAG_W-1:0] mag_cos;
  logic [MAG_W-1:0] mag_sin;
  logic swap;
  logic negate_cos;
  logic negate_sin;

  // Odd octants run backwards from the next multiple of pi / 4
  assign octant = i_index[BIN_W-1:BIN_W-3];
  assign offset = {1'b0, i_index[OCTANT_W-1:0]};
  assign reflected = octant[0] ? ((OCTANT_W + 1)'(OCTANT) - offset) : offset;
  assign diagonal = reflected[OCTANT_W];

  lh_fft_twiddle_rom u_table (
      .i_index(reflected[OCTANT_W-1:0]),
      .o_cos  (table_cos),
      .o_sin  (table_sin)
  );

  assign base_cos = diagonal ? DIAGONAL : table_cos;
  assign base_sin = diagonal ? DIAGONAL : table_sin;

  // Quadrant signs and the swap of cos and sin
  assign swap = octant[0] ^ octant[1];
  assign negate_cos = octant[2] ^ octant[1];
  assign negate_sin = octant[2];
  assign mag_cos = swap ? base_sin : base_cos;
  assign mag_sin = swap ? base_cos : base_sin;

  always_comb begin
    o_twiddle.i = negate_cos ? -DATA_W'(mag_cos) : DATA_W'(mag_cos);
    o_twiddle.q = negate_sin ? DATA_W'(mag_sin) : -DATA_W'(mag_sin);
  end

endmodule
