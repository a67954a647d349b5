// CFAR detector: decision pipeline on a gated clock and the detection list writer
//
// The unit takes one frame at a time. A frame record starts the list writer on
// the free clock and, unless the frame has headers only, the decision core on
// the gated clock. Cells wait in a short FIFO on the free clock, so the port
// keeps taking one per clock while the gate opens. The gate is requested a
// cycle ahead, while the core has a start, a cell or its done to take, or
// reports pending work.
module lh_cfar
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // Frame records and cells from the Doppler engine
    input  logic                      i_frame_valid,
    output logic                      o_frame_ready,
    input  lh_be_frame_t              i_frame,
    input  logic                      i_cell_valid,
    output logic                      o_cell_ready,
    input  logic         [CELL_W-1:0] i_cell_data,
    input  lh_cell_tag_t              i_cell_tag,

    // Settings and per-context state
    input logic            [ ADDR_W-1:0] i_list_base,
    input lh_ctx_cfg_t     [NUM_CTX-1:0] i_ctx_cfg,
    input lh_frame_flags_t [NUM_CTX-1:0] i_ctx_flags,

    // Master port client
    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output lh_axi_req_t                  o_wr_req,
    output logic                         o_w_valid,
    input  logic                         i_w_ready,
    output logic        [AXI_DATA_W-1:0] o_w_data,
    output logic                         o_w_last,
    input  logic                         i_b_valid,
    input  logic        [           1:0] i_b_resp,

    output logic             o_hdr_done,
    output logic [CTX_W-1:0] o_hdr_done_ctx,
    output logic             o_overflow,
    output logic [CTX_W-1:0] o_overflow_ctx,
    output logic             o_axi_err,
    output logic [CTX_W-1:0] o_axi_err_ctx,
    output logic             o_gate_req,
    input  logic             i_gate_en,
    output logic             o_busy
);

  localparam int CELL_FIFO_DEPTH = 2;
  localparam int CELL_FIFO_W = CELL_W + $bits(lh_cell_tag_t);
  localparam int CELL_COUNT_W = $clog2(CELL_FIFO_DEPTH + 1);

  logic gclk;
  logic core_clocked;

  // Frame record
  logic list_frame_ready;
  logic frame_take;
  lh_flen_e flen_r;
  logic signed [EXP_W-1:0] frame_exp_r;
  lh_cfar_cfg_t cfg_r;
  logic [CTX_W-1:0] ctx_r;

  // Core control
  logic start_pending_r;
  logic core_active_r;
  logic core_start;
  logic core_done_seen;
  logic gate_req_r;
  logic gate_req_nxt;

  // Cell FIFO
  logic cell_push;
  logic cell_pop;
  logic cells_next;
  logic cell_fifo_empty;
  logic cell_fifo_full;
  logic [CELL_COUNT_W-1:0] cell_count;
  logic [CELL_W-1:0] core_cell_data;
  lh_cell_tag_t core_cell_tag;

  // Core ports
  logic core_cell_valid;
  logic core_cell_ready;
  logic core_det_valid;
  logic core_det_ready;
  lh_det_t core_det;
  logic core_done;
  logic core_pending;
  logic list_det_ready;
  logic list_busy;

  lh_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_gate_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // Frame records, one frame at a time
  assign o_frame_ready = list_frame_ready;
  assign frame_take = i_frame_valid && list_frame_ready;

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      flen_r      <= i_frame.flen;
      frame_exp_r <= i_frame.frame_exp;
      cfg_r       <= i_ctx_cfg[i_frame.ctx].cfar;
      ctx_r       <= i_frame.ctx;
    end
  end

  // The test enable opens the gate without i_gate_en, so every transfer with
  // the core is qualified by both. A transfer is then seen by both sides or by
  // neither.
  assign core_clocked = i_gate_en || i_test_en;

  // Core start and done
  assign core_start = start_pending_r && core_clocked;
  assign core_done_seen = core_active_r && core_done && core_clocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pending_r <= 1'b0;
      core_active_r   <= 1'b0;
    end else begin
      if (frame_take) start_pending_r <= !i_frame.headers_only;
      else if (core_start) start_pending_r <= 1'b0;

      if (core_start) core_active_r <= 1'b1;
      else if (core_done_seen) core_active_r <= 1'b0;
    end
  end

  // Cells of the current frame, into the FIFO from the record on
  assign o_cell_ready = !cell_fifo_full && (start_pending_r || core_active_r) && i_rst_n;
  assign cell_push = i_cell_valid && o_cell_ready;

  lh_fifo #(
      .WIDTH(CELL_FIFO_W),
      .DEPTH(CELL_FIFO_DEPTH)
  ) u_cells (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cell_push),
      .i_wdata({i_cell_tag, i_cell_data}),
      .i_pop  (cell_pop),
      .o_rdata({core_cell_tag, core_cell_data}),
      .o_empty(cell_fifo_empty),
      .o_full (cell_fifo_full),
      .o_count(cell_count)
  );

  // Cells and detections move only in clocked cycles
  assign core_cell_valid = !cell_fifo_empty && core_active_r;
  assign cell_pop = core_cell_valid && core_cell_ready && core_clocked;
  assign core_det_ready = list_det_ready && core_clocked;

  assign cells_next = cell_push || (cell_count > CELL_COUNT_W'(1)) ||
      (cell_count == CELL_COUNT_W'(1) && !cell_pop);

  // Gate request, decided a cycle ahead
  always_comb begin
    gate_req_nxt = 1'b0;
    if (frame_take && !i_frame.headers_only) gate_req_nxt = 1'b1;
    if (start_pending_r && !core_start) gate_req_nxt = 1'b1;
    if ((core_start || core_active_r) && cells_next) gate_req_nxt = 1'b1;
    if (core_active_r) begin
      if (core_pending || core_done) gate_req_nxt = 1'b1;
      if (core_done_seen) gate_req_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_req_r <= 1'b0;
    else gate_req_r <= gate_req_nxt;
  end

  assign o_gate_req = gate_req_r;

  lh_cfar_core u_core (
      .i_clk       (gclk),
      .i_rst_n     (i_rst_n),
      .i_start     (core_start),
      .i_flen      (flen_r),
      .i_frame_exp (frame_exp_r),
      .i_cfg       (cfg_r),
      .i_cell_valid(core_cell_valid),
      .o_cell_ready(core_cell_ready),
      .i_cell_data (core_cell_data),
      .i_cell_tag  (core_cell_tag),
      .o_det_valid (core_det_valid),
      .i_det_ready (core_det_ready),
      .o_det       (core_det),
      .o_done      (core_done),
      .o_pending   (core_pending)
  );

  lh_cfar_list u_list (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_valid (i_frame_valid),
      .o_frame_ready (list_frame_ready),
      .i_frame       (i_frame),
      .i_det_valid   (core_det_valid && core_active_r && core_clocked),
      .o_det_ready   (list_det_ready),
      .i_det         (core_det),
      .i_det_done    (core_done_seen),
      .i_list_base   (i_list_base),
      .i_ctx_cfg     (i_ctx_cfg),
      .i_ctx_flags   (i_ctx_flags),
      .o_wr_req_valid(o_wr_req_valid),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_req      (o_wr_req),
      .o_w_valid     (o_w_valid),
      .i_w_ready     (i_w_ready),
      .o_w_data      (o_w_data),
      .o_w_last      (o_w_last),
      .i_b_valid     (i_b_valid),
      .i_b_resp      (i_b_resp),
      .o_hdr_done    (o_hdr_done),
      .o_hdr_done_ctx(o_hdr_done_ctx),
      .o_overflow    (o_overflow),
      .o_overflow_ctx(o_overflow_ctx),
      .o_axi_err     (o_axi_err),
      .o_axi_err_ctx (o_axi_err_ctx),
      .o_busy        (list_busy)
  );

  assign o_busy = list_busy || start_pending_r || core_active_r;

`ifndef SYNTHESIS
  // Core handshakes only in clocked cycles
  a_start_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_start |-> core_clocked);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_start |-> !core_active_r);
  a_det_clocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_det_valid && core_det_ready |-> core_clocked);

  // Cells belong to the frame being decided
  a_cell_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cell_push |-> i_cell_tag.ctx == ctx_r);
  a_cell_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cell_valid |-> start_pending_r || core_active_r);
  a_cells_held_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cell_fifo_empty |-> start_pending_r || core_active_r);
  a_gate_for_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cell_fifo_empty && core_active_r |-> o_gate_req);

  // One frame at a time, and the core finishes before its list does
  a_frame_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_take |-> !start_pending_r && !core_active_r);
  a_core_before_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_done |-> !core_active_r);
  a_gate_for_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_req |-> $past(
      start_pending_r || core_active_r || frame_take
  ));
`endif

endmodule
