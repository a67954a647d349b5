// Master port against the memory model: three write clients and the read client
module tb_axi_mst;
  import lh_pkg::*;

  localparam int RD_OUTSTANDING = 4;
  localparam int WR_OUTSTANDING = 8;
  localparam logic [ADDR_W-1:0] WR_REGION = 40'h80_0000_0000;
  localparam logic [ADDR_W-1:0] WR_REGION_STEP = 40'h01_0000_0000;
  localparam logic [ADDR_W-1:0] RD_REGION = 40'hC0_0000_0000;
  localparam int RD_REGION_WORDS = 8192;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_DATA_W-1:0] data[$];
  } burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint cycles = 0;

  always #5 clk = !clk;

  // Test knobs
  string test_name;
  int bursts_per_client;
  int read_bursts;
  int max_len;
  int read_max_len;
  int req_pct;
  int rd_req_pct;
  bit range_errors;
  bit random_errors;
  int resets;
  bit throughput;

  // Design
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
  logic outstanding;
  logic error_burst;

  logic awvalid;
  logic awready;
  logic wvalid;
  logic wready;
  logic wlast;
  logic bvalid;
  logic bready;
  logic arvalid;
  logic arready;
  logic rvalid;
  logic rready;
  logic rlast;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ID_W-1:0] bid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ID_W-1:0] rid;
  logic [ADDR_W-1:0] awaddr;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] awsize;
  logic [2:0] arsize;
  logic [1:0] awburst;
  logic [1:0] arburst;
  logic [1:0] bresp;
  logic [1:0] rresp;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  lh_axi_mst #(
      .WR_OUTSTANDING(WR_OUTSTANDING),
      .RD_OUTSTANDING(RD_OUTSTANDING)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .o_outstanding (outstanding),
      .o_error_burst (error_burst)
  );

  lh_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  function automatic logic [AXI_ID_W-1:0] client_id(int client);
    case (client)
      WR_CLIENT_TILE: return AXI_ID_TILE_WR;
      WR_CLIENT_MAP: return AXI_ID_MAP;
      default: return AXI_ID_LIST;
    endcase
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic void fail(string message);
    $error("%0d: %s", cycles, message);
    errors++;
  endfunction

  // Error windows: in each write region the fourth page answers SLVERR and the
  // upper half of the tenth DECERR, in the read region part of the sixth page.
  function automatic logic [1:0] expected_resp(logic [ADDR_W-1:0] addr, int len, bit write);
    logic [1:0] resp = AXI_RESP_OKAY;
    if (!range_errors) return resp;
    for (int beat = 0; beat <= len; beat++) begin
      logic [ADDR_W-1:0] beat_addr;
      logic [ADDR_W-1:0] offset;
      beat_addr = addr + ADDR_W'(16 * beat);
      offset = beat_addr & 40'h00_00FF_FFFF;
      if (write) begin
        if (offset >= 40'h3000 && offset < 40'h4000)
          resp = (resp > AXI_RESP_SLVERR) ? resp : AXI_RESP_SLVERR;
        if (offset >= 40'h9800 && offset < 40'hA000) resp = AXI_RESP_DECERR;
      end else if (offset >= 40'h5100 && offset < 40'h5300) begin
        resp = AXI_RESP_SLVERR;
      end
    end
    return resp;
  endfunction

  task automatic set_error_windows();
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      logic [ADDR_W-1:0] base;
      base = WR_REGION + ADDR_W'(client) * WR_REGION_STEP;
      u_mem.add_error_range(base + 40'h3000, base + 40'h4000, AXI_RESP_SLVERR, 1'b1, 1'b0);
      u_mem.add_error_range(base + 40'h9800, base + 40'hA000, AXI_RESP_DECERR, 1'b1, 1'b0);
    end
    u_mem.add_error_range(RD_REGION + 40'h5100, RD_REGION + 40'h5300, AXI_RESP_SLVERR, 1'b0, 1'b1);
  endtask

  // A burst that stays inside its 4 KB page
  function automatic int fit_len(logic [ADDR_W-1:0] addr, int len);
    int room = (4096 - int'(addr[11:0])) / 16;
    return (len + 1 > room) ? room - 1 : len;
  endfunction

  // Write clients
  logic [ADDR_W-1:0] next_addr[NUM_WR_CLIENTS];
  burst_t pending_b[NUM_WR_CLIENTS][$];
  beat_t beats[NUM_WR_CLIENTS][$];
  burst_t requested[NUM_WR_CLIENTS];
  int issued[NUM_WR_CLIENTS];
  int completed[NUM_WR_CLIENTS];
  bit first_cycle_request;

  // Bus expectations, filled by the clients as they are granted
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } aw_t;

  aw_t   expected_aw[$];
  beat_t expected_w [$];

  function automatic burst_t new_write(int client);
    burst_t burst;
    int len;
    next_addr[client] += ADDR_W'(16 * $urandom_range(3, 0));
    len = fit_len(next_addr[client], $urandom_range(max_len - 1, 0));
    burst.addr = next_addr[client];
    burst.len = AXI_LEN_W'(len);
    for (int beat = 0; beat <= len; beat++) burst.data.push_back(random_word());
    next_addr[client] += ADDR_W'(16 * (len + 1));
    issued[client]++;
    return burst;
  endfunction

  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_client
    always @(posedge clk) begin
      if (!rst_n) begin
        pending_b[client].delete();
        beats[client].delete();
        w_valid[client] <= 1'b0;
        w_last[client]  <= 1'b0;
        w_data[client]  <= '0;

        // A request may be set up in reset, to be seen in the first cycle after it
        if (first_cycle_request) begin
          requested[client] = new_write(client);
          wr_req[client] <= '{addr: requested[client].addr, len: requested[client].len};
        end else begin
          wr_req[client] <= '0;
        end
        wr_req_valid[client] <= first_cycle_request;
      end else begin
        logic request_now;
        request_now = 1'b0;

        // Grant
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          pending_b[client].push_back(requested[client]);
          expected_aw.push_back('{client_id(client), requested[client].addr, requested[client].len
                                });
          foreach (requested[client].data[beat]) begin
            beats[client].push_back('{requested[client].data[beat],
                                    beat == int'(requested[client].len)});
            expected_w.push_back('{requested[client].data[beat], beat == int'(requested[client].len)
                                 });
          end
        end

        // Beats
        if (w_valid[client] && w_ready[client]) void'(beats[client].pop_front());

        // Responses, checked in order within the client
        if (b_valid[client]) begin
          if (pending_b[client].size() == 0) begin
            fail($sformatf("client %0d: B with no burst outstanding", client));
          end else begin
            burst_t done;
            logic [1:0] expected;
            done = pending_b[client].pop_front();
            if (bus_bresp[client_id(client)].size() == 0)
              fail($sformatf("client %0d: B with none for its ID on the bus", client));
            else if (bus_bresp[client_id(client)].pop_front() != b_resp[client])
              fail($sformatf("client %0d: B resp differs from the bus", client));
            expected = expected_resp(done.addr, int'(done.len), 1'b1);
            if (!random_errors && b_resp[client] != expected)
              fail($sformatf(
                   "client %0d: B resp %0d for %h, expected %0d",
                   client,
                   b_resp[client],
                   done.addr,
                   expected
                   ));
            if (b_resp[client] == AXI_RESP_OKAY) begin
              foreach (done.data[beat]) begin
                logic [AXI_DATA_W-1:0] stored;
                stored = u_mem.peek(64'(done.addr + ADDR_W'(16 * beat)));
                if (stored != done.data[beat])
                  fail($sformatf(
                       "client %0d: word %h holds %h, wrote %h",
                       client,
                       done.addr + ADDR_W'(16 * beat),
                       stored,
                       done.data[beat]
                       ));
              end
            end
            completed[client]++;
          end
        end

        // Next request, which must hold until granted
        if (!wr_req_valid[client] || wr_req_ready[client]) begin
          request_now = (issued[client] < bursts_per_client) && ($urandom_range(99, 0) < req_pct);
          if (request_now) begin
            requested[client] = new_write(client);
            wr_req[client] <= '{addr: requested[client].addr, len: requested[client].len};
          end
          wr_req_valid[client] <= request_now;
        end

        // Present the head beat
        w_valid[client] <= (beats[client].size() > 0);
        if (beats[client].size() > 0) begin
          w_data[client] <= beats[client][0].data;
          w_last[client] <= beats[client][0].last;
        end
      end
    end
  end

  // Read client
  logic [AXI_DATA_W-1:0] rd_image[RD_REGION_WORDS];
  burst_t pending_r[$];
  int rd_beat;
  int rd_issued;
  int rd_completed;
  burst_t rd_requested;

  function automatic burst_t new_read();
    burst_t burst;
    int len;
    if (throughput) begin
      burst.addr = RD_REGION + ADDR_W'(4096 * (rd_issued % (RD_REGION_WORDS / 256)));
      len = 255;
    end else begin
      burst.addr = RD_REGION + ADDR_W'(16 * $urandom_range(RD_REGION_WORDS - 1, 0));
      len = fit_len(burst.addr, $urandom_range(read_max_len - 1, 0));
    end
    burst.len = AXI_LEN_W'(len);
    rd_issued++;
    return burst;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_r.delete();
      rd_beat = 0;
      if (first_cycle_request) begin
        rd_requested = new_read();
        rd_req <= '{addr: rd_requested.addr, len: rd_requested.len};
      end else begin
        rd_req <= '0;
      end
      rd_req_valid <= first_cycle_request;
    end else begin
      if (rd_req_valid && rd_req_ready) pending_r.push_back(rd_requested);

      if (r_valid) begin
        if (pending_r.size() == 0) begin
          fail("read: beat with no burst outstanding");
        end else begin
          logic [ADDR_W-1:0] beat_addr;
          logic [1:0] expected;
          beat_addr = pending_r[0].addr + ADDR_W'(16 * rd_beat);
          if (bus_rbeat.size() == 0) fail("read: beat that never crossed the bus");
          else if (bus_rbeat.pop_front() != {r_data, r_resp})
            fail("read: beat differs from the bus");
          expected = expected_resp(beat_addr, 0, 1'b0);
          if (!random_errors && r_resp != expected)
            fail($sformatf("read: resp %0d at %h, expected %0d", r_resp, beat_addr, expected));
          if (r_resp == AXI_RESP_OKAY && r_data != rd_image[(beat_addr-RD_REGION)>>4])
            fail($sformatf(
                 "read: data %h at %h, expected %h",
                 r_data,
                 beat_addr,
                 rd_image[(beat_addr-RD_REGION)>>4]
                 ));
          if (r_last != (rd_beat == int'(pending_r[0].len)))
            fail($sformatf(
                 "read: last %0d on beat %0d of %0d", r_last, rd_beat, int'(pending_r[0].len) + 1));
          if (r_last || rd_beat == int'(pending_r[0].len)) begin
            void'(pending_r.pop_front());
            rd_beat = 0;
            rd_completed++;
          end else begin
            rd_beat++;
          end
        end
      end

      if (!rd_req_valid || rd_req_ready) begin
        logic request_now;
        request_now = (rd_issued < read_bursts) && ($urandom_range(99, 0) < rd_req_pct);
        if (request_now) begin
          rd_requested = new_read();
          rd_req <= '{addr: rd_requested.addr, len: rd_requested.len};
        end
        rd_req_valid <= request_now;
      end
    end
  end

  // Responses as seen on the bus, per ID, for the clients to compare
  logic [1:0] bus_bresp[4][$];
  logic [AXI_DATA_W+1:0] bus_rbeat[$];

  // Bus monitor: grant rule, AW and W against the grant order, error bursts, outstanding
  int last_grant;
  int bus_error_bursts;
  int error_pulses;
  bit read_burst_error;
  int tb_outstanding;
  longint first_ar_cycle;
  longint last_r_cycle;
  int r_beat_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_aw.delete();
      expected_w.delete();
      foreach (bus_bresp[id]) bus_bresp[id].delete();
      bus_rbeat.delete();
      last_grant = NUM_WR_CLIENTS - 1;
      read_burst_error = 1'b0;
      tb_outstanding = 0;
      bus_error_bursts = 0;
      error_pulses = 0;
    end else begin
      int grants;
      cycles++;

      // Round robin from the last grant, and only to a requesting client
      grants = 0;
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (wr_req_ready[client] && wr_req_valid[client]) grants++;
      end
      if (grants > 1) fail("two grants in one cycle");
      if (grants == 1) begin
        int winner;
        winner = -1;
        for (int offset = 1; offset <= NUM_WR_CLIENTS; offset++) begin
          int client;
          client = (last_grant + offset) % NUM_WR_CLIENTS;
          if (winner < 0 && wr_req_valid[client]) winner = client;
        end
        if (!(wr_req_ready[winner] && wr_req_valid[winner]))
          fail($sformatf("grant skips client %0d after %0d", winner, last_grant));
        for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
          if (wr_req_ready[client] && wr_req_valid[client]) last_grant = client;
        end
      end

      if (awvalid && awready) begin
        if (expected_aw.size() == 0) fail("AW with no grant");
        else if (expected_aw[0] != aw_t'{awid, awaddr, awlen})
          fail($sformatf(
               "AW id %0d addr %h len %0d, expected id %0d addr %h len %0d",
               awid,
               awaddr,
               awlen,
               expected_aw[0].id,
               expected_aw[0].addr,
               expected_aw[0].len
               ));
        else void'(expected_aw.pop_front());
      end
      if (wvalid && wready) begin
        if (expected_w.size() == 0) fail("W beat with no grant");
        else if (expected_w[0] != beat_t'{wdata, wlast})
          fail($sformatf("W beat %h last %0d out of grant order", wdata, wlast));
        else void'(expected_w.pop_front());
        if (wstrb != '1) fail("partial strobes");
      end

      if (bvalid && bready) bus_bresp[bid].push_back(bresp);
      if (rvalid && rready) bus_rbeat.push_back({rdata, rresp});

      // Error bursts as seen on the bus
      if (bvalid && bready && bresp[1]) bus_error_bursts++;
      if (rvalid && rready) begin
        if (rlast) begin
          if (read_burst_error || rresp[1]) bus_error_bursts++;
          read_burst_error = 1'b0;
        end else if (rresp[1]) begin
          read_burst_error = 1'b1;
        end
      end
      if (error_burst) error_pulses++;

      // Outstanding follows the bursts granted and not yet answered
      if (outstanding != (tb_outstanding != 0))
        fail($sformatf("outstanding %0d with %0d bursts in flight", outstanding, tb_outstanding));
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (wr_req_ready[client] && wr_req_valid[client]) tb_outstanding++;
        if (b_valid[client]) tb_outstanding--;
      end
      if (rd_req_valid && rd_req_ready) begin
        tb_outstanding++;
        if (first_ar_cycle < 0) first_ar_cycle = cycles;
      end
      if (r_valid) begin
        r_beat_cycles++;
        last_r_cycle = cycles;
        if (r_last) tb_outstanding--;
      end

      if (u_mem.outstanding(1'b0) > RD_OUTSTANDING)
        fail($sformatf("%0d reads outstanding", u_mem.outstanding(1'b0)));
      if (u_mem.outstanding(1'b1) > WR_OUTSTANDING)
        fail($sformatf("%0d writes outstanding", u_mem.outstanding(1'b1)));
    end
  end

  // Reset in the middle of traffic. Every client sets up a request in the last
  // reset cycle, so it is offered in the first cycle after reset.
  task automatic reset_with_first_requests(int count);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (count) @(negedge clk);
    restart_counts();
    first_cycle_request = 1'b1;
    @(negedge clk);
    first_cycle_request = 1'b0;
    rst_n = 1'b1;
    #1;
    if (!(&wr_req_valid) || !rd_req_valid)
      fail("clients did not ask in the first cycle after reset");
    if (wr_req_ready == '0 || !rd_req_ready) fail("no grant in the first cycle after reset");
  endtask

  function automatic bit all_done();
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      if (completed[client] < bursts_per_client) return 1'b0;
    end
    return rd_completed >= read_bursts;
  endfunction

  function automatic void restart_counts();
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      issued[client] = 0;
      completed[client] = 0;
    end
    rd_issued = 0;
    rd_completed = 0;
  endfunction

  initial begin
    int stop_cycle;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    bursts_per_client = 200;
    read_bursts = 100;
    max_len = 16;
    read_max_len = 64;
    req_pct = 30;
    rd_req_pct = 30;
    range_errors = 1'b1;
    random_errors = 1'b0;
    resets = 0;
    throughput = 1'b0;
    first_ar_cycle = -1;
    last_r_cycle = 0;
    r_beat_cycles = 0;
    bus_error_bursts = 0;
    error_pulses = 0;
    first_cycle_request = 1'b0;
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      next_addr[client] = WR_REGION + ADDR_W'(client) * WR_REGION_STEP;
    end
    restart_counts();

    case (test_name)
      "directed": begin
        bursts_per_client = 12;
        read_bursts = 12;
        max_len = 4;
        read_max_len = 8;
        req_pct = 100;
        rd_req_pct = 100;
        range_errors = 1'b0;
        u_mem.set_latency(1, 1);
        u_mem.set_ready(100, 100, 100);
        u_mem.set_valid(100, 100);
        u_mem.set_reorder(1'b0);
      end
      "random": begin
        u_mem.set_latency(1, 60);
        u_mem.set_ready(70, 70, 70);
        u_mem.set_valid(80, 80);
        u_mem.set_reorder(1'b1);
      end
      "aw_slow": begin
        bursts_per_client = 60;
        read_bursts = 30;
        req_pct = 5;
        range_errors = 1'b0;
        u_mem.set_latency(1, 20);
        u_mem.set_ready(8, 100, 50);
      end
      "errors": begin
        random_errors = 1'b1;
        u_mem.set_latency(1, 40);
        u_mem.set_error_rate(10, 10);
      end
      "reset": begin
        resets = 3;
        u_mem.set_latency(1, 40);
      end
      "throughput": begin
        throughput = 1'b1;
        bursts_per_client = 30;
        read_bursts = 40;
        range_errors = 1'b0;
        rd_req_pct = 100;
        req_pct = 20;
        u_mem.set_latency(100, 100);
        u_mem.set_ready(100, 100, 100);
        u_mem.set_valid(100, 100);
      end
      "throughput_random": begin
        throughput = 1'b1;
        bursts_per_client = 30;
        read_bursts = 40;
        range_errors = 1'b0;
        rd_req_pct = 100;
        req_pct = 20;
        u_mem.set_latency(90, 110);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (range_errors) set_error_windows();

    for (int word = 0; word < RD_REGION_WORDS; word++) begin
      rd_image[word] = random_word();
      u_mem.poke(64'(RD_REGION + ADDR_W'(16 * word)), rd_image[word]);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int round = 0; round < resets; round++) begin
      stop_cycle = $urandom_range(3000, 300);
      repeat (stop_cycle) @(posedge clk);
      while (u_mem.outstanding(1'b1) == 0 || u_mem.outstanding(1'b0) == 0) @(posedge clk);
      reset_with_first_requests($urandom_range(4, 1));
    end

    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Every burst finished, nothing left in flight
    if (outstanding) fail("outstanding still high at the end");
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      if (pending_b[client].size() != 0 || beats[client].size() != 0)
        fail($sformatf("client %0d left with bursts", client));
    end
    if (expected_aw.size() != 0 || expected_w.size() != 0) fail("granted bursts not sent");
    if (error_pulses != bus_error_bursts)
      fail($sformatf("%0d error pulses for %0d error bursts", error_pulses, bus_error_bursts));
    if ((range_errors || random_errors) && bus_error_bursts == 0)
      fail("no error burst was exercised");
    if (test_name == "aw_slow" && u_mem.early_w_beats() == 0)
      fail("no W beat went ahead of its AW");
    if (u_mem.peak_outstanding(1'b0) > RD_OUTSTANDING) fail("read outstanding limit exceeded");

    if (throughput) begin
      real share;
      share = real'(r_beat_cycles) / real'(last_r_cycle - first_ar_cycle + 1);
      $display("read beats on %0d of %0d cycles (%.1f%%), peak reads outstanding %0d",
               r_beat_cycles, last_r_cycle - first_ar_cycle + 1, 100.0 * share,
               u_mem.peak_outstanding(1'b0));
      if (share < 0.25) fail("read throughput under 25%");
      if (u_mem.peak_outstanding(1'b0) != RD_OUTSTANDING)
        fail("reads never reached the outstanding limit");
    end

    $display("%0d write bursts, %0d read bursts, %0d error bursts, %0d cycles", u_mem.count_bursts(
             1'b1, -1), u_mem.count_bursts(1'b0, -1), bus_error_bursts, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_axi_mst: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_axi_mst: cycle watchdog");
  end

endmodule
