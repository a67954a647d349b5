// Test plan cover points of lh_isac, bound into every top-level build
module lh_isac_cover
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // AXI responses at the ports
    input logic                i_axi_bvalid,
    input logic                o_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [         1:0] i_axi_bresp,
    input logic                i_axi_rvalid,
    input logic                o_axi_rready,
    input logic [AXI_ID_W-1:0] i_axi_rid,
    input logic [         1:0] i_axi_rresp,

    // Frames in the back end
    input logic                      be_frame_valid,
    input logic                      be_frame_ready,
    input logic        [  CTX_W-1:0] be_frame_ctx,
    input lh_flen_e                  be_frame_flen,
    input logic                      be_frame_headers_only,
    input lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic                      list_overflow,
    input logic                      frame_skipped,
    input logic        [NUM_IRQ-1:0] irq_events,

    // Clock-gate enables
    input logic xform_gate_en,
    input logic doppler_gate_en,
    input logic cfar_gate_en,

    // Framer
    input logic enable,
    input logic abort,
    input logic framer_running,
    input logic framer_run,
    input logic end_sent,
    input logic frame_open,
    input logic frame_has_ctx,
    input logic sym_active,
    input logic sym_has_bank,
    input logic sym_valid,
    input logic sym_token,
    input logic sym_abort
);

  // Frame lengths and detector modes, counted per frame that reaches the map
  logic be_frame_taken;
  logic be_frame_full;
  logic detector_frame;
  logic os_mode;

  assign be_frame_taken = be_frame_valid && be_frame_ready;
  assign be_frame_full = be_frame_taken && !be_frame_headers_only;
  assign detector_frame = CFAR_EN && be_frame_full;
  assign os_mode = ctx_cfg[be_frame_ctx].cfar.os_mode;

  c_flen_128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) be_frame_full && be_frame_flen == FLEN_128);
  c_flen_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) be_frame_full && be_frame_flen == FLEN_256);
  c_flen_512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) be_frame_full && be_frame_flen == FLEN_512);

  c_detector_cell_average :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) detector_frame && !os_mode);
  c_detector_ordered_statistic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) detector_frame && os_mode);

  c_list_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) CFAR_EN && list_overflow);

  c_frame_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_skipped);

  // Error responses by client
  logic b_taken;
  logic r_taken;

  assign b_taken = i_axi_bvalid && o_axi_bready;
  assign r_taken = i_axi_rvalid && o_axi_rready;

  c_tile_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_TILE_WR && i_axi_bresp == AXI_RESP_SLVERR);
  c_tile_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_TILE_WR && i_axi_bresp == AXI_RESP_DECERR);
  c_tile_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      r_taken && i_axi_rid == AXI_ID_TILE_RD && i_axi_rresp == AXI_RESP_SLVERR);
  c_tile_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      r_taken && i_axi_rid == AXI_ID_TILE_RD && i_axi_rresp == AXI_RESP_DECERR);
  c_map_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_MAP && i_axi_bresp == AXI_RESP_SLVERR);
  c_map_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_MAP && i_axi_bresp == AXI_RESP_DECERR);
  c_list_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_LIST && i_axi_bresp == AXI_RESP_SLVERR);
  c_list_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      b_taken && i_axi_bid == AXI_ID_LIST && i_axi_bresp == AXI_RESP_DECERR);

  // Interrupt events
  c_irq_frame_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_FRAME_DONE]);
  c_irq_map_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_MAP_DONE]);
  c_irq_sym_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_SYM_DROPPED]);
  c_irq_axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_AXI_ERROR]);
  c_irq_list_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_LIST_OVERFLOW]);
  c_irq_ref_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) irq_events[IRQ_REF_ERROR]);

  // Clock gates closed and open
  // A gate only counts as closed with test enable low, because test enable
  // holds every gate open whatever its request.
  c_gate_xform_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !xform_gate_en && !i_test_en);
  c_gate_xform_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xform_gate_en);
  c_gate_doppler_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !doppler_gate_en && !i_test_en);
  c_gate_doppler_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) doppler_gate_en);
  c_gate_detector_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) CFAR_EN && !cfar_gate_en && !i_test_en);
  c_gate_detector_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) CFAR_EN && cfar_gate_en);

  // Abort by framer state
  // The port cycle in which a frame starts falls between the report of the
  // previous frame's end and the framer opening the next one, a few cycles
  // later, because the samples still pass the skew FIFOs and the beat join.
  // An abort there is the framer's "frame would start" case. Control clears
  // the enable in the cycle its abort pulse goes out, so the enable the frame
  // would have started with is the one of the cycle before.
  logic frame_would_start;
  logic enable_before;

  always_ff @(posedge i_clk) enable_before <= i_rst_n && enable;
  logic token_symbol;
  logic token_offered;

  assign frame_would_start = framer_run && enable_before && (end_sent || !frame_open);
  assign token_symbol = frame_open && frame_has_ctx && sym_active && !sym_has_bank;
  assign token_offered = sym_valid && sym_token && !sym_abort;

  c_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && !framer_running);
  c_abort_in_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && frame_open);
  c_abort_frame_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && frame_would_start);
  c_abort_tokens :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && (token_symbol || token_offered));

endmodule

bind lh_isac lh_isac_cover #(
    .CFAR_EN(CFAR_EN)
) u_cover (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_test_en            (i_test_en),
    .i_axi_bvalid         (i_axi_bvalid),
    .o_axi_bready         (o_axi_bready),
    .i_axi_bid            (i_axi_bid),
    .i_axi_bresp          (i_axi_bresp),
    .i_axi_rvalid         (i_axi_rvalid),
    .o_axi_rready         (o_axi_rready),
    .i_axi_rid            (i_axi_rid),
    .i_axi_rresp          (i_axi_rresp),
    .be_frame_valid       (be_frame_valid),
    .be_frame_ready       (be_frame_ready),
    .be_frame_ctx         (be_frame.ctx),
    .be_frame_flen        (be_frame.flen),
    .be_frame_headers_only(be_frame.headers_only),
    .ctx_cfg              (ctx_cfg),
    .list_overflow        (list_overflow),
    .frame_skipped        (frame_skipped),
    .irq_events           (u_ctrl.irq_events),
    .xform_gate_en        (xform_gate_en),
    .doppler_gate_en      (doppler_gate_en),
    .cfar_gate_en         (cfar_gate_en),
    .enable               (enable),
    .abort                (abort),
    .framer_running       (framer_running),
    .framer_run           (u_ingest.state_r == u_ingest.ST_RUN),
    .end_sent             (u_ingest.end_sent_r),
    .frame_open           (u_ingest.frame_open_r),
    .frame_has_ctx        (u_ingest.frame_has_ctx_r),
    .sym_active           (u_ingest.sym_active_r),
    .sym_has_bank         (u_ingest.sym_has_bank_r),
    .sym_valid            (sym_valid),
    .sym_token            (sym_info.tag.token),
    .sym_abort            (sym_info.tag.abort)
);
