// Formal harness of the master port: clients, AXI slave and checkers
module lh_axi_mst_formal
  import lh_pkg::*;
#(
    parameter int WR_OUTSTANDING = 2,
    parameter int RD_OUTSTANDING = 2,
    parameter int ORDER_DEPTH = 2,
    parameter int LEN_MAX = 3,
    localparam int DATA_CHECK_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client choices
    input logic [NUM_WR_CLIENTS-1:0] i_want,
    input logic [NUM_WR_CLIENTS-1:0][AXI_LEN_W-1:0] i_len,
    input logic [NUM_WR_CLIENTS-1:0] i_w_offer,
    input logic i_rd_want,
    input logic [AXI_LEN_W-1:0] i_rd_len,

    // AXI slave
    input logic                    i_axi_awready,
    input logic                    i_axi_wready,
    input logic                    i_axi_bvalid,
    input logic [    AXI_ID_W-1:0] i_axi_bid,
    input logic [             1:0] i_axi_bresp,
    input logic                    i_axi_arready,
    input logic                    i_axi_rvalid,
    input logic [    AXI_ID_W-1:0] i_axi_rid,
    input logic [DATA_CHECK_W-1:0] i_axi_rdata,
    input logic [             1:0] i_axi_rresp,
    input logic                    i_axi_rlast
);

  localparam int CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int CLIENT_QUEUE = 2;
  localparam int CHECK_DEPTH = 4;
  localparam int CHECK_W = $clog2(CHECK_DEPTH);
  localparam int COUNT_W = 4;

  function automatic logic [AXI_ID_W-1:0] client_id(int client);
    case (client)
      WR_CLIENT_TILE: return AXI_ID_TILE_WR;
      WR_CLIENT_MAP: return AXI_ID_MAP;
      default: return AXI_ID_LIST;
    endcase
  endfunction

  // Design under test
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  lh_axi_req_t [NUM_WR_CLIENTS-1:0] wr_req;
  logic [NUM_WR_CLIENTS-1:0] w_valid;
  logic [NUM_WR_CLIENTS-1:0] w_ready;
  logic [NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] w_data;
  logic [NUM_WR_CLIENTS-1:0] w_last;
  logic [NUM_WR_CLIENTS-1:0] b_valid;
  logic [NUM_WR_CLIENTS-1:0][1:0] b_resp;
  logic rd_req_valid;
  logic rd_req_ready;
  lh_axi_req_t rd_req;
  logic r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;
  logic outstanding;
  logic error_burst;

  lh_axi_mst #(
      .WR_OUTSTANDING(WR_OUTSTANDING),
      .RD_OUTSTANDING(RD_OUTSTANDING),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_req_valid(wr_req_valid),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_req      (wr_req),
      .i_w_valid     (w_valid),
      .o_w_ready     (w_ready),
      .i_w_data      (w_data),
      .i_w_last      (w_last),
      .o_b_valid     (b_valid),
      .o_b_resp      (b_resp),
      .i_rd_req_valid(rd_req_valid),
      .o_rd_req_ready(rd_req_ready),
      .i_rd_req      (rd_req),
      .o_r_valid     (r_valid),
      .o_r_data      (r_data),
      .o_r_resp      (r_resp),
      .o_r_last      (r_last),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (AXI_DATA_W'(i_axi_rdata)),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .o_outstanding (outstanding),
      .o_error_burst (error_burst)
  );

  // Write clients. Each keeps the lengths of its granted bursts and sends
  // their beats in order, tagged with client, burst number and beat index so
  // that the checkers can recognise every beat on the bus.
  logic [NUM_WR_CLIENTS-1:0] grant;
  logic [NUM_WR_CLIENTS-1:0] w_take;
  logic [NUM_WR_CLIENTS-1:0][AXI_LEN_W-1:0] req_len_r;
  logic [NUM_WR_CLIENTS-1:0] req_pending_r;
  logic [NUM_WR_CLIENTS-1:0][CLIENT_QUEUE-1:0][AXI_LEN_W-1:0] queue_len_r;
  logic [NUM_WR_CLIENTS-1:0][1:0] queue_count_r;
  logic [NUM_WR_CLIENTS-1:0][AXI_LEN_W-1:0] beat_r;
  logic [NUM_WR_CLIENTS-1:0][1:0] send_seq_r;
  logic [NUM_WR_CLIENTS-1:0][1:0] grant_seq_r;

  assign grant  = wr_req_valid & wr_req_ready;
  assign w_take = w_valid & w_ready;

  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_client
    logic [AXI_LEN_W-1:0] head_len;
    logic [AXI_LEN_W-1:0] new_len;

    assign head_len = (queue_count_r[client] != '0) ? queue_len_r[client][0] : new_len;
    assign new_len = req_pending_r[client] ? req_len_r[client] : i_len[client];
    assign wr_req_valid[client] = req_pending_r[client] ||
        (i_want[client] && queue_count_r[client] < 2'(CLIENT_QUEUE));
    assign wr_req[client] = '{addr: '0, len: new_len};
    assign w_valid[client] = (queue_count_r[client] != '0) && i_w_offer[client];
    assign w_last[client] = (beat_r[client] == head_len);
    assign w_data[client] = AXI_DATA_W'({
      beat_r[client][1:0], send_seq_r[client], CLIENT_W'(client)
    });

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_pending_r[client] <= 1'b0;
        queue_count_r[client] <= '0;
        beat_r[client] <= '0;
        send_seq_r[client] <= '0;
        grant_seq_r[client] <= '0;
      end else begin
        req_pending_r[client] <= wr_req_valid[client] && !wr_req_ready[client];
        req_len_r[client] <= new_len;

        if (w_take[client]) begin
          beat_r[client] <= w_last[client] ? '0 : beat_r[client] + 1'b1;
          if (w_last[client]) begin
            queue_len_r[client][0] <= queue_len_r[client][1];
            send_seq_r[client] <= send_seq_r[client] + 1'b1;
          end
        end

        if (grant[client]) begin
          grant_seq_r[client] <= grant_seq_r[client] + 1'b1;
          if (w_take[client] && w_last[client])
            queue_len_r[client][queue_count_r[client]-1] <= new_len;
          else queue_len_r[client][queue_count_r[client]] <= new_len;
        end

        queue_count_r[client] <= queue_count_r[client] + 2'(grant[client]) -
            2'(w_take[client] && w_last[client]);
      end
    end

