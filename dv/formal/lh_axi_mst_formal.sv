// Formal harness of the master port: clients, AXI slave and checkers
module lh_axi_mst_formal
  import lh_pkg::*;
#(
    parameter int WR_OUTSTANDING = 2,
    parameter int RD_OUTSTANDING = 2,
    parameter int ORDER_DEPTH = 2,
    parameter int LEN_MAX = 3,
    parameter bit FAIR = 1'b0,
    parameter int GRANT_BOUND = 16,
    parameter int BURST_BOUND = 16,
    parameter int READ_BOUND = 4,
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
  localparam int STAMP_W = 6;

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
    assign w_valid[client] = (queue_count_r[client] != '0) && (FAIR || i_w_offer[client]);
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

  // AXI slave bookkeeping: outstanding bursts per ID and held responses
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [3:0][COUNT_W-1:0] aw_open_r;
  logic [COUNT_W-1:0] ar_open_r;
  logic b_hold_r;
  logic [AXI_ID_W-1:0] b_hold_id_r;
  logic [1:0] b_hold_resp_r;
  logic r_hold_r;
  logic [AXI_ID_W-1:0] r_hold_id_r;
  logic [DATA_CHECK_W-1:0] r_hold_data_r;
  logic [1:0] r_hold_resp_r;
  logic r_hold_last_r;

  assign aw_fire = awvalid && i_axi_awready;
  assign w_fire  = wvalid && i_axi_wready;
  assign b_fire  = i_axi_bvalid && bready;
  assign ar_fire = arvalid && i_axi_arready;
  assign r_fire  = i_axi_rvalid && rready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      ar_open_r <= '0;
      b_hold_r  <= 1'b0;
      r_hold_r  <= 1'b0;
    end else begin
      for (int id = 0; id < 4; id++) begin
        aw_open_r[id] <= aw_open_r[id] + COUNT_W'(aw_fire && awid == AXI_ID_W'(id)) -
            COUNT_W'(b_fire && i_axi_bid == AXI_ID_W'(id));
      end
      ar_open_r <= ar_open_r + COUNT_W'(ar_fire) - COUNT_W'(r_fire && i_axi_rlast);
      b_hold_r <= i_axi_bvalid && !bready;
      b_hold_id_r <= i_axi_bid;
      b_hold_resp_r <= i_axi_bresp;
      r_hold_r <= i_axi_rvalid && !rready;
      r_hold_id_r <= i_axi_rid;
      r_hold_data_r <= i_axi_rdata;
      r_hold_resp_r <= i_axi_rresp;
      r_hold_last_r <= i_axi_rlast;
    end
  end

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
  logic [CHECK_DEPTH-1:0][STAMP_W-1:0] wq_stamp_r;
  logic [CHECK_W:0] wq_count_r;
  logic [AXI_LEN_W-1:0] bus_beat_r;
  logic [STAMP_W-1:0] now_r;
  logic aw_pop;
  logic wq_pop;

  assign aw_pop = aw_fire && aw_count_r != '0;
  assign wq_pop = w_fire && wlast && wq_count_r != '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      wq_count_r <= '0;
      bus_beat_r <= '0;
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;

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
          wq_stamp_r[slot] <= wq_stamp_r[slot+1];
        end
      end
      if (any_grant && wq_count_r < CHECK_DEPTH) begin
        wq_client_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_client;
        wq_len_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_len;
        wq_seq_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= grant_seq;
        wq_stamp_r[wq_count_r-(CHECK_W+1)'(wq_pop)] <= now_r;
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

  // Waiting times for the progress bounds
  logic [NUM_WR_CLIENTS-1:0][STAMP_W-1:0] req_wait_r;
  logic [STAMP_W-1:0] rd_wait_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_wait_r <= '0;
      rd_wait_r  <= '0;
    end else begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (wr_req_valid[client] && !wr_req_ready[client] && req_wait_r[client] != '1)
          req_wait_r[client] <= req_wait_r[client] + 1'b1;
        else req_wait_r[client] <= '0;
      end
      if (rd_req_valid && !rd_req_ready && rd_wait_r != '1) rd_wait_r <= rd_wait_r + 1'b1;
      else rd_wait_r <= '0;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (FAIR && !init_r) assume (i_rst_n);
  end

  // Slave side: valid held until ready, responses only for outstanding IDs,
  // read data only for the read ID
  always @(*) begin
    if (i_rst_n && b_hold_r) begin
      assume (i_axi_bvalid);
      assume (i_axi_bid == b_hold_id_r);
      assume (i_axi_bresp == b_hold_resp_r);
    end
    if (i_rst_n && i_axi_bvalid) assume (aw_open_r[i_axi_bid] != '0);
    if (i_rst_n && r_hold_r) begin
      assume (i_axi_rvalid);
      assume (i_axi_rid == r_hold_id_r);
      assume (i_axi_rdata == r_hold_data_r);
      assume (i_axi_rresp == r_hold_resp_r);
      assume (i_axi_rlast == r_hold_last_r);
    end
    if (i_rst_n && i_axi_rvalid) begin
      assume (ar_open_r != '0);
      assume (i_axi_rid == AXI_ID_TILE_RD);
    end
    assume (i_rd_len <= AXI_LEN_W'(LEN_MAX));
  end

  // Fair environment for the progress bounds: the slave is always ready,
  // answers whenever a burst is open (reads with one beat), and every client
  // sends its beats without gaps
  always @(*) begin
    if (FAIR) begin
      assume (i_axi_awready);
      assume (i_axi_wready);
      assume (i_axi_arready);
      if (aw_open_r != '0) assume (i_axi_bvalid);
      if (ar_open_r != '0) assume (i_axi_rvalid && i_axi_rlast);
    end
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
  // Progress under the fair environment
  always @(posedge i_clk) begin
    if (FAIR && i_rst_n) begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (req_wait_r[client] < STAMP_W'(GRANT_BOUND));
      end
      assert (rd_wait_r < STAMP_W'(READ_BOUND));
      if (wq_count_r != '0) assert (STAMP_W'(now_r - wq_stamp_r[0]) < STAMP_W'(BURST_BOUND));
    end
  end
`endif
`endif

endmodule
