// Corner-turn tile writer. Closed staging groups are read out tile by tile
// (eight symbols of one bin pair) into a beat FIFO, and a 16-beat burst is
// requested once a whole tile sits in it. B responses come back in order on
// one ID, so we count them per group and pass each frame to the read side
// when its last group is acknowledged.
module lh_ctdma_tile
  import lh_pkg::*;
  import lh_ctdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_close_valid,
    input  lh_ctdma_close_t i_close,
    output logic            o_close_pop,

    output logic                                o_stg_read,
    output logic                                o_stg_group,
    output logic       [NUM_CH-1:0][STG_AW-1:0] o_stg_addr,
    input  lh_sample_t [NUM_CH-1:0]             i_stg_rdata,

    input logic [ADDR_W-1:0] i_ct_base,

    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output lh_axi_req_t                  o_wr_req,
    output logic                         o_w_valid,
    input  logic                         i_w_ready,
    output logic        [AXI_DATA_W-1:0] o_w_data,
    output logic                         o_w_last,
    input  logic                         i_b_valid,
    input  logic        [           1:0] i_b_resp,

    output logic                        o_stage_credit,
    output logic                        o_frame_valid,
    output lh_ctdma_frame_t             o_frame,
    output logic                        o_axi_err,
    output logic            [CTX_W-1:0] o_axi_err_ctx,
    output logic                        o_busy
);

  localparam int BEAT_FIFO_DEPTH = 2 * TILE_BEATS;
  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int ADDR_FIFO_DEPTH = 4;
  localparam int GROUP_FIFO_DEPTH = 4;
  localparam int RESP_FIFO_DEPTH = 4;
  localparam int GROUP_BEATS = TILES_PER_GROUP * TILE_BEATS;
  localparam int GROUP_BEAT_W = $clog2(GROUP_BEATS);
  localparam int TILE_W = $clog2(TILES_PER_GROUP);
  localparam int GRANT_W = $clog2(BEAT_FIFO_DEPTH + TILE_BEATS + 1);

  function automatic logic [ADDR_W-1:0] pair_stride(lh_flen_e flen);
    case (flen)
      FLEN_128: return ADDR_W'(128 * 32);
      FLEN_256: return ADDR_W'(256 * 32);
      default:  return ADDR_W'(512 * 32);
    endcase
  endfunction

  // Group job
  logic job_active_r;
  logic job_group_r;
  lh_flen_e job_flen_r;
  logic [TILE_W-1:0] tile_r;
  logic [3:0] beat_r;
  logic [ADDR_W-1:0] tile_addr_r;
  logic group_fifo_full;
  logic take;
  logic issue;

  logic [BEAT_COUNT_W-1:0] beat_count;
  logic rd1_valid_r;
  logic rd2_valid_r;
  logic [1:0] rd1_bin_r;
  logic rd1_tile_end_r;
  logic rd2_tile_end_r;
  logic [ADDR_W-1:0] rd1_addr_r;
  logic [ADDR_W-1:0] rd2_addr_r;
  logic [AXI_DATA_W-1:0] rd2_beat_r;

  assign take = i_close_valid && !job_active_r && !group_fifo_full;
  assign o_close_pop = take;
  assign issue = job_active_r &&
      (32'(beat_count) + 32'(rd1_valid_r) + 32'(rd2_valid_r) < BEAT_FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      tile_r       <= '0;
      beat_r       <= '0;
    end else if (take) begin
      job_active_r <= i_close.staged && i_close.has_data;
      tile_r       <= '0;
      beat_r       <= '0;
    end else if (issue) begin
      beat_r <= beat_r + 1'b1;
      if (beat_r == 4'(TILE_BEATS - 1)) begin
        tile_r <= tile_r + 1'b1;
        if (tile_r == TILE_W'(TILES_PER_GROUP - 1)) job_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      job_group_r <= i_close.group;
      job_flen_r <= i_close.flen;
      tile_addr_r <= i_ct_base + (ADDR_W'(i_close.ctx) << CTX_REGION_SHIFT) +
          (ADDR_W'(i_close.first_sym) << 5);
    end else if (issue && beat_r == 4'(TILE_BEATS - 1)) begin
      tile_addr_r <= tile_addr_r + pair_stride(job_flen_r);
    end
  end

  // Staging read: beat t of a tile is symbol t/2 of bin 2p + t%2
  logic [RANGE_W-1:0] read_bin;

  assign read_bin = {tile_r, beat_r[0]};
  assign o_stg_read = issue;
  assign o_stg_group = job_group_r;

  always_comb begin
    for (int bank = 0; bank < NUM_CH; bank++) begin
      logic [CH_W-1:0] ch;
      ch = CH_W'(bank) - read_bin[1:0];
      o_stg_addr[bank] = {beat_r[3:1], ch, read_bin[RANGE_W-1:2]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
    end else begin
      rd1_valid_r <= issue;
      rd2_valid_r <= rd1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd1_bin_r      <= read_bin[1:0];
    rd1_tile_end_r <= (beat_r == 4'(TILE_BEATS - 1));
    rd1_addr_r     <= tile_addr_r;
    rd2_tile_end_r <= rd1_tile_end_r;
    rd2_addr_r     <= rd1_addr_r;
    for (int c = 0; c < NUM_CH; c++) begin
      rd2_beat_r[32*c+:32] <= i_stg_rdata[CH_W'(c)+rd1_bin_r];
    end
  end

  // Beat and tile address FIFOs
  logic w_fire;
  logic beat_empty;
  logic beat_full;
  logic addr_empty;
  logic addr_full;
  logic [$clog2(ADDR_FIFO_DEPTH+1)-1:0] addr_count;
  logic [ADDR_W-1:0] addr_head;
  logic req_fire;

  assign w_fire   = o_w_valid && i_w_ready;
  assign req_fire = o_wr_req_valid && i_wr_req_ready;

  lh_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd2_valid_r),
      .i_wdata(rd2_beat_r),
      .i_pop  (w_fire),
      .o_rdata(o_w_data),
      .o_empty(beat_empty),
      .o_full (beat_full),
      .o_count(beat_count)
  );

  lh_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(ADDR_FIFO_DEPTH)
  ) u_addr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd2_valid_r && rd2_tile_end_r),
      .i_wdata(rd2_addr_r),
      .i_pop  (req_fire),
      .o_rdata(addr_head),
      .o_empty(addr_empty),
      .o_full (addr_full),
      .o_count(addr_count)
  );

  // Burst requests and W beats
  logic [GRANT_W-1:0] granted_r;
  logic [GROUP_BEAT_W-1:0] sent_r;

  assign o_wr_req_valid = !addr_empty;
  assign o_wr_req.addr = addr_head;
  assign o_wr_req.len = AXI_LEN_W'(TILE_BEATS - 1);
  assign o_w_valid = (granted_r != '0);
  assign o_w_last = (sent_r[3:0] == 4'(TILE_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
      sent_r    <= '0;
    end else begin
      granted_r <= granted_r + (req_fire ? GRANT_W'(TILE_BEATS) : '0) - GRANT_W'(w_fire);
      if (w_fire) sent_r <= sent_r + 1'b1;
    end
  end

  // Staging credits: a group is free once its last beat has left, or at
  // once when it has nothing to write
  logic [1:0] credit_pending_r;
  logic credit_add_write;
  logic credit_add_empty;

  assign credit_add_write = w_fire && (sent_r == GROUP_BEAT_W'(GROUP_BEATS - 1));
  assign credit_add_empty = take && i_close.staged && !i_close.has_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_pending_r <= '0;
      o_stage_credit   <= 1'b0;
    end else begin
      credit_pending_r <= credit_pending_r + 2'(credit_add_write) + 2'(credit_add_empty) -
          2'(credit_pending_r != '0);
      o_stage_credit <= (credit_pending_r != '0);
    end
  end

  // Groups waiting for B responses, in issue order
  lh_ctdma_close_t group_head;
  logic group_empty;
  logic group_pop;
  logic [$clog2(GROUP_FIFO_DEPTH+1)-1:0] group_count;
  logic resp_empty;
  logic resp_full;
  logic resp_head;
  logic [$clog2(RESP_FIFO_DEPTH+1)-1:0] resp_count;
  logic resp_pop;
  logic resp_error;
  logic [TILE_W-1:0] b_count_r;
  logic frame_error_r;
  logic group_done;

  lh_fifo #(
      .WIDTH($bits(lh_ctdma_close_t)),
      .DEPTH(GROUP_FIFO_DEPTH)
  ) u_group_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (take),
      .i_wdata(i_close),
      .i_pop  (group_pop),
      .o_rdata(group_head),
      .o_empty(group_empty),
      .o_full (group_fifo_full),
      .o_count(group_count)
  );

  lh_fifo #(
      .WIDTH(1),
      .DEPTH(RESP_FIFO_DEPTH)
  ) u_resp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_b_valid),
      .i_wdata(i_b_resp[1]),
      .i_pop  (resp_pop),
      .o_rdata(resp_head),
      .o_empty(resp_empty),
      .o_full (resp_full),
      .o_count(resp_count)
  );

  assign resp_pop   = !group_empty && group_head.staged && group_head.has_data && !resp_empty;
  assign resp_error = resp_pop && resp_head;
  assign group_done = resp_pop && (b_count_r == TILE_W'(TILES_PER_GROUP - 1));
  assign group_pop  = !group_empty && (!(group_head.staged && group_head.has_data) || group_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_count_r     <= '0;
      frame_error_r <= 1'b0;
      o_frame_valid <= 1'b0;
      o_axi_err     <= 1'b0;
    end else begin
      if (resp_pop) b_count_r <= b_count_r + 1'b1;
      if (group_pop && group_head.frame_end) frame_error_r <= 1'b0;
      else if (resp_error) frame_error_r <= 1'b1;
      o_frame_valid <= group_pop && group_head.frame_end;
      o_axi_err     <= resp_error;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame.ctx          <= group_head.ctx;
    o_frame.flen         <= group_head.flen;
    o_frame.headers_only <= group_head.aborted || frame_error_r || resp_error;
    o_frame.stats        <= group_head.stats;
    o_axi_err_ctx        <= group_head.ctx;
  end

  assign o_busy = job_active_r || rd1_valid_r || rd2_valid_r || !beat_empty || !addr_empty ||
      (granted_r != '0) || !group_empty || (credit_pending_r != '0) || o_stage_credit;

  // SLVERR and DECERR are both errors, so only the upper response bit counts
  logic unused_fields;
  assign unused_fields = ^{i_b_resp[0], group_head.group, group_head.first_sym};

`ifndef SYNTHESIS
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd2_valid_r |-> !beat_full);

  a_tiles_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(addr_count) * TILE_BEATS <= 32'(beat_count));

  a_group_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_count <= 3'(GROUP_FIFO_DEPTH));

  a_resp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_count <= 3'(RESP_FIFO_DEPTH));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_w_data_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> !beat_empty);

  a_addr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd2_valid_r && rd2_tile_end_r |-> !addr_full);

  a_resp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !resp_full);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !resp_empty |-> !group_empty);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_pending_r != 2'd3);
`endif

endmodule
