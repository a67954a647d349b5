// Lhotse-ISAC top level
//
// Four receive streams are framed and transformed by one shared FFT/IFFT
// engine into range profiles, which the corner turn writes to system memory in
// tiles. The back end reads them a bin pair at a time, takes the Doppler FFT
// and writes the range-Doppler map. Every unit reads its settings from the
// frame context its data carries.
module lh_isac
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Receive streams
    input  logic [ NUM_CH-1:0]       i_rx_tvalid,
    input  logic [ NUM_CH-1:0][63:0] i_rx_tdata,
    output logic [ NUM_CH-1:0]       o_rx_tready,
    input  logic                     i_tx_marker,
    input  logic [STAMP_W-1:0]       i_time,

    // Reference stream
    input  logic        i_ref_tvalid,
    output logic        o_ref_tready,
    input  logic [31:0] i_ref_tdata,
    input  logic        i_ref_tlast,
    input  logic        i_ref_tuser,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [    ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // Run settings and contexts
  logic enable;
  logic abort;
  logic [MARKER_OFFSET_W-1:0] marker_offset;
  logic [CP_IDX_W:0] cp_count;
  logic [CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] cp_table;
  lh_flen_e next_flen;
  logic ctx_free;
  logic [CTX_W-1:0] ctx_next;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lh_frame_flags_t [NUM_CTX-1:0] ctx_flags;
  logic [NUM_CTX-1:0][15:0] ctx_dropped;
  logic [ADDR_W-1:0] ct_base;
  logic [ADDR_W-1:0] map_base;
  logic [ADDR_W-1:0] list_base;
  logic [ADDR_W-1:0] chan_base;

  // Framer events
  logic port_start;
  logic port_cancel;
  logic frame_start;
  logic [STAMP_W-1:0] frame_stamp;
  logic frame_end;
  logic [CTX_W-1:0] frame_end_ctx;
  logic frame_skipped;
  logic [RUN_FRAME_W-1:0] skip_frame;
  logic framer_running;
  logic sym_framed;
  logic sym_skipped;
  logic sym_dropped;
  logic [CTX_W-1:0] sym_dropped_ctx;

  // Symbol buffers
  logic sym_valid;
  logic sym_ready;
  lh_sym_info_t sym_info;
  logic abort_ack;
  logic abort_late;
  logic ingest_busy;
  logic sb_rd_en;
  logic sb_rd_bank;
  logic [CH_W-1:0] sb_rd_ch;
  logic [BEAT_W-1:0] sb_rd_beat;
  lh_sample_t [LANES-1:0] sb_rd_data;
  logic bank_release;
  logic bank_release_id;

  // Reference pairing and frequency buffer
  logic need_valid;
  logic [RUN_FRAME_W-1:0] need_frame;
  logic [SYM_W-1:0] need_sym;
  logic ref_ready;
  logic ref_lost;
  logic ref_take;
  logic fb_rd_en;
  logic [CH_W-1:0] fb_rd_ch;
  logic [BEAT_W-1:0] fb_rd_beat;
  lh_cplx_t [LANES-1:0] fb_rd_data;
  logic [NUM_CH-1:0] fb_full;
  logic [NUM_CH-1:0][SHIFT_W-1:0] fb_shift;
  logic signed [NUM_CH-1:0][EXP_W-1:0] fb_exp;
  logic [NUM_CH-1:0] fb_blank;
  logic fb_release;
  logic [CH_W-1:0] fb_release_ch;
  logic ref_error;

  // Engine output and tokens
  logic eng_valid;
  logic eng_first;
  logic eng_last;
  logic [BEAT_W-1:0] eng_row;
  lh_blk_tag_t eng_tag;
  lh_cplx_t [LANES-1:0] eng_data;
  logic tok_valid;
  lh_sym_tag_t tok_tag;
  logic stage_credit;

  // Corner-turn accounting
  logic sym_done;
  logic [CTX_W-1:0] sym_done_ctx;
  logic ct_axi_err;
  logic [CTX_W-1:0] ct_axi_err_ctx;

  // Back end
  logic ct_frame_valid;
  logic ct_frame_ready;
  lh_be_frame_t ct_frame;
  logic dop_valid;
  logic dop_ready;
  lh_dop_sample_t dop_data;
  lh_dop_tag_t dop_tag;
  logic be_frame_valid;
  logic be_frame_ready;
  lh_be_frame_t be_frame;
  logic cell_valid;
  logic cell_ready;
  logic [CELL_W-1:0] cell_data;
  lh_cell_tag_t cell_tag;
  logic chan_valid;
  logic chan_ready;
  lh_chan_value_t chan_data;
  lh_chan_tag_t chan_tag;
  logic map_frame_ready;
  logic map_cell_ready;
  logic map_hdr_done;
  logic [CTX_W-1:0] map_hdr_done_ctx;
  logic map_axi_err;
  logic [CTX_W-1:0] map_axi_err_ctx;
  logic list_hdr_done;
  logic [CTX_W-1:0] list_hdr_done_ctx;
  logic list_overflow;
  logic [CTX_W-1:0] list_overflow_ctx;
  logic list_axi_err;
  logic [CTX_W-1:0] list_axi_err_ctx;

  // Table access ports
  logic coef_tbl_valid;
  lh_tbl_req_t coef_tbl_req;
  logic coef_tbl_ready;
  logic [15:0] coef_tbl_rdata;
  logic win_tbl_valid;
  lh_tbl_req_t win_tbl_req;
  logic win_tbl_ready;
  logic [15:0] win_tbl_rdata;

  // Clock gates
  logic xform_gate_req;
  logic xform_gate_en;
  logic doppler_gate_req;
  logic doppler_gate_en;
  logic cfar_gate_req;
  logic cfar_gate_en;

  // Busy flags for STATUS.IDLE
  logic xform_busy;
  logic ct_busy;
  logic doppler_busy;
  logic map_busy;
  logic list_busy;
  logic axi_outstanding;
  logic axi_error_burst;

  // Master port clients
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  lh_axi_req_t [NUM_WR_CLIENTS-1:0] wr_req;
  logic [NUM_WR_CLIENTS-1:0] w_valid;
  logic [NUM_WR_CLIENTS-1:0] w_ready;
  logic [NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] w_data;
  logic [NUM_WR_CLIENTS-1:0] w_last;
  logic [NUM_WR_CLIENTS-1:0] b_valid;
  logic [NUM_WR_CLIENTS-1:0][1:0] b_resp;
  logic rd_req_valid;
  logic rd_req_ready;
  lh_axi_req_t rd_req;
  logic r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;

  lh_ctrl #(
      .CFAR_EN      (CFAR_EN),
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) u_ctrl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq(o_irq),
      .o_enable(enable),
      .o_abort(abort),
      .o_marker_offset(marker_offset),
      .o_cp_count(cp_count),
      .o_cp_table(cp_table),
      .o_next_flen(next_flen),
      .o_ctx_free(ctx_free),
      .o_ctx_next(ctx_next),
      .o_ctx_cfg(ctx_cfg),
      .o_ctx_flags(ctx_flags),
      .o_ctx_dropped(ctx_dropped),
      .o_ct_base(ct_base),
      .o_map_base(map_base),
      .o_list_base(list_base),
      .o_chan_base(chan_base),
      .i_port_start(port_start),
      .i_port_cancel(port_cancel),
      .i_frame_start(frame_start),
      .i_frame_stamp(frame_stamp),
      .i_frame_end(frame_end),
      .i_frame_end_ctx(frame_end_ctx),
      .i_framer_running(framer_running),
      .i_abort_late(abort_late),
      .i_sym_framed(sym_framed),
      .i_sym_skipped(sym_skipped),
      .i_sym_done(sym_done),
      .i_sym_done_ctx(sym_done_ctx),
      .i_sym_dropped(sym_dropped),
      .i_sym_dropped_ctx(sym_dropped_ctx),
      .i_ref_error(ref_error),
      .i_ct_axi_err(ct_axi_err),
      .i_ct_axi_err_ctx(ct_axi_err_ctx),
      .i_map_axi_err(map_axi_err),
      .i_map_axi_err_ctx(map_axi_err_ctx),
      .i_list_axi_err(list_axi_err),
      .i_list_axi_err_ctx(list_axi_err_ctx),
      .i_axi_error_burst(axi_error_burst),
      .i_map_hdr_done(map_hdr_done),
      .i_map_hdr_done_ctx(map_hdr_done_ctx),
      .i_list_hdr_done(list_hdr_done),
      .i_list_hdr_done_ctx(list_hdr_done_ctx),
      .i_list_overflow(list_overflow),
      .i_list_overflow_ctx(list_overflow_ctx),
      .i_busy(ingest_busy || xform_busy || ct_busy || doppler_busy || map_busy || list_busy),
      .i_axi_outstanding(axi_outstanding),
      .o_coef_tbl_valid(coef_tbl_valid),
      .o_coef_tbl_req(coef_tbl_req),
      .i_coef_tbl_ready(coef_tbl_ready),
      .i_coef_tbl_rdata(coef_tbl_rdata),
      .o_win_tbl_valid(win_tbl_valid),
      .o_win_tbl_req(win_tbl_req),
      .i_win_tbl_ready(win_tbl_ready),
      .i_win_tbl_rdata(win_tbl_rdata),
      .i_xform_gate_req(xform_gate_req),
      .o_xform_gate_en(xform_gate_en),
      .i_doppler_gate_req(doppler_gate_req),
      .o_doppler_gate_en(doppler_gate_en),
      .i_cfar_gate_req(cfar_gate_req),
      .o_cfar_gate_en(cfar_gate_en)
  );

  lh_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_tvalid      (i_rx_tvalid),
      .i_rx_tdata       (i_rx_tdata),
      .o_rx_tready      (o_rx_tready),
      .i_tx_marker      (i_tx_marker),
      .i_time           (i_time),
      .i_enable         (enable),
      .i_abort          (abort),
      .i_marker_offset  (marker_offset),
      .i_cp_count       (cp_count),
      .i_cp_table       (cp_table),
      .i_next_flen      (next_flen),
      .i_ctx_free       (ctx_free),
      .i_ctx_next       (ctx_next),
      .o_port_start     (port_start),
      .o_port_cancel    (port_cancel),
      .o_frame_start    (frame_start),
      .o_frame_stamp    (frame_stamp),
      .o_frame_end      (frame_end),
      .o_frame_end_ctx  (frame_end_ctx),
      .o_frame_skipped  (frame_skipped),
      .o_skip_frame     (skip_frame),
      .o_running        (framer_running),
      .o_busy           (ingest_busy),
      .o_abort_late     (abort_late),
      .o_sym_framed     (sym_framed),
      .o_sym_skipped    (sym_skipped),
      .o_sym_dropped    (sym_dropped),
      .o_sym_dropped_ctx(sym_dropped_ctx),
      .o_sym_valid      (sym_valid),
      .i_sym_ready      (sym_ready),
      .o_sym_info       (sym_info),
      .o_abort_ack      (abort_ack),
      .i_sb_rd_en       (sb_rd_en),
      .i_sb_rd_bank     (sb_rd_bank),
      .i_sb_rd_ch       (sb_rd_ch),
      .i_sb_rd_beat     (sb_rd_beat),
      .o_sb_rd_data     (sb_rd_data),
      .i_bank_release   (bank_release),
      .i_bank_release_id(bank_release_id)
  );

  lh_xform u_xform (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_abort          (abort),
      .i_abort_ack      (abort_ack),
      .i_sym_valid      (sym_valid),
      .o_sym_ready      (sym_ready),
      .i_sym_info       (sym_info),
      .o_sb_rd_en       (sb_rd_en),
      .o_sb_rd_bank     (sb_rd_bank),
      .o_sb_rd_ch       (sb_rd_ch),
      .o_sb_rd_beat     (sb_rd_beat),
      .i_sb_rd_data     (sb_rd_data),
      .o_bank_release   (bank_release),
      .o_bank_release_id(bank_release_id),
      .o_need_valid     (need_valid),
      .o_need_frame     (need_frame),
      .o_need_sym       (need_sym),
      .i_ref_ready      (ref_ready),
      .i_ref_lost       (ref_lost),
      .o_ref_take       (ref_take),
      .o_fb_rd_en       (fb_rd_en),
      .o_fb_rd_ch       (fb_rd_ch),
      .o_fb_rd_beat     (fb_rd_beat),
      .i_fb_rd_data     (fb_rd_data),
      .i_fb_full        (fb_full),
      .i_fb_shift       (fb_shift),
      .i_fb_exp         (fb_exp),
      .i_fb_blank       (fb_blank),
      .o_fb_release     (fb_release),
      .o_fb_release_ch  (fb_release_ch),
      .o_eng_valid      (eng_valid),
      .o_eng_first      (eng_first),
      .o_eng_last       (eng_last),
      .o_eng_row        (eng_row),
      .o_eng_tag        (eng_tag),
      .o_eng_data       (eng_data),
      .o_tok_valid      (tok_valid),
      .o_tok_tag        (tok_tag),
      .i_stage_credit   (stage_credit),
      .o_gate_req       (xform_gate_req),
      .i_gate_en        (xform_gate_en),
      .o_busy           (xform_busy)
  );

  // A framed symbol may still wait for its reference after the framer stops,
  // so the divider keeps storing while any symbol is queued or in the engine
  lh_refdiv u_refdiv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ref_tvalid    (i_ref_tvalid),
      .o_ref_tready    (o_ref_tready),
      .i_ref_tdata     (i_ref_tdata),
      .i_ref_tlast     (i_ref_tlast),
      .i_ref_tuser     (i_ref_tuser),
      .i_enable        (enable),
      .i_abort         (abort),
      .i_framer_running(framer_running || ingest_busy || xform_busy),
      .i_skip_valid    (frame_skipped),
      .i_skip_frame    (skip_frame),
      .i_tok_valid     (tok_valid),
      .i_tok_tag       (tok_tag),
      .i_need_valid    (need_valid),
      .i_need_frame    (need_frame),
      .i_need_sym      (need_sym),
      .o_ref_ready     (ref_ready),
      .o_ref_lost      (ref_lost),
      .i_ref_take      (ref_take),
      .i_eng_valid     (eng_valid),
      .i_eng_first     (eng_first),
      .i_eng_last      (eng_last),
      .i_eng_row       (eng_row),
      .i_eng_tag       (eng_tag),
      .i_eng_data      (eng_data),
      .i_fb_rd_en      (fb_rd_en),
      .i_fb_rd_ch      (fb_rd_ch),
      .i_fb_rd_beat    (fb_rd_beat),
      .o_fb_rd_data    (fb_rd_data),
      .o_fb_full       (fb_full),
      .o_fb_shift      (fb_shift),
      .o_fb_exp        (fb_exp),
      .o_fb_blank      (fb_blank),
      .i_fb_release    (fb_release),
      .i_fb_release_ch (fb_release_ch),
      .i_ctx_cfg       (ctx_cfg),
      .i_tbl_valid     (coef_tbl_valid),
      .i_tbl_req       (coef_tbl_req),
      .o_tbl_ready     (coef_tbl_ready),
      .o_tbl_rdata     (coef_tbl_rdata),
      .o_ref_error     (ref_error)
  );

  lh_ctdma u_ctdma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_eng_valid   (eng_valid),
      .i_eng_first   (eng_first),
      .i_eng_last    (eng_last),
      .i_eng_row     (eng_row),
      .i_eng_tag     (eng_tag),
      .i_eng_data    (eng_data),
      .i_tok_valid   (tok_valid),
      .i_tok_tag     (tok_tag),
      .o_stage_credit(stage_credit),
      .i_ctx_cfg     (ctx_cfg),
      .i_ct_base     (ct_base),
      .o_wr_req_valid(wr_req_valid[WR_CLIENT_TILE]),
      .i_wr_req_ready(wr_req_ready[WR_CLIENT_TILE]),
      .o_wr_req      (wr_req[WR_CLIENT_TILE]),
      .o_w_valid     (w_valid[WR_CLIENT_TILE]),
      .i_w_ready     (w_ready[WR_CLIENT_TILE]),
      .o_w_data      (w_data[WR_CLIENT_TILE]),
      .o_w_last      (w_last[WR_CLIENT_TILE]),
      .i_b_valid     (b_valid[WR_CLIENT_TILE]),
      .i_b_resp      (b_resp[WR_CLIENT_TILE]),
      .o_rd_req_valid(rd_req_valid),
      .i_rd_req_ready(rd_req_ready),
      .o_rd_req      (rd_req),
      .i_r_valid     (r_valid),
      .i_r_data      (r_data),
      .i_r_resp      (r_resp),
      .i_r_last      (r_last),
      .o_frame_valid (ct_frame_valid),
      .i_frame_ready (ct_frame_ready),
      .o_frame       (ct_frame),
      .o_dop_valid   (dop_valid),
      .i_dop_ready   (dop_ready),
      .o_dop_data    (dop_data),
      .o_dop_tag     (dop_tag),
      .o_sym_done    (sym_done),
      .o_sym_done_ctx(sym_done_ctx),
      .o_axi_err     (ct_axi_err),
      .o_axi_err_ctx (ct_axi_err_ctx),
      .o_busy        (ct_busy)
  );

  lh_doppler #(
      .CHAN_MAP_EN(MAP_EXPORT_EN)
  ) u_doppler (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_frame_valid(ct_frame_valid),
      .o_frame_ready(ct_frame_ready),
      .i_frame      (ct_frame),
      .i_in_valid   (dop_valid),
      .o_in_ready   (dop_ready),
      .i_in_data    (dop_data),
      .i_in_tag     (dop_tag),
      .i_ctx_cfg    (ctx_cfg),
      .i_tbl_valid  (win_tbl_valid),
      .i_tbl_req    (win_tbl_req),
      .o_tbl_ready  (win_tbl_ready),
      .o_tbl_rdata  (win_tbl_rdata),
      .o_frame_valid(be_frame_valid),
      .i_frame_ready(be_frame_ready),
      .o_frame      (be_frame),
      .o_cell_valid (cell_valid),
      .i_cell_ready (cell_ready),
      .o_cell_data  (cell_data),
      .o_cell_tag   (cell_tag),
      .o_chan_valid (chan_valid),
      .i_chan_ready (chan_ready),
      .o_chan_data  (chan_data),
      .o_chan_tag   (chan_tag),
      .o_gate_req   (doppler_gate_req),
      .i_gate_en    (doppler_gate_en),
      .o_busy       (doppler_busy)
  );

  // Cells and frame records go to every back-end writer at once
  logic list_frame_ready;
  logic list_cell_ready;

  assign be_frame_ready = map_frame_ready && list_frame_ready;
  assign cell_ready = map_cell_ready && list_cell_ready;

  if (MAP_EXPORT_EN) begin : g_mapx
    lh_mapx u_mapx (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_frame_valid (be_frame_valid && list_frame_ready),
        .o_frame_ready (map_frame_ready),
        .i_frame       (be_frame),
        .i_cell_valid  (cell_valid && list_cell_ready),
        .o_cell_ready  (map_cell_ready),
        .i_cell_data   (cell_data),
        .i_cell_tag    (cell_tag),
        .i_chan_valid  (chan_valid),
        .o_chan_ready  (chan_ready),
        .i_chan_data   (chan_data),
        .i_chan_tag    (chan_tag),
        .i_map_base    (map_base),
        .i_chan_base   (chan_base),
        .i_ctx_cfg     (ctx_cfg),
        .i_ctx_flags   (ctx_flags),
        .i_ctx_dropped (ctx_dropped),
        .o_wr_req_valid(wr_req_valid[WR_CLIENT_MAP]),
        .i_wr_req_ready(wr_req_ready[WR_CLIENT_MAP]),
        .o_wr_req      (wr_req[WR_CLIENT_MAP]),
        .o_w_valid     (w_valid[WR_CLIENT_MAP]),
        .i_w_ready     (w_ready[WR_CLIENT_MAP]),
        .o_w_data      (w_data[WR_CLIENT_MAP]),
        .o_w_last      (w_last[WR_CLIENT_MAP]),
        .i_b_valid     (b_valid[WR_CLIENT_MAP]),
        .i_b_resp      (b_resp[WR_CLIENT_MAP]),
        .o_hdr_done    (map_hdr_done),
        .o_hdr_done_ctx(map_hdr_done_ctx),
        .o_axi_err     (map_axi_err),
        .o_axi_err_ctx (map_axi_err_ctx),
        .o_busy        (map_busy)
    );
  end else begin : g_no_mapx
    logic unused_map_inputs;

    // Settings only the map export reads
    assign unused_map_inputs = ^{map_base, chan_base, ctx_dropped, chan_valid, chan_data, chan_tag};
    assign map_frame_ready = 1'b1;
    assign chan_ready = 1'b1;
    assign map_cell_ready = 1'b1;
    assign wr_req_valid[WR_CLIENT_MAP] = 1'b0;
    assign wr_req[WR_CLIENT_MAP] = '0;
    assign w_valid[WR_CLIENT_MAP] = 1'b0;
    assign w_data[WR_CLIENT_MAP] = '0;
    assign w_last[WR_CLIENT_MAP] = 1'b0;
    assign map_hdr_done = 1'b0;
    assign map_hdr_done_ctx = '0;
    assign map_axi_err = 1'b0;
    assign map_axi_err_ctx = '0;
    assign map_busy = 1'b0;
  end

  if (CFAR_EN) begin : g_cfar
    lh_cfar u_cfar (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_test_en     (i_test_en),
        .i_frame_valid (be_frame_valid && map_frame_ready),
        .o_frame_ready (list_frame_ready),
        .i_frame       (be_frame),
        .i_cell_valid  (cell_valid && map_cell_ready),
        .o_cell_ready  (list_cell_ready),
        .i_cell_data   (cell_data),
        .i_cell_tag    (cell_tag),
        .i_list_base   (list_base),
        .i_ctx_cfg     (ctx_cfg),
        .i_ctx_flags   (ctx_flags),
        .o_wr_req_valid(wr_req_valid[WR_CLIENT_LIST]),
        .i_wr_req_ready(wr_req_ready[WR_CLIENT_LIST]),
        .o_wr_req      (wr_req[WR_CLIENT_LIST]),
        .o_w_valid     (w_valid[WR_CLIENT_LIST]),
        .i_w_ready     (w_ready[WR_CLIENT_LIST]),
        .o_w_data      (w_data[WR_CLIENT_LIST]),
        .o_w_last      (w_last[WR_CLIENT_LIST]),
        .i_b_valid     (b_valid[WR_CLIENT_LIST]),
        .i_b_resp      (b_resp[WR_CLIENT_LIST]),
        .o_hdr_done    (list_hdr_done),
        .o_hdr_done_ctx(list_hdr_done_ctx),
        .o_overflow    (list_overflow),
        .o_overflow_ctx(list_overflow_ctx),
        .o_axi_err     (list_axi_err),
        .o_axi_err_ctx (list_axi_err_ctx),
        .o_gate_req    (cfar_gate_req),
        .i_gate_en     (cfar_gate_en),
        .o_busy        (list_busy)
    );
  end else begin : g_no_cfar
    logic unused_cfar_inputs;

    // Settings only the detector reads
    assign unused_cfar_inputs = ^{list_base, cfar_gate_en};
    assign list_frame_ready = 1'b1;
    assign list_cell_ready = 1'b1;
    assign wr_req_valid[WR_CLIENT_LIST] = 1'b0;
    assign wr_req[WR_CLIENT_LIST] = '0;
    assign w_valid[WR_CLIENT_LIST] = 1'b0;
    assign w_data[WR_CLIENT_LIST] = '0;
    assign w_last[WR_CLIENT_LIST] = 1'b0;
    assign list_hdr_done = 1'b0;
    assign list_hdr_done_ctx = '0;
    assign list_overflow = 1'b0;
    assign list_overflow_ctx = '0;
    assign list_axi_err = 1'b0;
    assign list_axi_err_ctx = '0;
    assign cfar_gate_req = 1'b0;
    assign list_busy = 1'b0;
  end

  lh_axi_mst u_axi_mst (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req      (wr_req),
      .i_w_valid     (w_valid),
      .o_w_ready     (w_ready),
      .i_w_data      (w_data),
      .i_w_last      (w_last),
      .o_b_valid     (b_valid),
      .o_b_resp      (b_resp),
      .i_rd_req_valid(rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      (rd_req),
      .o_r_valid     (r_valid),
      .o_r_data      (r_data),
      .o_r_resp      (r_resp),
      .o_r_last      (r_last),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_outstanding (axi_outstanding),
      .o_error_burst (axi_error_burst)
  );

`ifndef SYNTHESIS
  initial begin
    if (!CFAR_EN && !MAP_EXPORT_EN)
      $fatal(1, "lh_isac: CFAR_EN and MAP_EXPORT_EN cannot both be 0");
  end
`endif

endmodule
