// Top-level testbench of the angle-of-arrival estimator with the memory and APB models
module tb_aoa;
  import lh_aoa_pkg::*;
  import lh_aoa_dv_pkg::*;

  `include "aoa_scenes.svh"

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint LIST_CLOCKS_TARGET = 300_000;
  localparam int JOB_TIMEOUT = 600_000;
  localparam logic [31:0] F_VALID = 32'h1;
  localparam logic [31:0] F_ABORTED = 32'h2;
  localparam logic [31:0] F_AXI_ERROR = 32'h4;
  localparam logic [31:0] F_HEADERS_ONLY = 32'h8;
  localparam logic [31:0] F_MISMATCH = 32'h20;
  localparam logic [31:0] F_STALE = 32'h40;
  localparam logic [31:0] F_FORMAT = 32'h80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name = "aoa_scene";
  string outdir = ".";

  always #1.6276ns clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Estimator, memory and APB host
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

  lh_aoa u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (1'b0),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (pprot),
      .o_apb_prdata   (prdata),
      .o_apb_pready   (pready),
      .o_apb_pslverr  (pslverr),
      .o_irq          (irq)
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

  // The host makes ordinary transfers, and in its direct mode cycle-exact
  // ones, such as one that meets a reset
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

  // Cycle of the last APB setup phase
  longint apb_setup_cycle = 0;

  always @(posedge clk) if (psel && !penable) apb_setup_cycle <= cycle;

  // Write data beats in order; the memory log holds the addresses, and with
  // one write ID the k-th burst takes the next AWLEN + 1 beats
  logic [127:0] w_beats[$];
  int read_peak = 0;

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
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
    !awvalid && !wvalid && !arvalid && !bready && !rready && !pready);
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, pready, pslverr}));

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR: watchdog at cycle %0d", cycle);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // Registers
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic slverr;
    u_apb.write(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("write %h to %h: PSLVERR %b, expected %b", data, addr, slverr, expect_error));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("read of %h: PSLVERR %b, expected %b", addr, slverr, expect_error));
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("%s (%h) reads %h, expected %h", what, addr, data, expected));
  endtask

  // Counters of the block, read together
  typedef struct {
    logic [31:0] jobs;
    logic [31:0] entries;
    logic [31:0] flagged;
    logic [31:0] busy;
    logic [31:0] axi_errors;
  } counters_t;

  task automatic read_counters(output counters_t c);
    reg_read(REG_JOBS_DONE, c.jobs);
    reg_read(REG_ENTRIES_DONE, c.entries);
    reg_read(REG_ENTRIES_FLAGGED, c.flagged);
    reg_read(REG_BUSY_CYCLES, c.busy);
    reg_read(REG_AXI_ERRORS, c.axi_errors);
  endtask

  task automatic load(lh_aoa_scene scene);
    foreach (scene.image.words[word]) u_mem.poke(word << 4, scene.image.words[word]);
  endtask

  task automatic write_job_registers(lh_aoa_job job);
    reg_write(REG_LIST_LO, 32'(job.list) & 32'hFFFF_FFC0);
    reg_write(REG_LIST_HI, 32'(job.list >> 32));
    reg_write(REG_RESULT_LO, 32'(job.result) & 32'hFFFF_FFC0);
    reg_write(REG_RESULT_HI, 32'(job.result >> 32));
    reg_write(REG_CAP, 32'(job.cap));
    for (int s = 0; s < NUM_SRC; s++) begin
      reg_write(12'(REG_SRC_BASE + SRC_STRIDE * s), 32'(job.row_base[s]) & 32'hFFFF_F000);
      reg_write(12'(REG_SRC_BASE + SRC_STRIDE * s + 4), 32'(job.row_base[s] >> 32));
      reg_write(12'(REG_SRC_BASE + SRC_STRIDE * s + 8), 32'(job.header[s]) & 32'hFFFF_FFC0);
      reg_write(12'(REG_SRC_BASE + SRC_STRIDE * s + 12), 32'(job.header[s] >> 32));
    end
  endtask

  task automatic write_tables(lh_aoa_job job, bit expect_error = 1'b0);
    reg_write(REG_ELEM_MAP0, job.elem_map_word(0), expect_error);
    reg_write(REG_ELEM_MAP1, job.elem_map_word(1), expect_error);
    for (int e = 0; e < NUM_ELEM; e++) reg_write(12'(REG_CAL_BASE + 4 * e), job.cal_word(e), expect_error);
    reg_write(REG_CFG, 32'(job.cal_en), expect_error);
  endtask

  task automatic push(bit expect_error = 1'b0);
    reg_write(REG_CTRL, 32'h1 << CTRL_PUSH, expect_error);
  endtask

  task automatic wait_idle(string label, int limit = JOB_TIMEOUT);
    logic [31:0] status;
    longint deadline = cycle + limit;
    do begin
      repeat (64) @(posedge clk);
      reg_read(REG_STATUS, status);
    end while (!status[STATUS_IDLE] && cycle < deadline);
    if (!status[STATUS_IDLE]) fail($sformatf("%s: not idle after %0d cycles", label, limit));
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

  function automatic void collect(ref burst_t bursts[$]);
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

  task automatic clear_bursts();
    u_mem.clear_log();
    w_beats.delete();
  endtask

  function automatic logic [31:0] word_of(logic [127:0] beat, int w);
    return beat[32*w+:32];
  endfunction

  // What a job wrote to its result list
  typedef struct {
    int header_writes;
    logic [31:0] open_header[16];
    logic [31:0] final_header[16];
    longint unsigned open_b_cycle;
    longint unsigned final_aw_cycle;
    longint unsigned last_entry_b_cycle;
    longint unsigned first_entry_aw_cycle;
    logic [31:0] entries[int][4];
    int entry_writes;
    bit final_failed;
  } written_t;

  function automatic void gather(lh_aoa_job job, burst_t bursts[$], output written_t out);
    out.header_writes = 0;
    out.entry_writes = 0;
    out.open_b_cycle = 0;
    out.final_aw_cycle = 0;
    out.last_entry_b_cycle = 0;
    out.first_entry_aw_cycle = 0;
    out.final_failed = 0;
    out.entries.delete();
    foreach (bursts[i]) begin
      burst_t b = bursts[i];
      if (!b.write) continue;
      if (b.addr < job.result || b.addr >= job.result + 64 + 16 * ENTRY_MAX) continue;
      if (b.data.size() != b.len) begin
        fail($sformatf("write burst at %h: %0d data beats for %0d", b.addr, b.data.size(), b.len));
        continue;
      end
      if (b.addr == job.result) begin
        logic [31:0] words[16];
        if (b.len != HDR_BEATS) fail($sformatf("result header written in %0d beats", b.len));
        for (int w = 0; w < 16; w++) words[w] = word_of(b.data[w/4], w % 4);
        out.header_writes++;
        if (out.header_writes == 1) begin
          out.open_header = words;
          out.open_b_cycle = b.done_cycle;
        end
        out.final_header = words;
        out.final_aw_cycle = b.cycle;
        out.final_failed = (b.resp != 0);
      end else begin
        if (b.addr < job.result + 64) fail($sformatf("write burst into the result header at %h", b.addr));
        if (out.entry_writes == 0) out.first_entry_aw_cycle = b.cycle;
        for (int k = 0; k < b.len; k++) begin
          int index = int'((b.addr + 16 * k - job.result - 64) / 16);
          if (out.entries.exists(index)) fail($sformatf("result entry %0d written twice", index));
          for (int w = 0; w < 4; w++) out.entries[index][w] = word_of(b.data[k], w);
          out.entry_writes++;
        end
        if (b.done_cycle > out.last_entry_b_cycle) out.last_entry_b_cycle = b.done_cycle;
      end
    end
  endfunction

  function automatic string header_text(logic [31:0] words[16]);
    string text = "";
    foreach (words[w]) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  // One job that ran to its end, against the model: every header word, every
  // entry, the reads it made, the order of its writes, the registers
  task automatic check_job(string label, lh_aoa_scene scene, lh_aoa_model model,
                           counters_t prior, bit final_write_error = 1'b0,
                           bit check_registers = 1'b1);
    burst_t bursts[$];
    written_t out;
    counters_t after;
    logic [31:0] value;
    longint unsigned element_done = 0;
    longint unsigned second_read_cycle = 0;
    int header_reads = 0;
    int entry_beats[int];
    longint unsigned seen_elements[$];
    longint unsigned want_elements[$];
    int todo = int'(model.final_header[2]);

    collect(bursts);
    gather(scene.job, bursts, out);

    // Headers
    if (out.header_writes != 2) fail($sformatf("%s: %0d result header writes", label, out.header_writes));
    if (out.open_header != model.open_header)
      fail($sformatf("%s: opening header\n  seen    %s\n  expected%s", label,
                     header_text(out.open_header), header_text(model.open_header)));
    if (out.final_header != model.final_header)
      fail($sformatf("%s: final header\n  seen    %s\n  expected%s", label,
                     header_text(out.final_header), header_text(model.final_header)));

    // Entries
    if (out.entry_writes != todo)
      fail($sformatf("%s: %0d entry writes for %0d entries", label, out.entry_writes, todo));
    for (int i = 0; i < todo; i++) begin
      if (!out.entries.exists(i)) begin
        fail($sformatf("%s: result entry %0d not written", label, i));
        continue;
      end
      if (out.entries[i] != model.entries[i])
        fail($sformatf("%s: entry %0d is %h %h %h %h, expected %h %h %h %h", label, i,
                       out.entries[i][0], out.entries[i][1], out.entries[i][2], out.entries[i][3],
                       model.entries[i][0], model.entries[i][1], model.entries[i][2],
                       model.entries[i][3]));
    end

    // Write order: entries after the opening header's response, the final
    // header after the last entry's response and after the last read
    if (todo > 0 && out.first_entry_aw_cycle <= out.open_b_cycle)
      fail($sformatf("%s: entry write at cycle %0d prior the opening header's response at %0d",
                     label, out.first_entry_aw_cycle, out.open_b_cycle));
    if (todo > 0 && out.final_aw_cycle <= out.last_entry_b_cycle)
      fail($sformatf("%s: final header prior the last entry response", label));

    // Reads
    foreach (bursts[i]) begin
      burst_t b = bursts[i];
      if (b.write) continue;
      if (!b.done) fail($sformatf("%s: read at %h never completed", label, b.addr));
      if (b.addr == scene.job.list || b.addr inside {scene.job.header[0], scene.job.header[1],
                                                     scene.job.header[2], scene.job.header[3]}) begin
        if (b.len != HDR_BEATS) fail($sformatf("%s: header read of %0d beats", label, b.len));
        header_reads++;
        if (header_reads == 6) second_read_cycle = b.cycle;
      end else if (b.addr >= scene.job.list + 64 && b.addr < scene.job.list + 64 + 16 * ENTRY_MAX) begin
        for (int k = 0; k < b.len; k++) begin
          int index = int'((b.addr + 16 * k - scene.job.list - 64) / 16);
          if (index >= todo) fail($sformatf("%s: list entry %0d read, past the %0d to do", label, index, todo));
          entry_beats[index] = entry_beats.exists(index) ? entry_beats[index] + 1 : 1;
        end
      end else if (scene.owns_element(b.addr)) begin
        if (b.len != 1) fail($sformatf("%s: element read of %0d beats at %h", label, b.len, b.addr));
        seen_elements.push_back(b.addr);
        if (b.done_cycle > element_done) element_done = b.done_cycle;
      end
    end
    if (header_reads != (model.headers_only ? 5 : 10))
      fail($sformatf("%s: %0d header reads", label, header_reads));
    if (!model.headers_only && header_reads > 5) begin
      if (element_done > 0 && second_read_cycle <= element_done)
        fail($sformatf("%s: second header read at %0d prior the last element at %0d", label,
                       second_read_cycle, element_done));
    end
    for (int i = 0; i < todo; i++) begin
      if (!entry_beats.exists(i) || entry_beats[i] != 1)
        fail($sformatf("%s: list entry %0d read %0d times", label, i,
                       entry_beats.exists(i) ? entry_beats[i] : 0));
    end
    want_elements = model.element_beats;
    want_elements.sort();
    seen_elements.sort();
    if (seen_elements != want_elements)
      fail($sformatf("%s: %0d element reads, expected %0d at the model's addresses", label,
                     seen_elements.size(), want_elements.size()));

    // Registers
    if (!check_registers) begin
      $display("%s: %0d entries, flags %h, checked", label, todo, model.final_header[3]);
      return;
    end
    value = model.final_header[3];
    value[LAST_FLAGS_HEADER_ERROR] = final_write_error;
    check_reg(REG_LAST_FLAGS, value, {label, ": LAST_FLAGS"});
    check_reg(REG_IRQ_STATUS, {30'h0, model.irq_error || final_write_error, 1'b1}, {label, ": IRQ_STATUS"});
    if (irq !== 1'b1) fail($sformatf("%s: o_irq %b with JOB_DONE enabled", label, irq));
    reg_write(REG_IRQ_STATUS, 32'h3);
    check_reg(REG_IRQ_STATUS, 32'h0, {label, ": IRQ_STATUS after its clear"});
    check_reg(REG_STATUS, 32'h1 << STATUS_IDLE, {label, ": STATUS"});
    read_counters(after);
    if (after.jobs - prior.jobs != 1) fail($sformatf("%s: JOBS_DONE %0d", label, after.jobs - prior.jobs));
    if (after.entries - prior.entries != 32'(todo))
      fail($sformatf("%s: ENTRIES_DONE grew by %0d for %0d", label, after.entries - prior.entries, todo));
    if (after.flagged - prior.flagged != 32'(model.entries_flagged))
      fail($sformatf("%s: ENTRIES_FLAGGED grew by %0d for %0d", label, after.flagged - prior.flagged,
                     model.entries_flagged));
    if (after.axi_errors - prior.axi_errors != 32'(model.axi_error_bursts + final_write_error))
      fail($sformatf("%s: AXI_ERRORS grew by %0d for %0d", label, after.axi_errors - prior.axi_errors,
                     model.axi_error_bursts + final_write_error));
    if (after.busy == prior.busy) fail($sformatf("%s: BUSY_CYCLES did not grow", label));
    $display("%s: %0d entries, flags %h, %0d element reads, checked", label, todo,
             model.final_header[3], seen_elements.size());
  endtask

  // Loads, programs and runs one job to its end, then checks it
  task automatic run_job(string label, lh_aoa_scene scene, lh_aoa_model model,
                         lh_aoa_image second = null, bit open_write_error = 0,
                         int entry_write_errors = 0, bit final_write_error = 0);
    counters_t prior;
    read_counters(prior);
    load(scene);
    clear_bursts();
    write_job_registers(scene.job);
    write_tables(scene.job);
    push();
    wait_idle(label);
    model.run(scene.job, scene.image, (second == null) ? scene.image : second, open_write_error,
              entry_write_errors);
    check_job(label, scene, model, prior, final_write_error);
  endtask

  // Tests
  `include "aoa_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("outdir=%s", outdir));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reg_write(REG_IRQ_ENABLE, 32'h3);
    run_test(test_name);
    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
