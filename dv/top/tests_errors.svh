// AXI error responses on every client, and skipped frames after dropped symbols

// Error ranges in the memory model. A range is given as an offset into the
// region of a context and is armed in every context at once, because the
// specification does not say which context a frame takes. The first error
// response in a range disarms it, and the ranges still waiting are armed again.
typedef enum int {
  REGION_CT,
  REGION_MAP_HEADER,
  REGION_MAP_ROW,
  REGION_LIST
} error_region_e;

class armed_error;
  string name;
  error_region_e region;
  bit write;
  logic [AXI_ID_W-1:0] id;
  logic [ADDR_W-1:0] offset;
  int bytes;
  logic [1:0] resp;
  int seq;
  bit hit = 1'b0;
  int ctx = -1;
  logic [ADDR_W-1:0] addr;
  int len;
  longint cycle = -1;
endclass

localparam longint ERROR_SETTLE = 32;
localparam int TILE_SYMBOLS = 8;
localparam int TILE_BYTES = 256;
localparam int ERROR_SYMBOL = 40;

bit error_watch = 1'b0;
armed_error armed[$];
int error_hits = 0;
int error_hits_reported = 0;
longint error_last_cycle = -1;
logic [ADDR_W+AXI_LEN_W-1:0] error_aw[4][$];
logic [ADDR_W+AXI_LEN_W-1:0] error_ar[4][$];
bit error_r_bad[4];
logic [1:0] error_r_resp[4];

function automatic logic [ADDR_W-1:0] region_base(error_region_e region, int ctx);
  case (region)
    REGION_CT: return CT_BASE + 40'(ctx) * CT_CTX_STRIDE;
    REGION_MAP_HEADER: return map_header_addr(ctx);
    REGION_MAP_ROW: return MAP_BASE + 40'(ctx) * MAP_CTX_STRIDE;
    default: return list_region(ctx);
  endcase
endfunction

