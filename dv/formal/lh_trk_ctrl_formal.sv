// Formal harness of the tracker control unit: an APB master and the datapath around it
module lh_trk_ctrl_formal
  import lh_trk_pkg::*;
#(
    localparam int INDEX_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [INDEX_W-1:0] i_watch,

    // APB master
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,

    // Datapath events
    input logic i_info_valid,
    input logic i_fetch_done,
    input logic i_fetch_usable,
    input logic i_predict_done,
    input logic i_assoc_done,
    input logic i_update_done,
    input logic i_clear_done,
    input logic i_job_done,
    input logic i_fetch_axi_error,
    input logic i_wr_axi_error
);

  // Design under test
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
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
  lh_trk_fetch_result_t fetch_result;

  always_comb begin
    fetch_result = '0;
    fetch_result.usable = i_fetch_usable;
  end

  lh_trk_ctrl u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (3'b000),
      .o_apb_prdata       (prdata),
      .o_apb_pready       (pready),
      .o_apb_pslverr      (pslverr),
      .o_irq              (irq),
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
      .i_info_valid       (i_info_valid),
      .i_info             ('0),
      .i_fetch_done       (i_fetch_done),
      .i_fetch_result     (fetch_result),
      .i_predict_done     (i_predict_done),
      .i_assoc_done       (i_assoc_done),
      .i_update_done      (i_update_done),
      .i_update_result    ('0),
      .i_clear_done       (i_clear_done),
      .i_job_done         (i_job_done),
      .i_done_flags       ('0),
      .i_done_header_error(1'b0),
      .i_fetch_axi_error  (i_fetch_axi_error),
      .i_wr_axi_error     (i_wr_axi_error),
      .o_cg_en            (cg_en)
  );

  lh_trk_ctrl_props #(
      .INDEX_W   (INDEX_W),
      .FIELD_BITS(1)
  ) u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_watch      (i_watch),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_job_start  (job_start),
      .o_job        (job),
      .o_clear      (clear),
      .i_job_done   (i_job_done),
      .i_clear_done (i_clear_done)
  );

  // Previous APB cycle
  logic setup_r;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic pwrite_r;
  logic [APB_DATA_W-1:0] pwdata_r;
  logic [3:0] pstrb_r;
  logic [INDEX_W-1:0] watch_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) setup_r <= 1'b0;
    else setup_r <= i_apb_psel && !i_apb_penable;
    paddr_r  <= i_apb_paddr;
    pwrite_r <= i_apb_pwrite;
    pwdata_r <= i_apb_pwdata;
    pstrb_r  <= i_apb_pstrb;
    watch_r  <= i_watch;
  end

`ifdef FORMAL
  // Sequencer phases, numbered as in the unit's phase_e
  localparam logic [2:0] PH_FETCH = 3'd1;
  localparam logic [2:0] PH_PREDICT = 3'd2;
  localparam logic [2:0] PH_ASSOC = 3'd3;
  localparam logic [2:0] PH_UPDATE = 3'd4;
  localparam logic [2:0] PH_STOP = 3'd5;
  localparam logic [2:0] PH_FINISH = 3'd6;
  localparam logic [2:0] PH_CLEAR = 3'd7;

  logic [2:0] phase;
  logic init_r = 1'b1;

  assign phase = u_dut.phase_r;

  always @(posedge i_clk) init_r <= 1'b0;

  // Each event of the datapath comes only in the phase that waits for it,
  // as the unit's own checks require
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assume (i_watch == watch_r);

    // APB: a setup phase is followed by its access phase, and an access
    // phase only follows its setup phase
    if (i_apb_penable) assume (i_apb_psel);
    if (i_rst_n && setup_r) begin
      assume (i_apb_psel && i_apb_penable);
      assume (i_apb_paddr == paddr_r && i_apb_pwrite == pwrite_r);
      assume (i_apb_pwdata == pwdata_r && i_apb_pstrb == pstrb_r);
    end
    if (i_rst_n && i_apb_penable) assume (setup_r);

    if (i_rst_n) begin
      if (i_fetch_done) assume (phase == PH_FETCH);
      if (i_predict_done) assume (phase inside {PH_PREDICT, PH_STOP});
      if (i_assoc_done) assume (phase inside {PH_ASSOC, PH_STOP});
      if (i_update_done) assume (phase == PH_UPDATE);
      if (i_job_done) assume (phase == PH_FINISH);
      if (i_clear_done) assume (phase == PH_CLEAR);
    end
  end
`endif

`ifdef CHECK_REACH
  // Reach: the watched push starts, also after an ABORT passed a queued job,
  // and a push is refused with two jobs queued
  logic passed_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) passed_r <= 1'b0;
    else if (u_props.abort_setup && u_props.queued_now != '0) passed_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (u_props.watch_start && u_props.watch_in_r);
      cover (u_props.watch_start && passed_r);
      cover (u_props.refused);
    end
  end
`endif

  logic unused;
  assign unused = ^{prdata, irq, cfg, abort, predict_start, assoc_start, update_start, finish,
                    last_ts, last_ts_valid, id_next, cg_en};

endmodule
