// Memory model self-check: order within an ID, reordering across IDs, errors, backdoor and reset
module tb_axi_mem;

  localparam logic [39:0] WR_REGION = 40'h10_0000_0000;
  localparam logic [39:0] RD_REGION = 40'h20_0000_0000;
  localparam int RD_WORDS = 1024;
  localparam int BURSTS = 300;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    int          number;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint cycles = 0;

  always #5 clk = !clk;

  function automatic void fail(string message);
    $error("%0d: %s", cycles, message);
    errors++;
  endfunction

  logic awvalid;
  logic awready;
  logic [1:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic wready;
  logic [127:0] wdata;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [1:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic rvalid;
  logic rready;
  logic [1:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  lh_axi_mem #(
      .LAT_MIN(1),
      .LAT_MAX(40)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (3'd4),
      .i_awburst(2'b01),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (16'hFFFF),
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
      .i_arsize (3'd4),
      .i_arburst(2'b01),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  function automatic logic [127:0] pattern(logic [39:0] addr, int salt);
    return {addr[31:0] ^ 32'(salt), ~addr[31:0], 32'(salt), addr[39:8]};
  endfunction

  // Expected responses per ID in issue order
  burst_t b_expected[4][$];
  burst_t r_expected[4][$];
  int r_beat[4];
  int b_count;
  int r_count;
  int b_reordered;
  int r_reordered;
  int last_b_number;
  int last_r_number;
  int error_beats;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (bvalid && bready) begin
        if (b_expected[bid].size() == 0) begin
          fail($sformatf("B on ID %0d with nothing outstanding", bid));
        end else begin
          burst_t burst;
          burst = b_expected[bid].pop_front();
          if (burst.number < last_b_number) b_reordered++;
          last_b_number = burst.number;
          if (bresp != 2'b00) fail($sformatf("B resp %0d for %h", bresp, burst.addr));
          b_count++;
        end
      end
      if (rvalid && rready) begin
        if (r_expected[rid].size() == 0) begin
          fail($sformatf("R on ID %0d with nothing outstanding", rid));
        end else begin
          logic [39:0] addr;
          burst_t burst;
          burst = r_expected[rid][0];
          addr  = burst.addr + 40'(16 * r_beat[rid]);
          if (addr >= RD_REGION + 40'h100 && addr < RD_REGION + 40'h180) begin
            if (rresp != 2'b11) fail($sformatf("R resp %0d at %h, expected DECERR", rresp, addr));
            error_beats++;
          end else if (rresp != 2'b00) begin
            fail($sformatf("R resp %0d at %h", rresp, addr));
          end else if (rdata != pattern(addr, 7)) begin
            fail($sformatf("R data %h at %h", rdata, addr));
          end
          if (rlast != (r_beat[rid] == int'(burst.len))) fail("RLAST misplaced");
          if (rlast) begin
            void'(r_expected[rid].pop_front());
            if (burst.number < last_r_number) r_reordered++;
            last_r_number = burst.number;
            r_beat[rid]   = 0;
            r_count++;
          end else begin
            r_beat[rid]++;
          end
        end
      end
    end
  end

  // The tasks start and end at a falling edge and drive with blocking
  // assignments there, so nothing they do can race the rising edge
  task automatic write_burst(int number, logic [1:0] id, logic [39:0] addr, int len);
    bit data_first;
    bit taken;
    data_first = ($urandom_range(2, 0) == 0);
    b_expected[id].push_back('{addr, 8'(len), number});
    if (data_first) send_beats(addr, len);
    awvalid = 1'b1;
    awid = id;
    awaddr = addr;
    awlen = 8'(len);
    do begin
      taken = awready;
      @(negedge clk);
    end while (!taken);
    awvalid = 1'b0;
    if (!data_first) send_beats(addr, len);
  endtask

  task automatic send_beats(logic [39:0] addr, int len);
    bit taken;
    for (int beat = 0; beat <= len; beat++) begin
      wvalid = 1'b1;
      wdata  = pattern(addr + 40'(16 * beat), 3);
      wlast  = (beat == len);
      do begin
        taken = wready;
        @(negedge clk);
      end while (!taken);
    end
    wvalid = 1'b0;
  endtask

  task automatic read_burst(int number, logic [1:0] id, logic [39:0] addr, int len);
    bit taken;
    r_expected[id].push_back('{addr, 8'(len), number});
    arvalid = 1'b1;
    arid = id;
    araddr = addr;
    arlen = 8'(len);
    do begin
      taken = arready;
      @(negedge clk);
    end while (!taken);
    arvalid = 1'b0;
  endtask

  initial begin
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    awid = 0;
    awaddr = 0;
    awlen = 0;
    wdata = 0;
    wlast = 0;
    arid = 0;
    araddr = 0;
    arlen = 0;
    bready = 1;
    rready = 1;
    b_count = 0;
    r_count = 0;
    b_reordered = 0;
    r_reordered = 0;
    last_b_number = 0;
    last_r_number = 0;
    error_beats = 0;
    r_beat = '{default: 0};

    for (int word = 0; word < RD_WORDS; word++) begin
      u_mem.poke(64'(RD_REGION + 40'(16 * word)), pattern(RD_REGION + 40'(16 * word), 7));
    end
    u_mem.add_error_range(RD_REGION + 40'h100, RD_REGION + 40'h180, 2'b11, 1'b0, 1'b1);
    u_mem.set_ready(60, 60, 60);
    u_mem.set_valid(70, 70);
    u_mem.set_reorder(1'b1);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Reads and writes on every ID, with random backpressure from this side too
    fork
      for (int number = 0; number < BURSTS; number++) begin
        int len;
        logic [39:0] addr;
        len  = $urandom_range(7, 0);
        addr = WR_REGION + 40'(256 * number);
        write_burst(number, 2'($urandom_range(3, 0)), addr, len);
      end
      for (int number = 0; number < BURSTS; number++) begin
        int len;
        logic [39:0] addr;
        len  = $urandom_range(15, 0);
        addr = RD_REGION + 40'(16 * $urandom_range(RD_WORDS - 16, 0));
        if (int'(addr[11:4]) + len > 255) len = 255 - int'(addr[11:4]);
        read_burst(number, 2'($urandom_range(3, 0)), addr, len);
      end
      repeat (4 * BURSTS) begin
        @(negedge clk);
        bready = ($urandom_range(3, 0) != 0);
        rready = ($urandom_range(3, 0) != 0);
      end
    join
    bready = 1'b1;
    rready = 1'b1;
    while (b_count < BURSTS || r_count < BURSTS) @(posedge clk);

    // Backdoor and log
    for (int number = 0; number < BURSTS; number++) begin
      logic [39:0] addr;
      addr = WR_REGION + 40'(256 * number);
      if (u_mem.peek(64'(addr)) != pattern(addr, 3)) fail($sformatf("peek at %h", addr));
    end
    if (u_mem.written(64'(WR_REGION + 40'h80_0000))) fail("untouched word reads as written");
    if (u_mem.count_bursts(1'b1, -1) != BURSTS || u_mem.count_bursts(1'b0, -1) != BURSTS)
      fail("burst log count");
    for (int index = 0; index < u_mem.num_bursts(); index++) begin
      if (!u_mem.burst_done(index)) fail($sformatf("log entry %0d not done", index));
      if (u_mem.burst_done_cycle(index) < u_mem.burst_cycle(index)) fail("log cycles out of order");
    end
    if (b_reordered == 0 || r_reordered == 0) fail("responses were never reordered across IDs");
    if (error_beats == 0) fail("no read hit the error window");

    // Reset with bursts in flight drops them and lowers every output
    @(negedge clk);
    read_burst(BURSTS, 2'd0, RD_REGION, 255);
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (awready || wready || arready || bvalid || rvalid) fail("outputs up in reset");
    if (u_mem.outstanding(1'b0) != 0) fail("read survived reset");
    rst_n <= 1'b1;
    repeat (100) @(posedge clk);
    if (rvalid) fail("beat after reset");

    $display("%0d writes, %0d reads, %0d B and %0d R reordered, %0d early W beats", b_count,
             r_count, b_reordered, r_reordered, u_mem.early_w_beats());
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_axi_mem: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "tb_axi_mem: cycle watchdog");
  end

endmodule
