// Context ownership checks, bound into every lh_ctrl_ctx of a simulation
module lh_ctrl_ctx_props
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_frame_start,
    input logic               i_map_hdr_done,
    input logic [  CTX_W-1:0] i_map_hdr_done_ctx,
    input logic               i_list_hdr_done,
    input logic [  CTX_W-1:0] i_list_hdr_done_ctx,
    input logic               o_ctx_free,
    input logic [  CTX_W-1:0] o_ctx_next,
    input logic [NUM_CTX-1:0] o_live,
    input logic [NUM_CTX-1:0] o_live_next,
    input logic               o_released
);

  // A frame that takes a context owes one header per built writer
  logic take;
  logic [NUM_CTX-1:0] take_vec;
  logic [NUM_CTX-1:0] map_done_vec;
  logic [NUM_CTX-1:0] list_done_vec;
  logic [NUM_CTX-1:0] map_owed_r;
  logic [NUM_CTX-1:0] list_owed_r;
  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] owned_after;

  assign take = i_frame_start && o_ctx_free;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      take_vec[c] = take && o_ctx_next == CTX_W'(c);
      map_done_vec[c] = i_map_hdr_done && i_map_hdr_done_ctx == CTX_W'(c);
      list_done_vec[c] = i_list_hdr_done && i_list_hdr_done_ctx == CTX_W'(c);
    end
  end

  assign owned = map_owed_r | list_owed_r;
  assign owned_after = (map_owed_r & ~map_done_vec) | (list_owed_r & ~list_done_vec) | take_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_owed_r  <= '0;
      list_owed_r <= '0;
    end else begin
      map_owed_r  <= (map_owed_r & ~map_done_vec) | (MAP_EXPORT_EN ? take_vec : '0);
      list_owed_r <= (list_owed_r & ~list_done_vec) | (CFAR_EN ? take_vec : '0);
    end
  end

  // Live exactly while a header is owed
  a_live_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live == owned);

  // The offered context is free, and one is offered whenever one is free
  a_next_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_free |-> !owned[o_ctx_next]);
  a_free_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_free == (owned != '1));

  // A frame start takes exactly the offered context
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_live_next == owned_after);
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_released == ((owned & ~owned_after) != '0));

endmodule

bind lh_ctrl_ctx lh_ctrl_ctx_props #(
    .CFAR_EN(CFAR_EN),
    .MAP_EXPORT_EN(MAP_EXPORT_EN)
) u_ctx_props (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_frame_start      (i_frame_start),
    .i_map_hdr_done     (i_map_hdr_done),
    .i_map_hdr_done_ctx (i_map_hdr_done_ctx),
    .i_list_hdr_done    (i_list_hdr_done),
    .i_list_hdr_done_ctx(i_list_hdr_done_ctx),
    .o_ctx_free         (o_ctx_free),
    .o_ctx_next         (o_ctx_next),
    .o_live             (o_live),
    .o_live_next        (o_live_next),
    .o_released         (o_released)
);
