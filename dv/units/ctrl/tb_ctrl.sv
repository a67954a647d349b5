// Control unit testbench, checked every cycle against a model of the registers
module tb_ctrl #(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
);
  import lh_pkg::*;

  localparam int PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CYCLE_TOLERANCE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string test_name;

  always #(PERIOD / 2) clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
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

  logic port_start = 1'b0;
  logic port_cancel;
  logic frame_start = 1'b0;
  logic [STAMP_W-1:0] frame_stamp = '0;
  logic frame_end = 1'b0;
  logic [CTX_W-1:0] frame_end_ctx = '0;
  logic framer_running = 1'b0;
  logic sym_framed = 1'b0;
  logic sym_skipped = 1'b0;
  logic sym_done = 1'b0;
  logic [CTX_W-1:0] sym_done_ctx = '0;
  logic sym_dropped = 1'b0;
  logic [CTX_W-1:0] sym_dropped_ctx = '0;
  logic ref_error = 1'b0;
  logic ct_axi_err = 1'b0;
  logic [CTX_W-1:0] ct_axi_err_ctx = '0;
  logic map_axi_err = 1'b0;
  logic [CTX_W-1:0] map_axi_err_ctx = '0;
  logic list_axi_err = 1'b0;
  logic [CTX_W-1:0] list_axi_err_ctx = '0;
  logic axi_error_burst = 1'b0;
  logic map_hdr_done = 1'b0;
  logic [CTX_W-1:0] map_hdr_done_ctx = '0;
  logic list_hdr_done = 1'b0;
  logic [CTX_W-1:0] list_hdr_done_ctx = '0;
  logic list_overflow = 1'b0;
  logic [CTX_W-1:0] list_overflow_ctx = '0;
  logic busy = 1'b0;
  logic axi_outstanding = 1'b0;

  logic coef_valid;
  lh_tbl_req_t coef_req;
  logic coef_ready = 1'b0;
  logic [15:0] coef_rdata = '0;
  logic win_valid;
  lh_tbl_req_t win_req;
  logic win_ready = 1'b0;
  logic [15:0] win_rdata = '0;

  logic xform_req = 1'b0;
  logic doppler_req = 1'b0;
  logic cfar_req = 1'b0;
  logic xform_en;
  logic doppler_en;
  logic cfar_en;

  lh_ctrl #(
      .CFAR_EN      (CFAR_EN),
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_apb_psel         (psel),
      .i_apb_penable      (penable),
      .i_apb_pwrite       (pwrite),
      .i_apb_paddr        (paddr),
      .i_apb_pwdata       (pwdata),
      .i_apb_pstrb        (pstrb),
      .i_apb_pprot        (pprot),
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
      .i_port_start       (port_start),
      .i_port_cancel      (port_cancel),
      .i_frame_start      (frame_start),
      .i_frame_stamp      (frame_stamp),
      .i_frame_end        (frame_end),
      .i_frame_end_ctx    (frame_end_ctx),
      .i_framer_running   (framer_running),
      .i_abort_late       (1'b0),
      .i_sym_framed       (sym_framed),
      .i_sym_skipped      (sym_skipped),
      .i_sym_done         (sym_done),
      .i_sym_done_ctx     (sym_done_ctx),
      .i_sym_dropped      (sym_dropped),
      .i_sym_dropped_ctx  (sym_dropped_ctx),
      .i_ref_error        (ref_error),
      .i_ct_axi_err       (ct_axi_err),
      .i_ct_axi_err_ctx   (ct_axi_err_ctx),
      .i_map_axi_err      (map_axi_err),
      .i_map_axi_err_ctx  (map_axi_err_ctx),
      .i_list_axi_err     (list_axi_err),
      .i_list_axi_err_ctx (list_axi_err_ctx),
      .i_axi_error_burst  (axi_error_burst),
      .i_map_hdr_done     (map_hdr_done),
      .i_map_hdr_done_ctx (map_hdr_done_ctx),
      .i_list_hdr_done    (list_hdr_done),
      .i_list_hdr_done_ctx(list_hdr_done_ctx),
      .i_list_overflow    (list_overflow),
      .i_list_overflow_ctx(list_overflow_ctx),
      .i_busy             (busy),
      .i_axi_outstanding  (axi_outstanding),
      .o_coef_tbl_valid   (coef_valid),
      .o_coef_tbl_req     (coef_req),
      .i_coef_tbl_ready   (coef_ready),
      .i_coef_tbl_rdata   (coef_rdata),
      .o_win_tbl_valid    (win_valid),
      .o_win_tbl_req      (win_req),
      .i_win_tbl_ready    (win_ready),
      .i_win_tbl_rdata    (win_rdata),
      .i_xform_gate_req   (xform_req),
      .o_xform_gate_en    (xform_en),
      .i_doppler_gate_req (doppler_req),
      .o_doppler_gate_en  (doppler_en),
      .i_cfar_gate_req    (cfar_req),
      .o_cfar_gate_en     (cfar_en)
  );

  // Ingest side of the port start
  // As the framer does, we cancel a start seen in T exactly when an abort
  // reaches us in T + 1. The framer holds the time of T on the stamp from
  // T + 1 on. We scramble the stamp in every other cycle instead, so that a
  // snapshot taken in any cycle but T + 1 shows.
  logic start_seen_r = 1'b0;
  logic [STAMP_W-1:0] time_base = {$urandom, $urandom};

  always @(posedge clk) begin
    start_seen_r <= rst_n && port_start;
    time_base <= time_base + 1'b1;
    frame_stamp <= port_start ? time_base : {$urandom, $urandom};
  end

  assign port_cancel = start_seen_r && abort;

  `include "tb_ctrl_model.svh"
  `include "tb_ctrl_tests.svh"

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_ctrl: cycle watchdog expired in test %s", test_name);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    $display("tb_ctrl: test %s, CFAR_EN %0d, MAP_EXPORT_EN %0d", test_name, CFAR_EN, MAP_EXPORT_EN);
    run_test(test_name);
    repeat (5) tick();
    if (model_checks == 0) fail("the model made no checks");
    $display("tb_ctrl: %0d model checks, %0d errors", model_checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_ctrl: %0d errors", errors);
    $finish;
  end

endmodule
