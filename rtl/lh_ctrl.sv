// Control unit
//
// The APB register file holds the configuration and moves it to the frame
// boundary on COMMIT, the context block hands out the three frame contexts and
// their snapshots, and the counters keep the statistics. Clock-gate enables
// are the units' own requests with the debug overrides added. A run that is
// enabled while symbols of the previous run may still be in flight starts only
// after an abort of our own has dropped them.
module lh_ctrl
  import lh_pkg::*;
  import lh_ctrl_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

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
    output logic                  o_irq,

    // Run settings and contexts
    output logic                                                o_enable,
    output logic                                                o_abort,
    output logic            [MARKER_OFFSET_W-1:0]               o_marker_offset,
    output logic            [         CP_IDX_W:0]               o_cp_count,
    output logic            [ CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] o_cp_table,
    output lh_flen_e                                            o_next_flen,
    output logic                                                o_ctx_free,
    output logic            [          CTX_W-1:0]               o_ctx_next,
    output lh_ctx_cfg_t     [        NUM_CTX-1:0]               o_ctx_cfg,
    output lh_frame_flags_t [        NUM_CTX-1:0]               o_ctx_flags,
    output logic            [        NUM_CTX-1:0][        15:0] o_ctx_dropped,
    output logic            [         ADDR_W-1:0]               o_ct_base,
    output logic            [         ADDR_W-1:0]               o_map_base,
    output logic            [         ADDR_W-1:0]               o_list_base,
    output logic            [         ADDR_W-1:0]               o_chan_base,

    // Framer events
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

    // Datapath events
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

    // Table ports
    output logic               o_coef_tbl_valid,
    output lh_tbl_req_t        o_coef_tbl_req,
    input  logic               i_coef_tbl_ready,
    input  logic        [15:0] i_coef_tbl_rdata,
    output logic               o_win_tbl_valid,
    output lh_tbl_req_t        o_win_tbl_req,
    input  logic               i_win_tbl_ready,
    input  logic        [15:0] i_win_tbl_rdata,

    // Clock gates
    input  logic i_xform_gate_req,
    output logic o_xform_gate_en,
    input  logic i_doppler_gate_req,
    output logic o_doppler_gate_en,
    input  logic i_cfar_gate_req,
    output logic o_cfar_gate_en
);

  lh_ctx_cfg_t next_cfg;
  logic [NUM_CTX-1:0] ctx_live;
  logic [NUM_CTX-1:0] ctx_live_next;
  logic ctx_released;
  logic start_taken;
  logic start_skipped;
  logic [NUM_IRQ-1:0] irq_events;
  logic [NUM_GATES-1:0] cg_force;
  logic [NUM_GATES-1:0] gate_en;
  logic cycles_clear;
  logic [NUM_CYCLE_CNT-1:0] cycles_capture;
  logic [NUM_EVENT_CNT-1:0][31:0] event_count;
  logic [NUM_CYCLE_CNT-1:0][31:0] cycles_lo;
  logic [NUM_CYCLE_CNT-1:0][31:0] cycles_hi;
  logic [SEQ_W-1:0] frame_seq;
  logic [31:0] latency_last;
  logic [31:0] latency_max;
  logic ctrl_enable;
  logic ctrl_abort;

  // Interrupt sources
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_FRAME_DONE] = ctx_released;
    irq_events[IRQ_MAP_DONE] = i_map_hdr_done;
    irq_events[IRQ_SYM_DROPPED] = i_sym_dropped || i_sym_skipped;
    irq_events[IRQ_AXI_ERROR] = i_axi_error_burst;
    irq_events[IRQ_LIST_OVERFLOW] = i_list_overflow;
    irq_events[IRQ_REF_ERROR] = i_ref_error;
  end

  // Gate enables are the units' registered requests ORed with the overrides,
  // and nothing else may sit between a request and its enable.
  assign gate_en = cg_force | {i_cfar_gate_req, i_doppler_gate_req, i_xform_gate_req};
  assign o_xform_gate_en = gate_en[CG_XFORM_FORCE];
  assign o_doppler_gate_en = gate_en[CG_DOPPLER_FORCE];
  assign o_cfar_gate_en = gate_en[CG_CFAR_FORCE];

  assign o_next_flen = next_cfg.flen;

  lh_ctrl_regs #(
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pready     (o_apb_pready),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_irq            (o_irq),
      .o_enable         (ctrl_enable),
      .o_abort          (ctrl_abort),
      .o_marker_offset  (o_marker_offset),
      .o_cp_count       (o_cp_count),
      .o_cp_table       (o_cp_table),
      .o_ct_base        (o_ct_base),
      .o_map_base       (o_map_base),
      .o_list_base      (o_list_base),
      .o_chan_base      (o_chan_base),
      .o_cg_force       (cg_force),
      .o_cycles_clear   (cycles_clear),
      .o_cycles_capture (cycles_capture),
      .o_next_cfg       (next_cfg),
      .i_port_start     (i_port_start),
      .i_port_cancel    (i_port_cancel),
      .i_start_taken    (start_taken),
      .i_framer_running (i_framer_running),
      .i_busy           (i_busy),
      .i_axi_outstanding(i_axi_outstanding),
      .i_ctx_live       (ctx_live),
      .i_ctx_live_next  (ctx_live_next),
      .i_ctx_cfg        (o_ctx_cfg),
      .i_irq_events     (irq_events),
      .i_event_count    (event_count),
      .i_frame_seq      (frame_seq),
      .i_latency_last   (latency_last),
      .i_latency_max    (latency_max),
      .i_cycles_lo      (cycles_lo),
      .i_cycles_hi      (cycles_hi),
      .o_coef_tbl_valid (o_coef_tbl_valid),
      .o_coef_tbl_req   (o_coef_tbl_req),
      .i_coef_tbl_ready (i_coef_tbl_ready),
      .i_coef_tbl_rdata (i_coef_tbl_rdata),
      .o_win_tbl_valid  (o_win_tbl_valid),
      .o_win_tbl_req    (o_win_tbl_req),
      .i_win_tbl_ready  (i_win_tbl_ready),
      .i_win_tbl_rdata  (i_win_tbl_rdata)
  );

  // Run enable
  // The reference store restarts its frame numbers when the enable rises, so
  // a symbol of the previous run that still waits for its reference would
  // pair with a reference of the new run. While such symbols can exist (the
  // framer ran since the last abort and the block has not been idle since), a
  // rising ENABLE first sends an abort of our own once the framer is idle,
  // which drops them as an ABORT written while idle would, and reaches the
  // units a cycle after it. The enable may rise before the framer has
  // acknowledged the abort, as it may after a written ABORT, because the
  // transforms drop every symbol announced ahead of the acknowledgement.
  // The enable is held low in the flush cycle itself, because the last live
  // context can be released in the cycle the flush is judged, which clears
  // leftover_r together with the flush. CTRL.ENABLE reads as written
  // throughout.
  logic block_idle;
  logic leftover_r;
  logic flush_due;
  logic flush_r;
  logic run_enable_r;

  assign block_idle = !i_framer_running && !(|ctx_live) && !i_busy && !i_axi_outstanding;
  assign flush_due  = ctrl_enable && !run_enable_r && leftover_r && !i_framer_running && !o_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leftover_r <= 1'b0;
      flush_r <= 1'b0;
      run_enable_r <= 1'b0;
    end else begin
      leftover_r <= !o_abort && !i_abort_late && (i_framer_running || (leftover_r && !block_idle));
      flush_r <= flush_due;
      run_enable_r <= o_enable;
    end
  end

  assign o_enable = ctrl_enable && !flush_r && (run_enable_r || !leftover_r);
  assign o_abort  = ctrl_abort || flush_r;

  // An abort that the framer holds back until the frame it stops has started
  // reaches the contexts late, to flag that frame
  lh_ctrl_ctx #(
      .CFAR_EN      (CFAR_EN),
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) u_ctx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_next_cfg         (next_cfg),
      .i_abort            (o_abort || i_abort_late),
      .i_port_start       (i_port_start),
      .i_port_cancel      (i_port_cancel),
      .i_frame_start      (i_frame_start),
      .i_frame_stamp      (i_frame_stamp),
      .i_frame_end        (i_frame_end),
      .i_frame_end_ctx    (i_frame_end_ctx),
      .i_sym_dropped      (i_sym_dropped),
      .i_sym_dropped_ctx  (i_sym_dropped_ctx),
      .i_ct_axi_err       (i_ct_axi_err),
      .i_ct_axi_err_ctx   (i_ct_axi_err_ctx),
      .i_map_axi_err      (i_map_axi_err),
      .i_map_axi_err_ctx  (i_map_axi_err_ctx),
      .i_list_axi_err     (i_list_axi_err),
      .i_list_axi_err_ctx (i_list_axi_err_ctx),
      .i_list_overflow    (i_list_overflow),
      .i_list_overflow_ctx(i_list_overflow_ctx),
      .i_map_hdr_done     (i_map_hdr_done),
      .i_map_hdr_done_ctx (i_map_hdr_done_ctx),
      .i_list_hdr_done    (i_list_hdr_done),
      .i_list_hdr_done_ctx(i_list_hdr_done_ctx),
      .o_ctx_free         (o_ctx_free),
      .o_ctx_next         (o_ctx_next),
      .o_ctx_cfg          (o_ctx_cfg),
      .o_ctx_flags        (o_ctx_flags),
      .o_ctx_dropped      (o_ctx_dropped),
      .o_live             (ctx_live),
      .o_live_next        (ctx_live_next),
      .o_released         (ctx_released),
      .o_start_taken      (start_taken),
      .o_start_skipped    (start_skipped),
      .o_frame_seq        (frame_seq),
      .o_latency_last     (latency_last),
      .o_latency_max      (latency_max)
  );

  lh_ctrl_count u_count (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sym_framed     (i_sym_framed),
      .i_sym_skipped    (i_sym_skipped),
      .i_sym_done       (i_sym_done),
      .i_sym_dropped    (i_sym_dropped),
      .i_frame_skipped  (start_skipped),
      .i_ref_error      (i_ref_error),
      .i_axi_error_burst(i_axi_error_burst),
      .i_gate_en        (gate_en),
      .i_cycles_clear   (cycles_clear),
      .i_capture        (cycles_capture),
      .o_event_count    (event_count),
      .o_cycles_lo      (cycles_lo),
      .o_cycles_hi      (cycles_hi)
  );

  // PPROT carries no meaning here, and SYM_DONE is counted without its context
  logic unused;
  assign unused = ^{i_apb_pprot, i_sym_done_ctx};

`ifndef SYNTHESIS
  a_abort_clears_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> !o_enable);

  a_flush_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !i_framer_running);

  a_gate_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_xform_gate_req |-> o_xform_gate_en) and (i_doppler_gate_req |-> o_doppler_gate_en)
      and (i_cfar_gate_req |-> o_cfar_gate_en));

  if (!CFAR_EN) begin : g_no_cfar_check
    a_no_cfar_gate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfar_gate_req);

    a_no_list_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_list_axi_err);
  end
`endif

endmodule