function automatic void rearm_errors();
  logic [ADDR_W-1:0] low;
  u_mem.clear_error_ranges();
  foreach (armed[i]) begin
    if (armed[i].hit) continue;
    for (int k = 0; k < NUM_CTX; k++) begin
      low = region_base(armed[i].region, k) + armed[i].offset;
      u_mem.add_error_range(64'(low), 64'(low + 40'(armed[i].bytes)), armed[i].resp,
                            armed[i].write, !armed[i].write);
    end
  end
endfunction

function automatic armed_error arm_error(string name, error_region_e region, bit write,
                                         logic [ADDR_W-1:0] offset, int bytes, logic [1:0] resp,
                                         int seq);
  armed_error e;
  e = new();
  e.name = name;
  e.region = region;
  e.write = write;
  case (region)
    REGION_CT: e.id = write ? AXI_ID_TILE_WR : AXI_ID_TILE_RD;
    REGION_MAP_HEADER, REGION_MAP_ROW: e.id = AXI_ID_MAP;
    default: e.id = AXI_ID_LIST;
  endcase
  e.offset = offset;
  e.bytes = bytes;
  e.resp = resp;
  e.seq = seq;
  armed.push_back(e);
  rearm_errors();
  $display("cycle %0d: %s armed for frame %0d at offset %h, %0d bytes", cycle, name, seq, offset,
           bytes);
  return e;
endfunction

// An error burst at the ports, matched to the range that caused it
function automatic void error_seen(bit write, logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                   int len, logic [1:0] resp);
  armed_error match;
  logic [ADDR_W-1:0] low;
  int ctx;

  error_hits++;
  error_last_cycle = cycle;
  match = null;
  ctx = -1;
  foreach (armed[i]) begin
    if (armed[i].hit || armed[i].write != write || armed[i].id != id) continue;
    for (int k = 0; k < NUM_CTX; k++) begin
      low = region_base(armed[i].region, k) + armed[i].offset;
      if (match == null && addr < low + 40'(armed[i].bytes) && burst_end(addr, len) >= low) begin
        match = armed[i];
        ctx = k;
      end
    end
  end
  if (match == null) begin
    fail($sformatf("%s response %0d with ID %0d at %h and no range armed there",
                   write ? "write" : "read", resp, id, addr));
    return;
  end
  if (resp != match.resp) fail($sformatf("%s answered %0d", match.name, resp));
  match.hit = 1'b1;
  match.ctx = ctx;
  match.addr = addr;
  match.len = len;
  match.cycle = cycle;
  $display("cycle %0d: %s on the burst at %h of %0d beats, context %0d", cycle, match.name, addr,
           len + 1, ctx);
  rearm_errors();
endfunction

// Bursts by ID in order of their address, so each response finds its burst
always @(posedge clk) begin
  logic [ADDR_W+AXI_LEN_W-1:0] burst;
  if (!rst_n || !error_watch) begin
    for (int id = 0; id < 4; id++) begin
      error_aw[id].delete();
      error_ar[id].delete();
      error_r_bad[id] = 1'b0;
    end
  end else begin
    if (axi_awvalid && axi_awready) error_aw[axi_awid].push_back({axi_awaddr, axi_awlen});
    if (axi_arvalid && axi_arready) error_ar[axi_arid].push_back({axi_araddr, axi_arlen});
    if (axi_bvalid && axi_bready && error_aw[axi_bid].size() > 0) begin
      burst = error_aw[axi_bid].pop_front();
      if (axi_bresp != AXI_RESP_OKAY)
        error_seen(1'b1, axi_bid, burst[AXI_LEN_W+:ADDR_W], int'(burst[AXI_LEN_W-1:0]), axi_bresp);
    end
    if (axi_rvalid && axi_rready && error_ar[axi_rid].size() > 0) begin
      if (axi_rresp != AXI_RESP_OKAY) begin
        error_r_bad[axi_rid]  = 1'b1;
        error_r_resp[axi_rid] = axi_rresp;
      end
      if (axi_rlast) begin
        burst = error_ar[axi_rid].pop_front();
        if (error_r_bad[axi_rid])
          error_seen(1'b0, axi_rid, burst[AXI_LEN_W+:ADDR_W], int'(burst[AXI_LEN_W-1:0]),
                     error_r_resp[axi_rid]);
        error_r_bad[axi_rid] = 1'b0;
      end
    end
  end
end

// Each error counts once in AXI_ERRORS and raises AXI_ERROR, the only
// interrupt these tests enable. We clear the bit after every error, so that
// the next error and the clean frames are seen on their own.
initial begin
  int seen;
  logic [31:0] value;
  forever begin
    @(posedge clk);
    if (!error_watch || error_hits_reported == error_hits) continue;
    while (cycle - error_last_cycle < ERROR_SETTLE) @(posedge clk);
    seen = error_hits;
    reg_read(REG_AXI_ERRORS, value);
    if (value != 32'(seen))
      fail($sformatf("AXI_ERRORS %0d after %0d error bursts", value, seen));
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_AXI_ERROR] || !irq)
      fail($sformatf("IRQ_STATUS %h, o_irq %0b after an error response", value, irq));
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_AXI_ERROR);
    reg_read(REG_IRQ_STATUS, value);
    @(posedge clk);
    if (error_hits == seen && (value[IRQ_AXI_ERROR] || irq))
      fail($sformatf("IRQ_STATUS %h, o_irq %0b after clearing AXI_ERROR", value, irq));
    error_hits_reported = seen;
  end
end

task automatic start_error_test();  /*verilator no_inline_task*/
  start_block();
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_AXI_ERROR);
  error_watch = 1'b1;
endtask

