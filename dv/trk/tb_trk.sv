// Top-level testbench of the Kalman tracker with the memory and APB models
module tb_trk;
  import lh_trk_pkg::*;
  import lh_trk_dv_pkg::*;

  localparam int JOB_CLOCKS_TARGET = 175_000;
  localparam int JOB_TIMEOUT = 400_000;
  localparam longint unsigned LIST_REGION = 64'h12_4000_0000;
  localparam longint unsigned TRACK_REGION = 64'h00_7000_0000;
  localparam longint unsigned SLOT_STRIDE = 64'h10_0000;
  localparam int TRACK_LIST_BYTES = HDR_BYTES + TRACK_ENTRY_BYTES * LIST_ENTRIES_MAX;
  localparam int LIST_BYTES = HDR_BYTES + LIST_ENTRY_BYTES * ENTRY_MAX;

  // Header flags
  localparam logic [31:0] F_VALID = 32'h0001;
  localparam logic [31:0] F_ABORTED = 32'h0002;
  localparam logic [31:0] F_AXI_ERROR = 32'h0004;
  localparam logic [31:0] F_HEADERS_ONLY = 32'h0008;
  localparam logic [31:0] F_OVERFLOW = 32'h0010;
  localparam logic [31:0] F_INPUT_BAD = 32'h0020;
  localparam logic [31:0] F_STALE = 32'h0040;
  localparam logic [31:0] F_FORMAT = 32'h0080;
  localparam logic [31:0] F_ORDER = 32'h0100;
  localparam logic [31:0] F_SATURATED = 32'h0200;
  localparam logic [31:0] F_BIRTHS_REFUSED = 32'h0400;
  localparam logic [31:0] F_UPDATED = 32'h0800;
  localparam logic [31:0] F_GAP = 32'h1000;
  localparam logic [31:0] F_ERROR_MASK = F_ABORTED | F_AXI_ERROR | F_INPUT_BAD | F_STALE;

  // Register fields
  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_TRACK_CLEAR = 2;
  localparam int CTRL_COUNT_CLEAR = 3;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_CLEARING = 2;
  localparam int STATUS_LIVE_LSB = 8;
  localparam logic [31:0] IRQ_JOB_DONE = 32'h1;
  localparam logic [31:0] IRQ_ERROR = 32'h2;
  localparam logic [31:0] IRQ_CLEAR_DONE = 32'h4;
  localparam logic [31:0] IRQ_ALL = 32'h7;
  localparam int LAST_FLAGS_HEADER_ERROR = 16;

  localparam int BORN_BIT = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_cycles = 4_000_000;
  int errors = 0;
  string test_name = "trk_regs";
  string outdir = ".";

  always #1.6276ns clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Every task and function here and in the tests carries no_inline_task.
  // Inlined at each call, they made the test selection one coroutine of
  // 470,000 lines of C++. Verilator reports their use of module variables as
  // IMPURE, which the build turns off.
  function automatic void fail(string message);  /*verilator no_inline_task*/
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Tracker, memory and APB host
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [ADDR_W-1:0] awaddr, araddr;
  logic [AXI_LEN_W-1:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic psel, penable, pwrite, pready, pslverr;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic irq;
  logic test_en = 1'b0;

  lh_trk u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (test_en),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq)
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

  // The host makes ordinary transfers, and in its direct mode the
  // back-to-back ones and the access in the first cycle after reset
  lh_apb_host u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // Write data beats in order. With one write ID the k-th write burst of the
  // log takes the next AWLEN + 1 beats.
  logic [127:0] w_beats[$];
  int read_peak = 0;
  longint first_ar_cycle = 0;

  always @(posedge clk) if (arvalid && arready && first_ar_cycle == 0) first_ar_cycle = cycle;

  // Handshakes and interrupt edges by cycle, for the sweeps of simultaneous
  // requests, kept while watch_on is set. With one ID per direction, the k-th
  // B, RLAST and first W beat belong to the k-th AW or AR.
  typedef struct {
    longint cycle;
    longint unsigned addr;
  } handshake_t;
  handshake_t aw_seen[$];
  handshake_t ar_seen[$];
  longint b_seen[$];
  longint rlast_seen[$];
  longint irq_rises[$];
  longint apb_setups[$];
  longint w_first_seen[$];
  logic irq_before = 1'b0;
  logic w_open = 1'b0;
  bit watch_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && watch_on) begin
      if (awvalid && awready) aw_seen.push_back('{cycle, 64'(awaddr)});
      if (arvalid && arready) ar_seen.push_back('{cycle, 64'(araddr)});
      if (bvalid && bready) b_seen.push_back(cycle);
      if (rvalid && rready && rlast) rlast_seen.push_back(cycle);
      if (irq && !irq_before) irq_rises.push_back(cycle);
      if (psel && !penable) apb_setups.push_back(cycle);
      if (wvalid && wready) begin
        if (!w_open) w_first_seen.push_back(cycle);
        w_open = !wlast;
      end
    end
    irq_before = rst_n && irq;
    if (!rst_n) w_open = 1'b0;
  end

  function automatic void watch_clear();  /*verilator no_inline_task*/
    aw_seen.delete();
    ar_seen.delete();
    b_seen.delete();
    rlast_seen.delete();
    irq_rises.delete();
    apb_setups.delete();
    w_first_seen.delete();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) w_beats.delete();
    else if (wvalid && wready) w_beats.push_back(wdata);
  end

  // Bus rules the memory model does not check
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_mem.outstanding(0) > read_peak) read_peak = u_mem.outstanding(0);
      if (u_mem.outstanding(0) > MAX_READS)
        fail($sformatf("%0d read bursts outstanding", u_mem.outstanding(0)));
    end
  end

  a_awid :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == AXI_ID_WRITE);
  a_arid :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arid == AXI_ID_READ);
  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < MAX_BURST);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen < MAX_BURST);
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bready);
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rready);
  logic reset_before = 1'b0;
  logic [7:0] controls;

  always @(posedge clk) reset_before <= !rst_n;
  assign controls = {irq, pready, pslverr, awvalid, wvalid, arvalid, bready, rready};

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_before |->
      !awvalid && !wvalid && !arvalid && !bready && !rready && !pready);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls));

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    forever begin
      @(posedge clk);
      if (cycle > watchdog_cycles) begin
        $display("ERROR: watchdog at cycle %0d", cycle);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // Registers through the host
  task automatic reg_write(logic [11:0] addr, logic [31:0] data,
                           bit expect_error = 1'b0);  /*verilator no_inline_task*/
    logic slverr;
    u_apb.write(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("write %h to %h: PSLVERR %b, expected %b", data, addr, slverr, expect_error));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 0);  /*verilator no_inline_task*/
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("read of %h: PSLVERR %b, expected %b", addr, slverr, expect_error));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected,
                           string what);  /*verilator no_inline_task*/
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s (%h) reads %h, expected %h", what, addr, data, expected));
  endtask

  // Back-to-back transfers in the host's direct mode. Each transfer's
  // access phase is followed at once by the next one's setup phase.
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic slverr;
    longint setup_cycle;
    int waits;
    logic irq;
  } apb_op_t;

  function automatic apb_op_t apb_op(bit write, logic [11:0] addr,
                                     logic [31:0] data = '0);  /*verilator no_inline_task*/
    apb_op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.rdata = '0;
    op.slverr = 1'b0;
    op.setup_cycle = 0;
    op.waits = 0;
    op.irq = 1'b0;
    return op;
  endfunction

  // With release set, the first setup phase is the first cycle out of reset
  task automatic direct_transfers(ref apb_op_t ops[$],
                                  input bit release_reset = 1'b0);  /*verilator no_inline_task*/
    u_apb.lock.get(1);
    foreach (ops[i]) begin
      if (i == 0) @(posedge clk);
      if (i == 0 && release_reset) rst_n <= 1'b1;
      u_apb.drive_setup(ops[i].write, ops[i].addr, ops[i].data);
      ops[i].setup_cycle = cycle;
      @(posedge clk);
      u_apb.drive_access();
      @(negedge clk);
      while (!pready && ops[i].waits < 100) begin
        ops[i].waits++;
        @(negedge clk);
      end
      ops[i].rdata = prdata;
      ops[i].slverr = pslverr;
      ops[i].irq = irq;
      @(posedge clk);
    end
    u_apb.drive_idle();
    @(negedge clk);
    u_apb.lock.put(1);
  endtask

  // Counters of the block, read together
  typedef struct {
    logic [31:0] jobs;
    logic [31:0] births;
    logic [31:0] deletions;
    logic [31:0] refused;
    logic [31:0] busy;
    logic [31:0] axi_errors;
  } counters_t;

  task automatic read_counters(output counters_t c);  /*verilator no_inline_task*/
    reg_read(REG_JOBS_DONE, c.jobs);
    reg_read(REG_BIRTHS, c.births);
    reg_read(REG_DELETIONS, c.deletions);
    reg_read(REG_REFUSED, c.refused);
    reg_read(REG_BUSY_CYCLES, c.busy);
    reg_read(REG_AXI_ERRORS, c.axi_errors);
  endtask

  // Configuration, mirrored for the model
  lh_trk_cfg_t cfg_regs = lh_trk_model::cfg_reset();

  function automatic logic [31:0] track_cfg_word(lh_trk_cfg_t cfg);  /*verilator no_inline_task*/
    return {16'h0, cfg.delete_misses, cfg.confirm_n, cfg.confirm_m};
  endfunction

  task automatic write_cfg(lh_trk_cfg_t cfg);  /*verilator no_inline_task*/
    reg_write(REG_TAU_SCALE, 32'(unsigned'(cfg.tau_scale)));
    reg_write(REG_QV, cfg.qv);
    reg_write(REG_QR, cfg.qr);
    reg_write(REG_R_RANGE, 32'(cfg.r_range));
    reg_write(REG_R_VEL, 32'(cfg.r_vel));
    reg_write(REG_P0_RANGE, 32'(cfg.p0_range));
    reg_write(REG_P0_VEL, 32'(cfg.p0_vel));
    reg_write(REG_GATE, 32'(cfg.gate));
    reg_write(REG_P_LIMIT, 32'(cfg.p_limit));
    reg_write(REG_GAP_LIMIT, 32'(cfg.gap_limit));
    reg_write(REG_TRACK_CFG, track_cfg_word(cfg));
    cfg_regs = cfg;
  endtask

  // Memory regions of job slot k. The offsets move the lists against the
  // 4 KB boundaries, and the list region sets address bits above 32.
  typedef struct {
    longint unsigned list;
    longint unsigned track;
  } job_addr_t;

  function automatic job_addr_t slot_addr(int slot);  /*verilator no_inline_task*/
    job_addr_t a;
    longint unsigned track_offsets[3] = '{64'h0, 64'hF40, 64'h7C0};
    a.list  = LIST_REGION + 64'(slot) * SLOT_STRIDE + 64'h340 * 64'(slot % 4);
    a.track = TRACK_REGION + 64'(slot) * SLOT_STRIDE + track_offsets[slot%3];
    return a;
  endfunction

  // Lists built by hand
  function automatic lh_trk_job_in new_list(int seq, longint unsigned time_stamp, int m = 512,
                                            int range_start = 0);  /*verilator no_inline_task*/
    lh_trk_job_in in = new();
    foreach (in.hdr[w]) in.hdr[w] = '0;
    in.hdr[LW_MAGIC] = LIST_MAGIC;
    in.hdr[LW_SEQ] = 32'(seq);
    in.hdr[LW_FLAGS] = 32'h1 << LIST_FLAG_VALID;
    in.hdr[4] = 32'(ENTRY_MAX);
    in.hdr[LW_M] = 32'(m);
    in.hdr[LW_RANGE_START] = 32'(range_start);
    in.hdr[LW_TIME_LO] = time_stamp[31:0];
    in.hdr[LW_TIME_HI] = time_stamp[63:32];
    in.hdr2 = in.hdr;
    return in;
  endfunction

  // Binary32 of a positive power, with the mantissa cut short. Verilator
  // keeps shortreal as a double, so $shortrealtobits gives the double's bits
  // and cannot be used.
  function automatic bit [31:0] power_bits(real power);  /*verilator no_inline_task*/
    bit [63:0] bits = $realtobits(power);
    return {1'b0, 8'(int'(bits[62:52]) - 1023 + 127), bits[51:29]};
  endfunction

  function automatic void add_entry(lh_trk_job_in in, int row, int bin,
                                    real power = 1000.0);  /*verilator no_inline_task*/
    bit [31:0] words[4];
    words[0] = {16'(bin), 16'(row)};
    words[1] = power_bits(power);
    words[2] = 32'h3F80_0000;
    words[3] = 32'h3F80_0000;
    in.entries.push_back(words);
  endfunction

  // Count and second header from the entries
  function automatic void seal(lh_trk_job_in in);  /*verilator no_inline_task*/
    in.hdr[LW_COUNT] = 32'(in.entries.size());
    in.hdr[8] = in.hdr[LW_COUNT];
    in.hdr2 = in.hdr;
  endfunction

  function automatic void set_time(ref bit [31:0] words[16],
                                   input longint unsigned time_stamp);  /*verilator no_inline_task*/
    words[LW_TIME_LO] = time_stamp[31:0];
    words[LW_TIME_HI] = time_stamp[63:32];
  endfunction

  // List into memory. The second header is poked by the tests that change it.
  task automatic load_list(longint unsigned addr, lh_trk_job_in in);  /*verilator no_inline_task*/
    for (int beat = 0; beat < HDR_BEATS; beat++)
      u_mem.poke(addr + 16 * beat, {
                 in.hdr[4*beat+3], in.hdr[4*beat+2], in.hdr[4*beat+1], in.hdr[4*beat]});
    foreach (in.entries[i])
      u_mem.poke(addr + HDR_BYTES + LIST_ENTRY_BYTES * i, {
                 in.entries[i][3], in.entries[i][2], in.entries[i][1], in.entries[i][0]});
  endtask

  task automatic poke_header(longint unsigned addr,
                             bit [31:0] words[16]);  /*verilator no_inline_task*/
    for (int beat = 0; beat < HDR_BEATS; beat++)
      u_mem.poke(addr + 16 * beat, {words[4*beat+3], words[4*beat+2], words[4*beat+1], words[4*beat]
                 });
  endtask

  task automatic write_job_registers(job_addr_t a);  /*verilator no_inline_task*/
    reg_write(REG_LIST_LO, 32'(a.list) & 32'hFFFF_FFC0);
    reg_write(REG_LIST_HI, 32'(a.list >> 32));
    reg_write(REG_TRACK_LO, 32'(a.track) & 32'hFFFF_FFC0);
    reg_write(REG_TRACK_HI, 32'(a.track >> 32));
  endtask

  task automatic push(bit expect_error = 1'b0);  /*verilator no_inline_task*/
    reg_write(REG_CTRL, 32'h1 << CTRL_PUSH, expect_error);
  endtask

  task automatic wait_idle(string label, int limit = JOB_TIMEOUT);  /*verilator no_inline_task*/
    logic [31:0] status;
    longint deadline = cycle + limit;
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_STATUS, status);
    end while (!status[STATUS_IDLE] && cycle < deadline);
    if (!status[STATUS_IDLE]) fail($sformatf("%s: not idle after %0d cycles", label, limit));
  endtask

  // First cycle of o_irq high, or 0 at the deadline, also in the memory's
  // count of cycles, which the burst log uses
  longint unsigned irq_mem_cycle = 0;

  task automatic wait_irq(string label, output longint at,
                          input int limit = JOB_TIMEOUT);  /*verilator no_inline_task*/
    longint deadline = cycle + limit;
    at = 0;
    while (irq !== 1'b1 && cycle < deadline) @(posedge clk);
    irq_mem_cycle = u_mem.cycle();
    if (irq === 1'b1) at = cycle;
    else fail($sformatf("%s: no interrupt after %0d cycles", label, limit));
  endtask

  // Bursts seen since the last clear, with their write data
  typedef struct {
    bit write;
    longint unsigned addr;
    int len;
    longint unsigned cycle;
    longint unsigned done_cycle;
    bit done;
    logic [1:0] resp;
    logic [127:0] data[$];
  } burst_t;

  function automatic void collect(ref burst_t bursts[$]);  /*verilator no_inline_task*/
    int beat = 0;
    bursts.delete();
    for (int i = 0; i < u_mem.num_bursts(); i++) begin
      burst_t b;
      b.write = u_mem.burst_write(i);
      b.addr = u_mem.burst_addr(i);
      b.len = int'(u_mem.burst_len(i)) + 1;
      b.cycle = u_mem.burst_cycle(i);
      b.done = u_mem.burst_done(i);
      b.done_cycle = u_mem.burst_done_cycle(i);
      b.resp = u_mem.burst_resp(i);
      if (b.write) begin
        for (int k = 0; k < b.len && beat < w_beats.size(); k++) b.data.push_back(w_beats[beat++]);
      end
      bursts.push_back(b);
    end
  endfunction

  task automatic clear_bursts();  /*verilator no_inline_task*/
    u_mem.clear_log();
    w_beats.delete();
  endtask

  function automatic int error_bursts(burst_t bursts[$]);  /*verilator no_inline_task*/
    int count = 0;
    foreach (bursts[i]) count += (bursts[i].resp != 2'b00);
    return count;
  endfunction

  // What one job wrote to its track list
  typedef struct {
    int header_writes;
    int open_index;
    int final_index;
    bit [31:0] open_header[16];
    bit [31:0] final_header[16];
    longint unsigned open_aw_cycle;
    longint unsigned final_aw_cycle;
    longint unsigned last_entry_b_cycle;
    bit final_failed;
    bit open_failed;
    bit entry_failed;
    int entry_index_first;
    int beats_written;
    int beat_count[int];
    bit [31:0] entries[int][12];
  } written_t;

  function automatic bit [31:0] word_of(logic [127:0] beat, int w);  /*verilator no_inline_task*/
    return beat[32*w+:32];
  endfunction

  function automatic void gather(longint unsigned track, burst_t bursts[$],
                                 output written_t out);  /*verilator no_inline_task*/
    out.header_writes = 0;
    out.open_index = -1;
    out.final_index = -1;
    out.open_aw_cycle = 0;
    out.final_aw_cycle = 0;
    out.last_entry_b_cycle = 0;
    out.final_failed = 0;
    out.open_failed = 0;
    out.entry_failed = 0;
    out.entry_index_first = -1;
    out.beats_written = 0;
    out.beat_count.delete();
    out.entries.delete();
    foreach (out.open_header[w]) out.open_header[w] = '0;
    foreach (out.final_header[w]) out.final_header[w] = '0;
    foreach (bursts[i]) begin
      burst_t b = bursts[i];
      if (!b.write || b.addr < track || b.addr >= track + TRACK_LIST_BYTES) continue;
      if (b.data.size() != b.len) begin
        fail($sformatf("write burst at %h: %0d data beats for %0d", b.addr, b.data.size(), b.len));
        continue;
      end
      if (b.addr == track) begin
        bit [31:0] words[16];
        if (b.len != HDR_BEATS) fail($sformatf("track list header written in %0d beats", b.len));
        for (int w = 0; w < 16; w++) words[w] = (w / 4 < b.len) ? word_of(b.data[w/4], w % 4) : '0;
        out.header_writes++;
        if (out.header_writes == 1) begin
          out.open_header = words;
          out.open_aw_cycle = b.cycle;
          out.open_index = i;
          out.open_failed = (b.resp != 0);
        end
        out.final_header = words;
        out.final_aw_cycle = b.cycle;
        out.final_index = i;
        out.final_failed = (b.resp != 0);
      end else begin
        if (b.addr < track + HDR_BYTES)
          fail($sformatf("write burst into the track list header at %h", b.addr));
        if (out.entry_index_first < 0) out.entry_index_first = i;
        if (b.resp != 0) out.entry_failed = 1'b1;
        for (int k = 0; k < b.len; k++) begin
          int beat = int'((b.addr + 16 * k - track - HDR_BYTES) / 16);
          int entry = beat / TRACK_ENTRY_BEATS;
          out.beat_count[beat] = out.beat_count.exists(beat) ? out.beat_count[beat] + 1 : 1;
          for (int w = 0; w < 4; w++) begin
            out.entries[entry][4*(beat%TRACK_ENTRY_BEATS)+w] = word_of(b.data[k], w);
          end
          out.beats_written++;
        end
        if (b.done_cycle > out.last_entry_b_cycle) out.last_entry_b_cycle = b.done_cycle;
      end
    end
  endfunction

  function automatic string header_text(bit [31:0] words[16]);  /*verilator no_inline_task*/
    string text = "";
    foreach (words[w]) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  function automatic string entry_text(bit [31:0] words[12]);  /*verilator no_inline_task*/
    string text = "";
    foreach (words[w]) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  function automatic void compare_header(string label, bit [31:0] seen[16],
                                         bit [31:0] expected[16]);  /*verilator no_inline_task*/
    string seen_text = header_text(seen);
    string expected_text = header_text(expected);
    if (seen != expected)
      fail($sformatf("%s\n  seen    %s\n  expected%s", label, seen_text, expected_text));
  endfunction

  function automatic void compare_entry(string label, bit [31:0] seen[12],
                                        bit [31:0] expected[12]);  /*verilator no_inline_task*/
    string seen_text = entry_text(seen);
    string expected_text = entry_text(expected);
    if (seen != expected)
      fail($sformatf("%s\n  seen    %s\n  expected%s", label, seen_text, expected_text));
  endfunction

  // How a job was disturbed, for the expected outcome
  typedef struct {
    bit open_write_error;
    bit entry_write_error;
    bit final_write_error;
    bit abort_in_commit;
    bit check_reads;
    bit check_registers;
    bit shared_log;
  } disturb_t;

  function automatic disturb_t clean_run();  /*verilator no_inline_task*/
    disturb_t d;
    d.open_write_error = 1'b0;
    d.entry_write_error = 1'b0;
    d.final_write_error = 1'b0;
    d.abort_in_commit = 1'b0;
    d.check_reads = 1'b1;
    d.check_registers = 1'b1;
    d.shared_log = 1'b0;
    return d;
  endfunction

  // Reads of one job: the header at the list address, entries once each and
  // in the list, the second header read after the last entry has returned
  task automatic check_reads(string label, longint unsigned list, lh_trk_job_in in,
                             bit [31:0] expected_flags, burst_t bursts[$],
                             bit shared_log);  /*verilator no_inline_task*/
    int header_reads = 0;
    int entry_beats[int];
    longint unsigned entries_done = 0;
    longint unsigned second_cycle = 0;
    int count = int'(in.hdr[LW_COUNT]);
    bit full = !in.hdr_read_error && !in.entry_read_error && !in.hdr2_read_error &&
        !in.abort_before_commit && !in.abort_before_open && !expected_flags[5];
    int want_headers = (in.hdr_read_error || expected_flags[5]) ? 1 : 2;

    foreach (bursts[i]) begin
      burst_t b = bursts[i];
      if (b.write) continue;
      if (!b.done) fail($sformatf("%s: read at %h never completed", label, b.addr));
      if (b.addr == list) begin
        if (b.len != HDR_BEATS) fail($sformatf("%s: header read of %0d beats", label, b.len));
        header_reads++;
        if (header_reads == 2) second_cycle = b.cycle;
      end else if (b.addr >= list + HDR_BYTES && b.addr < list + LIST_BYTES) begin
        for (int k = 0; k < b.len; k++) begin
          int index = int'((b.addr + 16 * k - list - HDR_BYTES) / 16);
          if (index >= count)
            fail($sformatf("%s: list entry %0d read, past the count %0d", label, index, count));
          entry_beats[index] = entry_beats.exists(index) ? entry_beats[index] + 1 : 1;
        end
        if (b.done_cycle > entries_done) entries_done = b.done_cycle;
      end else if (!shared_log) begin
        fail($sformatf("%s: read at %h outside the list", label, b.addr));
      end
    end
    if (!full) begin
      if (header_reads > 2 || header_reads > want_headers)
        fail($sformatf("%s: %0d header reads", label, header_reads));
      foreach (entry_beats[i]) begin
        if (entry_beats[i] != 1)
          fail($sformatf("%s: list entry %0d read %0d times", label, i, entry_beats[i]));
      end
      if (want_headers == 1 && entry_beats.size() != 0)
        fail($sformatf("%s: %0d entries read of an unusable list", label, entry_beats.size()));
      return;
    end
    if (header_reads != 2) fail($sformatf("%s: %0d header reads", label, header_reads));
    if (entries_done > 0 && second_cycle <= entries_done)
      fail($sformatf(
           "%s: second header read at %0d before the last entry returned at %0d",
           label,
           second_cycle,
           entries_done
           ));
    for (int i = 0; i < count; i++) begin
      int times = entry_beats.exists(i) ? entry_beats[i] : 0;
      if (times != 1) fail($sformatf("%s: list entry %0d read %0d times", label, i, times));
    end
  endtask

  // Final header the job must have written, from the model's and the way
  // the job was disturbed
  function automatic void expected_final(lh_trk_job_out model_out, disturb_t d, int entries_written,
                                         ref bit [31:0] words[16]);  /*verilator no_inline_task*/
    words = model_out.final_hdr;
    if (d.open_write_error || d.entry_write_error) words[TW_FLAGS] |= F_AXI_ERROR;
    if (d.abort_in_commit) begin
      words[TW_FLAGS] |= F_ABORTED;
      words[TW_ENTRIES] = 32'(entries_written);
    end
  endfunction

  // One job against the model: every header word, every entry, the reads,
  // the order of the writes, the registers and the counters
  task automatic check_job(string label, job_addr_t a, lh_trk_job_in in, lh_trk_job_out model_out,
                           lh_trk_model model, counters_t prior, disturb_t d,
                           longint job_cycles = -1);  /*verilator no_inline_task*/
    burst_t bursts[$];
    written_t out;
    counters_t after;
    bit [31:0] expected[16];
    logic [31:0] value;
    int todo;
    int written_entries;
    int failed_bursts;

    collect(bursts);
    gather(a.track, bursts, out);
    failed_bursts   = error_bursts(bursts);

    // Entries written: every beat of every entry once, in one run from entry 0
    written_entries = out.beats_written / TRACK_ENTRY_BEATS;
    if (out.beats_written % TRACK_ENTRY_BEATS != 0)
      fail($sformatf("%s: %0d entry beats written, not whole entries", label, out.beats_written));
    foreach (out.beat_count[beat]) begin
      if (out.beat_count[beat] != 1)
        fail($sformatf("%s: entry beat %0d written %0d times", label, beat, out.beat_count[beat]));
      if (beat >= TRACK_ENTRY_BEATS * written_entries)
        fail(
            $sformatf(
            "%s: entry beat %0d written beyond the run of %0d entries", label, beat, written_entries
            ));
    end
    expected_final(model_out, d, written_entries, expected);
    todo = int'(expected[TW_ENTRIES]);

    // Headers
    if (out.header_writes != (model_out.open_written ? 2 : 1))
      fail($sformatf(
           "%s: %0d track list header writes, expected %0d",
           label,
           out.header_writes,
           model_out.open_written ? 2 : 1
           ));
    if (model_out.open_written)
      compare_header({label, ": opening header"}, out.open_header, model_out.open_hdr);
    compare_header({label, ": final header"}, out.final_header, expected);
    if (out.final_failed != d.final_write_error)
      fail($sformatf("%s: final header write response %b", label, out.final_failed));

    // Entries
    if (written_entries != todo)
      fail($sformatf("%s: %0d entries written, the header says %0d", label, written_entries, todo));
    if (!d.abort_in_commit && written_entries != model_out.entries.size())
      fail($sformatf(
           "%s: %0d entries written, the model has %0d",
           label,
           written_entries,
           model_out.entries.size()
           ));
    for (int i = 0; i < written_entries && i < model_out.entries.size(); i++) begin
      if (!out.entries.exists(i)) continue;
      compare_entry($sformatf("%s: entry %0d", label, i), out.entries[i], model_out.entries[i]);
    end

    // Write order: the opening header first, the entries after it, the final
    // header last and after the response of the last entry
    if (out.header_writes == 2 && out.entry_index_first >= 0 && out.entry_index_first < out.open_index)
      fail($sformatf("%s: an entry write ahead of the opening header", label));
    if (written_entries > 0 && out.final_aw_cycle <= out.last_entry_b_cycle)
      fail($sformatf(
           "%s: final header issued at %0d, before the last entry response at %0d",
           label,
           out.final_aw_cycle,
           out.last_entry_b_cycle
           ));
    // The interrupt comes after the last response of the job
    foreach (bursts[i]) begin
      if (!bursts[i].done)
        fail($sformatf("%s: burst at %h never completed", label, bursts[i].addr));
      else if (job_cycles >= 0 && !d.shared_log && bursts[i].done_cycle >= irq_mem_cycle)
        fail($sformatf(
             "%s: interrupt at %0d, burst at %h answered at %0d",
             label,
             irq_mem_cycle,
             bursts[i].addr,
             bursts[i].done_cycle
             ));
      if (bursts[i].write && i > out.final_index && out.final_index >= 0 &&
          (!d.shared_log || (bursts[i].addr >= a.track && bursts[i].addr < a.track + TRACK_LIST_BYTES)))
        fail($sformatf("%s: write at %h after the final header", label, bursts[i].addr));
    end
    if (d.open_write_error != out.open_failed && model_out.open_written)
      fail($sformatf("%s: opening header write response %b", label, out.open_failed));
    if (d.entry_write_error != out.entry_failed)
      fail($sformatf("%s: entry write error response %b", label, out.entry_failed));

    if (d.check_reads) check_reads(label, a.list, in, expected[TW_FLAGS], bursts, d.shared_log);

    if (!d.check_registers) begin
      $display("%s: %0d entries, flags %h, checked", label, todo, expected[TW_FLAGS]);
      return;
    end

    // Registers
    value = expected[TW_FLAGS];
    value[LAST_FLAGS_HEADER_ERROR] = d.final_write_error;
    check_reg(REG_LAST_FLAGS, value, {label, ": LAST_FLAGS"});
    check_reg(REG_IRQ_STATUS,
              IRQ_JOB_DONE | (((expected[TW_FLAGS] & F_ERROR_MASK) != 0 || d.final_write_error) ? IRQ_ERROR : 0),
              {label, ": IRQ_STATUS"});
    if (irq !== 1'b1)
      fail($sformatf("%s: o_irq %b with the job's interrupt pending and enabled", label, irq));
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    check_reg(REG_IRQ_STATUS, 32'h0, {label, ": IRQ_STATUS after its clear"});
    check_reg(REG_STATUS, (32'h1 << STATUS_IDLE) | (32'(model.live_count()) << STATUS_LIVE_LSB), {
              label, ": STATUS"});
    check_reg(REG_ID_NEXT, 32'(model.get_id_next()), {label, ": ID_NEXT"});
    read_counters(after);
    if (after.jobs - prior.jobs != 1)
      fail($sformatf("%s: JOBS_DONE grew by %0d", label, after.jobs - prior.jobs));
    if (after.births - prior.births != expected[TW_BIRTHS])
      fail($sformatf(
           "%s: BIRTHS grew by %0d for %0d", label, after.births - prior.births, expected[TW_BIRTHS]
           ));
    if (after.deletions - prior.deletions != expected[TW_DELETIONS])
      fail($sformatf(
           "%s: DELETIONS grew by %0d for %0d",
           label,
           after.deletions - prior.deletions,
           expected[TW_DELETIONS]
           ));
    if (after.refused - prior.refused != expected[TW_REFUSED])
      fail($sformatf(
           "%s: REFUSED grew by %0d for %0d",
           label,
           after.refused - prior.refused,
           expected[TW_REFUSED]
           ));
    if (after.axi_errors - prior.axi_errors != 32'(failed_bursts))
      fail($sformatf(
           "%s: AXI_ERRORS grew by %0d for %0d bursts with an error response",
           label,
           after.axi_errors - prior.axi_errors,
           failed_bursts
           ));
    if (job_cycles >= 0) begin
      longint grown = longint'(after.busy - prior.busy);
      if (grown < job_cycles - 8 || grown > job_cycles + 2)
        fail($sformatf(
             "%s: BUSY_CYCLES grew by %0d for a job of %0d cycles from its push",
             label,
             grown,
             job_cycles
             ));
    end else if (after.busy == prior.busy) begin
      fail($sformatf("%s: BUSY_CYCLES did not grow", label));
    end
    $display("%s: %0d entries, flags %h, checked", label, todo, expected[TW_FLAGS]);
  endtask

  // Loads, programs and runs one job to its interrupt, then checks it
  task automatic run_job(string label, job_addr_t a, lh_trk_job_in in, lh_trk_model model,
                         output lh_trk_job_out model_out,
                         input disturb_t d = clean_run());  /*verilator no_inline_task*/
    counters_t prior;
    longint pushed;
    longint ended;
    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    write_job_registers(a);
    push();
    pushed = cycle;
    wait_irq(label, ended);
    model.cfg = cfg_regs;
    model_out = new();
    model.run_job(in, model_out);
    check_job(label, a, in, model_out, model, prior, d, (ended > 0) ? ended - pushed : -1);
  endtask

  // Every test ends idle with no burst outstanding
  task automatic final_check();  /*verilator no_inline_task*/
    logic [31:0] status;
    int reads;
    int writes;
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_IDLE] || status[5:0] != 6'h1)
      fail($sformatf("end of test: STATUS %h", status));
    reads  = u_mem.outstanding(0);
    writes = u_mem.outstanding(1);
    if (reads != 0 || writes != 0)
      fail($sformatf("end of test: %0d reads and %0d writes outstanding", reads, writes));
    if (awvalid || wvalid || arvalid) fail("end of test: a VALID is high");
  endtask

  // Tests
  `include "trk_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("outdir=%s", outdir));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reg_write(REG_IRQ_ENABLE, IRQ_ALL);
    run_test(test_name);
    final_check();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
