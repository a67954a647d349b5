// Reference divider. The mapper stream fills a four-slot reference store,
// which the scheduler pairs with received symbols by run frame and symbol.
// Each forward-transform block from the engine is multiplied bin by bin by
// conj(L) R(|L|^2) G W with the taken reference, four bins a clock, and written
// into the frequency buffer of its channel, each bin with its own exponent.
module lh_refdiv
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_ref_tvalid,
    output logic        o_ref_tready,
    input  logic [31:0] i_ref_tdata,
    input  logic        i_ref_tlast,
    input  logic        i_ref_tuser,

    input logic i_enable,
    input logic i_abort,
    input logic i_framer_running,

    input logic                   i_skip_valid,
    input logic [RUN_FRAME_W-1:0] i_skip_frame,

    input logic        i_tok_valid,
    input lh_sym_tag_t i_tok_tag,

    input  logic                   i_need_valid,
    input  logic [RUN_FRAME_W-1:0] i_need_frame,
    input  logic [      SYM_W-1:0] i_need_sym,
    output logic                   o_ref_ready,
    output logic                   o_ref_lost,
    input  logic                   i_ref_take,

    input logic                     i_eng_valid,
    input logic                     i_eng_first,
    input logic                     i_eng_last,
    input logic        [BEAT_W-1:0] i_eng_row,
    input lh_blk_tag_t              i_eng_tag,
    input lh_cplx_t    [ LANES-1:0] i_eng_data,

    input  logic                                  i_fb_rd_en,
    input  logic        [  CH_W-1:0]              i_fb_rd_ch,
    input  logic        [BEAT_W-1:0]              i_fb_rd_beat,
    output lh_cplx_t    [ LANES-1:0]              o_fb_rd_data,
    output logic        [NUM_CH-1:0]              o_fb_full,
    output logic        [NUM_CH-1:0][SHIFT_W-1:0] o_fb_shift,
    output logic signed [NUM_CH-1:0][  EXP_W-1:0] o_fb_exp,
    output logic        [NUM_CH-1:0]              o_fb_blank,
    input  logic                                  i_fb_release,
    input  logic        [  CH_W-1:0]              i_fb_release_ch,

    input lh_ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,

    input  logic               i_tbl_valid,
    input  lh_tbl_req_t        i_tbl_req,
    output logic               o_tbl_ready,
    output logic        [15:0] o_tbl_rdata,

    output logic o_ref_error
);

  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int ROWS = FFT_N / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int LANE_LATENCY = 12;
  localparam int BLOCKS_PER_REF = NUM_CH;

  localparam logic [COEF_W:0] WEIGHT_ONE = 17'h10000;

  // Engine beat after the input register
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_last_r;
  logic [ROW_W-1:0] s1_row_r;
  logic [CTX_W-1:0] s1_ctx_r;
  logic [CH_W-1:0] s1_ch_r;
  logic signed [EXP_W-1:0] s1_exp_r;
  lh_cplx_t [LANES-1:0] s1_y_r;
  logic [LANE_W-1:0] block_count_r;

  // Reference store and pairing. The closing entry of an abort is not a symbol.
  logic tok_passed;
  logic [SLOT_W-1:0] take_slot;
  logic slot_free;
  logic [SLOT_W-1:0] use_slot;
  logic ref_rd_en;
  logic [LANES*16-1:0] ref_rd_data;
  logic [SLOTS-1:0] slot_live;

  assign tok_passed = i_tok_valid && !i_tok_tag.abort;

  lh_refdiv_store u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ref_tvalid    (i_ref_tvalid),
      .o_ref_tready    (o_ref_tready),
      .i_ref_tdata     (i_ref_tdata),
      .i_ref_tlast     (i_ref_tlast),
      .i_ref_tuser     (i_ref_tuser),
      .i_enable        (i_enable),
      .i_abort         (i_abort),
      .i_framer_running(i_framer_running),
      .i_skip_valid    (i_skip_valid),
      .i_skip_frame    (i_skip_frame),
      .i_tok_valid     (tok_passed),
      .i_tok_frame     (i_tok_tag.frame),
      .i_tok_sym       (i_tok_tag.sym),
      .i_need_valid    (i_need_valid),
      .i_need_frame    (i_need_frame),
      .i_need_sym      (i_need_sym),
      .o_ref_ready     (o_ref_ready),
      .o_ref_lost      (o_ref_lost),
      .i_ref_take      (i_ref_take),
      .o_take_slot     (take_slot),
      .i_free          (slot_free),
      .i_free_slot     (use_slot),
      .i_rd_en         (ref_rd_en),
      .i_rd_slot       (use_slot),
      .i_rd_row        (s1_row_r),
      .o_rd_data       (ref_rd_data),
      .o_slot_live     (slot_live),
      .o_ref_error     (o_ref_error)
  );

  // Taken slots in take order
  logic taken_empty;
  logic taken_full;
  logic [SLOT_W:0] taken_count;

  lh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_taken (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ref_take),
      .i_wdata(take_slot),
      .i_pop  (slot_free),
      .o_rdata(use_slot),
      .o_empty(taken_empty),
      .o_full (taken_full),
      .o_count(taken_count)
  );

  // Stage 1: forward-transform beats only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_eng_valid && !i_eng_tag.inverse;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_first_r <= i_eng_first;
    s1_last_r <= i_eng_last;
    s1_row_r <= i_eng_row;
    s1_ctx_r <= i_eng_tag.ctx;
    s1_ch_r <= i_eng_tag.ch;
    s1_exp_r <= i_eng_tag.exp;
    s1_y_r <= i_eng_data;
  end

  // Symbol, frame-last and blank bits of the tag are for later units
  logic unused_tag_bits;
  assign unused_tag_bits = ^{i_eng_tag.sym, i_eng_tag.last, i_eng_tag.blank};

  logic unused_tok_bits;
  assign unused_tok_bits = ^{i_tok_tag.ctx, i_tok_tag.last, i_tok_tag.token};

  // Four blocks per reference, then its slot is freed
  assign ref_rd_en = s1_valid_r && !taken_empty;
  assign slot_free = ref_rd_en && s1_last_r && (block_count_r == LANE_W'(BLOCKS_PER_REF - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_count_r <= '0;
    else if (s1_valid_r && s1_last_r) block_count_r <= block_count_r + 1'b1;
  end

  // Coefficient RAMs, one per lane, both banks in each
  logic coef_bank;
  logic tbl_issue;
  logic tbl_done_r;
  logic [LANE_W-1:0] tbl_lane_r;
  logic [LANES-1:0][COEF_W-1:0] coef_rdata;

  assign coef_bank = i_ctx_cfg[s1_ctx_r].coef_bank;
  assign tbl_issue = i_tbl_valid && !tbl_done_r && !s1_valid_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef
    logic tbl_here;
    logic [ROW_W:0] addr;

    assign tbl_here = tbl_issue && (i_tbl_req.index[LANE_W-1:0] == LANE_W'(lane));
    assign addr = tbl_issue ? {i_tbl_req.bank, i_tbl_req.index[BIN_W-1:LANE_W]}
                            : {coef_bank, s1_row_r};

    lh_ram_sp #(
        .DEPTH(2 * ROWS),
        .WIDTH(COEF_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (s1_valid_r || tbl_here),
        .i_we   (tbl_here && i_tbl_req.write),
        .i_addr (addr),
        .i_wdata(i_tbl_req.wdata),
        .o_rdata(coef_rdata[lane])
    );
  end

  // Table access answers one cycle after it reaches the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tbl_done_r <= 1'b0;
    else tbl_done_r <= tbl_issue;
  end

  always_ff @(posedge i_clk) begin
    if (tbl_issue) tbl_lane_r <= i_tbl_req.index[LANE_W-1:0];
  end

  assign o_tbl_ready = tbl_done_r;
  assign o_tbl_rdata = coef_rdata[tbl_lane_r];

  // Stage 2: RAM data, lane operands
  logic s2_valid_r;
  logic s2_first_r;
  logic s2_last_r;
  logic s2_has_ref_r;
  logic s2_blank_r;
  logic [ROW_W-1:0] s2_row_r;
  logic [CTX_W-1:0] s2_ctx_r;
  logic [CH_W-1:0] s2_ch_r;
  logic signed [EXP_W-1:0] s2_exp_r;
  lh_cplx_t [LANES-1:0] s2_y_r;
  logic s2_coef_en;
  logic [NUM_SCALES-1:0][SCALE_W-1:0] s2_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_has_ref_r <= !taken_empty;
    s2_blank_r <= !slot_live[use_slot];
    s2_row_r <= s1_row_r;
    s2_ctx_r <= s1_ctx_r;
    s2_ch_r <= s1_ch_r;
    s2_exp_r <= s1_exp_r;
    s2_y_r <= s1_y_r;
  end

  assign s2_coef_en = i_ctx_cfg[s2_ctx_r].coef_en;
  assign s2_scale   = i_ctx_cfg[s2_ctx_r].scale;

  // Division lanes
  lh_cplx_t [LANES-1:0] lane_mant;
  logic [LANES-1:0][EXP_W-1:0] lane_exp;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lh_ref_sc_t reference;
    logic [COEF_W:0] weight;

    // A block with no taken reference is written as zeros
    assign reference = s2_has_ref_r ? ref_rd_data[lane*16+:16] : '0;
    assign weight = s2_coef_en ? {1'b0, coef_rdata[lane]} : WEIGHT_ONE;

    lh_refdiv_lane u_lane (
        .i_clk   (i_clk),
        .i_y     (s2_y_r[lane]),
        .i_ref   (reference),
        .i_scale (s2_scale),
        .i_weight(weight),
        .o_mant  (lane_mant[lane]),
        .o_exp   (lane_exp[lane])
    );
  end

  // Control alongside the lanes
  typedef struct packed {
    logic first;
    logic last;
    logic blank;
    logic [ROW_W-1:0] row;
    logic [CH_W-1:0] ch;
    logic signed [EXP_W-1:0] exp;
  } beat_info_t;

  logic [LANE_LATENCY-1:0] lane_valid_r;
  beat_info_t [LANE_LATENCY-1:0] lane_info_r;
  beat_info_t s2_info;

  assign s2_info = '{
          first: s2_first_r,
          last: s2_last_r,
          blank: s2_blank_r || !s2_has_ref_r,
          row: s2_row_r,
          ch: s2_ch_r,
          exp: s2_exp_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lane_valid_r <= '0;
    else lane_valid_r <= {lane_valid_r[LANE_LATENCY-2:0], s2_valid_r};
  end

  always_ff @(posedge i_clk) begin
    lane_info_r <= {lane_info_r[LANE_LATENCY-2:0], s2_info};
  end

  // Frequency buffer
  beat_info_t out_info;

  assign out_info = lane_info_r[LANE_LATENCY-1];

  lh_refdiv_fbuf u_fbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (lane_valid_r[LANE_LATENCY-1]),
      .i_wr_first     (out_info.first),
      .i_wr_last      (out_info.last),
      .i_wr_ch        (out_info.ch),
      .i_wr_row       (out_info.row),
      .i_wr_mant      (lane_mant),
      .i_wr_bin_exp   (lane_exp),
      .i_wr_exp       (out_info.exp),
      .i_wr_blank     (out_info.blank),
      .i_fb_rd_en     (i_fb_rd_en),
      .i_fb_rd_ch     (i_fb_rd_ch),
      .i_fb_rd_beat   (i_fb_rd_beat),
      .o_fb_rd_data   (o_fb_rd_data),
      .o_fb_full      (o_fb_full),
      .o_fb_shift     (o_fb_shift),
      .o_fb_exp       (o_fb_exp),
      .o_fb_blank     (o_fb_blank),
      .i_fb_release   (i_fb_release),
      .i_fb_release_ch(i_fb_release_ch)
  );

`ifndef SYNTHESIS
  // Engine blocks arrive only for taken references, channels in order
  a_block_has_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> !taken_empty);
  a_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s1_first_r |-> s1_ch_r == CH_W'(block_count_r));
  a_taken_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ref_take |-> !taken_full && taken_count < (SLOT_W + 1)'(SLOTS));

  // Table handshake
  a_tbl_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_ready |-> i_tbl_valid);
  a_tbl_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tbl_issue |-> !s1_valid_r);
`endif

endmodule
