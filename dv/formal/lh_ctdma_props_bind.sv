// Staging group ownership checks, bound into every lh_ctdma of a simulation
module lh_ctdma_props
  import lh_pkg::*;
  import lh_ctdma_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic            [NUM_CH-1:0] i_write,
    input logic                         i_write_group,
    input logic                         i_close_valid,
    input lh_ctdma_close_t              i_close,
    input logic                         i_take,
    input lh_ctdma_close_t              i_take_close,
    input logic                         i_read,
    input logic                         i_read_group
);

  localparam int GROUP_READS = TILES_PER_GROUP * TILE_BEATS;
  localparam int READ_W = $clog2(GROUP_READS);

  // Owned by the reader from its close until the tile writer has issued its
  // last staging read, or until it is taken when it has nothing to write
  logic [STAGE_GROUPS-1:0] owned_r;
  logic reading_r;
  logic read_group_r;
  logic [READ_W-1:0] reads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r   <= '0;
      reading_r <= 1'b0;
      reads_r   <= '0;
    end else begin
      if (i_read) begin
        reads_r <= reads_r + 1'b1;
        if (reads_r == READ_W'(GROUP_READS - 1)) begin
          reading_r <= 1'b0;
          owned_r[read_group_r] <= 1'b0;
        end
      end
      if (i_take && i_take_close.staged) begin
        reads_r   <= '0;
        reading_r <= i_take_close.has_data;
        if (!i_take_close.has_data) owned_r[i_take_close.group] <= 1'b0;
      end
      if (i_close_valid && i_close.staged) owned_r[i_close.group] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) read_group_r <= i_take_close.group;
  end

  a_group_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_write != '0) |-> !owned_r[i_write_group])
  else $error("lh_ctdma_props: write to a staging group owned by the reader");

  a_group_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |-> reading_r && owned_r[i_read_group] && (i_read_group == read_group_r))
  else $error("lh_ctdma_props: staging read of a group the reader does not own");

endmodule

bind lh_ctdma lh_ctdma_props u_ctdma_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_write      (wr_stg_we),
    .i_write_group(wr_stg_group),
    .i_close_valid(close_valid),
    .i_close      (close),
    .i_take       (close_pop && !close_empty),
    .i_take_close (close_head),
    .i_read       (tile_stg_read),
    .i_read_group (tile_stg_group)
);
