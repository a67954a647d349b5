// AXI4 master port shared by the DMA clients
//
// Write clients ask for whole bursts and a round-robin arbiter grants one per
// free AW slot. The grant pushes the AW and records the client in an order
// FIFO, which then steers that client's W beats to the bus, so W follows the
// grant order. B responses are routed back by ID and R beats go to the single
// read client. Every AXI output leaves a register slice, and BREADY and RREADY
// are held high out of reset because every client accepts its responses.
module lh_axi_mst
  import lh_pkg::*;
#(
    parameter int WR_OUTSTANDING = 8,
    parameter int RD_OUTSTANDING = 4,
    parameter int ORDER_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write clients
    input  logic        [NUM_WR_CLIENTS-1:0]                 i_wr_req_valid,
    output logic        [NUM_WR_CLIENTS-1:0]                 o_wr_req_ready,
    input  lh_axi_req_t [NUM_WR_CLIENTS-1:0]                 i_wr_req,
    input  logic        [NUM_WR_CLIENTS-1:0]                 i_w_valid,
    output logic        [NUM_WR_CLIENTS-1:0]                 o_w_ready,
    input  logic        [NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] i_w_data,
    input  logic        [NUM_WR_CLIENTS-1:0]                 i_w_last,
    output logic        [NUM_WR_CLIENTS-1:0]                 o_b_valid,
    output logic        [NUM_WR_CLIENTS-1:0][           1:0] o_b_resp,

    // Read client
    input  logic                         i_rd_req_valid,
    output logic                         o_rd_req_ready,
    input  lh_axi_req_t                  i_rd_req,
    output logic                         o_r_valid,
    output logic        [AXI_DATA_W-1:0] o_r_data,
    output logic        [           1:0] o_r_resp,
    output logic                         o_r_last,

    // AXI4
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

    output logic o_outstanding,
    output logic o_error_burst
);

  localparam int CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int WR_COUNT_W = $clog2(WR_OUTSTANDING + 1);
  localparam int RD_COUNT_W = $clog2(RD_OUTSTANDING + 1);
  localparam int ERR_COUNT_W = 4;
  localparam int AW_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam int ORDER_W = CLIENT_W + AXI_LEN_W;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  function automatic logic [AXI_ID_W-1:0] client_id(int client);
    case (client)
      WR_CLIENT_TILE: return AXI_ID_TILE_WR;
      WR_CLIENT_MAP: return AXI_ID_MAP;
      default: return AXI_ID_LIST;
    endcase
  endfunction

  function automatic logic crosses_4k(lh_axi_req_t req);
    logic [12:0] end_offset;
    end_offset = {1'b0, req.addr[11:0]} + {1'b0, req.len, 4'h0} + 13'd16;
    return end_offset > 13'h1000;
  endfunction

  // Handshake ready registers
  logic bready_r;
  logic rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
      rready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      rready_r <= 1'b1;
    end
  end

  // Readies drop in the first cycle of reset, not one cycle later
  assign o_axi_bready = bready_r && i_rst_n;
  assign o_axi_rready = rready_r && i_rst_n;

  // Write arbitration
  logic [CLIENT_W-1:0] last_grant_r;
  logic [CLIENT_W-1:0] grant_client;
  logic grant_found;
  logic wr_can_grant;
  logic wr_grant;
  logic aw_in_ready;
  logic order_full;
  logic [WR_COUNT_W-1:0] wr_count_r;
  logic [WR_COUNT_W-1:0] wr_count_nxt;

  always_comb begin
    grant_client = last_grant_r;
    grant_found  = 1'b0;
    for (int offset = 1; offset <= NUM_WR_CLIENTS; offset++) begin
      int client;
      client = int'(last_grant_r) + offset;
      if (client >= NUM_WR_CLIENTS) client = client - NUM_WR_CLIENTS;
      if (!grant_found && i_wr_req_valid[client]) begin
        grant_found  = 1'b1;
        grant_client = CLIENT_W'(client);
      end
    end
  end

  assign wr_can_grant = aw_in_ready && !order_full && (wr_count_r < WR_COUNT_W'(WR_OUTSTANDING));
  assign wr_grant = wr_can_grant && grant_found;

  always_comb begin
    o_wr_req_ready = '0;
    o_wr_req_ready[grant_client] = wr_grant;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_grant_r <= CLIENT_W'(NUM_WR_CLIENTS - 1);
    else if (wr_grant) last_grant_r <= grant_client;
  end

  // Write address
  logic [AW_W-1:0] aw_out;

  lh_axi_mst_skid #(
      .WIDTH(AW_W)
  ) u_aw_slice (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_grant),
      .o_ready(aw_in_ready),
      .i_data({
        client_id(int'(grant_client)), i_wr_req[grant_client].addr, i_wr_req[grant_client].len
      }),
      .o_valid(o_axi_awvalid),
      .i_ready(i_axi_awready),
      .o_data(aw_out)
  );

  assign {o_axi_awid, o_axi_awaddr, o_axi_awlen} = aw_out;
  assign o_axi_awsize = SIZE_16_BYTES;
  assign o_axi_awburst = BURST_INCR;

  // Grant order for the W beats
  logic [ORDER_W-1:0] order_head;
  logic [CLIENT_W-1:0] head_client;
  logic [AXI_LEN_W-1:0] head_len;
  logic order_empty;
  logic order_pop;
  logic [ORDER_COUNT_W-1:0] order_count;

  lh_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wr_grant),
      .i_wdata({grant_client, i_wr_req[grant_client].len}),
      .i_pop  (order_pop),
      .o_rdata(order_head),
      .o_empty(order_empty),
      .o_full (order_full),
      .o_count(order_count)
  );

  assign {head_client, head_len} = order_head;

  // Write data
  logic [AXI_LEN_W-1:0] w_beat_r;
  logic w_in_ready;
  logic w_take;
  logic w_last;

  assign w_last = (w_beat_r == head_len);
  assign w_take = !order_empty && w_in_ready && i_w_valid[head_client];
  assign order_pop = w_take && w_last;

  always_comb begin
    o_w_ready = '0;
    o_w_ready[head_client] = !order_empty && w_in_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beat_r <= '0;
    else if (w_take) w_beat_r <= w_last ? '0 : w_beat_r + 1'b1;
  end

  lh_axi_mst_skid #(
      .WIDTH(AXI_DATA_W + 1)
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_take),
      .o_ready(w_in_ready),
      .i_data ({i_w_data[head_client], w_last}),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data ({o_axi_wdata, o_axi_wlast})
  );

  assign o_axi_wstrb = '1;

  // Write responses
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic [1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= i_axi_bvalid && bready_r;
  end

  always_ff @(posedge i_clk) begin
    b_id_r   <= i_axi_bid;
    b_resp_r <= i_axi_bresp;
  end

  always_comb begin
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      o_b_valid[client] = b_valid_r && (b_id_r == client_id(client));
      o_b_resp[client]  = b_resp_r;
    end
  end

  assign wr_count_nxt = wr_count_r + WR_COUNT_W'(wr_grant) - WR_COUNT_W'(b_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_count_r <= '0;
    else wr_count_r <= wr_count_nxt;
  end

  // Read address
  logic ar_in_ready;
  logic rd_grant;
  logic [RD_COUNT_W-1:0] rd_count_r;
  logic [RD_COUNT_W-1:0] rd_count_nxt;
  logic [AW_W-1:0] ar_out;

  assign o_rd_req_ready = ar_in_ready && (rd_count_r < RD_COUNT_W'(RD_OUTSTANDING));
  assign rd_grant = i_rd_req_valid && o_rd_req_ready;

  lh_axi_mst_skid #(
      .WIDTH(AW_W)
  ) u_ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_grant),
      .o_ready(ar_in_ready),
      .i_data ({AXI_ID_TILE_RD, i_rd_req.addr, i_rd_req.len}),
      .o_valid(o_axi_arvalid),
      .i_ready(i_axi_arready),
      .o_data (ar_out)
  );

  assign {o_axi_arid, o_axi_araddr, o_axi_arlen} = ar_out;
  assign o_axi_arsize = SIZE_16_BYTES;
  assign o_axi_arburst = BURST_INCR;

  // Read data
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  logic r_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= i_axi_rvalid && rready_r;
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_axi_rid;
    r_data_r <= i_axi_rdata;
    r_resp_r <= i_axi_rresp;
    r_last_r <= i_axi_rlast;
  end

  assign o_r_valid = r_valid_r;
  assign o_r_data = r_data_r;
  assign o_r_resp = r_resp_r;
  assign o_r_last = r_last_r;
  assign r_done = r_valid_r && r_last_r;

  assign rd_count_nxt = rd_count_r + RD_COUNT_W'(rd_grant) - RD_COUNT_W'(r_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_count_r <= '0;
    else rd_count_r <= rd_count_nxt;
  end

  // Error bursts
  logic r_err_seen_r;
  logic b_err;
  logic r_err;
  logic [ERR_COUNT_W-1:0] err_count_r;
  logic [ERR_COUNT_W-1:0] err_total;
  logic error_burst_r;

  assign b_err = b_valid_r && b_resp_r[1];
  assign r_err = r_done && (r_err_seen_r || r_resp_r[1]);
  assign err_total = err_count_r + ERR_COUNT_W'(b_err) + ERR_COUNT_W'(r_err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_err_seen_r  <= 1'b0;
      err_count_r   <= '0;
      error_burst_r <= 1'b0;
    end else begin
      if (r_done) r_err_seen_r <= 1'b0;
      else if (r_valid_r && r_resp_r[1]) r_err_seen_r <= 1'b1;

      // A B and an R error in one cycle leave one pulse for the next cycle
      error_burst_r <= (err_total != '0);
      err_count_r   <= (err_total != '0) ? err_total - 1'b1 : '0;
    end
  end

  assign o_error_burst = error_burst_r;

  // Outstanding bursts
  logic outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= 1'b0;
    else outstanding_r <= (wr_count_nxt != '0) || (rd_count_nxt != '0);
  end

  assign o_outstanding = outstanding_r;

`ifndef SYNTHESIS
  lh_axi_req_t aw_req;
  lh_axi_req_t ar_req;
  logic aw_bad;
  logic ar_bad;
  logic [NUM_WR_CLIENTS-1:0] wr_req_crosses;
  logic rd_req_crosses;

  assign aw_req = '{addr: o_axi_awaddr, len: o_axi_awlen};
  assign ar_req = '{addr: o_axi_araddr, len: o_axi_arlen};
  assign aw_bad = crosses_4k(aw_req) || o_axi_awaddr[3:0] != 4'h0;
  assign ar_bad = crosses_4k(ar_req) || o_axi_araddr[3:0] != 4'h0;
  assign rd_req_crosses = crosses_4k(i_rd_req);
  always_comb begin
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      wr_req_crosses[client] = crosses_4k(i_wr_req[client]);
    end
  end

  // Bus rules
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      aw_out
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      ar_out
  ));
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> !aw_bad);
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> !ar_bad);
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid
      && !o_axi_bready && !o_axi_rready);

  // Client rules
  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_client_checks
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req_valid[client] && !o_wr_req_ready[client] |=> i_wr_req_valid[client]);
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req_valid[client] && !o_wr_req_ready[client] |=> $stable(
        i_wr_req[client]
    ));
    a_req_4k :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req_valid[client] |-> !wr_req_crosses[client]);
  end
  a_rd_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_req_valid && !o_rd_req_ready |=> i_rd_req_valid && $stable(
      i_rd_req
  ));
  a_rd_req_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req_valid |-> !rd_req_crosses);
  a_w_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> i_w_last[head_client] == w_last);

  // Bookkeeping
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> wr_count_r != '0 && b_id_r != AXI_ID_TILE_RD);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> rd_count_r != '0 && r_id_r == AXI_ID_TILE_RD);
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_count_r <= WR_COUNT_W'(WR_OUTSTANDING));
  a_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_count_r <= RD_COUNT_W'(RD_OUTSTANDING));
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(order_count) <= int'(wr_count_r));
  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_count_r != '1);
`endif

`ifndef SYNTHESIS
  // Grant order, kept once for the client side, the AW channel and the W
  // channel, with the beats taken from the clients
  localparam int SHADOW_DEPTH = 8;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);

  logic [NUM_WR_CLIENTS-1:0] port_grant;
  logic [CLIENT_W-1:0] port_grant_client;
  logic [AXI_LEN_W-1:0] port_grant_len;
  logic [SHADOW_DEPTH-1:0][CLIENT_W-1:0] shadow_client_r;
  logic [SHADOW_DEPTH-1:0][AXI_LEN_W-1:0] shadow_len_r;
  logic [SHADOW_W-1:0] shadow_wr_r;
  logic [SHADOW_W-1:0] shadow_take_r;
  logic [SHADOW_W-1:0] shadow_aw_r;
  logic [SHADOW_W-1:0] shadow_bus_r;
  logic [SHADOW_W:0] shadow_take_count_r;
  logic [SHADOW_W:0] shadow_aw_count_r;
  logic [SHADOW_W:0] shadow_bus_count_r;
  logic [AXI_LEN_W-1:0] take_beat_r;
  logic [AXI_LEN_W-1:0] bus_beat_r;
  logic [SHADOW_DEPTH-1:0][AXI_DATA_W-1:0] beat_data_r;
  logic [SHADOW_W-1:0] beat_wr_r;
  logic [SHADOW_W-1:0] beat_rd_r;
  logic [NUM_WR_CLIENTS-1:0] client_take;
  logic aw_fire;
  logic w_fire;
  logic w_bus_last;

  assign port_grant = i_wr_req_valid & o_wr_req_ready;
  assign client_take = i_w_valid & o_w_ready;
  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign w_bus_last = w_fire && o_axi_wlast;

  always_comb begin
    port_grant_client = '0;
    port_grant_len = '0;
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      if (port_grant[client]) begin
        port_grant_client = CLIENT_W'(client);
        port_grant_len = i_wr_req[client].len;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_wr_r <= '0;
      shadow_take_r <= '0;
      shadow_aw_r <= '0;
      shadow_bus_r <= '0;
      shadow_take_count_r <= '0;
      shadow_aw_count_r <= '0;
      shadow_bus_count_r <= '0;
      take_beat_r <= '0;
      bus_beat_r <= '0;
      beat_wr_r <= '0;
      beat_rd_r <= '0;
    end else begin
      if (port_grant != '0) begin
        shadow_client_r[shadow_wr_r] <= port_grant_client;
        shadow_len_r[shadow_wr_r] <= port_grant_len;
        shadow_wr_r <= shadow_wr_r + 1'b1;
      end

      if (client_take != '0) begin
        beat_data_r[beat_wr_r] <= i_w_data[shadow_client_r[shadow_take_r]];
        beat_wr_r <= beat_wr_r + 1'b1;
        take_beat_r <= (take_beat_r == shadow_len_r[shadow_take_r]) ? '0 : take_beat_r + 1'b1;
        if (take_beat_r == shadow_len_r[shadow_take_r]) shadow_take_r <= shadow_take_r + 1'b1;
      end
      shadow_take_count_r <= shadow_take_count_r + (SHADOW_W + 1)'(port_grant != '0) -
          (SHADOW_W + 1)'(client_take != '0 && take_beat_r == shadow_len_r[shadow_take_r]);

      if (aw_fire) shadow_aw_r <= shadow_aw_r + 1'b1;
      shadow_aw_count_r <= shadow_aw_count_r + (SHADOW_W + 1)'(port_grant != '0) -
          (SHADOW_W + 1)'(aw_fire);

      if (w_fire) begin
        beat_rd_r  <= beat_rd_r + 1'b1;
        bus_beat_r <= o_axi_wlast ? '0 : bus_beat_r + 1'b1;
      end
      if (w_bus_last) shadow_bus_r <= shadow_bus_r + 1'b1;
      shadow_bus_count_r <= shadow_bus_count_r + (SHADOW_W + 1)'(port_grant != '0) -
          (SHADOW_W + 1)'(w_bus_last);
    end
  end

  // Bursts granted and not yet answered, per client and for the reader
  logic [NUM_WR_CLIENTS-1:0][WR_COUNT_W:0] unanswered_r;
  logic [RD_COUNT_W:0] rd_unanswered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unanswered_r <= '0;
      rd_unanswered_r <= '0;
    end else begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        unanswered_r[client] <= unanswered_r[client] + (WR_COUNT_W + 1)'(port_grant[client]) -
            (WR_COUNT_W + 1)'(o_b_valid[client]);
      end
      rd_unanswered_r <= rd_unanswered_r + (RD_COUNT_W + 1)'(i_rd_req_valid && o_rd_req_ready) -
          (RD_COUNT_W + 1)'(o_r_valid && o_r_last);
    end
  end

  // One grant per cycle, and the shadow never overflows
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_req_ready));
  a_shadow_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_grant != '0 |-> shadow_bus_count_r < (SHADOW_W + 1)'(SHADOW_DEPTH));

  // W beats are taken only from the client of the oldest unfinished burst
  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    client_take != '0 |-> shadow_take_count_r != '0
      && client_take == NUM_WR_CLIENTS'(1) << shadow_client_r[shadow_take_r]);

  // AW carries the granted ID and length, in grant order
  a_aw_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> shadow_aw_count_r != '0
      && o_axi_awid == client_id(
      int'(shadow_client_r[shadow_aw_r])
  ) && o_axi_awlen == shadow_len_r[shadow_aw_r]);

  // W on the bus: the beats taken, in order, with WLAST exactly on the last
  // beat of the granted length
  a_w_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid |-> shadow_bus_count_r != '0 && beat_rd_r != beat_wr_r
      && o_axi_wdata == beat_data_r[beat_rd_r]
      && o_axi_wlast == (bus_beat_r == shadow_len_r[shadow_bus_r]));

  // Responses go to the client of their ID one cycle later, never more
  // often than its bursts were granted, and all are in once the port is idle
  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_route_checks
    a_b_route :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_b_valid[client] == $past(
        i_axi_bvalid && o_axi_bready && i_axi_bid == client_id(client)
    ));
    a_b_resp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_b_valid[client] |-> o_b_resp[client] == $past(
        i_axi_bresp
    ));
    a_b_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_b_valid[client] |-> unanswered_r[client] != '0);
    a_b_all_in :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_outstanding |-> unanswered_r[client] == '0);
  end

  a_r_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_r_valid == $past(
      i_axi_rvalid && o_axi_rready
  ));
  a_r_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_valid |-> {o_r_data, o_r_resp, o_r_last} == $past(
      {i_axi_rdata, i_axi_rresp, i_axi_rlast}
  ));
  a_r_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_valid && o_r_last |-> rd_unanswered_r != '0);
  a_r_all_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_outstanding |-> rd_unanswered_r == '0);
`endif

endmodule
