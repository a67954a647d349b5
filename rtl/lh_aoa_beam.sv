// Beamformer of the estimator. The azimuth stage takes a snapshot and forms
// the 64 row beams B1[m][p], one lh_aoa_dot output a clock, into one half of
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
  localparam int AZ_TAG_W = 1 + AZ_INDEX_W;
  localparam int EL_TAG_W = BEAM_IDX_W + $bits(lh_aoa_beam_tag_t);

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
  logic [ARRAY_DIM-1:0][1:0][AZ_W-1:0] b1_r[HALVES][GRID_N];

  // Azimuth issue
  logic az_run_r, az_run_nxt;
  logic az_half_r, az_half_nxt;
  logic [AZ_INDEX_W-1:0] az_index_r, az_index_nxt;
  logic az_start;
  logic az_end;
  logic [GRID_W-1:0] az_p;
  logic [1:0] az_m;
  logic az_fill_r;
  logic az_fill_half_r;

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

    if (az_fill_r) half_full_nxt[az_fill_half_r] = 1'b1;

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

  // Azimuth dot products, written into the buffer
  logic az_out_valid;
  logic az_out_half;
  logic [AZ_INDEX_W-1:0] az_out_index;
  logic [GRID_W-1:0] az_out_p;
  logic [1:0] az_out_m;
  logic signed [AZ_W-1:0] az_out_re, az_out_im;

  lh_aoa_dot #(
      .IN_W (SNAP_W),
      .OUT_W(AZ_W),
      .TAG_W(AZ_TAG_W)
  ) u_az_dot (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_abort),
      .i_advance(1'b1),
      .i_valid  (az_run_r),
      .i_bin    (az_p),
      .i_x      (z_r[ARRAY_DIM*az_m+:ARRAY_DIM]),
      .i_tag    ({az_half_r, az_index_r}),
      .o_valid  (az_out_valid),
      .o_tag    ({az_out_half, az_out_index}),
      .o_re     (az_out_re),
      .o_im     (az_out_im)
  );

  assign az_out_p = az_out_index[AZ_INDEX_W-1:2];
  assign az_out_m = az_out_index[1:0];

  always_ff @(posedge i_clk) begin
    if (az_out_valid) b1_r[az_out_half][az_out_p][az_out_m] <= {az_out_im, az_out_re};
    az_fill_half_r <= az_out_half;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) az_fill_r <= 1'b0;
    else az_fill_r <= az_out_valid && az_out_index == AZ_INDEX_W'(AZ_OUTPUTS - 1);
  end

  // Elevation dot products, into the output register
  logic el_out_valid;
  logic [BEAM_IDX_W-1:0] el_out_index;
  lh_aoa_beam_tag_t el_out_tag;
  logic signed [EL_W-1:0] el_out_re, el_out_im;
  logic beam_valid_r;

  lh_aoa_dot #(
      .IN_W (AZ_W),
      .OUT_W(EL_W),
      .TAG_W(EL_TAG_W)
  ) u_el_dot (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_abort),
      .i_advance(advance),
      .i_valid  (el_run_r),
      .i_bin    (el_q),
      .i_x      (b1_r[el_half_r][el_p]),
      .i_tag    ({el_index_r, half_tag_r[el_half_r]}),
      .o_valid  (el_out_valid),
      .o_tag    ({el_out_index, el_out_tag}),
      .o_re     (el_out_re),
      .o_im     (el_out_im)
  );

  always_ff @(posedge i_clk) begin
    if (advance) begin
      o_beam.re <= el_out_re;
      o_beam.im <= el_out_im;
      o_beam.index <= el_out_index;
      o_beam.last <= el_out_index == BEAM_IDX_W'(NUM_BEAMS - 1);
      o_beam_tag <= el_out_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) beam_valid_r <= 1'b0;
    else if (advance) beam_valid_r <= el_out_valid;
  end

  assign o_beam_valid = beam_valid_r;

`ifndef SYNTHESIS
  // The azimuth stage never writes a half that the elevation stage reads
  a_az_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      az_out_valid |-> !half_full_r[az_out_half]);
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
