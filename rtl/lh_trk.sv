// Kalman tracker
//
// The control unit runs on the free clock and requests the datapath clock
// from a flop. Fetch, predict, association, update and the track list writer
// run on the gated clock and take their turns in the phases that control
// sequences, so each RAM has one reader at a time and its read ports are
// simply joined here. Fetch owns the AXI read channels and the writer the
// write channels, so the one master needs no arbiter.
module lh_trk
  import lh_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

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

  // Control to datapath
  logic job_start;
  lh_trk_job_t job;
  lh_trk_cfg_t cfg;
  logic abort;
  logic predict_start;
  logic assoc_start;
  logic update_start;
  logic finish;
  logic clear;
  logic [TIME_W-1:0] last_ts;
  logic last_ts_valid;
  logic [ID_COUNT_W-1:0] id_next;
  logic cg_en;
  logic gclk;

  // Datapath to control
  logic info_valid;
  lh_trk_list_info_t info;
  logic fetch_done;
  lh_trk_fetch_result_t fetch_result;
  logic predict_done;
  logic assoc_done;
  logic update_done;
  lh_trk_update_result_t update_result;
  logic clear_done;
  logic job_done;
  lh_trk_hdr_flags_t done_flags;
  logic done_header_error;
  logic fetch_axi_error;
  logic wr_axi_error;

  // Handshakes from gated flops, before the reset mask
  logic fetch_arvalid;
  logic fetch_rready;
  logic wr_awvalid;
  logic wr_wvalid;
  logic wr_bready;

  // Measurement RAM port, shared by association and update
  logic meas_rd_en;
  logic [ENTRY_W-1:0] meas_rd_addr;
  lh_trk_meas_t meas_rd_data;
  logic assoc_meas_rd_en;
  logic [ENTRY_W-1:0] assoc_meas_rd_addr;
  logic update_meas_rd_en;
  logic [ENTRY_W-1:0] update_meas_rd_addr;
  logic gate_rd_data;

  // Working set port, shared by association and update
  logic ws_rd_en;
  logic [SLOT_W-1:0] ws_rd_addr;
  lh_trk_ws_t ws_rd_data;
  logic assoc_ws_rd_en;
  logic [SLOT_W-1:0] assoc_ws_rd_addr;
  logic update_ws_rd_en;
  logic [SLOT_W-1:0] update_ws_rd_addr;

  // Track table port, read by predict
  logic tbl_rd_en;
  logic [SLOT_W-1:0] tbl_rd_addr;
  lh_trk_track_t tbl_rd_data;

  // Slot flags and association results
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] confirmed;
  logic [SLOTS-1:0] gated;
  logic [SLOTS-1:0] det_bad;
  lh_trk_assign_t [SLOTS-1:0] assign_result;

  // Track list entries
  logic entry_valid;
  logic entry_ready;
  lh_trk_entry_t entry;

  lh_trk_ctrl u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pready       (o_apb_pready),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_irq              (o_irq),
      .o_job_start        (job_start),
      .o_job              (job),
      .o_cfg              (cfg),
      .o_abort            (abort),
      .o_predict_start    (predict_start),
      .o_assoc_start      (assoc_start),
      .o_update_start     (update_start),
      .o_finish           (finish),
      .o_clear            (clear),
      .o_last_ts          (last_ts),
      .o_last_ts_valid    (last_ts_valid),
      .o_id_next          (id_next),
      .i_info_valid       (info_valid),
      .i_info             (info),
      .i_fetch_done       (fetch_done),
      .i_fetch_result     (fetch_result),
      .i_predict_done     (predict_done),
      .i_assoc_done       (assoc_done),
      .i_update_done      (update_done),
      .i_update_result    (update_result),
      .i_clear_done       (clear_done),
      .i_job_done         (job_done),
      .i_done_flags       (done_flags),
      .i_done_header_error(done_header_error),
      .i_fetch_axi_error  (fetch_axi_error),
      .i_wr_axi_error     (wr_axi_error),
      .o_cg_en            (cg_en)
  );

  lh_clock_gate u_clock_gate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (cg_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  lh_trk_fetch u_fetch (
      .i_clk          (gclk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (job_start),
      .i_job          (job),
      .i_cfg          (cfg),
      .i_last_ts      (last_ts),
      .i_last_ts_valid(last_ts_valid),
      .i_abort        (abort),
      .o_axi_arvalid  (fetch_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (fetch_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .o_info_valid   (info_valid),
      .o_info         (info),
      .o_done         (fetch_done),
      .o_result       (fetch_result),
      .i_meas_rd_en   (meas_rd_en),
      .i_meas_rd_addr (meas_rd_addr),
      .o_meas_rd_data (meas_rd_data),
      .o_axi_error    (fetch_axi_error)
  );

  lh_trk_predict u_predict (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_start       (predict_start),
      .i_cfg         (cfg),
      .i_fetch_result(fetch_result),
      .i_abort       (abort),
      .i_live        (live),
      .o_tbl_rd_en   (tbl_rd_en),
      .o_tbl_rd_addr (tbl_rd_addr),
      .i_tbl_rd_data (tbl_rd_data),
      .i_ws_rd_en    (ws_rd_en),
      .i_ws_rd_addr  (ws_rd_addr),
      .o_ws_rd_data  (ws_rd_data),
      .o_gated       (gated),
      .o_det_bad     (det_bad),
      .o_done        (predict_done)
  );

  lh_trk_assoc u_assoc (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_start       (assoc_start),
      .i_cfg         (cfg),
      .i_fetch_result(fetch_result),
      .i_abort       (abort),
      .i_gated       (gated),
      .i_confirmed   (confirmed),
      .o_meas_rd_en  (assoc_meas_rd_en),
      .o_meas_rd_addr(assoc_meas_rd_addr),
      .i_meas_rd_data(meas_rd_data),
      .o_ws_rd_en    (assoc_ws_rd_en),
      .o_ws_rd_addr  (assoc_ws_rd_addr),
      .i_ws_rd_data  (ws_rd_data),
      .o_assign      (assign_result),
      .i_gate_rd_en  (update_meas_rd_en),
      .i_gate_rd_addr(update_meas_rd_addr),
      .o_gate_rd_data(gate_rd_data),
      .o_done        (assoc_done)
  );

  lh_trk_update u_update (
      .i_clk         (gclk),
      .i_rst_n       (i_rst_n),
      .i_start       (update_start),
      .i_cfg         (cfg),
      .i_fetch_result(fetch_result),
      .i_id_next     (id_next),
      .i_clear       (clear),
      .o_clear_done  (clear_done),
      .i_tbl_rd_en   (tbl_rd_en),
      .i_tbl_rd_addr (tbl_rd_addr),
      .o_tbl_rd_data (tbl_rd_data),
      .o_live        (live),
      .o_confirmed   (confirmed),
      .i_gated       (gated),
      .i_det_bad     (det_bad),
      .i_assign      (assign_result),
      .o_ws_rd_en    (update_ws_rd_en),
      .o_ws_rd_addr  (update_ws_rd_addr),
      .i_ws_rd_data  (ws_rd_data),
      .o_meas_rd_en  (update_meas_rd_en),
      .o_meas_rd_addr(update_meas_rd_addr),
      .i_meas_rd_data(meas_rd_data),
      .i_gate_rd_data(gate_rd_data),
      .o_entry_valid (entry_valid),
      .i_entry_ready (entry_ready),
      .o_entry       (entry),
      .o_done        (update_done),
      .o_result      (update_result)
  );

  lh_trk_wr u_wr (
      .i_clk              (gclk),
      .i_rst_n            (i_rst_n),
      .i_job_start        (job_start),
      .i_job              (job),
      .i_abort            (abort),
      .i_info_valid       (info_valid),
      .i_info             (info),
      .i_fetch_done       (fetch_done),
      .i_fetch_result     (fetch_result),
      .i_update_done      (update_done),
      .i_update_result    (update_result),
      .i_entry_valid      (entry_valid),
      .o_entry_ready      (entry_ready),
      .i_entry            (entry),
      .i_finish           (finish),
      .o_axi_awvalid      (wr_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_wvalid       (wr_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (wr_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_job_done         (job_done),
      .o_done_flags       (done_flags),
      .o_done_header_error(done_header_error),
      .o_axi_error        (wr_axi_error)
  );

  // Shared read ports
  assign meas_rd_en    = assoc_meas_rd_en || update_meas_rd_en;
  assign meas_rd_addr  = assoc_meas_rd_en ? assoc_meas_rd_addr : update_meas_rd_addr;
  assign ws_rd_en      = assoc_ws_rd_en || update_ws_rd_en;
  assign ws_rd_addr    = assoc_ws_rd_en ? assoc_ws_rd_addr : update_ws_rd_addr;

  // The handshakes come from gated flops, which hold whatever they powered up
  // with until the first reset edge, so the reset masks them.
  assign o_axi_arvalid = fetch_arvalid && i_rst_n;
  assign o_axi_rready  = fetch_rready && i_rst_n;
  assign o_axi_awvalid = wr_awvalid && i_rst_n;
  assign o_axi_wvalid  = wr_wvalid && i_rst_n;
  assign o_axi_bready  = wr_bready && i_rst_n;

  // One reader a RAM
  a_meas_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(assoc_meas_rd_en && update_meas_rd_en));
  a_ws_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(assoc_ws_rd_en && update_ws_rd_en));

endmodule
