// Beamformer of the estimator. The azimuth stage takes a snapshot and forms
// the 64 row beams B1[m][p], one 4-term dot product a clock, into one half of
// a ping-pong buffer. The elevation stage reads the other half and forms the
// 256 grid beams B2[p][q] in grid order, one a clock, stalling its whole
// pipeline while the peak unit holds off.
module lh_aoa_beam
  import lh_aoa_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input  logic         i_snap_valid,
    output logic         o_snap_ready,
    input  lh_aoa_snap_t i_snap,

    output logic             o_beam_valid,
    input  logic             i_beam_ready,
    output lh_aoa_beam_t     o_beam,
    output lh_aoa_beam_tag_t o_beam_tag
);

  localparam int HALVES = 2;
  localparam int AZ_INDEX_W = 6;
  localparam int AZ_PROD_W = SNAP_W + TWIDDLE_W;
  localparam int AZ_SUM_W = AZ_PROD_W + 3;
  localparam int EL_PROD_W = AZ_W + TWIDDLE_W;
  localparam int EL_SUM_W = EL_PROD_W + 3;
  localparam int WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Sum / 2^16, rounded to nearest even
  function automatic wide_t round_twiddle(input wide_t sum);
    wide_t whole;
    logic [TWIDDLE_FRAC_W-1:0] frac;
    logic up;
    whole = sum >>> TWIDDLE_FRAC_W;
    frac = sum[TWIDDLE_FRAC_W-1:0];
    up = frac[TWIDDLE_FRAC_W-1] && ((|frac[TWIDDLE_FRAC_W-2:0]) || whole[0]);
    return whole + wide_t'(up);
  endfunction

  // Snapshot register
  logic snap_full_r, snap_full_nxt;
  logic [NUM_ELEM-1:0][1:0][SNAP_W-1:0] z_r;
  lh_aoa_beam_tag_t snap_tag_r;
  logic snap_accept;

  assign o_snap_ready = !snap_full_r;
  assign snap_accept  = i_snap_valid && o_snap_ready && !i_abort;

  always_ff @(posedge i_clk) begin
    if (snap_accept) begin
      z_r <= i_snap.z;
      snap_tag_r.tag <= i_snap.tag;
      snap_tag_r.elem_error <= i_snap.elem_error;
      snap_tag_r.failed <= i_snap.failed;
      snap_tag_r.exponent <= i_snap.exponent;
    end
  end

  // Buffer halves
  logic [HALVES-1:0] half_full_r, half_full_nxt;
  lh_aoa_beam_tag_t half_tag_r[HALVES];
  logic signed [AZ_W-1:0] b1_re_r[HALVES][GRID_N][ARRAY_DIM];
  logic signed [AZ_W-1:0] b1_im_r[HALVES][GRID_N][ARRAY_DIM];

  // Azimuth issue
  logic az_run_r, az_run_nxt;
  logic az_half_r, az_half_nxt;
  logic [AZ_INDEX_W-1:0] az_index_r, az_index_nxt;
  logic az_start;
  logic az_end;
  logic [GRID_W-1:0] az_p;
  logic [1:0] az_m;

  assign az_start = snap_full_r && !az_run_r && !half_full_r[az_half_r];
  assign az_end = az_run_r && (az_index_r == AZ_INDEX_W'(AZ_OUTPUTS - 1));
  assign az_p = az_index_r[AZ_INDEX_W-1:2];
  assign az_m = az_index_r[1:0];

  always_ff @(posedge i_clk) begin
    if (az_start) half_tag_r[az_half_r] <= snap_tag_r;
  end

  // Elevation issue
  logic el_run_r, el_run_nxt;
  logic el_half_r, el_half_nxt;
  logic [BEAM_IDX_W-1:0] el_index_r, el_index_nxt;
  logic el_start;
  logic el_issue;
  logic el_end;
  logic advance;
  logic [GRID_W-1:0] el_p;
  logic [GRID_W-1:0] el_q;

  logic az4_valid_r;
  logic az4_half_r;
  logic [AZ_INDEX_W-1:0] az4_index_r;

  assign advance = !o_beam_valid || i_beam_ready;
  assign el_start = !el_run_r && half_full_r[el_half_r];
  assign el_issue = el_run_r && advance;
  assign el_end = el_issue && (el_index_r == BEAM_IDX_W'(NUM_BEAMS - 1));
  assign el_p = el_index_r[BEAM_IDX_W-1:GRID_W];
  assign el_q = el_index_r[GRID_W-1:0];

  always_comb begin
    snap_full_nxt = snap_full_r;
    half_full_nxt = half_full_r;
    az_run_nxt = az_run_r;
    az_half_nxt = az_half_r;
    az_index_nxt = az_index_r;
    el_run_nxt = el_run_r;
    el_half_nxt = el_half_r;
    el_index_nxt = el_index_r;

    if (snap_accept) snap_full_nxt = 1'b1;

    if (az_start) begin
      az_run_nxt   = 1'b1;
      az_index_nxt = '0;
    end else if (az_end) begin
      az_run_nxt = 1'b0;
      az_half_nxt = !az_half_r;
      snap_full_nxt = 1'b0;
    end else if (az_run_r) begin
      az_index_nxt = az_index_r + 1'b1;
    end

    if (az4_valid_r && az4_index_r == AZ_INDEX_W'(AZ_OUTPUTS - 1)) begin
      half_full_nxt[az4_half_r] = 1'b1;
    end

    if (el_start) begin
      el_run_nxt   = 1'b1;
      el_index_nxt = '0;
    end else if (el_end) begin
      // Straight on to the other half when it is ready, to keep 256 clocks
      // an entry
      el_run_nxt = half_full_r[!el_half_r];
      el_index_nxt = '0;
      el_half_nxt = !el_half_r;
      half_full_nxt[el_half_r] = 1'b0;
    end else if (el_issue) begin
      el_index_nxt = el_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      snap_full_r <= 1'b0;
      half_full_r <= '0;
      az_run_r <= 1'b0;
      az_half_r <= 1'b0;
      az_index_r <= '0;
      el_run_r <= 1'b0;
      el_half_r <= 1'b0;
      el_index_r <= '0;
    end else begin
      snap_full_r <= snap_full_nxt;
      half_full_r <= half_full_nxt;
      az_run_r <= az_run_nxt;
      az_half_r <= az_half_nxt;
      az_index_r <= az_index_nxt;
      el_run_r <= el_run_nxt;
      el_half_r <= el_half_nxt;
      el_index_r <= el_index_nxt;
    end
  end

  // Twiddle look-ups, one per term
  logic signed [ARRAY_DIM-1:0][TWIDDLE_W-1:0] az_tw_re, az_tw_im;
  logic signed [ARRAY_DIM-1:0][TWIDDLE_W-1:0] el_tw_re, el_tw_im;

  for (genvar term = 0; term < ARRAY_DIM; term++) begin : g_twiddle
    logic [GRID_W-1:0] az_tw_index;
    logic [GRID_W-1:0] el_tw_index;

    // The (-1)^n of the grid start at u = -1 is the +8 in the index
    assign az_tw_index = GRID_W'(term * (32'(az_p) + 8));
    assign el_tw_index = GRID_W'(term * (32'(el_q) + 8));

    lh_aoa_twiddle_rom u_az_rom (
        .i_index(az_tw_index),
        .o_re   (az_tw_re[term]),
        .o_im   (az_tw_im[term])
    );

    lh_aoa_twiddle_rom u_el_rom (
        .i_index(el_tw_index),
        .o_re   (el_tw_re[term]),
        .o_im   (el_tw_im[term])
    );
  end

  // Azimuth stage 1: operands
  logic az1_valid_r;
  logic az1_half_r;
  logic [AZ_INDEX_W-1:0] az1_index_r;
  logic signed [SNAP_W-1:0] az1_z_re_r[ARRAY_DIM];
  logic signed [SNAP_W-1:0] az1_z_im_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] az1_tw_re_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] az1_tw_im_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < ARRAY_DIM; n++) begin
      az1_z_re_r[n]  <= $signed(z_r[ARRAY_DIM*az_m+n][0]);
      az1_z_im_r[n]  <= $signed(z_r[ARRAY_DIM*az_m+n][1]);
      az1_tw_re_r[n] <= az_tw_re[n];
      az1_tw_im_r[n] <= az_tw_im[n];
    end
    az1_half_r  <= az_half_r;
    az1_index_r <= az_index_r;
  end

  // Azimuth stage 2: products
  logic az2_valid_r;
  logic az2_half_r;
  logic [AZ_INDEX_W-1:0] az2_index_r;
  logic signed [AZ_PROD_W-1:0] az2_rr_r[ARRAY_DIM];
  logic signed [AZ_PROD_W-1:0] az2_ii_r[ARRAY_DIM];
  logic signed [AZ_PROD_W-1:0] az2_ri_r[ARRAY_DIM];
  logic signed [AZ_PROD_W-1:0] az2_ir_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < ARRAY_DIM; n++) begin
      az2_rr_r[n] <= az1_z_re_r[n] * az1_tw_re_r[n];
      az2_ii_r[n] <= az1_z_im_r[n] * az1_tw_im_r[n];
      az2_ri_r[n] <= az1_z_re_r[n] * az1_tw_im_r[n];
      az2_ir_r[n] <= az1_z_im_r[n] * az1_tw_re_r[n];
    end
    az2_half_r  <= az1_half_r;
    az2_index_r <= az1_index_r;
  end

  // Azimuth stage 3: sums
  logic az3_valid_r;
  logic az3_half_r;
  logic [AZ_INDEX_W-1:0] az3_index_r;
  logic signed [AZ_SUM_W-1:0] az3_re_r, az3_im_r;

  always_ff @(posedge i_clk) begin
    logic signed [AZ_SUM_W-1:0] sum_re;
    logic signed [AZ_SUM_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int n = 0; n < ARRAY_DIM; n++) begin
      sum_re = sum_re + AZ_SUM_W'(az2_rr_r[n]) - AZ_SUM_W'(az2_ii_r[n]);
      sum_im = sum_im + AZ_SUM_W'(az2_ri_r[n]) + AZ_SUM_W'(az2_ir_r[n]);
    end
    az3_re_r <= sum_re;
    az3_im_r <= sum_im;
    az3_half_r <= az2_half_r;
    az3_index_r <= az2_index_r;
  end

  // Azimuth stage 4: round into the buffer
  logic [GRID_W-1:0] az3_p;
  logic [1:0] az3_m;
  logic signed [AZ_W-1:0] az3_round_re, az3_round_im;

  assign az3_p = az3_index_r[AZ_INDEX_W-1:2];
  assign az3_m = az3_index_r[1:0];
  assign az3_round_re = AZ_W'(round_twiddle(WIDE_W'(az3_re_r)));
  assign az3_round_im = AZ_W'(round_twiddle(WIDE_W'(az3_im_r)));

  always_ff @(posedge i_clk) begin
    if (az3_valid_r) begin
      b1_re_r[az3_half_r][az3_p][az3_m] <= az3_round_re;
      b1_im_r[az3_half_r][az3_p][az3_m] <= az3_round_im;
    end
    az4_half_r  <= az3_half_r;
    az4_index_r <= az3_index_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      az1_valid_r <= 1'b0;
      az2_valid_r <= 1'b0;
      az3_valid_r <= 1'b0;
      az4_valid_r <= 1'b0;
    end else begin
      az1_valid_r <= az_run_r;
      az2_valid_r <= az1_valid_r;
      az3_valid_r <= az2_valid_r;
      az4_valid_r <= az3_valid_r;
    end
  end

  // Elevation stage 1: operands
  logic el1_valid_r;
  lh_aoa_beam_tag_t el1_tag_r;
  logic [BEAM_IDX_W-1:0] el1_index_r;
  logic signed [AZ_W-1:0] el1_b_re_r[ARRAY_DIM];
  logic signed [AZ_W-1:0] el1_b_im_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] el1_tw_re_r[ARRAY_DIM];
  logic signed [TWIDDLE_W-1:0] el1_tw_im_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    if (el_issue) begin
      for (int m = 0; m < ARRAY_DIM; m++) begin
        el1_b_re_r[m]  <= b1_re_r[el_half_r][el_p][m];
        el1_b_im_r[m]  <= b1_im_r[el_half_r][el_p][m];
        el1_tw_re_r[m] <= el_tw_re[m];
        el1_tw_im_r[m] <= el_tw_im[m];
      end
      el1_tag_r   <= half_tag_r[el_half_r];
      el1_index_r <= el_index_r;
    end
  end

  // Elevation stage 2: products
  logic el2_valid_r;
  lh_aoa_beam_tag_t el2_tag_r;
  logic [BEAM_IDX_W-1:0] el2_index_r;
  logic signed [EL_PROD_W-1:0] el2_rr_r[ARRAY_DIM];
  logic signed [EL_PROD_W-1:0] el2_ii_r[ARRAY_DIM];
  logic signed [EL_PROD_W-1:0] el2_ri_r[ARRAY_DIM];
  logic signed [EL_PROD_W-1:0] el2_ir_r[ARRAY_DIM];

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int m = 0; m < ARRAY_DIM; m++) begin
        el2_rr_r[m] <= el1_b_re_r[m] * el1_tw_re_r[m];
        el2_ii_r[m] <= el1_b_im_r[m] * el1_tw_im_r[m];
        el2_ri_r[m] <= el1_b_re_r[m] * el1_tw_im_r[m];
        el2_ir_r[m] <= el1_b_im_r[m] * el1_tw_re_r[m];
      end
      el2_tag_r   <= el1_tag_r;
      el2_index_r <= el1_index_r;
    end
  end

  // Elevation stage 3: sums
  logic el3_valid_r;
  lh_aoa_beam_tag_t el3_tag_r;
  logic [BEAM_IDX_W-1:0] el3_index_r;
  logic signed [EL_SUM_W-1:0] el3_re_r, el3_im_r;

  always_ff @(posedge i_clk) begin
    logic signed [EL_SUM_W-1:0] sum_re;
    logic signed [EL_SUM_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int m = 0; m < ARRAY_DIM; m++) begin
      sum_re = sum_re + EL_SUM_W'(el2_rr_r[m]) - EL_SUM_W'(el2_ii_r[m]);
      sum_im = sum_im + EL_SUM_W'(el2_ri_r[m]) + EL_SUM_W'(el2_ir_r[m]);
    end
    if (advance) begin
      el3_re_r <= sum_re;
      el3_im_r <= sum_im;
      el3_tag_r <= el2_tag_r;
      el3_index_r <= el2_index_r;
    end
  end

  // Elevation stage 4: round into the output register
  logic beam_valid_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      o_beam.re <= EL_W'(round_twiddle(WIDE_W'(el3_re_r)));
      o_beam.im <= EL_W'(round_twiddle(WIDE_W'(el3_im_r)));
      o_beam.index <= el3_index_r;
      o_beam.last <= el3_index_r == BEAM_IDX_W'(NUM_BEAMS - 1);
      o_beam_tag <= el3_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      el1_valid_r  <= 1'b0;
      el2_valid_r  <= 1'b0;
      el3_valid_r  <= 1'b0;
      beam_valid_r <= 1'b0;
    end else if (advance) begin
      el1_valid_r  <= el_issue;
      el2_valid_r  <= el1_valid_r;
      el3_valid_r  <= el2_valid_r;
      beam_valid_r <= el3_valid_r;
    end
  end

  assign o_beam_valid = beam_valid_r;

`ifndef SYNTHESIS
  // The azimuth stage never writes a half that the elevation stage reads
  a_az_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      az3_valid_r |-> !half_full_r[az3_half_r]);
  a_beam_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_beam_valid && !i_beam_ready |=> o_beam_valid && $stable(
      o_beam
  ) && $stable(
      o_beam_tag
  ));
  a_beam_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_beam_valid && i_beam_ready && !o_beam.last |=>
      !o_beam_valid || o_beam.index == $past(
      o_beam.index
  ) + 1'b1);
`endif

endmodule