`ifdef FORMAL
    always @(*) begin
      assume (i_len[client] <= AXI_LEN_W'(LEN_MAX));
    end
`endif
  end

  // Read client
  logic rd_pending_r;
  logic [AXI_LEN_W-1:0] rd_len_r;

  assign rd_req_valid = rd_pending_r || i_rd_want;
  assign rd_req = '{addr: '0, len: rd_pending_r ? rd_len_r : i_rd_len};

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_req_valid && !rd_req_ready;
      rd_len_r <= rd_req.len;
    end
  end

  // AXI slave with RLAST free, so read bursts of any length
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic r_fire;
  logic [3:0][COUNT_W-1:0] aw_open;
  logic [COUNT_W-1:0] ar_open;
  logic b_held;
  logic r_held;

  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire  = wvalid && i_axi_wready;
  assign b_fire  = i_axi_bvalid && bready;
  assign r_fire  = i_axi_rvalid && rready;

  lh_axi_slave_formal #(
      .ID_W        (AXI_ID_W),
      .DATA_W      (DATA_CHECK_W),
      .LEN_W       (AXI_LEN_W),
      .READ_DEPTH  (RD_OUTSTANDING),
      .READ_LENGTHS(1'b0),
      .COUNT_W     (COUNT_W),
      .B_AFTER_AW  (1'b1),
      .B_AFTER_LAST(1'b0)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_arlen  (arlen),
      .i_ar_tag     (1'b0),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rready (rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .i_axi_awid   (awid),
      .i_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_wlast  (wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .i_axi_bready (bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_read_open  (ar_open),
      .o_read_len   (),
      .o_read_tag   (),
      .o_read_beat  (),
      .o_rlast      (),
      .o_r_held     (r_held),
      .o_write_open (aw_open),
      .o_written    (),
      .o_b_held     (b_held)
  );

  // Bus order checkers: every grant is queued once for the AW channel and
  // once for the W channel, and each queue must be served in grant order
  logic [CLIENT_W-1:0] grant_client;
  logic [AXI_LEN_W-1:0] grant_len;
  logic [1:0] grant_seq;
  logic any_grant;

  always @(*) begin
    grant_client = '0;
    grant_len = '0;
    grant_seq = '0;
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      if (grant[client]) begin
        grant_client = CLIENT_W'(client);
        grant_len = wr_req[client].len;
        grant_seq = grant_seq_r[client];
      end
    end
  end

  assign any_grant = |grant;

  logic [CHECK_DEPTH-1:0][CLIENT_W-1:0] aw_client_r;
  logic [CHECK_DEPTH-1:0][AXI_LEN_W-1:0] aw_len_r;
  logic [CHECK_W:0] aw_count_r;
  logic [CHECK_DEPTH-1:0][CLIENT_W-1:0] wq_client_r;
  logic [CHECK_DEPTH-1:0][AXI_LEN_W-1:0] wq_len_r;
  logic [CHECK_DEPTH-1:0][1:0] wq_seq_r;
  logic [CHECK_W:0] wq_count_r;
  logic [AXI_LEN_W-1:0] bus_beat_r;
  logic aw_pop;
  logic wq_pop;

  assign aw_pop = aw_fire && aw_count_r != '0;
  assign wq_pop = w_fire && wlast && wq_count_r != '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      wq_count_r <= '0;
      bus_beat_r <= '0;
    end else begin
      if (aw_pop) begin
        for (int slot = 0; slot < CHECK_DEPTH - 1; slot++) begin
          aw_client_r[slot] <= aw_client_r[slot+1];
          aw_len_r[slot] <= aw_len_r[slot+1];
        end
      end
      if (any_grant && aw_count_r < CHECK_DEPTH) begin
        aw_client_r[aw_count_r-(CHECK_W+1)'(aw_pop)] <= grant_client;
        aw_len_r[aw_count_r-(CHECK_W+1)'(aw_pop)] <= grant_len;
      end
      aw_count_r <= aw_count_r + (CHECK_W + 1)'(any_grant) - (CHECK_W + 1)'(aw_pop);

      if (wq_pop) begin
        for (int slot = 0; slot < CHECK_DEPTH - 1; slot++) begin
          wq_client_r[slot] <= wq_client_r[slot+1];
          wq_len_r[slot] <= wq_len_r[slot+1];
          wq_seq_r[slot] <= wq_seq_r[slot+1];
        end
      end
      if (any_grant && wq_count_r < CHECK_DEPTH) begin
        wq_client_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_client;
        wq_len_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_len;
        wq_seq_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_seq;
      end
      wq_count_r <= wq_count_r + (CHECK_W + 1)'(any_grant) - (CHECK_W + 1)'(wq_pop);

      if (w_fire) bus_beat_r <= wlast ? '0 : bus_beat_r + 1'b1;
    end
  end

  // Responses per client: granted bursts not yet answered
  logic [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] unanswered_r;
  logic [COUNT_W-1:0] rd_unanswered_r;
  logic b_fire_r;
  logic [AXI_ID_W-1:0] b_fire_id_r;
  logic [1:0] b_fire_resp_r;
  logic r_fire_r;
  logic [DATA_CHECK_W-1:0] r_fire_data_r;
  logic [1:0] r_fire_resp_r;
  logic r_fire_last_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      unanswered_r <= '0;
      rd_unanswered_r <= '0;
      b_fire_r <= 1'b0;
      r_fire_r <= 1'b0;
    end else begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        unanswered_r[client] <= unanswered_r[client] + COUNT_W'(grant[client]) -
            COUNT_W'(b_valid[client]);
      end
      rd_unanswered_r <= rd_unanswered_r + COUNT_W'(rd_req_valid && rd_req_ready) -
          COUNT_W'(r_valid && r_last);
      b_fire_r <= b_fire;
      r_fire_r <= r_fire;
    end
    b_fire_id_r   <= i_axi_bid;
    b_fire_resp_r <= i_axi_bresp;
    r_fire_data_r <= i_axi_rdata;
    r_fire_resp_r <= i_axi_rresp;
    r_fire_last_r <= i_axi_rlast;
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
  end

  // Read data only for the read ID
  always @(*) begin
    if (i_rst_n && i_axi_rvalid) assume (i_axi_rid == AXI_ID_TILE_RD);
    assume (i_rd_len <= AXI_LEN_W'(LEN_MAX));
  end

`ifdef CHECK_ORDER
  // Grants
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert ((wr_req_ready & (wr_req_ready - 1'b1)) == '0);
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (!w_take[client] || queue_count_r[client] != '0);
      end
      assert (!any_grant || aw_count_r < CHECK_DEPTH);
      assert (!any_grant || wq_count_r < CHECK_DEPTH);
    end
  end

`endif
`ifdef CHECK_AW
  // AW carries the granted client and length, in grant order
  always @(posedge i_clk) begin
    if (i_rst_n && awvalid) begin
      assert (aw_count_r != '0);
      assert (awid == client_id(int'(aw_client_r[0])));
      assert (awlen == aw_len_r[0]);
    end
  end

`endif
`ifdef CHECK_ORDER
  // W beats: whole bursts in grant order, WLAST exactly on the last beat
  always @(posedge i_clk) begin
    if (i_rst_n && wvalid) begin
      assert (wq_count_r != '0);
      assert (wdata[CLIENT_W-1:0] == wq_client_r[0]);
      assert (wdata[CLIENT_W+:2] == wq_seq_r[0]);
      assert (wdata[CLIENT_W+2+:2] == bus_beat_r[1:0]);
      assert (wlast == (bus_beat_r == wq_len_r[0]));
    end
  end

`endif
`ifdef CHECK_RESP
  // B responses reach the client of their ID, once, one cycle after the bus
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (b_valid[client] == (b_fire_r && b_fire_id_r == client_id(client)));
        if (b_valid[client]) begin
          assert (b_resp[client] == b_fire_resp_r);
          assert (unanswered_r[client] != '0);
        end
        if (!outstanding) assert (unanswered_r[client] == '0);
      end
    end
  end

  // R beats reach the read client unchanged, and no burst is answered twice
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (r_valid == r_fire_r);
      if (r_valid) begin
        assert (r_data[DATA_CHECK_W-1:0] == r_fire_data_r);
        assert (r_resp == r_fire_resp_r);
        assert (r_last == r_fire_last_r);
      end
      if (r_valid && r_last) assert (rd_unanswered_r != '0);
      if (!outstanding) assert (rd_unanswered_r == '0);
    end
  end

`endif
`ifdef CHECK_PROGRESS
  `define CLIENT_LEMMAS
`endif
`ifdef CHECK_ORDER
  `define CLIENT_LEMMAS
`endif
`ifdef CLIENT_LEMMAS
  // Induction lemmas shared by the order and progress proofs: the order FIFO
  // is consistent, and the clients agree with it on their bursts and on the
  // beat the port takes next
  localparam int ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int AW_SLICE_W = AXI_ID_W + ADDR_W + AXI_LEN_W;

  logic [ORDER_PTR_W-1:0] order_rd_ptr;
  logic [CLIENT_W-1:0] order_client[ORDER_DEPTH];
  logic [AXI_LEN_W-1:0] order_len[ORDER_DEPTH];
  logic [NUM_WR_CLIENTS-1:0][1:0] order_client_count;
  logic [NUM_WR_CLIENTS-1:0][CLIENT_QUEUE-1:0][AXI_LEN_W-1:0] order_client_len;

  assign order_rd_ptr = u_dut.u_order.rd_ptr_r;

  always_comb begin
    order_client_count = '0;
    order_client_len   = '0;
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      logic [ORDER_PTR_W-1:0] index;
      index = order_rd_ptr + ORDER_PTR_W'(slot);
      {order_client[slot], order_len[slot]} = u_dut.u_order.store_r[index];
      if (slot < int'(u_dut.order_count)) begin
        for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
          if (order_client[slot] == CLIENT_W'(client)) begin
            if (order_client_count[client] < 2'(CLIENT_QUEUE))
              order_client_len[client][order_client_count[client]] = order_len[slot];
            order_client_count[client] = order_client_count[client] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Slices and order FIFO
      if (u_dut.u_aw_slice.skid_valid_r) assert (u_dut.u_aw_slice.out_valid_r);
      if (u_dut.u_w_slice.skid_valid_r) assert (u_dut.u_w_slice.out_valid_r);
      if (u_dut.u_ar_slice.skid_valid_r) assert (u_dut.u_ar_slice.out_valid_r);
      assert (u_dut.u_order.count_r <= ORDER_DEPTH);
      assert (u_dut.u_order.wr_ptr_r == order_rd_ptr + ORDER_PTR_W'(u_dut.u_order.count_r));
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (slot < int'(u_dut.order_count)) assert (int'(order_client[slot]) < NUM_WR_CLIENTS);
      end

      // Clients
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (queue_count_r[client] == order_client_count[client]);
        for (int slot = 0; slot < CLIENT_QUEUE; slot++) begin
          if (2'(slot) < queue_count_r[client])
            assert (queue_len_r[client][slot] == order_client_len[client][slot]);
        end
        if (req_pending_r[client]) assert (queue_count_r[client] < 2'(CLIENT_QUEUE));
        if (u_dut.order_empty || u_dut.head_client != CLIENT_W'(client)) begin
          assert (beat_r[client] == '0);
        end else begin
          assert (beat_r[client] == u_dut.w_beat_r);
        end
      end
      if (u_dut.order_empty) begin
        assert (u_dut.w_beat_r == '0);
      end else begin
        assert (u_dut.w_beat_r <= u_dut.head_len);
      end
      assert (int'(u_dut.last_grant_r) < NUM_WR_CLIENTS);

      // Lengths stay within what the clients ask for
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (slot < int'(u_dut.order_count)) assert (order_len[slot] <= AXI_LEN_W'(LEN_MAX));
      end
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (req_pending_r[client]) assert (req_len_r[client] <= AXI_LEN_W'(LEN_MAX));
      end
    end
  end

`endif
`ifdef CHECK_PROGRESS
  // Induction lemmas of the progress proof: the port counts of the bound
  // checks match the slices, the order FIFO and the burst counters, and a
  // client passed over k times is at most NUM_WR_CLIENTS - k places from the
  // head of the round robin
  logic [COUNT_W-1:0] aw_open_total;

  always_comb begin
    aw_open_total = '0;
    for (int id = 0; id < 4; id++) aw_open_total = aw_open_total + aw_open[id];
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Slices
      assert (u_dut.u_progress_props.aw_held_r ==
              COUNT_W'(u_dut.u_aw_slice.out_valid_r) + COUNT_W'(u_dut.u_aw_slice.skid_valid_r));
      assert (u_dut.u_progress_props.w_held_r ==
              COUNT_W'(u_dut.u_w_slice.out_valid_r) + COUNT_W'(u_dut.u_w_slice.skid_valid_r));
      assert (u_dut.u_progress_props.ar_held_r ==
              COUNT_W'(u_dut.u_ar_slice.out_valid_r) + COUNT_W'(u_dut.u_ar_slice.skid_valid_r));
      if (u_dut.u_aw_slice.out_valid_r)
        assert (u_dut.u_aw_slice.out_data_r[AW_SLICE_W-1-:AXI_ID_W] != AXI_ID_TILE_RD);
      if (u_dut.u_aw_slice.skid_valid_r)
        assert (u_dut.u_aw_slice.skid_data_r[AW_SLICE_W-1-:AXI_ID_W] != AXI_ID_TILE_RD);

      // Burst counters against the slave
      assert (u_dut.u_progress_props.wr_open_r == COUNT_W'(u_dut.wr_count_r));
      assert (u_dut.u_progress_props.rd_open_r == COUNT_W'(u_dut.rd_count_r));
      assert (COUNT_W'(u_dut.wr_count_r) == aw_open_total + u_dut.u_progress_props.aw_held_r +
              COUNT_W'(u_dut.b_valid_r));
      assert (COUNT_W'(u_dut.rd_count_r) == ar_open + u_dut.u_progress_props.ar_held_r +
              COUNT_W'(u_dut.r_valid_r && u_dut.r_last_r));
      assert (aw_open[AXI_ID_TILE_RD] == '0);
      for (int id = 0; id < 4; id++) assert (aw_open[id] <= COUNT_W'(WR_OUTSTANDING));
      assert (ar_open <= COUNT_W'(RD_OUTSTANDING));
      if (u_dut.b_valid_r) assert (u_dut.b_id_r != AXI_ID_TILE_RD);
      if (!u_dut.bready_r) assert (u_dut.wr_count_r == '0 && u_dut.rd_count_r == '0);
      if (!u_dut.bready_r) assert (!u_dut.b_valid_r && !u_dut.r_valid_r);
      assert (u_dut.bready_r == u_dut.rready_r);
      assert (!b_held && !r_held);
      assert (u_dut.wr_count_r <= WR_OUTSTANDING);
      assert (u_dut.rd_count_r <= RD_OUTSTANDING);

      // Grant order
      assert (u_dut.u_progress_props.owed_count_r == COUNT_W'(u_dut.order_count));
      for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
        if (slot < int'(u_dut.order_count))
          assert (u_dut.u_progress_props.owed_client_r[slot] == order_client[slot]);
      end

      // Round robin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        int places;
        places = client - int'(u_dut.last_grant_r);
        if (places <= 0) places = places + NUM_WR_CLIENTS;
        if (u_dut.u_progress_props.grant_wait_r[client] != '0) begin
          assert (req_pending_r[client]);
          assert (places <= NUM_WR_CLIENTS - int'(u_dut.u_progress_props.grant_wait_r[client]));
        end
      end
    end
  end

`endif
`ifdef CHECK_ORDER
  // Induction lemmas of the order proof. The bursts the W checker waits for
  // are those whose last beat sits in the W slice, oldest first, followed by
  // the order FIFO. Each beat in the slice carries the client, number and
  // beat index of its checker entry, and the master's beat count is what the
  // bus and the slice already hold of the head burst.
  localparam int SLICE_DEPTH = 2;

  logic [SLICE_DEPTH-1:0] slice_valid;
  logic [SLICE_DEPTH-1:0][AXI_DATA_W:0] slice_beat;
  logic [SLICE_DEPTH-1:0][CHECK_W:0] slice_entry;
  logic [SLICE_DEPTH-1:0][AXI_LEN_W-1:0] slice_index;
  logic [CHECK_W:0] slice_lasts;
  logic [AXI_LEN_W-1:0] slice_head_beats;

  assign slice_valid = {u_dut.u_w_slice.skid_valid_r, u_dut.u_w_slice.out_valid_r};
  assign slice_beat  = {u_dut.u_w_slice.skid_data_r, u_dut.u_w_slice.out_data_r};

  always_comb begin
    logic [AXI_LEN_W-1:0] index;
    slice_lasts = '0;
    slice_head_beats = '0;
    index = bus_beat_r;
    for (int beat = 0; beat < SLICE_DEPTH; beat++) begin
      slice_entry[beat] = slice_lasts;
      slice_index[beat] = index;
      if (slice_valid[beat]) begin
        if (slice_beat[beat][0]) begin
          slice_lasts = slice_lasts + 1'b1;
          index = '0;
        end else begin
          index = index + 1'b1;
        end
      end
    end
    for (int beat = 0; beat < SLICE_DEPTH; beat++) begin
      if (slice_valid[beat] && slice_entry[beat] == slice_lasts)
        slice_head_beats = slice_head_beats + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (aw_count_r == (CHECK_W + 1)'(u_dut.u_aw_slice.out_valid_r) +
              (CHECK_W + 1)'(u_dut.u_aw_slice.skid_valid_r));
      assert (wq_count_r == slice_lasts + (CHECK_W + 1)'(u_dut.order_count));
      if (wq_count_r == '0) assert (bus_beat_r == '0);

      // Slice beats against their checker entries
      for (int beat = 0; beat < SLICE_DEPTH; beat++) begin
        if (slice_valid[beat]) begin
          assert (slice_entry[beat] < wq_count_r);
          assert (slice_beat[beat][1+:CLIENT_W] == wq_client_r[slice_entry[beat]]);
          assert (slice_beat[beat][1+CLIENT_W+:2] == wq_seq_r[slice_entry[beat]]);
          assert (slice_beat[beat][1+CLIENT_W+2+:2] == slice_index[beat][1:0]);
          assert (slice_beat[beat][0] == (slice_index[beat] == wq_len_r[slice_entry[beat]]));
          assert (slice_index[beat] <= wq_len_r[slice_entry[beat]]);
        end
      end
      if (wq_count_r != '0) assert (bus_beat_r <= wq_len_r[0]);

      // Checker entries behind the slice are the order FIFO
      for (int entry = 0; entry < CHECK_DEPTH; entry++) begin
        if ((CHECK_W + 1)'(entry) < wq_count_r) begin
          assert (int'(wq_client_r[entry]) < NUM_WR_CLIENTS);
          if ((CHECK_W + 1)'(entry) >= slice_lasts) begin
            assert (wq_client_r[entry] == order_client[entry-int'(slice_lasts)]);
            assert (wq_len_r[entry] == order_len[entry-int'(slice_lasts)]);
          end
        end
      end

      // Master beat count of the head burst
      if (u_dut.order_empty) begin
        assert (slice_head_beats == '0);
      end else if (slice_lasts == '0) begin
        assert (u_dut.w_beat_r == bus_beat_r + slice_head_beats);
      end else begin
        assert (u_dut.w_beat_r == slice_head_beats);
      end

      // Burst numbers: an entry is as many bursts behind its client's next
      // grant as the checker holds for that client from it on
      for (int entry = 0; entry < CHECK_DEPTH; entry++) begin
        logic [1:0] later;
        later = '0;
        for (int other = entry; other < CHECK_DEPTH; other++) begin
          if ((CHECK_W + 1)'(other) < wq_count_r && wq_client_r[other] == wq_client_r[entry])
            later = later + 1'b1;
        end
        if ((CHECK_W + 1)'(entry) < wq_count_r)
          assert (wq_seq_r[entry] == grant_seq_r[wq_client_r[entry]] - later);
      end
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (send_seq_r[client] == grant_seq_r[client] - queue_count_r[client]);
      end
    end
  end

`endif
`endif

endmodule
