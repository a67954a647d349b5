// Shared 1024-point FFT/IFFT pipeline, four samples per clock. Two radix-2
// stages across the lanes and a rotation split the block into four 256-point
// transforms, one per lane, which run as radix-2^2 delay-feedback stages and
// leave in bit-reversed row order. Every stage halves, so the exponent rises by
// ten, and valid bits travel with the data, so cycles without input flush it.
module lh_fft_core
  import lh_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  lh_blk_tag_t              i_tag,
    input  lh_cplx_t    [ LANES-1:0] i_data,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_last,
    output logic        [BEAT_W-1:0] o_row,
    output lh_blk_tag_t              o_tag,
    output lh_cplx_t    [ LANES-1:0] o_data,
    output logic                     o_holding,
    output logic                     o_holding_forward
);

  localparam int RADIX2_STAGES = 10;
  localparam int TAG_DEPTH = 4;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int SDF_PAIRS = 4;

  // Input swap
  logic in_valid_r;
  logic in_first_r;
  lh_cplx_t [LANES-1:0] in_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_first_r <= i_valid && i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_tag.inverse) in_data_r[lane] <= '{q: i_data[lane].i, i: i_data[lane].q};
      else in_data_r[lane] <= i_data[lane];
    end
  end

  // Tags wait in order for their blocks
  lh_blk_tag_t tag_in;
  lh_blk_tag_t tag_head;
  logic tag_empty;
  logic tag_full;
  logic tag_pop;
  logic [TAG_COUNT_W-1:0] tag_count;

  always_comb begin
    tag_in = i_tag;
    tag_in.exp = i_tag.exp + EXP_W'(RADIX2_STAGES);
  end

  lh_fifo #(
      .WIDTH($bits(lh_blk_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid && i_first),
      .i_wdata(tag_in),
      .i_pop  (tag_pop),
      .o_rdata(tag_head),
      .o_empty(tag_empty),
      .o_full (tag_full),
      .o_count(tag_count)
  );

  // Lane stages and the first rotation
  logic spatial_valid;
  logic spatial_first;
  lh_cplx_t [LANES-1:0] spatial_data;
  logic [SDF_PAIRS:0] stage_valid;
  logic [SDF_PAIRS:0] stage_first;
  lh_cplx_t [SDF_PAIRS:0][LANES-1:0] stage_data;

  lh_fft_spatial u_spatial (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_first(in_first_r),
      .i_data (in_data_r),
      .o_valid(spatial_valid),
      .o_first(spatial_first),
      .o_data (spatial_data)
  );

  lh_fft_rotator #(
      .SPAN   (FFT_N),
      .SPATIAL(1'b1)
  ) u_rotate_lanes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(spatial_valid),
      .i_first(spatial_first),
      .i_data (spatial_data),
      .o_valid(stage_valid[0]),
      .o_first(stage_first[0]),
      .o_data (stage_data[0])
  );

  // Radix-2^2 pairs of 256, 64, 16 and 4 points, rotation after all but the last
  for (genvar pair = 0; pair < SDF_PAIRS; pair++) begin : g_pair
    localparam int SPAN = BEATS_PER_BLOCK >> (2 * pair);
    logic mid_valid;
    logic mid_first;
    lh_cplx_t [LANES-1:0] mid_data;
    logic rot_in_valid;
    logic rot_in_first;
    lh_cplx_t [LANES-1:0] rot_in_data;

    lh_fft_sdf_stage #(
        .DELAY  (SPAN / 2),
        .TRIVIAL(1'b0)
    ) u_first (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[pair]),
        .i_first(stage_first[pair]),
        .i_data (stage_data[pair]),
        .o_valid(mid_valid),
        .o_first(mid_first),
        .o_data (mid_data)
    );

    lh_fft_sdf_stage #(
        .DELAY  (SPAN / 4),
        .TRIVIAL(1'b1)
    ) u_second (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mid_valid),
        .i_first(mid_first),
        .i_data (mid_data),
        .o_valid(rot_in_valid),
        .o_first(rot_in_first),
        .o_data (rot_in_data)
    );

    if (SPAN > 4) begin : g_rotate
      lh_fft_rotator #(
          .SPAN   (SPAN),
          .SPATIAL(1'b0)
      ) u_rotate (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(rot_in_valid),
          .i_first(rot_in_first),
          .i_data (rot_in_data),
          .o_valid(stage_valid[pair+1]),
          .o_first(stage_first[pair+1]),
          .o_data (stage_data[pair+1])
      );
    end else begin : g_last
      assign stage_valid[pair+1] = rot_in_valid;
      assign stage_first[pair+1] = rot_in_first;
      assign stage_data[pair+1]  = rot_in_data;
    end
  end

  // Output rows, tag and swap
  logic tail_valid;
  logic tail_first;
  lh_cplx_t [LANES-1:0] tail_data;
  logic [BEAT_W-1:0] out_count_r;
  logic [BEAT_W-1:0] out_pos;

  assign tail_valid = stage_valid[SDF_PAIRS];
  assign tail_first = stage_first[SDF_PAIRS];
  assign tail_data = stage_data[SDF_PAIRS];
  assign out_pos = tail_first ? '0 : out_count_r;
  assign tag_pop = tail_valid && (out_pos == BEAT_W'(BEATS_PER_BLOCK - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      o_valid <= 1'b0;
      o_first <= 1'b0;
      o_last <= 1'b0;
    end else begin
      if (tail_valid) out_count_r <= out_pos + 1'b1;
      o_valid <= tail_valid;
      o_first <= tail_valid && (out_pos == '0);
      o_last  <= tag_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_row <= {<<{out_pos}};
    o_tag <= tag_head;
    for (int lane = 0; lane < LANES; lane++) begin
      if (tag_head.inverse) o_data[lane] <= '{q: tail_data[lane].i, i: tail_data[lane].q};
      else o_data[lane] <= tail_data[lane];
    end
  end

  // Blocks still inside, counted until their last beat is on the output
  assign o_holding = (tag_count != '0);

  // Forward blocks inside, which the frequency buffer is waiting for
  logic [TAG_COUNT_W-1:0] forward_count_r;
  logic forward_in;
  logic forward_out;

  assign forward_in  = i_valid && i_first && !i_tag.inverse;
  assign forward_out = tag_pop && !tag_head.inverse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) forward_count_r <= '0;
    else forward_count_r <= forward_count_r + TAG_COUNT_W'(forward_in) - TAG_COUNT_W'(forward_out);
  end

  assign o_holding_forward = (forward_count_r != '0);

`ifndef SYNTHESIS
  // Blocks enter as 256 contiguous beats with a steady tag
  logic [BEAT_W-1:0] in_count_r;
  lh_blk_tag_t in_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_count_r <= '0;
    else if (i_valid) in_count_r <= i_first ? BEAT_W'(1) : in_count_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_first) in_tag_r <= i_tag;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == (in_count_r == '0)))
  else $error("fft core: first beat out of place");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_count_r != '0) |-> i_valid)
  else $error("fft core: gap inside a block");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && !i_first) |-> (i_tag == in_tag_r))
  else $error("fft core: tag changed inside a block");

  // Every input component is within half scale
  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> ((i_data[lane].i <= 2 ** 16) && (i_data[lane].i >= -(2 ** 16))
        && (i_data[lane].q <= 2 ** 16) && (i_data[lane].q >= -(2 ** 16))))
    else $error("fft core: lane %0d input above half scale", lane);
  end

  // Tags and blocks stay paired
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_count_r <= tag_count)
  else $error("fft core: more forward blocks than tags");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_first) |-> !tag_full)
  else $error("fft core: too many blocks in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid |-> !tag_empty)
  else $error("fft core: output beat without a tag");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_first |-> (out_count_r == '0))
  else $error("fft core: output block starts early");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_count_r != '0) |-> tail_valid)
  else $error("fft core: gap inside an output block");
`endif

endmodule
