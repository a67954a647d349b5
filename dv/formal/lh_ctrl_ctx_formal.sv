// Formal harness of the frame contexts: ingest, header writers and a context model
module lh_ctrl_ctx_formal
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_abort,
    input logic             i_port_start,
    input logic             i_port_cancel,
    input logic             i_frame_start,
    input logic             i_frame_end,
    input logic [CTX_W-1:0] i_frame_end_ctx,
    input logic             i_sym_dropped,
    input logic [CTX_W-1:0] i_sym_dropped_ctx,
    input logic             i_ct_axi_err,
    input logic [CTX_W-1:0] i_ct_axi_err_ctx,
    input logic             i_map_axi_err,
    input logic [CTX_W-1:0] i_map_axi_err_ctx,
    input logic             i_list_axi_err,
    input logic [CTX_W-1:0] i_list_axi_err_ctx,
    input logic             i_list_overflow,
    input logic [CTX_W-1:0] i_list_overflow_ctx,
    input logic             i_map_hdr_done,
    input logic [CTX_W-1:0] i_map_hdr_done_ctx,
    input logic             i_list_hdr_done,
    input logic [CTX_W-1:0] i_list_hdr_done_ctx
);

  logic ctx_free;
  logic [CTX_W-1:0] ctx_next;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  lh_frame_flags_t [NUM_CTX-1:0] ctx_flags;
  logic [NUM_CTX-1:0][15:0] ctx_dropped;
  logic [NUM_CTX-1:0] live;
  logic [NUM_CTX-1:0] live_next;
  logic released;
  logic start_taken;
  logic start_skipped;
  logic [SEQ_W-1:0] frame_seq;
  logic [31:0] latency_last;
  logic [31:0] latency_max;

  lh_ctrl_ctx #(
      .CFAR_EN(CFAR_EN),
      .MAP_EXPORT_EN(MAP_EXPORT_EN)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_next_cfg         ('0),
      .i_abort            (i_abort),
      .i_port_start       (i_port_start),
      .i_port_cancel      (i_port_cancel),
      .i_frame_start      (i_frame_start),
      .i_frame_stamp      ('0),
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
      .o_ctx_free         (ctx_free),
      .o_ctx_next         (ctx_next),
      .o_ctx_cfg          (ctx_cfg),
      .o_ctx_flags        (ctx_flags),
      .o_ctx_dropped      (ctx_dropped),
      .o_live             (live),
      .o_live_next        (live_next),
      .o_released         (released),
      .o_start_taken      (start_taken),
      .o_start_skipped    (start_skipped),
      .o_frame_seq        (frame_seq),
      .o_latency_last     (latency_last),
      .o_latency_max      (latency_max)
  );

  // Context model: a start seen at the port is judged on the contexts left
  // after the releases of its cycle, and takes the lowest free one in the
  // next cycle unless it is cancelled there. A taken context owes one header
  // per built writer and is the frame's own until the last one is
  // acknowledged.
  logic [NUM_CTX-1:0] map_done_vec;
  logic [NUM_CTX-1:0] list_done_vec;
  logic [NUM_CTX-1:0] map_owed_r;
  logic [NUM_CTX-1:0] list_owed_r;
  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] owned_kept;
  logic [NUM_CTX-1:0] owned_after;
  logic kept_free;
  logic [CTX_W-1:0] kept_lowest;
  logic [NUM_CTX-1:0] start_vec;
  logic [NUM_CTX-1:0] take_vec;
  logic confirm;
  logic pending_r;
  logic pending_free_r;
  logic [CTX_W-1:0] pending_ctx_r;
  logic held_r;
  logic held_free_r;
  logic [CTX_W-1:0] held_ctx_r;

  always @(*) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      map_done_vec[c]  = i_map_hdr_done && i_map_hdr_done_ctx == CTX_W'(c);
      list_done_vec[c] = i_list_hdr_done && i_list_hdr_done_ctx == CTX_W'(c);
    end

    owned = map_owed_r | list_owed_r;
    owned_kept = (map_owed_r & ~map_done_vec) | (list_owed_r & ~list_done_vec);
    kept_free = owned_kept != '1;
    kept_lowest = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) if (!owned_kept[c]) kept_lowest = CTX_W'(c);

    confirm = pending_r && !i_port_cancel;
    for (int c = 0; c < NUM_CTX; c++) begin
      take_vec[c]  = confirm && pending_free_r && pending_ctx_r == CTX_W'(c);
      start_vec[c] = i_port_start && kept_free && kept_lowest == CTX_W'(c);
    end
    owned_after = owned_kept | take_vec;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_owed_r     <= '0;
      list_owed_r    <= '0;
      pending_r      <= 1'b0;
      pending_free_r <= 1'b0;
      pending_ctx_r  <= '0;
      held_r         <= 1'b0;
      held_free_r    <= 1'b0;
      held_ctx_r     <= '0;
    end else begin
      map_owed_r  <= (map_owed_r & ~map_done_vec) | (MAP_EXPORT_EN ? take_vec : '0);
      list_owed_r <= (list_owed_r & ~list_done_vec) | (CFAR_EN ? take_vec : '0);
      pending_r   <= i_port_start;
      if (i_port_start) begin
        pending_free_r <= kept_free;
        pending_ctx_r  <= kept_lowest;
      end
      if (confirm) begin
        held_r      <= 1'b1;
        held_free_r <= pending_free_r;
        held_ctx_r  <= pending_ctx_r;
      end else if (i_frame_start) begin
        held_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  // Start in reset
  // The ingest sees one start at a time: none in the cycle after a start or
  // while a start waits for its frame start, a cancel only in the cycle after
  // the start, and a frame start only for a taken start. Header writers
  // acknowledge only headers they owe.
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_port_start) assume (!pending_r && !held_r);
    if (i_rst_n && i_port_cancel) assume (pending_r);
    if (i_rst_n && i_frame_start) assume (held_r);
    if (i_rst_n && i_map_hdr_done) assume (map_owed_r[i_map_hdr_done_ctx]);
    if (i_rst_n && i_list_hdr_done) assume (list_owed_r[i_list_hdr_done_ctx]);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Live exactly while a header is owed
      assert (live == owned);
      assert (released == ((owned & ~owned_kept) != '0));

      // The confirmed start takes exactly the context judged free in its
      // port cycle, and nothing else becomes live
      if (!i_port_start) assert (live_next == owned_after);

      // A start seen now holds the context it was judged on
      if (i_port_start) assert (live_next == (owned_after | start_vec));

      // Taken and skipped starts
      assert (start_taken == confirm);
      assert (start_skipped == (confirm && !pending_free_r));

      // The framer gets the decision of its start
      if (i_frame_start) assert (ctx_free == held_free_r);
      if (i_frame_start && held_free_r) assert (ctx_next == held_ctx_r);
    end
  end
`endif

endmodule
