// Context ownership checks, bound into every lh_ctrl_ctx of a simulation
module lh_ctrl_ctx_props
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_port_start,
    input logic               i_port_cancel,
    input logic               i_frame_start,
    input logic               i_map_hdr_done,
    input logic [  CTX_W-1:0] i_map_hdr_done_ctx,
    input logic               i_list_hdr_done,
    input logic [  CTX_W-1:0] i_list_hdr_done_ctx,
    input logic               o_ctx_free,
    input logic [  CTX_W-1:0] o_ctx_next,
    input logic [NUM_CTX-1:0] o_live,
    input logic [NUM_CTX-1:0] o_live_next,
    input logic               o_released,
    input logic               o_start_taken,
    input logic               o_start_skipped
);

  // A start seen at the port is judged on the contexts left after the
  // releases of its cycle, and takes the lowest free one a cycle later
  // unless it is cancelled there. A taken context owes one header per built
  // writer.
  logic [NUM_CTX-1:0] map_done_vec;
  logic [NUM_CTX-1:0] list_done_vec;
  logic [NUM_CTX-1:0] map_owed_r;
  logic [NUM_CTX-1:0] list_owed_r;
  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] owned_kept;
  logic [NUM_CTX-1:0] owned_after;
  logic [NUM_CTX-1:0] start_vec;
  logic [NUM_CTX-1:0] take_vec;
  logic kept_free;
  logic [CTX_W-1:0] kept_lowest;
  logic pending_r;
  logic pending_free_r;
  logic [CTX_W-1:0] pending_ctx_r;
  logic confirm;
  logic held_r;
  logic held_free_r;
  logic [CTX_W-1:0] held_ctx_r;

  always_comb begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_owed_r  <= '0;
      list_owed_r <= '0;
      pending_r   <= 1'b0;
      held_r      <= 1'b0;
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

  // Live exactly while a header is owed
  a_live_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live == owned);

  // A start takes exactly the context judged free in its port cycle, and
  // holds it against base writes from then on
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live_next == (owned_after | start_vec));
  a_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start_taken == confirm && o_start_skipped == (confirm && !pending_free_r));
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_released == ((owned & ~owned_kept) != '0));

  // The framer starts only a taken frame, and gets its decision
  a_frame_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start |-> held_r && o_ctx_free == held_free_r && (!held_free_r || o_ctx_next == held_ctx_r));

endmodule

bind lh_ctrl_ctx lh_ctrl_ctx_props #(
    .CFAR_EN(CFAR_EN),
    .MAP_EXPORT_EN(MAP_EXPORT_EN)
) u_ctx_props (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_port_start       (i_port_start),
    .i_port_cancel      (i_port_cancel),
    .i_frame_start      (i_frame_start),
    .i_map_hdr_done     (i_map_hdr_done),
    .i_map_hdr_done_ctx (i_map_hdr_done_ctx),
    .i_list_hdr_done    (i_list_hdr_done),
    .i_list_hdr_done_ctx(i_list_hdr_done_ctx),
    .o_ctx_free         (o_ctx_free),
    .o_ctx_next         (o_ctx_next),
    .o_live             (o_live),
    .o_live_next        (o_live_next),
    .o_released         (o_released),
    .o_start_taken      (o_start_taken),
    .o_start_skipped    (o_start_skipped)
);
