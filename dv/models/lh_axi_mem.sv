// Behavioural AXI4 slave memory for the testbenches
//
// Usage (call hierarchically, e.g. u_mem.set_latency(80, 120)):
//   set_latency(min, max)          cycles from a complete burst to its first response
//   set_ready(aw, w, ar)           percent chance that each READY is high in a cycle
//   set_valid(b, r)                percent chance that a ready B or R beat is shown
//   set_reorder(on)                B and R may leave in any order across IDs
//   set_error_rate(wr, rd)         percent of bursts answered SLVERR at random
//   add_error_range(lo, hi, resp, on_write, on_read)
//                                  bytes [lo, hi) answer resp (SLVERR or DECERR)
//   clear_error_ranges()
//   add_hold_range(lo, hi)         write responses of bursts that start in [lo, hi)
//                                  wait, and later ones of their ID with them
//   clear_hold_ranges()            releases them
//   peek(addr) / poke(addr, data)  16-byte word holding byte addr
//   written(addr)                  1 if the word was ever written
//   num_bursts(), burst_write(i), burst_id(i), burst_addr(i), burst_len(i),
//   burst_cycle(i), burst_done(i), burst_done_cycle(i), burst_resp(i)
//                                  every accepted AW and AR in order of acceptance,
//                                  with the cycle of its address and of its last response
//   count_bursts(write, id)        id -1 counts every ID
//   clear_log()
//   outstanding(write)             bursts accepted and not yet answered
//   peak_outstanding(write)        largest value seen since the last clear_log()
//   early_w_beats()                W beats taken before their AW
//   cycle()                        clock edges seen out of reset
//
// Plusargs override the parameters at time zero: +axi_mem_lat_min=, +axi_mem_lat_max=,
// +axi_mem_aw_ready=, +axi_mem_w_ready=, +axi_mem_ar_ready=, +axi_mem_b_valid=,
// +axi_mem_r_valid=, +axi_mem_reorder=, +axi_mem_wr_err=, +axi_mem_rd_err=.
//
// A word never written reads as four 32-bit lanes, each the lane's byte address
// XOR A5A5A5A5. A burst answered with an error does not change memory, and an
// error read beat carries BAD0 in every 16-bit lane. Reset drops every burst in
// flight but keeps the memory, the error ranges and the log.
module lh_axi_mem #(
    parameter int LAT_MIN = 2,
    parameter int LAT_MAX = 20,
    parameter int AW_READY_PCT = 75,
    parameter int W_READY_PCT = 75,
    parameter int AR_READY_PCT = 75,
    parameter int B_VALID_PCT = 90,
    parameter int R_VALID_PCT = 90,
    parameter bit REORDER = 1'b1,
    parameter int WR_ERR_PCT = 0,
    parameter int RD_ERR_PCT = 0,
    parameter bit CHECK_RESET_VALID = 1'b1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [  1:0] i_awid,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    output logic         o_bvalid,
    input  logic         i_bready,
    output logic [  1:0] o_bid,
    output logic [  1:0] o_bresp,
    input  logic         i_arvalid,
    output logic         o_arready,
    input  logic [  1:0] i_arid,
    input  logic [ 39:0] i_araddr,
    input  logic [  7:0] i_arlen,
    input  logic [  2:0] i_arsize,
    input  logic [  1:0] i_arburst,
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [  1:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [2:0] SIZE_16 = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [1:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [31:0] record;
  } addr_entry_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct packed {
    logic [1:0]  id;
    logic [1:0]  resp;
    logic [63:0] due;
    logic [31:0] record;
    logic [39:0] addr;
  } bresp_t;

  typedef struct packed {
    logic [1:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [1:0]  random_resp;
    logic [63:0] due;
    logic [31:0] record;
  } rburst_t;

  typedef struct packed {
    logic        write;
    logic [1:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [63:0] cycle;
    logic        done;
    logic [63:0] done_cycle;
    logic [1:0]  resp;
  } record_t;

  typedef struct packed {
    logic [39:0] lo;
    logic [39:0] hi;
    logic [1:0]  resp;
    logic        on_write;
    logic        on_read;
  } err_range_t;

  // Knobs
  int lat_min = LAT_MIN;
  int lat_max = LAT_MAX;
  int aw_ready_pct = AW_READY_PCT;
  int w_ready_pct = W_READY_PCT;
  int ar_ready_pct = AR_READY_PCT;
  int b_valid_pct = B_VALID_PCT;
  int r_valid_pct = R_VALID_PCT;
  bit reorder = REORDER;
  int wr_err_pct = WR_ERR_PCT;
  int rd_err_pct = RD_ERR_PCT;

  // State
  logic [127:0] mem[logic [35:0]];
  addr_entry_t aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];
  rburst_t r_queue[$];
  rburst_t r_active;
  bit r_busy;
  int r_beat;
  record_t log_entries[$];
  int unsigned log_base;
  err_range_t err_ranges[$];
  err_range_t hold_ranges[$];
  longint unsigned cycles;
  int wr_outstanding;
  int rd_outstanding;
  int wr_peak;
  int rd_peak;
  int early_beats;
  logic protocol_error;
  logic in_reset;

  initial begin
    int value;
    if ($value$plusargs("axi_mem_lat_min=%d", value)) lat_min = value;
    if ($value$plusargs("axi_mem_lat_max=%d", value)) lat_max = value;
    if ($value$plusargs("axi_mem_aw_ready=%d", value)) aw_ready_pct = value;
    if ($value$plusargs("axi_mem_w_ready=%d", value)) w_ready_pct = value;
    if ($value$plusargs("axi_mem_ar_ready=%d", value)) ar_ready_pct = value;
    if ($value$plusargs("axi_mem_b_valid=%d", value)) b_valid_pct = value;
    if ($value$plusargs("axi_mem_r_valid=%d", value)) r_valid_pct = value;
    if ($value$plusargs("axi_mem_reorder=%d", value)) reorder = (value != 0);
    if ($value$plusargs("axi_mem_wr_err=%d", value)) wr_err_pct = value;
    if ($value$plusargs("axi_mem_rd_err=%d", value)) rd_err_pct = value;
  end

  // Knobs, callable from tasks and functions
  function automatic void set_latency(int min_cycles, int max_cycles);
    lat_min = min_cycles;
    lat_max = (max_cycles < min_cycles) ? min_cycles : max_cycles;
  endfunction

  function automatic void set_ready(int aw_pct, int w_pct, int ar_pct);
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    ar_ready_pct = ar_pct;
  endfunction

  function automatic void set_valid(int b_pct, int r_pct);
    b_valid_pct = b_pct;
    r_valid_pct = r_pct;
  endfunction

  function automatic void set_reorder(bit on);
    reorder = on;
  endfunction

  function automatic void set_error_rate(int wr_pct, int rd_pct);
    wr_err_pct = wr_pct;
    rd_err_pct = rd_pct;
  endfunction

  function automatic void add_error_range(longint unsigned lo, longint unsigned hi,
                                          logic [1:0] resp, bit on_write, bit on_read);
    err_range_t range;
    range.lo = 40'(lo);
    range.hi = 40'(hi);
    range.resp = (resp == RESP_DECERR) ? RESP_DECERR : RESP_SLVERR;
    range.on_write = on_write;
    range.on_read = on_read;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    err_ranges.delete();
  endfunction

  function automatic void add_hold_range(longint unsigned lo, longint unsigned hi);
    err_range_t range;
    range = '0;
    range.lo = 40'(lo);
    range.hi = 40'(hi);
    hold_ranges.push_back(range);
  endfunction

  function automatic void clear_hold_ranges();
    hold_ranges.delete();
  endfunction

  // Backdoor
  function automatic logic [127:0] fill_word(logic [35:0] word);
    logic [127:0] data;
    for (int lane = 0; lane < 4; lane++) begin
      data[32*lane+:32] = 32'({word, 4'h0} + 40'(4 * lane)) ^ 32'hA5A5_A5A5;
    end
    return data;
  endfunction

  function automatic logic [127:0] peek(longint unsigned addr);
    logic [35:0] word = 36'(addr >> 4);
    if (mem.exists(word)) return mem[word];
    return fill_word(word);
  endfunction

  function automatic void poke(longint unsigned addr, logic [127:0] data);
    mem[36'(addr>>4)] = data;
  endfunction

  function automatic bit written(longint unsigned addr);
    return mem.exists(36'(addr >> 4));
  endfunction

  // Log queries
  function automatic int num_bursts();
    return log_entries.size();
  endfunction

  function automatic bit burst_write(int index);
    return log_entries[index].write;
  endfunction

  function automatic logic [1:0] burst_id(int index);
    return log_entries[index].id;
  endfunction

  function automatic logic [39:0] burst_addr(int index);
    return log_entries[index].addr;
  endfunction

  function automatic logic [7:0] burst_len(int index);
    return log_entries[index].len;
  endfunction

  function automatic longint unsigned burst_cycle(int index);
    return log_entries[index].cycle;
  endfunction

  function automatic bit burst_done(int index);
    return log_entries[index].done;
  endfunction

  function automatic longint unsigned burst_done_cycle(int index);
    return log_entries[index].done_cycle;
  endfunction

  function automatic logic [1:0] burst_resp(int index);
    return log_entries[index].resp;
  endfunction

  function automatic int count_bursts(bit write, int id);
    int count = 0;
    foreach (log_entries[index]) begin
      if (log_entries[index].write == write && (id < 0 || int'(log_entries[index].id) == id))
        count++;
    end
    return count;
  endfunction

  function automatic void clear_log();
    log_base += log_entries.size();
    log_entries.delete();
    wr_peak = wr_outstanding;
    rd_peak = rd_outstanding;
  endfunction

  function automatic int outstanding(bit write);
    return write ? wr_outstanding : rd_outstanding;
  endfunction

  function automatic int peak_outstanding(bit write);
    return write ? wr_peak : rd_peak;
  endfunction

  function automatic int early_w_beats();
    return early_beats;
  endfunction

  function automatic longint unsigned cycle();
    return cycles;
  endfunction

  // Helpers
  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic logic [63:0] due_cycle();
    return 64'(cycles) + 64'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic logic [1:0] range_resp(logic [39:0] addr, bit write);
    foreach (err_ranges[index]) begin
      if ((write ? err_ranges[index].on_write : err_ranges[index].on_read) &&
          addr >= err_ranges[index].lo && addr < err_ranges[index].hi)
        return err_ranges[index].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic bit held(logic [39:0] addr);
    foreach (hold_ranges[index])
    if (addr >= hold_ranges[index].lo && addr < hold_ranges[index].hi) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] add_record(bit write, logic [1:0] id, logic [39:0] addr,
                                             logic [7:0] len);
    record_t entry;
    entry.write = write;
    entry.id = id;
    entry.addr = addr;
    entry.len = len;
    entry.cycle = 64'(cycles);
    entry.done = 1'b0;
    entry.done_cycle = '0;
    entry.resp = RESP_OKAY;
    log_entries.push_back(entry);
    return 32'(log_base + log_entries.size() - 1);
  endfunction

  // Records count from the start of the run, so a burst still in flight when the
  // log is cleared does not land on a newer entry
  function automatic void close_record(logic [31:0] record, logic [1:0] resp, bit last);
    int index;
    if (record < log_base) return;
    index = int'(record - log_base);
    if (last) begin
      log_entries[index].done = 1'b1;
      log_entries[index].done_cycle = 64'(cycles);
    end
    if (resp > log_entries[index].resp) log_entries[index].resp = resp;
  endfunction

  // Pairs queued AW with queued W beats, which may have come first
  function automatic void complete_writes();
    while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
      addr_entry_t aw;
      bresp_t b;
      logic [1:0] resp;
      aw   = aw_queue.pop_front();
      resp = chance(wr_err_pct) ? RESP_SLVERR : RESP_OKAY;
      for (int beat = 0; beat <= int'(aw.len); beat++) begin
        logic [1:0] beat_resp = range_resp(aw.addr + 40'(16 * beat), 1'b1);
        if (beat_resp > resp) resp = beat_resp;
      end
      for (int beat = 0; beat <= int'(aw.len); beat++) begin
        wbeat_t w = w_queue.pop_front();
        logic [35:0] word = 36'((aw.addr + 40'(16 * beat)) >> 4);
        if (w.last != (beat == int'(aw.len))) begin
          $error("lh_axi_mem: WLAST %0d on beat %0d of a %0d-beat burst at %h", w.last, beat,
                 int'(aw.len) + 1, aw.addr);
          protocol_error = 1'b1;
        end
        if (resp == RESP_OKAY) begin
          logic [127:0] data = peek(64'(word) << 4);
          for (int lane = 0; lane < 16; lane++) begin
            if (w.strb[lane]) data[8*lane+:8] = w.data[8*lane+:8];
          end
          mem[word] = data;
        end
      end
      b.id = aw.id;
      b.resp = resp;
      b.due = due_cycle();
      b.record = aw.record;
      b.addr = aw.addr;
      b_queue.push_back(b);
    end
  endfunction

  // Index of the next response to send, or -1. Within one ID the oldest goes first.
  function automatic int pick_b();
    int candidates[$];
    bit [3:0] seen = '0;
    foreach (b_queue[index]) begin
      if (!seen[b_queue[index].id] && b_queue[index].due <= 64'(cycles) && !held(
              b_queue[index].addr
          ))
        candidates.push_back(index);
      seen[b_queue[index].id] = 1'b1;
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic int pick_r();
    int candidates[$];
    bit [3:0] seen = '0;
    foreach (r_queue[index]) begin
      if (!seen[r_queue[index].id] && r_queue[index].due <= 64'(cycles))
        candidates.push_back(index);
      seen[r_queue[index].id] = 1'b1;
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic void drop_traffic();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    r_queue.delete();
    r_busy = 1'b0;
    r_beat = 0;
    wr_outstanding = 0;
    rd_outstanding = 0;
  endfunction

  function automatic void note_peaks();
    if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;
    if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
  endfunction

  initial begin
    protocol_error = 1'b0;
    in_reset = 1'b0;
    log_base = 0;
    cycles = 0;
    wr_outstanding = 0;
    rd_outstanding = 0;
    wr_peak = 0;
    rd_peak = 0;
    early_beats = 0;
    r_busy = 1'b0;
    r_beat = 0;
    r_active = '0;
  end

  always @(posedge i_clk) begin
    in_reset <= !i_rst_n;
    if (!i_rst_n) begin
      drop_traffic();
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_bid     <= '0;
      o_bresp   <= '0;
      o_rvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
    end else begin
      cycles++;

      // Address and write data
      if (i_awvalid && o_awready) begin
        addr_entry_t aw;
        aw.id = i_awid;
        aw.addr = i_awaddr;
        aw.len = i_awlen;
        aw.record = add_record(1'b1, i_awid, i_awaddr, i_awlen);
        aw_queue.push_back(aw);
        wr_outstanding++;
      end
      if (i_wvalid && o_wready) begin
        wbeat_t w;
        if (aw_queue.size() == 0) early_beats++;
        w.data = i_wdata;
        w.strb = i_wstrb;
        w.last = i_wlast;
        w_queue.push_back(w);
      end
      if (i_arvalid && o_arready) begin
        rburst_t r;
        r.id = i_arid;
        r.addr = i_araddr;
        r.len = i_arlen;
        r.random_resp = chance(rd_err_pct) ? RESP_SLVERR : RESP_OKAY;
        r.due = due_cycle();
        r.record = add_record(1'b0, i_arid, i_araddr, i_arlen);
        r_queue.push_back(r);
        rd_outstanding++;
      end
      note_peaks();
      complete_writes();

      // Write responses
      if (o_bvalid && i_bready) begin
        o_bvalid <= 1'b0;
        wr_outstanding--;
      end
      if (!o_bvalid || i_bready) begin
        int index;
        index = pick_b();
        if (index >= 0 && chance(b_valid_pct)) begin
          bresp_t b;
          b = b_queue[index];
          b_queue.delete(index);
          close_record(b.record, b.resp, 1'b1);
          o_bvalid <= 1'b1;
          o_bid    <= b.id;
          o_bresp  <= b.resp;
        end
      end

      // Read data
      if (o_rvalid && i_rready) begin
        o_rvalid <= 1'b0;
        if (o_rlast) rd_outstanding--;
      end
      if (!o_rvalid || i_rready) begin
        if (!r_busy) begin
          int index;
          index = pick_r();
          if (index >= 0) begin
            r_active = r_queue[index];
            r_queue.delete(index);
            r_busy = 1'b1;
            r_beat = 0;
          end
        end
        if (r_busy && chance(r_valid_pct)) begin
          logic [39:0] beat_addr;
          logic [ 1:0] resp;
          beat_addr = r_active.addr + 40'(16 * r_beat);
          resp = range_resp(beat_addr, 1'b0);
          if (r_active.random_resp > resp) resp = r_active.random_resp;
          close_record(r_active.record, resp, r_beat == int'(r_active.len));
          o_rvalid <= 1'b1;
          o_rid    <= r_active.id;
          o_rresp  <= resp;
          o_rdata  <= (resp == RESP_OKAY) ? peek(64'(beat_addr)) : {8{16'hBAD0}};
          o_rlast  <= (r_beat == int'(r_active.len));
          if (r_beat == int'(r_active.len)) r_busy = 1'b0;
          else r_beat++;
        end
      end

      // Ready for the next cycle
      o_awready <= chance(aw_ready_pct);
      o_wready  <= chance(w_ready_pct);
      o_arready <= chance(ar_ready_pct);
    end
  end

`ifndef SYNTHESIS
  // Master rules
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ));

  a_aw_incr16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awsize == SIZE_16 && i_awburst == BURST_INCR && i_awaddr[3:0] == 4'h0);
  a_ar_incr16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arsize == SIZE_16 && i_arburst == BURST_INCR && i_araddr[3:0] == 4'h0);

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> {1'b0, i_awaddr[11:0]} + {1'b0, i_awlen, 4'h0} + 13'd16 <= 13'h1000);
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> {1'b0, i_araddr[11:0]} + {1'b0, i_arlen, 4'h0} + 13'd16 <= 13'h1000);

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !protocol_error);

  a_no_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_awvalid, i_wvalid, i_arvalid, i_bready, i_rready}
  ));

  // The master is registered, so its VALIDs are low from the second cycle of reset
  if (CHECK_RESET_VALID) begin : g_reset_check
    a_reset_valid :
    assert property (@(posedge i_clk) !i_rst_n && in_reset |-> !i_awvalid && !i_wvalid && !i_arvalid);
  end
`endif

endmodule