// Every range was answered once, by the frame it was armed for, nothing is
// left outstanding, and the clean frames raised no error
task automatic finish_error_test();  /*verilator no_inline_task*/
  logic [31:0] value;
  frame_rec f;
  while (error_hits_reported != error_hits) @(posedge clk);
  foreach (armed[i]) begin
    if (!armed[i].hit) begin
      fail($sformatf("%s was never answered, so the case is not covered", armed[i].name));
      continue;
    end
    f = find_frame(armed[i].seq);
    if (f == null || f.ctx != armed[i].ctx)
      fail($sformatf("%s hit context %0d, which is not the context of frame %0d", armed[i].name,
                     armed[i].ctx, armed[i].seq));
  end
  if (monitor_axi_errors != armed.size())
    fail($sformatf("%0d error bursts for %0d armed ranges", monitor_axi_errors, armed.size()));
  if (u_mem.outstanding(1'b1) != 0 || u_mem.outstanding(1'b0) != 0)
    fail($sformatf("idle with %0d write and %0d read bursts outstanding", u_mem.outstanding(1'b1),
                   u_mem.outstanding(1'b0)));
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_AXI_ERROR] || irq)
    fail($sformatf("IRQ_STATUS %h, o_irq %0b after the clean frame", value, irq));
  error_watch = 1'b0;
  u_mem.clear_error_ranges();
endtask

// Memory words of a region that have been written
function automatic int words_written(logic [ADDR_W-1:0] base, int bytes);
  int count;
  count = 0;
  for (int offset = 0; offset < bytes; offset += 16)
  if (u_mem.written(64'(base + 40'(offset)))) count++;
  return count;
endfunction

function automatic logic [31:0] memory_word(logic [ADDR_W-1:0] addr);
  logic [127:0] data;
  data = u_mem.peek(64'(addr));
  return data[32*addr[3:2]+:32];
endfunction

// The final headers are in memory as they were sent
function automatic void check_final_headers(frame_rec f);
  logic [ADDR_W-1:0] map_header;
  logic [ADDR_W-1:0] list_header;
  map_header  = map_header_addr(f.ctx);
  list_header = list_region(f.ctx);
  for (int w = 0; w < 16; w++) begin
    if (memory_word(map_header + 40'(4 * w)) != f.map_words[w])
      fail($sformatf("frame %0d: map header word %0d in memory is %h, sent %h", f.seq, w,
                     memory_word(map_header + 40'(4 * w)), f.map_words[w]));
    if (CFAR_EN && memory_word(list_header + 40'(4 * w)) != f.list_words[w])
      fail($sformatf("frame %0d: list header word %0d in memory is %h, sent %h", f.seq, w,
                     memory_word(list_header + 40'(4 * w)), f.list_words[w]));
  end
endfunction

// Entries of a burst that got an error are not in memory, every other entry is
function automatic void check_entries(frame_rec f, armed_error failed);
  logic [ADDR_W-1:0] addr;
  bit in_failed;
  foreach (f.list_entries[i]) begin
    addr = list_region(f.ctx) + 40'(LIST_HDR_BYTES + LIST_ENTRY_BYTES * i);
    in_failed = failed != null && failed.ctx == f.ctx && addr >= failed.addr &&
        addr <= burst_end(failed.addr, failed.len);
    if (in_failed && u_mem.written(64'(addr)))
      fail($sformatf("frame %0d: entry %0d in memory after its write failed", f.seq, i));
    else if (!in_failed && u_mem.peek(64'(addr)) != f.list_entries[i])
      fail($sformatf("frame %0d: entry %0d in memory is %h, sent %h", f.seq, i, u_mem.peek(
           64'(addr)), f.list_entries[i]));
  end
endfunction

function automatic armed_error error_of(int seq, error_region_e region);
  foreach (armed[i]) if (armed[i].seq == seq && armed[i].region == region) return armed[i];
  return null;
endfunction

// Read beats answered with an error are used as zero: the four channels of
// the tile's symbols in both range bins of the pair. We change the model to
// match and make sure that the map check can tell the difference.
function automatic int zero_read_beats(frame_rec f, int pair, int first);
  real earlier[];
  real largest;
  int changed;
  int m;

  m = f.num_symbols;
  earlier = f.tlm.map;
  for (int s = first; s < first + TILE_SYMBOLS; s++)
  for (int row = 2 * pair; row < 2 * pair + 2; row++)
  for (int c = 0; c < NUM_CH; c++) begin
    f.tlm.profile_re[f.tlm.index(s, c, row)] = 0.0;
    f.tlm.profile_im[f.tlm.index(s, c, row)] = 0.0;
  end
  f.tlm.finish_frame();
  largest = f.tlm.max_cell();
  changed = 0;
  foreach (earlier[i])
  if (!f.tlm.cell_matches(i / m, i % m, lh_tlm::to_binary32(earlier[i]), largest)) changed++;
  return changed;
endfunction

function automatic logic [ADDR_W-1:0] tile_offset(int pair, int num_symbols);
  return 40'((pair * num_symbols + ERROR_SYMBOL) * 32);
endfunction

// A read error for frame seq, armed once the frame before has finished and
// before this frame's last sample, which every read of the frame waits for
task automatic arm_read_error(int seq, int pair, logic [1:0] resp, string name);  /*verilator no_inline_task*/
  frame_rec previous;
  frame_rec f;
  int changed;
  previous = find_frame(seq - 1);
  f = find_frame(seq);
  while (!previous.checked) @(posedge clk);
  if (f.last_sample_cycle >= 0)
    fail($sformatf("frame %0d ended before its read error was armed, so the case is not covered",
                   seq));
  changed = zero_read_beats(f, pair, ERROR_SYMBOL);
  $display("frame %0d: %0d cells move out of the bound with the failed beats as zero", seq,
           changed);
  if (changed == 0)
    fail($sformatf("frame %0d: the map check cannot see the failed read beats", seq));
  void'(arm_error(name, REGION_CT, 1'b0, tile_offset(pair, f.num_symbols), TILE_BYTES, resp, seq));
endtask

// A tile write of frame 0 answers DECERR, and one read beat range of frames 1
// and 2 answers SLVERR and DECERR. Frame 0 ends with headers only, frames 1
// and 2 have their maps with the failed beats as zero, and frame 3 is clean.
task automatic test_axi_error_tiles();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  frame_rec first;
  int pair;

  start_error_test();
  scene = standard_scene(51);
  pair = scene.expected_row(0, 0) / 2;
  planned_flags[0] = FLAG_VALID | FLAG_AXI_ERROR | FLAG_HEADERS_ONLY;
  planned_flags[1] = FLAG_VALID | FLAG_AXI_ERROR;
  planned_flags[2] = FLAG_VALID | FLAG_AXI_ERROR;
  void'(arm_error("tile write DECERR", REGION_CT, 1'b1, tile_offset(pair, M), TILE_BYTES,
                  AXI_RESP_DECERR, 0));
  fork
    run_frames(scene, '{M, M, M, M}, '{0, 0, 0, 0}, 1'b0, 1'b0);
    begin
      while (frames.size() < 4) @(posedge clk);
      first = find_frame(0);
      while (!first.checked) @(posedge clk);
      if (first.ctx >= 0) begin
        if (words_written(MAP_BASE + 40'(first.ctx) * MAP_CTX_STRIDE, RANGE_BINS * M * 4) != 0)
          fail("frame 0: map rows in memory after a failed tile write");
        if (CFAR_EN && words_written(list_region(first.ctx) + 40'(LIST_HDR_BYTES),
                                     LIST_ENTRY_BYTES * int'(first.cfar.det_cap)) != 0)
          fail("frame 0: list entries in memory after a failed tile write");
        check_final_headers(first);
      end
      arm_read_error(1, pair, AXI_RESP_SLVERR, "tile read SLVERR");
      arm_read_error(2, pair, AXI_RESP_DECERR, "tile read DECERR");

      // A later frame may take either context again
      check_final_headers(find_frame(1));
      while (!find_frame(2).checked) @(posedge clk);
      check_final_headers(find_frame(2));
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(4 * M, 0, 0, 0);
  finish_error_test();
endtask

// The opening map header of frame 0 answers SLVERR and its first entry burst
// DECERR, the opening map header of frame 1 DECERR and its opening list
// header SLVERR. Both frames run to their final headers with AXI_ERROR, their
// maps and lists complete, and frame 2 is clean.
task automatic test_axi_error_exports();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  frame_rec f;

  start_error_test();
  scene = standard_scene(53);
  planned_flags[0] = FLAG_VALID | FLAG_AXI_ERROR;
  planned_flags[1] = FLAG_VALID | FLAG_AXI_ERROR;
  void'(arm_error("map header SLVERR", REGION_MAP_HEADER, 1'b1, '0, MAP_HDR_BYTES,
                  AXI_RESP_SLVERR, 0));
  if (CFAR_EN)
    void'(arm_error("list entry DECERR", REGION_LIST, 1'b1, 40'(LIST_HDR_BYTES), LIST_ENTRY_BYTES,
                    AXI_RESP_DECERR, 0));
  fork
    run_frames(scene, '{M, M, M}, '{0, 0, 0}, 1'b0, 1'b0);
    begin
      while (frames.size() < 3) @(posedge clk);
      f = find_frame(0);
      while (!f.checked) @(posedge clk);
      check_final_headers(f);
      if (CFAR_EN) check_entries(f, error_of(0, REGION_LIST));

      // The opening headers of frame 1 follow its last sample
      f = find_frame(1);
      if (f.last_sample_cycle >= 0)
        fail("frame 1 ended before its errors were armed, so the case is not covered");
      void'(arm_error("map header DECERR", REGION_MAP_HEADER, 1'b1, '0, MAP_HDR_BYTES,
                      AXI_RESP_DECERR, 1));
      if (CFAR_EN)
        void'(arm_error("list header SLVERR", REGION_LIST, 1'b1, '0, LIST_HDR_BYTES,
                        AXI_RESP_SLVERR, 1));
      while (!f.checked) @(posedge clk);
      check_final_headers(f);
      if (CFAR_EN) check_entries(f, null);
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(3 * M, 0, 0, 0);
  finish_error_test();
  if (CFAR_EN && find_frame(0).list_entries.num() == 0)
    fail("frame 0 has no list entry, so the failed entry write is not covered");
endtask

// Map row writes of frame 0 answer SLVERR on the first row and DECERR on the
// row that holds the first reflector's peak. Both headers of frame 0 carry
// AXI_ERROR, every other map word is in memory, the failed words are not, and
// the list is exact on the cells as sent. Frame 1 is clean.
task automatic test_axi_error_rows();  /*verilator no_inline_task*/
  localparam int M = 128;
  lh_scene scene;
  frame_rec f;
  armed_error first_row;
  armed_error peak_row;
  int row;
  int column;
  int found;

  start_error_test();
  scene = standard_scene(57);
  row = scene.expected_row(0, 0);
  column = scene.expected_column(0, M);
  void'($value$plusargs("error_row=%d", row));
  planned_flags[0] = FLAG_VALID | FLAG_AXI_ERROR;
  first_row = arm_error("map row SLVERR", REGION_MAP_ROW, 1'b1, '0, 16, AXI_RESP_SLVERR, 0);
  // The memory model matches a range by the start of a burst
  peak_row = arm_error("map row DECERR", REGION_MAP_ROW, 1'b1, 40'(row * M * 4), M * 4,
                       AXI_RESP_DECERR, 0);
  fork
    run_frames(scene, '{M, M}, '{0, 0}, 1'b0, 1'b0);
    begin
      while (frames.size() < 2) @(posedge clk);
      f = find_frame(0);
      while (!f.checked) @(posedge clk);
      check_final_headers(f);
      if (CFAR_EN) check_entries(f, null);
      if (f.failed_rows.num() != first_row.len + peak_row.len + 2)
        fail($sformatf("frame 0: %0d map words failed, the two error bursts had %0d", f.failed_rows
                       .num(), first_row.len + peak_row.len + 2));
      if (CFAR_EN && !(f.list_words[3] & FLAG_AXI_ERROR))
        fail("frame 0: list header without AXI_ERROR after the failed map rows");

      // The list holds detections on cells that memory never got
      found = 0;
      foreach (f.list_entries[i])
      if (f.failed_rows.exists((int'(f.list_entries[i][15:0]) * M + int'(f.list_entries[i][31:16])) / 4))
        found++;
      $display("frame 0: %0d list entries on failed map words", found);
      if (CFAR_EN && found == 0)
        fail("frame 0: no list entry on the failed map words, so the case is not covered");
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(2 * M, 0, 0, 0);
  finish_error_test();
endtask

// Reference port holds by packet, counted from the marker
longint ref_hold_run = 0;
longint ref_hold_worst[int];

always @(posedge clk) begin
  int packet;
  if (!rst_n) ref_hold_run = 0;
  else if (ref_tvalid && !ref_tready) begin
    ref_hold_run++;
    packet = ref_last_cycle.size();
    if (!ref_hold_worst.exists(packet) || ref_hold_worst[packet] < ref_hold_run)
      ref_hold_worst[packet] = ref_hold_run;
  end else ref_hold_run = 0;
end

// Map headers are held so that frames 0 to 2 keep every context, and write
// bursts are refused from symbol block_from of frame 2 until frame 3 is under
// way. The corner-turn staging fills, the engine stops, and the last symbols of
// frame 2 are dropped while the mapper, one symbol ahead of the air, fills the
// reference store. Frame 3 is skipped. Once writes flow again the store must
// let go of the references of the dropped symbols as the engine reaches them,
// so the mapper is not held for frames 3 and 4, frame 2 equals the model with
// its trailing symbols dropped, and frame 4 drops nothing and is exact.
task automatic test_skip_after_drops();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int SKIPPED = 3;
  localparam int LAST = SKIPPED * M - 1;
  localparam int MIN_DROPS = 4;
  localparam int UNBLOCK_SYMBOL = 4;
  localparam longint SYMBOL_CLOCKS = 2740;
  localparam longint SETTLE_CLOCKS = 4 * SYMBOL_CLOCKS;
  localparam longint HOLD_LIMIT = 64;
  localparam longint SKIP_LIMIT = 1_500_000;
  lh_scene scene;
  frame_rec last_frame;
  logic [31:0] value;
  logic [31:0] dropped;
  longint release_cycle;
  longint since;
  longint due;
  int held_packets;
  int stored_drops;
  int refs_at_release;
  int block_from;
  bit mapper_held;

  start_block();
  u_radio.gap_percent = 0;
  scene = standard_scene(55);
  planned_skips[SKIPPED] = 1'b1;
  planned_unknown_drops[SKIPPED-1] = 1'b1;
  trailing_drops[SKIPPED-1] = 1'b1;
  u_mem.add_hold_range(64'(MAP_HDR_BASE), 64'(MAP_HDR_BASE + 40'(NUM_CTX * MAP_HDR_BYTES)));
  if (!$value$plusargs("block_from=%d", block_from)) block_from = LAST - 40;
  release_cycle = -1;
  refs_at_release = 0;
  stored_drops = 0;
  mapper_held = 1'b0;
  fork
    run_frames(scene, '{M, M, M, M, M}, '{0, 0, 0, 0, 0}, 1'b0, 1'b0);

    begin
      // Held frames end far past the latency target
      @(posedge clk);
      foreach (frames[i]) if (frames[i].seq < SKIPPED) frames[i].latency_target = 1'b0;

      // No write accepted from the end of frame 2 into frame 3
      while (!(frames.size() > 0 && frames[0].marker_cycle >= 0)) @(posedge clk);
      wait_sample(first_useful_sample(scene, block_from));
      u_mem.set_ready(0, 0, 70);
      $display("cycle %0d: writes refused from symbol %0d", cycle, block_from);
      wait_sample(first_useful_sample(scene, SKIPPED * M + UNBLOCK_SYMBOL));
      reg_read(REG_SYM_DROPPED, dropped);
      reg_read(REG_FRAMES_SKIPPED, value);
      $display("cycle %0d: %0d symbols dropped, %0d frames skipped, %0d reference packets in",
               cycle, dropped, value, ref_last_cycle.size());
      if (value != 1) fail($sformatf("FRAMES_SKIPPED %0d with every context held", value));

      // The mapper runs a symbol ahead, so a store with room takes a packet
      // every symbol
      refs_at_release = ref_last_cycle.size();
      mapper_held = refs_at_release > 0 && cycle - ref_last_cycle[$] > 2 * SYMBOL_CLOCKS;
      u_mem.set_ready(70, 80, 70);
      release_cycle = cycle;
      $display("cycle %0d: writes accepted again, mapper %s", cycle, mapper_held ? "held" : "free");

      // Contexts are let go once the skip is counted
      since = cycle;
      do begin
        repeat (500) @(posedge clk);
        reg_read(REG_FRAMES_SKIPPED, value);
        if (cycle - since > SKIP_LIMIT) begin
          fail("no frame skipped with every context held");
          break;
        end
      end while (value == 0);
      reg_read(REG_STATUS, value);
      $display("cycle %0d: frame skipped, STATUS %h", cycle, value);
      if (value[STATUS_CTX_LIVE_LSB+:NUM_CTX] != '1)
        fail($sformatf("frame skipped with live contexts %b", value[STATUS_CTX_LIVE_LSB+:NUM_CTX]));
      reg_read(REG_FRAME_SEQ, value);
      if (value != SKIPPED)
        fail($sformatf("FRAME_SEQ %0d at the skip, expected %0d", value, SKIPPED));
      u_mem.clear_hold_ranges();
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(5 * M, -1, 1, 0);

  // Drops of frame 2 are its last symbols, and the store was full of their
  // references behind the stopped engine
  last_frame = find_frame(SKIPPED - 1);
  reg_read(REG_SYM_DROPPED, dropped);
  $display("frame %0d: %0d symbols dropped, SYM_DROPPED %0d", last_frame.seq,
           last_frame.header_dropped, dropped);
  if (last_frame.header_dropped < MIN_DROPS)
    fail($sformatf("frame %0d dropped %0d symbols, the case needs at least %0d", last_frame.seq,
                   last_frame.header_dropped, MIN_DROPS));
  if (dropped != 32'(M + last_frame.header_dropped))
    fail($sformatf("SYM_DROPPED %0d, expected the skipped frame's %0d and frame %0d's %0d", dropped,
                   M, last_frame.seq, last_frame.header_dropped));
  for (int s = LAST - last_frame.header_dropped + 1; s <= LAST; s++)
    if (s < refs_at_release) stored_drops++;
  $display("%0d references of dropped symbols taken while the engine was stopped", stored_drops);
  if (stored_drops < 2 || !mapper_held)
    fail($sformatf("%0d references of dropped symbols stored, mapper %s: the store was not full",
                   stored_drops, mapper_held ? "held" : "free"));

  // The mapper is not held for the skipped frame once frame 2 is done with
  // the store, nor for frame 4
  if (ref_last_cycle.size() != 5 * M)
    fail($sformatf("%0d reference packets taken, expected %0d", ref_last_cycle.size(), 5 * M));
  held_packets = 0;
  for (int s = SKIPPED * M; s < 5 * M; s++) begin
    due = frames[0].marker_cycle + scene.air_end_cycle(s) + u_mapper_a.late_cycles;
    if (release_cycle < 0 || due < release_cycle + SETTLE_CLOCKS || !ref_hold_worst.exists(s))
      continue;
    if (ref_hold_worst[s] > HOLD_LIMIT) begin
      if (held_packets < REPORT_LIMIT)
        $display("  reference packet %0d held %0d cycles", s, ref_hold_worst[s]);
      held_packets++;
    end
  end
  if (held_packets != 0)
    fail($sformatf("%0d reference packets of frames 3 and 4 held more than %0d cycles",
                   held_packets, HOLD_LIMIT));
endtask

// List headers are held so that frame 3 is skipped, and writes are refused from
// symbol block_from of frame 2 until symbol release_at of frame 3. The
// references of frame 2 from SHORT_FROM to its fifth-last symbol are one beat
// short, so those symbols are dropped, and its last four references fill the
// store while the stopped engine still owes the symbols before them. Those four
// symbols are dropped as well. Frame 3's packets then meet a store full of
// references of dropped symbols and must still be taken at once, and frame 4
// must be exact.
task automatic test_skip_full_store();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int SKIPPED = 3;
  localparam int LAST = SKIPPED * M - 1;
  localparam int STORE_SLOTS = 4;
  localparam int SHORT_FROM = LAST + 1 - 3 * GROUP_SYMS;
  localparam int DROPS = LAST - SHORT_FROM + 1;
  localparam int SHORTS = DROPS - STORE_SLOTS;
  localparam longint HOLD_LIMIT = 64;
  lh_scene scene;
  logic [31:0] value;
  int block_from;
  int release_at;
  int held_packets;
  longint worst_hold;

  start_block();
  u_radio.gap_percent = 0;
  scene = standard_scene(59);
  planned_skips[SKIPPED] = 1'b1;
  for (int s = SHORT_FROM; s <= LAST; s++) begin
    model_drops.push_back(s);
    if (s < SHORT_FROM + SHORTS) u_mapper_a.short_symbols.push_back(s);
  end

  // We hold the list headers rather than the map headers. The held opening
  // list header of frame 0 stalls the exports of frames 1 and 2 behind it, so
  // frame 0 frees its context soon after the release, in time for frame 4.
  // Held map headers would leave three whole exports to run first.
  if (!CFAR_EN) fail("the contexts are held through the list headers, which need the detector");
  for (int ctx = 0; ctx < NUM_CTX; ctx++)
    u_mem.add_hold_range(64'(list_region(ctx)), 64'(list_region(ctx) + 40'(LIST_HDR_BYTES)));

  // Writes stop in the middle of the staging group two groups before
  // SHORT_FROM. Both staging groups then hold data, so the engine stops at
  // SHORT_FROM whatever it does with groups of dropped symbols.
  if (!$value$plusargs("block_from=%d", block_from))
    block_from = SHORT_FROM - 2 * GROUP_SYMS + GROUP_SYMS / 2 + 1;

  // Late enough that a mapper held until then would still be sending frame 3
  // when frame 4 starts
  if (!$value$plusargs("release_at=%d", release_at)) release_at = M - 2 * GROUP_SYMS;

  fork
    run_frames(scene, '{M, M, M, M, M}, '{0, 0, 0, 0, 0}, 1'b0, 1'b0);

    begin
      @(posedge clk);
      foreach (frames[i]) if (frames[i].seq < SKIPPED) frames[i].latency_target = 1'b0;

      while (!(frames.size() > 0 && frames[0].marker_cycle >= 0)) @(posedge clk);
      wait_sample(first_useful_sample(scene, block_from));
      u_mem.set_ready(0, 0, 70);
      $display("cycle %0d: writes refused from symbol %0d", cycle, block_from);

      wait_sample(first_useful_sample(scene, SKIPPED * M + release_at));
      reg_read(REG_FRAMES_SKIPPED, value);
      if (value != 1) fail($sformatf("FRAMES_SKIPPED %0d with every context held", value));
      reg_read(REG_STATUS, value);
      if (value[STATUS_CTX_LIVE_LSB+:NUM_CTX] != '1)
        fail($sformatf("frame skipped with live contexts %b", value[STATUS_CTX_LIVE_LSB+:NUM_CTX]));
      $display("cycle %0d: writes accepted again at symbol %0d of frame %0d, %0d reference packets in",
               cycle, release_at, SKIPPED, ref_last_cycle.size());
      u_mem.set_ready(70, 80, 70);
      u_mem.clear_hold_ranges();
    end
  join
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(5 * M, M + DROPS, 1, SHORTS);
  $display("frame %0d: %0d symbols dropped, the last %0d with their references stored",
           SKIPPED - 1, find_frame(SKIPPED - 1).header_dropped, STORE_SLOTS);

  // Every packet of the skipped frame passes, although the store was full
  if (ref_last_cycle.size() != 5 * M)
    fail($sformatf("%0d reference packets taken, expected %0d", ref_last_cycle.size(), 5 * M));
  held_packets = 0;
  worst_hold = 0;
  for (int s = SKIPPED * M; s < (SKIPPED + 1) * M; s++) begin
    if (!ref_hold_worst.exists(s)) continue;
    if (ref_hold_worst[s] > worst_hold) worst_hold = ref_hold_worst[s];
    if (ref_hold_worst[s] > HOLD_LIMIT) begin
      if (held_packets < REPORT_LIMIT)
        $display("  reference packet %0d held %0d cycles", s, ref_hold_worst[s]);
      held_packets++;
    end
  end
  $display("frame %0d: longest wait of a reference packet %0d cycles", SKIPPED, worst_hold);
  if (held_packets != 0)
    fail($sformatf("%0d reference packets of skipped frame %0d held more than %0d cycles",
                   held_packets, SKIPPED, HOLD_LIMIT));
endtask
