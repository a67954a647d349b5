// Formal harness of the corner-turn staging groups: write side, close FIFO and tile writer
module lh_ctdma_stage_formal
  import lh_pkg::*;
  import lh_ctdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Engine choices: start a symbol or pass a token, send a beat, end a block
    input logic                              i_sym_go,
    input logic                              i_tok_go,
    input logic                              i_abort_go,
    input logic                              i_frame_last,
    input logic                              i_beat,
    input logic                              i_block_end,
    input logic     [ BEAT_W-1:0]            i_row,
    input logic     [  SYM_W-4:0]            i_sym_upper,
    input logic     [  CTX_W-1:0]            i_ctx,
    input logic     [NUM_CTX-1:0][BIN_W-1:0] i_range_start,
    input lh_flen_e [NUM_CTX-1:0]            i_flen,

    // Sample values, which never steer the control
    input lh_cplx_t   [ LANES-1:0] i_eng_data,
    input lh_sample_t [NUM_CH-1:0] i_stg_rdata,

    // Master port grants and responses. B responses may come at any time,
    // because they only pace the frame records and never a staging group.
    input logic i_req_ready,
    input logic i_w_ready,
    input logic i_b_valid
);

  localparam int CREDIT_W = $clog2(STAGE_GROUPS + 1);
  localparam int GROUP_READS = TILES_PER_GROUP * TILE_BEATS;
  localparam int READ_W = $clog2(GROUP_READS);
  localparam int CLOSE_FIFO_DEPTH = 4;

  // Engine model. Symbols come in frame order, each as four IFFT blocks of
  // any length or as one token, and a frame ends on its last symbol or on an
  // abort entry. As in the scheduler, the first symbol of a group (processed
  // or token) takes a staging credit and waits while there is none. A frame
  // holds one of the NUM_CTX contexts, which we free already when the tile
  // writer passes the frame on, earlier than control does.
  logic in_sym_r;
  logic in_block_r;
  logic [CH_W-1:0] ch_r;
  logic [2:0] sym_r;
  logic sym_last_r;
  logic [CREDIT_W-1:0] credits_r;
  logic frame_open_r;
  logic [CTX_W-1:0] live_r;
  logic frame_ok;
  logic entry_pass;
  logic frame_end;
  logic stage_credit;
  logic credit_ok;
  logic sym_start;
  logic tok_pass;
  logic abort_pass;
  logic eng_valid;
  logic eng_last;
  lh_blk_tag_t eng_tag;
  logic tok_valid;
  lh_sym_tag_t tok_tag;
  logic frame_valid;

  assign credit_ok = (sym_r != '0) || (credits_r != '0);
  assign frame_ok = frame_open_r || (live_r != CTX_W'(NUM_CTX));
  assign sym_start = !in_sym_r && frame_ok && i_sym_go && credit_ok;
  assign tok_pass = !in_sym_r && frame_ok && !i_sym_go && i_tok_go && credit_ok;
  assign abort_pass = !in_sym_r && frame_ok && !i_sym_go && !i_tok_go && i_abort_go;
  assign entry_pass = sym_start || tok_pass || abort_pass;
  assign frame_end  = (tok_pass && i_frame_last) || abort_pass ||
      (eng_valid && eng_last && ch_r == CH_W'(NUM_CH - 1) && sym_last_r);
  assign eng_valid = in_sym_r && i_beat;
  assign eng_last = i_block_end;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sym_r     <= 1'b0;
      in_block_r   <= 1'b0;
      ch_r         <= '0;
      sym_r        <= '0;
      sym_last_r   <= 1'b0;
      credits_r    <= CREDIT_W'(STAGE_GROUPS);
      frame_open_r <= 1'b0;
      live_r       <= '0;
    end else begin
      if (frame_end) frame_open_r <= 1'b0;
      else if (entry_pass) frame_open_r <= 1'b1;
      live_r <= live_r + CTX_W'(entry_pass && !frame_open_r) - CTX_W'(frame_valid);
      credits_r <= credits_r - CREDIT_W'((sym_start || tok_pass) && sym_r == '0) +
          CREDIT_W'(stage_credit);
      if (sym_start) begin
        in_sym_r   <= 1'b1;
        ch_r       <= '0;
        sym_last_r <= i_frame_last;
      end
      if (tok_pass) sym_r <= i_frame_last ? '0 : sym_r + 1'b1;
      if (abort_pass) sym_r <= '0;
      if (eng_valid) begin
        in_block_r <= !eng_last;
        if (eng_last) begin
          ch_r <= ch_r + 1'b1;
          if (ch_r == CH_W'(NUM_CH - 1)) begin
            in_sym_r <= 1'b0;
            sym_r <= sym_last_r ? '0 : sym_r + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    eng_tag = '0;
    eng_tag.ctx = i_ctx;
    eng_tag.sym = {i_sym_upper, sym_r};
    eng_tag.ch = ch_r;
    eng_tag.inverse = 1'b1;
    eng_tag.last = sym_last_r;

    tok_valid = tok_pass || abort_pass;
    tok_tag = '0;
    tok_tag.ctx = i_ctx;
    tok_tag.sym = {i_sym_upper, sym_r};
    tok_tag.last = abort_pass || i_frame_last;
    tok_tag.token = tok_pass;
    tok_tag.abort = abort_pass;
  end

  // Only the fields the write side reads are driven
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg[ctx] = '0;
      ctx_cfg[ctx].range_start = i_range_start[ctx];
      ctx_cfg[ctx].flen = i_flen[ctx];
    end
  end

  // Write side, close FIFO and tile writer as in the corner turn. The staging
  // RAMs are left out and their read data is free, because only their
  // enables and groups matter here.
  logic stg_group;
  logic [NUM_CH-1:0] stg_we;
  logic [NUM_CH-1:0][STG_AW-1:0] stg_addr;
  lh_sample_t [NUM_CH-1:0] stg_data;
  logic exp_we;
  logic [CTX_W-1:0] exp_ctx;
  logic [SYM_W-1:0] exp_addr;
  lh_ctdma_exp_t [NUM_CH-1:0] exp_data;
  logic close_valid;
  lh_ctdma_close_t close;
  logic sym_done;
  logic [CTX_W-1:0] sym_done_ctx;
  logic sym_dropped;
  logic [CTX_W-1:0] sym_dropped_ctx;
  logic wr_busy;

  lh_ctdma_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_eng_valid      (eng_valid),
      .i_eng_first      (!in_block_r),
      .i_eng_last       (eng_last),
      .i_eng_row        (i_row),
      .i_eng_tag        (eng_tag),
      .i_eng_data       (i_eng_data),
      .i_tok_valid      (tok_valid),
      .i_tok_tag        (tok_tag),
      .i_ctx_cfg        (ctx_cfg),
      .o_stg_group      (stg_group),
      .o_stg_we         (stg_we),
      .o_stg_addr       (stg_addr),
      .o_stg_data       (stg_data),
      .o_exp_we         (exp_we),
      .o_exp_ctx        (exp_ctx),
      .o_exp_addr       (exp_addr),
      .o_exp_data       (exp_data),
      .o_close_valid    (close_valid),
      .o_close          (close),
      .o_sym_done       (sym_done),
      .o_sym_done_ctx   (sym_done_ctx),
      .o_sym_dropped    (sym_dropped),
      .o_sym_dropped_ctx(sym_dropped_ctx),
      .o_busy           (wr_busy)
  );

  lh_ctdma_close_t close_head;
  logic close_empty;
  logic close_full;
  logic close_pop;
  logic [$clog2(CLOSE_FIFO_DEPTH+1)-1:0] close_count;

  lh_fifo #(
      .WIDTH($bits(lh_ctdma_close_t)),
      .DEPTH(CLOSE_FIFO_DEPTH)
  ) u_close_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (close_valid),
      .i_wdata(close),
      .i_pop  (close_pop),
      .o_rdata(close_head),
      .o_empty(close_empty),
      .o_full (close_full),
      .o_count(close_count)
  );

  logic stg_read;
  logic stg_read_group;
  logic [NUM_CH-1:0][STG_AW-1:0] stg_read_addr;
  logic wr_req_valid;
  lh_axi_req_t wr_req;
  logic w_valid;
  logic [AXI_DATA_W-1:0] w_data;
  logic w_last;
  lh_ctdma_frame_t frame;
  logic axi_err;
  logic [CTX_W-1:0] axi_err_ctx;
  logic tile_busy;

  lh_ctdma_tile u_tile (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_close_valid (!close_empty),
      .i_close       (close_head),
      .o_close_pop   (close_pop),
      .o_stg_read    (stg_read),
      .o_stg_group   (stg_read_group),
      .o_stg_addr    (stg_read_addr),
      .i_stg_rdata   (i_stg_rdata),
      .i_ct_base     ('0),
      .o_wr_req_valid(wr_req_valid),
      .i_wr_req_ready(i_req_ready),
      .o_wr_req      (wr_req),
      .o_w_valid     (w_valid),
      .i_w_ready     (i_w_ready),
      .o_w_data      (w_data),
      .o_w_last      (w_last),
      .i_b_valid     (i_b_valid),
      .i_b_resp      (2'b00),
      .o_stage_credit(stage_credit),
      .o_frame_valid (frame_valid),
      .o_frame       (frame),
      .o_axi_err     (axi_err),
      .o_axi_err_ctx (axi_err_ctx),
      .o_busy        (tile_busy)
  );

  // Group owner. A group belongs to the reader from its close until the
  // tile writer has issued its last staging read, or until the tile writer
  // takes it when it has nothing to write.
  logic [STAGE_GROUPS-1:0] owned_r;
  logic reading_r;
  logic read_group_r;
  logic [READ_W-1:0] reads_r;
  logic take;

  assign take = close_pop && !close_empty;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r   <= '0;
      reading_r <= 1'b0;
      reads_r   <= '0;
    end else begin
      if (stg_read) begin
        reads_r <= reads_r + 1'b1;
        if (reads_r == READ_W'(GROUP_READS - 1)) begin
          reading_r <= 1'b0;
          owned_r[read_group_r] <= 1'b0;
        end
      end
      if (take && close_head.staged) begin
        reads_r   <= '0;
        reading_r <= close_head.has_data;
        if (!close_head.has_data) owned_r[close_head.group] <= 1'b0;
      end
      if (close_valid && close.staged) owned_r[close.group] <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (take) read_group_r <= close_head.group;
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A group owned by the reader is never written
      if (stg_we != '0) assert (!owned_r[stg_group]);

      // The tile writer reads only the group it owns
      if (stg_read) assert (reading_r && owned_r[stg_read_group] && stg_read_group == read_group_r);
    end
  end
`endif

endmodule
