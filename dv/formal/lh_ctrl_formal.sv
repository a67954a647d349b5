// Formal harness of the whole control unit with free inputs and an APB host
module lh_ctrl_formal
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB host
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic [           2:0] i_apb_pprot,

    // Framer
    input logic               i_port_start,
    input logic               i_port_cancel,
    input logic               i_frame_start,
    input logic [STAMP_W-1:0] i_frame_stamp,
    input logic               i_frame_end,
    input logic [  CTX_W-1:0] i_frame_end_ctx,
    input logic               i_framer_running,
    input logic               i_abort_late,
    input logic               i_sym_framed,
    input logic               i_sym_skipped,

    // Datapath
    input logic             i_sym_done,
    input logic [CTX_W-1:0] i_sym_done_ctx,
    input logic             i_sym_dropped,
    input logic [CTX_W-1:0] i_sym_dropped_ctx,
    input logic             i_ref_error,
    input logic             i_ct_axi_err,
    input logic [CTX_W-1:0] i_ct_axi_err_ctx,
    input logic             i_map_axi_err,
    input logic [CTX_W-1:0] i_map_axi_err_ctx,
    input logic             i_list_axi_err,
    input logic [CTX_W-1:0] i_list_axi_err_ctx,
    input logic             i_axi_error_burst,
    input logic             i_map_hdr_done,
    input logic [CTX_W-1:0] i_map_hdr_done_ctx,
    input logic             i_list_hdr_done,
    input logic [CTX_W-1:0] i_list_hdr_done_ctx,
    input logic             i_list_overflow,
    input logic [CTX_W-1:0] i_list_overflow_ctx,
    input logic             i_busy,
    input logic             i_axi_outstanding,

    // Tables and clock gates
    input logic        i_coef_tbl_ready,
    input logic [15:0] i_coef_tbl_rdata,
    input logic        i_win_tbl_ready,
    input logic [15:0] i_win_tbl_rdata,
    input logic        i_xform_gate_req,
    input logic        i_doppler_gate_req,
    input logic        i_cfar_gate_req
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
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
  logic coef_tbl_valid;
  lh_tbl_req_t coef_tbl_req;
  logic win_tbl_valid;
  lh_tbl_req_t win_tbl_req;
  logic xform_gate_en;
  logic doppler_gate_en;
  logic cfar_gate_en;

  lh_ctrl u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (prdata),
      .o_apb_pready       (pready),
      .o_apb_pslverr      (pslverr),
      .o_irq              (irq),
      .o_enable           (enable),
      .o_abort            (abort),
      .o_marker_offset    (marker_offset),
      .o_cp_count         (cp_count),
      .o_cp_table         (cp_table),
      .o_next_flen        (next_flen),
      .o_ctx_free         (ctx_free),
      .o_ctx_next         (ctx_next),
      .o_ctx_cfg          (ctx_cfg),
      .o_ctx_flags        (ctx_flags),
      .o_ctx_dropped      (ctx_dropped),
      .o_ct_base          (ct_base),
      .o_map_base         (map_base),
      .o_list_base        (list_base),
      .o_chan_base        (chan_base),
      .i_port_start       (i_port_start),
      .i_port_cancel      (i_port_cancel),
      .i_frame_start      (i_frame_start),
      .i_frame_stamp      (i_frame_stamp),
      .i_frame_end        (i_frame_end),
      .i_frame_end_ctx    (i_frame_end_ctx),
      .i_framer_running   (i_framer_running),
      .i_abort_late       (i_abort_late),
      .i_sym_framed       (i_sym_framed),
      .i_sym_skipped      (i_sym_skipped),
      .i_sym_done         (i_sym_done),
      .i_sym_done_ctx     (i_sym_done_ctx),
      .i_sym_dropped      (i_sym_dropped),
      .i_sym_dropped_ctx  (i_sym_dropped_ctx),
      .i_ref_error        (i_ref_error),
      .i_ct_axi_err       (i_ct_axi_err),
      .i_ct_axi_err_ctx   (i_ct_axi_err_ctx),
      .i_map_axi_err      (i_map_axi_err),
      .i_map_axi_err_ctx  (i_map_axi_err_ctx),
      .i_list_axi_err     (i_list_axi_err),
      .i_list_axi_err_ctx (i_list_axi_err_ctx),
      .i_axi_error_burst  (i_axi_error_burst),
      .i_map_hdr_done     (i_map_hdr_done),
      .i_map_hdr_done_ctx (i_map_hdr_done_ctx),
      .i_list_hdr_done    (i_list_hdr_done),
      .i_list_hdr_done_ctx(i_list_hdr_done_ctx),
      .i_list_overflow    (i_list_overflow),
      .i_list_overflow_ctx(i_list_overflow_ctx),
      .i_busy             (i_busy),
      .i_axi_outstanding  (i_axi_outstanding),
      .o_coef_tbl_valid   (coef_tbl_valid),
      .o_coef_tbl_req     (coef_tbl_req),
      .i_coef_tbl_ready   (i_coef_tbl_ready),
      .i_coef_tbl_rdata   (i_coef_tbl_rdata),
      .o_win_tbl_valid    (win_tbl_valid),
      .o_win_tbl_req      (win_tbl_req),
      .i_win_tbl_ready    (i_win_tbl_ready),
      .i_win_tbl_rdata    (i_win_tbl_rdata),
      .i_xform_gate_req   (i_xform_gate_req),
      .o_xform_gate_en    (xform_gate_en),
      .i_doppler_gate_req (i_doppler_gate_req),
      .o_doppler_gate_en  (doppler_gate_en),
      .i_cfar_gate_req    (i_cfar_gate_req),
      .o_cfar_gate_en     (cfar_gate_en)
  );

  // Previous APB cycle
  logic held_r;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic pwrite_r;
  logic [APB_DATA_W-1:0] pwdata_r;
  logic [3:0] pstrb_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= i_apb_psel && (!i_apb_penable || !pready);
    paddr_r  <= i_apb_paddr;
    pwrite_r <= i_apb_pwrite;
    pwdata_r <= i_apb_pwdata;
    pstrb_r  <= i_apb_pstrb;
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  // Start in reset
  // The host keeps to APB: PENABLE only with PSEL, a setup phase followed by
  // its access phase, and an access phase held with its address, direction
  // and data until PREADY. An access phase with no setup phase before it is
  // left free, because the register file takes it as a setup phase after a
  // reset. Every other input is free, because control needs nothing of the
  // other units to keep the abort and the enable apart.
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_apb_penable) assume (i_apb_psel);
    if (i_rst_n && held_r) begin
      assume (i_apb_psel && i_apb_penable);
      assume (i_apb_paddr == paddr_r && i_apb_pwrite == pwrite_r);
      assume (i_apb_pwdata == pwdata_r && i_apb_pstrb == pstrb_r);
    end
  end

  // Abort and enable never meet, also in a later reset cycle
  always @(*) begin
    if (!init_r) assert (!(abort && enable));
  end
`endif

endmodule
