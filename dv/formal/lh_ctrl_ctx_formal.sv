// Formal harness of the frame contexts: header writers and a context model
module lh_ctrl_ctx_formal
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_abort,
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
      .o_frame_seq        (frame_seq),
      .o_latency_last     (latency_last),
      .o_latency_max      (latency_max)
  );

  // Context model: a frame that takes a context owes one header per built
  // writer, and the context is its own until the last one is acknowledged
  logic take;
  logic [NUM_CTX-1:0] take_vec;
  logic [NUM_CTX-1:0] map_done_vec;
  logic [NUM_CTX-1:0] list_done_vec;
  logic [NUM_CTX-1:0] map_owed_r;
  logic [NUM_CTX-1:0] list_owed_r;
  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] owned_after;

  assign take = i_frame_start && ctx_free;

  always @(*) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      take_vec[c] = take && ctx_next == CTX_W'(c);
      map_done_vec[c] = i_map_hdr_done && i_map_hdr_done_ctx == CTX_W'(c);
      list_done_vec[c] = i_list_hdr_done && i_list_hdr_done_ctx == CTX_W'(c);
    end
  end

  assign owned = map_owed_r | list_owed_r;
  assign owned_after = ((map_owed_r & ~map_done_vec) | (list_owed_r & ~list_done_vec)) | take_vec;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_owed_r  <= '0;
      list_owed_r <= '0;
    end else begin
      map_owed_r  <= (map_owed_r & ~map_done_vec) | (MAP_EXPORT_EN ? take_vec : '0);
      list_owed_r <= (list_owed_r & ~list_done_vec) | (CFAR_EN ? take_vec : '0);
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  // Start in reset, and header writers acknowledge only headers they owe
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_map_hdr_done) assume (map_owed_r[i_map_hdr_done_ctx]);
    if (i_rst_n && i_list_hdr_done) assume (list_owed_r[i_list_hdr_done_ctx]);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Live exactly while a header is owed
      assert (live == owned);

      // The offered context is free, and free is offered when one exists
      if (ctx_free) assert (!owned[ctx_next]);
      assert (ctx_free == (owned != '1));

      // A frame start takes exactly the offered context, and nothing else
      // becomes live
      assert (live_next == owned_after);
      assert (released == ((owned & ~owned_after) != '0));
      if (take) assert (!owned[ctx_next]);
    end
  end
`endif

endmodule
