// Tests of tb_aoa, chosen by +test=

`define POLL(cond) while (!(cond)) @(posedge clk);

// Small clean job of a few random targets
function automatic lh_aoa_scene small_scene(int slot, int entries = 6);
  lh_aoa_scene scene = new_scene(slot, 128);
  for (int i = 0; i < entries; i++) begin
    scene.add_target(real'($urandom_range(1999, 0)) / 1000.0 - 1.0,
                     real'($urandom_range(1999, 0)) / 1000.0 - 1.0);
  end
  scene.write_headers();
  return scene;
endfunction

function automatic void clear_errors(lh_aoa_model model);
  u_mem.clear_error_ranges();
  model.clear_read_errors();
  model.second_error = '{default: 0};
endfunction

function automatic void read_error(lh_aoa_model model, longint unsigned lo, longint unsigned hi);
  u_mem.add_error_range(lo, hi, 2'b10, 1'b0, 1'b1);
  model.add_read_error(lo, hi);
endfunction

// Write bursts at addr whose response has arrived
function automatic int writes_done_at(longint unsigned addr);
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    if (u_mem.burst_write(i) && u_mem.burst_addr(i) == 40'(addr) && u_mem.burst_done(i)) count++;
  end
  return count;
endfunction

function automatic int reads_done_at(longint unsigned addr);
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    if (!u_mem.burst_write(i) && u_mem.burst_addr(i) == 40'(addr) && u_mem.burst_done(i)) count++;
  end
  return count;
endfunction

function automatic int reads_at(longint unsigned addr);
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    if (!u_mem.burst_write(i) && u_mem.burst_addr(i) == 40'(addr)) count++;
  end
  return count;
endfunction

function automatic int writes_at(longint unsigned addr);
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    if (u_mem.burst_write(i) && u_mem.burst_addr(i) == 40'(addr)) count++;
  end
  return count;
endfunction

// Port watch for the cycle-exact tests: the first cycle of each AR and AW
// offer, the cycles of B and last R beats, APB access cycles and o_irq rises
typedef struct {
  longint cycle;
  longint unsigned addr;
  bit write;
  logic [31:0] data;
} port_event_t;

port_event_t ar_offers[$];
port_event_t aw_offers[$];
port_event_t apb_accesses[$];
longint b_cycles[$];
longint r_last_cycles[$];
longint irq_rises[$];
bit ar_pending = 1'b0;
bit aw_pending = 1'b0;
bit irq_seen = 1'b0;

always @(negedge clk) begin
  if (!rst_n) begin
    ar_pending = 1'b0;
    aw_pending = 1'b0;
  end else begin
    if (arvalid && !ar_pending) ar_offers.push_back('{cycle, 64'(araddr), 1'b0, '0});
    if (awvalid && !aw_pending) aw_offers.push_back('{cycle, 64'(awaddr), 1'b1, '0});
    ar_pending = arvalid && !arready;
    aw_pending = awvalid && !awready;
    if (bvalid && bready) b_cycles.push_back(cycle);
    if (rvalid && rready && rlast) r_last_cycles.push_back(cycle);
    if (psel && penable && pready) apb_accesses.push_back('{cycle, 64'(paddr), pwrite, pwdata});
  end
  if (irq && !irq_seen) irq_rises.push_back(cycle);
  irq_seen = irq;
end

function automatic void watch_clear();
  ar_offers.delete();
  aw_offers.delete();
  apb_accesses.delete();
  b_cycles.delete();
  r_last_cycles.delete();
  irq_rises.delete();
endfunction

function automatic longint last_access();
  return (apb_accesses.size() > 0) ? apb_accesses[$].cycle : -1;
endfunction

// Cycle of the n-th AW offer at addr, -1 if none
function automatic longint aw_offer_at(longint unsigned addr, int n);
  foreach (aw_offers[i]) begin
    if (aw_offers[i].addr == addr) begin
      if (n == 0) return aw_offers[i].cycle;
      n--;
    end
  end
  return -1;
endfunction

function automatic longint first_ar_at(longint unsigned addr);
  foreach (ar_offers[i]) if (ar_offers[i].addr == addr) return ar_offers[i].cycle;
  return -1;
endfunction

function automatic longint first_irq_from(longint from);
  foreach (irq_rises[i]) if (irq_rises[i] >= from) return irq_rises[i];
  return -1;
endfunction

// Last B or last R beat of the bursts that the memory log gives to a job
function automatic longint last_completion(lh_aoa_scene scene);
  longint last = -1;
  int b_index = 0;
  int r_index = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    bit write = u_mem.burst_write(i);
    longint unsigned addr = 64'(u_mem.burst_addr(i));
    bit mine = is_header(scene.job, addr) || scene.owns_element(addr) ||
               (addr >= scene.job.list && addr < scene.job.list + 64 + 16 * ENTRY_MAX) ||
               (addr >= scene.job.result && addr < scene.job.result + 64 + 16 * ENTRY_MAX);
    if (write) begin
      if (mine && b_index < b_cycles.size() && b_cycles[b_index] > last) last = b_cycles[b_index];
      b_index++;
    end else begin
      if (mine && r_index < r_last_cycles.size() && r_last_cycles[r_index] > last) last = r_last_cycles[r_index];
      r_index++;
    end
  end
  return last;
endfunction

// Entry and element reads of a job first offered after a cycle
function automatic int reads_after(lh_aoa_scene scene, longint after);
  int count = 0;
  foreach (ar_offers[i]) begin
    longint unsigned addr = ar_offers[i].addr;
    if (ar_offers[i].cycle <= after) continue;
    if (scene.owns_element(addr) || (addr >= scene.job.list + 64 && addr < scene.job.list + 64 + 16 * ENTRY_MAX))
      count++;
  end
  return count;
endfunction

function automatic longint last_read_offer(lh_aoa_scene scene);
  longint last = -1;
  foreach (ar_offers[i]) begin
    longint unsigned addr = ar_offers[i].addr;
    if (scene.owns_element(addr) || (addr >= scene.job.list + 64 && addr < scene.job.list + 64 + 16 * ENTRY_MAX))
      last = ar_offers[i].cycle;
  end
  return last;
endfunction

// A job that must never have started: no read of its list, no write of its result
function automatic void check_never_ran(string label, lh_aoa_scene scene);
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    longint unsigned addr = 64'(u_mem.burst_addr(i));
    if (!u_mem.burst_write(i) && addr == scene.job.list) fail($sformatf("%s: it read its list", label));
    if (u_mem.burst_write(i) && addr >= scene.job.result && addr < scene.job.result + 64 + 16 * ENTRY_MAX)
      fail($sformatf("%s: it wrote at %h", label, addr));
  end
endfunction

// Grid, calibration and spread scenes and an empty list, with the cell file
// for the NumPy check
task automatic test_scene();
  lh_aoa_model model = new();
  lh_aoa_scene scenes[4];
  int fd = $fopen({outdir, "/aoa_scene_cells.txt"}, "w");
  if (fd == 0) $fatal(1, "cannot write the cell file");
  scenes[0] = grid_scene(0);
  scenes[1] = cal_scene(1, 96);
  scenes[2] = spread_scene(2);
  scenes[3] = new_scene(3, 512);
  scenes[3].write_headers();
  foreach (scenes[j]) begin
    run_job($sformatf("scene job %0d", j), scenes[j], model);
    dump_cells(fd, j, scenes[j], model);
  end
  $fclose(fd);
endtask

// A 1024-entry list with random memory latency and backpressure
task automatic test_list1024();
  lh_aoa_model model = new();
  lh_aoa_scene scene = cal_scene(0, 1024);
  burst_t bursts[$];
  counters_t prior;
  longint unsigned start;
  longint unsigned finish = 0;

  read_counters(prior);
  load(scene);
  clear_bursts();
  write_job_registers(scene.job);
  write_tables(scene.job);
  start = u_mem.cycle();
  push();
  wait_idle("list1024", 2 * int'(LIST_CLOCKS_TARGET));
  model.run(scene.job, scene.image, scene.image);
  check_job("list1024", scene, model, prior);

  collect(bursts);
  foreach (bursts[i]) if (bursts[i].write && bursts[i].addr == scene.job.result) finish = bursts[i].done_cycle;
  $display("MEASURE aoa_list_clocks %0d", finish - start);
  $display("MEASURE aoa_read_peak %0d", read_peak);
  if (finish == 0 || finish - start > LIST_CLOCKS_TARGET)
    fail($sformatf("1024 entries took %0d clocks, target %0d", finish - start, LIST_CLOCKS_TARGET));
endtask

// Register access rules, the job queue and the counters
task automatic test_regs_queue();
  lh_aoa_model model = new();
  lh_aoa_scene scenes[3];
  lh_aoa_job other = new();
  counters_t prior;
  counters_t after;
  logic [31:0] value;
  int total_entries = 0;
  int total_flagged = 0;
  written_t out[3];
  burst_t bursts[$];
  logic [11:0] unmapped[5] = '{12'h034, 12'h090, 12'h114, 12'hFFC, 12'h03C};

  // Reset values
  check_reg(REG_ID, ID_VALUE, "ID");
  check_reg(REG_STATUS, 32'h1, "STATUS");
  check_reg(REG_CAP, 32'd1024, "CAP");
  check_reg(REG_CFG, 32'h0, "CFG");
  check_reg(REG_CG_CTRL, 32'h0, "CG_CTRL");
  check_reg(REG_LAST_FLAGS, 32'h0, "LAST_FLAGS");
  check_reg(REG_ELEM_MAP0, ELEM_MAP0_RESET, "ELEM_MAP0");
  check_reg(REG_ELEM_MAP1, ELEM_MAP1_RESET, "ELEM_MAP1");
  for (int e = 0; e < NUM_ELEM; e++) check_reg(12'(REG_CAL_BASE + 4 * e), CAL_RESET, "CAL");
  check_reg(REG_JOBS_DONE, 0, "JOBS_DONE");
  check_reg(REG_AXI_ERRORS, 0, "AXI_ERRORS");

  // Refusals
  reg_write(REG_ID, 32'h0, 1'b1);
  reg_write(REG_STATUS, 32'h0, 1'b1);
  reg_write(REG_LAST_FLAGS, 32'h0, 1'b1);
  reg_write(REG_JOBS_DONE, 32'h5, 1'b1);
  check_reg(REG_JOBS_DONE, 0, "JOBS_DONE after a refused write");
  foreach (unmapped[i]) begin
    reg_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    reg_read(unmapped[i], value, 1'b1);
    if (value != 0) fail($sformatf("unmapped %h reads %h", unmapped[i], value));
  end
  reg_write(REG_CAP, 32'd0, 1'b1);
  reg_write(REG_CAP, 32'd1025, 1'b1);
  check_reg(REG_CAP, 32'd1024, "CAP after refused writes");
  u_apb.strobe = 4'h3;
  reg_write(REG_CAP, 32'd7, 1'b1);
  u_apb.strobe = 4'hF;
  check_reg(REG_CAP, 32'd1024, "CAP after a partial write");
  reg_write(REG_CAP, 32'd1);
  check_reg(REG_CAP, 32'd1, "CAP");
  reg_write(REG_LIST_LO, 32'hFFFF_FFFF);
  check_reg(REG_LIST_LO, 32'hFFFF_FFC0, "LIST_LO");
  reg_write(REG_LIST_HI, 32'hFFFF_FFFF);
  check_reg(REG_LIST_HI, 32'h0000_00FF, "LIST_HI");
  reg_write(REG_SRC_BASE + 12'h020, 32'hFFFF_FFFF);
  check_reg(REG_SRC_BASE + 12'h020, 32'hFFFF_F000, "SRC_ROW_LO[2]");
  reg_write(REG_SRC_BASE + 12'h028, 32'hFFFF_FFFF);
  check_reg(REG_SRC_BASE + 12'h028, 32'hFFFF_FFC0, "SRC_HDR_LO[2]");
  reg_write(REG_CG_CTRL, 32'hFFFF_FFFF);
  check_reg(REG_CG_CTRL, 32'h1, "CG_CTRL");
  reg_write(REG_CG_CTRL, 32'h0);

  // Three jobs: one runs, two wait, a fourth push is refused
  scenes[0] = grid_scene(0);
  scenes[1] = small_scene(1, 12);
  scenes[2] = cal_scene(2, 10);
  foreach (scenes[j]) load(scenes[j]);
  read_counters(prior);
  clear_bursts();
  foreach (scenes[j]) begin
    write_job_registers(scenes[j].job);
    if (j == 0) write_tables(scenes[j].job);
    push();
  end
  reg_read(REG_STATUS, value);
  if (value != ((32'h2 << STATUS_QUEUED_LSB) | (32'h1 << STATUS_BUSY)))
    fail($sformatf("STATUS %h with one job running and two queued", value));
  push(1'b1);

  // Tables refused while a job runs
  write_tables(scenes[2].job, 1'b1);
  check_reg(REG_CFG, 32'h0, "CFG after a refused write");
  check_reg(REG_ELEM_MAP0, ELEM_MAP0_RESET, "ELEM_MAP0 after a refused write");
  check_reg(12'(REG_CAL_BASE + 8), CAL_RESET, "CAL[2] after a refused write");
  wait_idle("queue");

  // The second and third jobs ran with the tables of the first
  scenes[2].job.cal_en = 0;
  scenes[2].job.elem_source = other.elem_source;
  scenes[2].job.elem_channel = other.elem_channel;
  scenes[2].job.cal_re = other.cal_re;
  scenes[2].job.cal_im = other.cal_im;
  collect(bursts);
  foreach (scenes[j]) begin
    model.run(scenes[j].job, scenes[j].image, scenes[j].image);
    check_job($sformatf("queued job %0d", j), scenes[j], model, prior, 0, 0);
    gather(scenes[j].job, bursts, out[j]);
    total_entries += int'(model.final_header[2]);
    total_flagged += model.entries_flagged;
  end
  for (int j = 1; j < 3; j++) begin
    if (out[j].open_b_cycle <= out[j-1].final_aw_cycle)
      fail($sformatf("queued job %0d wrote prior job %0d ended", j, j - 1));
  end
  read_counters(after);
  if (after.jobs - prior.jobs != 3) fail($sformatf("JOBS_DONE grew by %0d for 3", after.jobs - prior.jobs));
  if (after.entries - prior.entries != 32'(total_entries))
    fail($sformatf("ENTRIES_DONE grew by %0d for %0d", after.entries - prior.entries, total_entries));
  if (after.flagged - prior.flagged != 32'(total_flagged))
    fail($sformatf("ENTRIES_FLAGGED grew by %0d for %0d", after.flagged - prior.flagged, total_flagged));
  if (after.busy - prior.busy < 32'(256 * total_entries))
    fail($sformatf("BUSY_CYCLES grew by %0d for %0d entries", after.busy - prior.busy, total_entries));
  check_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after three clean jobs");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) fail("o_irq high with every interrupt disabled");
  reg_write(REG_IRQ_ENABLE, 32'h3);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) fail("o_irq low with JOB_DONE pending and enabled");
  reg_write(REG_IRQ_STATUS, 32'h1);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) fail("o_irq high after the clear");

  // Counter clear
  reg_write(REG_CTRL, 32'h1 << CTRL_COUNT_CLEAR);
  read_counters(after);
  if (after.jobs != 0 || after.entries != 0 || after.flagged != 0 || after.busy != 0 || after.axi_errors != 0)
    fail("counters not zero after COUNT_CLEAR");
  check_reg(REG_STATUS, 32'h1, "STATUS after the queue");
endtask

// One header check that fails (or passes) per job
task automatic test_mismatch();
  lh_aoa_model model = new();
  string names[$] = '{"list magic", "list VALID", "list HEADERS_ONLY", "list ABORTED", "list count",
                      "list M", "source magic", "source VALID", "source HEADERS_ONLY",
                      "source ABORTED", "source AXI_ERROR", "source time stamp", "source M",
                      "source RANGE_START", "list time stamp", "list flags copied", "source OVERFLOW"};
  foreach (names[k]) begin
    lh_aoa_scene scene = small_scene(k, 4);
    int s = k % 4;
    case (names[k])
      "list magic": scene.image.write32(scene.job.list, 32'h5444_4840);
      "list VALID": scene.list_flags = 32'h0;
      "list HEADERS_ONLY": scene.list_flags = 32'h9;
      "list ABORTED": scene.list_flags = 32'h3;
      "list count": scene.write_list_header(1025);
      "list M": scene.image.write32(scene.job.list + 20, 384);
      "source magic": scene.image.write32(scene.job.header[s], 32'h4D43_4841);
      "source VALID": scene.src_flags[s] = 32'h0;
      "source HEADERS_ONLY": scene.src_flags[s] = 32'hD;
      "source ABORTED": scene.src_flags[s] = 32'h3;
      "source AXI_ERROR": scene.src_flags[s] = 32'h5;
      "source time stamp": scene.write_chan_header(s, scene.image, scene.time_stamp + 64'h1_0000_0000);
      "source M": scene.image.write32(scene.job.header[s] + 8, 256);
      "source RANGE_START": scene.image.write32(scene.job.header[s] + 24, 1);
      "list time stamp": scene.image.write32(scene.job.list + 48, scene.time_stamp[31:0] ^ 32'h1);
      "list flags copied": scene.list_flags = 32'h15;
      "source OVERFLOW": scene.src_flags[s] = 32'h11;
      default: ;
    endcase
    if (names[k] inside {"list VALID", "list HEADERS_ONLY", "list ABORTED", "list flags copied"})
      scene.write_list_header(scene.count);
    if (names[k] inside {"source VALID", "source HEADERS_ONLY", "source ABORTED", "source AXI_ERROR",
                         "source OVERFLOW"})
      scene.write_chan_header(s, scene.image);
    run_job(names[k], scene, model);
    if (names[k] inside {"list flags copied", "source OVERFLOW"}) begin
      if (model.final_header[3][5]) fail($sformatf("%s: the model finds a mismatch", names[k]));
    end else if (!model.final_header[3][5]) begin
      fail($sformatf("%s: the model finds no mismatch", names[k]));
    end
  end
endtask

// A source's map rewritten by a later frame while the job runs, then the list header
task automatic test_stale();
  lh_aoa_model model = new();
  for (int k = 0; k < 2; k++) begin
    lh_aoa_scene scene = small_scene(k, 48);
    lh_aoa_image second = new();
    counters_t prior;
    longint unsigned stamp = scene.time_stamp + 64'd351_000;
    second.copy_from(scene.image);
    read_counters(prior);
    load(scene);
    clear_bursts();
    write_job_registers(scene.job);
    write_tables(scene.job);
    push();
    `POLL(reads_done_at(scene.job.list) >= 1 && reads_done_at(scene.job.header[2]) >= 1)
    if (k == 0) begin
      // The next frame's opening header and a row of it
      scene.write_chan_header(2, second, stamp, 32'h0);
      second.write32(scene.job.row_base[2] + (255 * 128 + 127) * 4, 32'h0012_3456);
    end else begin
      second.write32(scene.job.list + 48, stamp[31:0]);
    end
    foreach (second.words[word]) begin
      if (!scene.image.words.exists(word) || scene.image.words[word] != second.words[word])
        u_mem.poke(word << 4, second.words[word]);
    end
    wait_idle("stale");
    model.run(scene.job, scene.image, second);
    check_job($sformatf("stale %0d", k), scene, model, prior);
    if (!model.final_header[3][6]) fail("the model finds no STALE");
  end
endtask

// An error response on each kind of access, each followed by a clean job
task automatic test_errors();
  lh_aoa_model model = new();
  int slot = 0;
  string names[$] = '{"list header read", "source header read", "entry read", "element read",
                      "whole cell read", "second header read", "entry write", "opening header write",
                      "final header write", "format", "cap"};
  foreach (names[k]) begin
    lh_aoa_scene scene = small_scene(slot++, 8);
    lh_aoa_scene clean = small_scene(slot++, 5);
    counters_t prior;
    bit open_error = 0;
    bit final_error = 0;
    int entry_errors = 0;
    longint unsigned hdr = scene.job.result;

    clear_errors(model);
    case (names[k])
      "list header read": read_error(model, scene.job.list + 32, scene.job.list + 48);
      "source header read": read_error(model, scene.job.header[1], scene.job.header[1] + 16);
      "entry read": read_error(model, scene.job.list + 64 + 16 * 2, scene.job.list + 64 + 16 * 3);
      "element read": begin
        logic [31:0] word0 = scene.position(1);
        longint unsigned addr = lh_aoa_model::element_addr(scene.job, 5, int'(word0[15:0]),
                                                           int'(word0[31:16]), scene.m);
        read_error(model, addr & ~64'hF, (addr & ~64'hF) + 16);
      end
      "whole cell read": begin
        logic [31:0] word0 = scene.position(3);
        for (int e = 0; e < NUM_ELEM; e++) begin
          longint unsigned addr = lh_aoa_model::element_addr(scene.job, e, int'(word0[15:0]),
                                                             int'(word0[31:16]), scene.m);
          read_error(model, addr & ~64'hF, (addr & ~64'hF) + 16);
        end
      end
      "entry write": begin
        u_mem.add_error_range(scene.job.result + 64 + 16 * 4, scene.job.result + 64 + 16 * 5, 2'b10, 1, 0);
        entry_errors = 1;
      end
      "opening header write": begin
        u_mem.add_error_range(hdr, hdr + 64, 2'b10, 1, 0);
        open_error = 1;
      end
      "format": begin
        scene.add_entry({16'd3, 16'd256});
        scene.add_entry({16'd128, 16'd7});
        scene.add_entry({16'hFFFF, 16'hFFFF});
        scene.add_target(0.25, -0.5);
        scene.write_headers();
      end
      "cap": scene.job.cap = 5;
      default: ;
    endcase

    read_counters(prior);
    load(scene);
    clear_bursts();
    write_job_registers(scene.job);
    write_tables(scene.job);
    push();
    if (names[k] == "second header read") begin
      `POLL(reads_done_at(scene.job.header[2]) >= 1)
      u_mem.add_error_range(scene.job.header[2], scene.job.header[2] + 64, 2'b10, 0, 1);
      model.second_error[3] = 1;
    end
    if (names[k] == "opening header write") begin
      `POLL(writes_done_at(hdr) >= 1)
      u_mem.clear_error_ranges();
    end
    if (names[k] == "final header write") begin
      `POLL(writes_done_at(hdr) >= 1)
      u_mem.add_error_range(hdr, hdr + 64, 2'b10, 1, 0);
      final_error = 1;
    end
    wait_idle(names[k]);
    u_mem.clear_error_ranges();
    model.run(scene.job, scene.image, scene.image, open_error, entry_errors);
    check_job(names[k], scene, model, prior, final_error);
    if (names[k] == "whole cell read" && model.entries[3][1] != 32'h8000_8000)
      fail("whole cell read: the model's direction is not (-1, -1)");
    if (names[k] == "final header write" && u_mem.peek(hdr)[127:96] != 32'h0)
      fail("final header write: the failed write changed the header in memory");

    clear_errors(model);
    run_job({names[k], ", next job"}, clean, model);
  end
endtask

// Final header, registers and counters of a job that got an ABORT, with the
// job queued behind it (if any), which must never start. A job that had
// issued its final header before the abort ends as the model has it.
task automatic check_abort(string label, lh_aoa_scene scene, lh_aoa_scene queued, lh_aoa_model model,
                           counters_t prior, bit must_abort, logic [31:0] error_flags = '0,
                           bit check_registers = 1'b1);
  counters_t after;
  burst_t bursts[$];
  written_t out;
  written_t queued_out;
  logic [31:0] flags;
  logic [31:0] status;
  int flagged = 0;

  reg_read(REG_STATUS, status);
  if (status != 32'h1) fail($sformatf("%s: STATUS %h", label, status));

  model.run(scene.job, scene.image, scene.image);
  collect(bursts);
  gather(scene.job, bursts, out);
  foreach (bursts[i]) begin
    if (!bursts[i].done) fail($sformatf("%s: burst at %h never completed", label, bursts[i].addr));
    if (queued != null && !bursts[i].write && bursts[i].addr == queued.job.list)
      fail($sformatf("%s: the queued job read its list", label));
  end
  if (queued != null) begin
    gather(queued.job, bursts, queued_out);
    if (queued_out.header_writes != 0 || queued_out.entry_writes != 0)
      fail($sformatf("%s: the queued job wrote", label));
  end

  // Final header: entries written so far, and the words of the list header once read
  flags = out.final_header[3];
  if (out.header_writes < 1 || out.header_writes > 2)
    fail($sformatf("%s: %0d header writes", label, out.header_writes));
  if (out.header_writes == 2 && out.open_header != model.open_header)
    fail($sformatf("%s: opening header\n  seen    %s\n  expected%s", label,
                   header_text(out.open_header), header_text(model.open_header)));
  for (int i = 0; i < out.entry_writes; i++) begin
    if (!out.entries.exists(i)) fail($sformatf("%s: entries written out of order", label));
    else if (out.entries[i] != model.entries[i])
      fail($sformatf("%s: entry %0d is %h %h %h %h, expected %h %h %h %h", label, i,
                     out.entries[i][0], out.entries[i][1], out.entries[i][2], out.entries[i][3],
                     model.entries[i][0], model.entries[i][1], model.entries[i][2],
                     model.entries[i][3]));
    else if (model.entries[i][3][3:0] != 0) flagged++;
  end
  if (must_abort && !flags[1]) fail($sformatf("%s: final flags %h without ABORTED", label, flags));
  if (flags[1]) begin
    bit list_words_zero = 1'b1;
    bit list_words_model = 1'b1;
    if (!flags[0] || (flags & (F_AXI_ERROR | F_MISMATCH | F_STALE | F_FORMAT)) != error_flags)
      fail($sformatf("%s: final flags %h, expected VALID, ABORTED and error flags %h", label, flags,
                     error_flags));
    if (out.final_header[2] != 32'(out.entry_writes) || out.final_header[8] != 32'(flagged))
      fail($sformatf("%s: final header counts %0d and %0d for %0d and %0d written", label,
                     out.final_header[2], out.final_header[8], out.entry_writes, flagged));
    if (out.final_header[0] != model.final_header[0] || out.final_header[4] != model.final_header[4])
      fail($sformatf("%s: final header words 0 and 4 are %h and %h, expected %h and %h", label,
                     out.final_header[0], out.final_header[4], model.final_header[0], model.final_header[4]));
    foreach (out.final_header[w]) begin
      if (!(w inside {1, 5, 6, 7, 12, 13})) continue;
      if (out.final_header[w] != 0) list_words_zero = 1'b0;
      if (out.final_header[w] != model.final_header[w]) list_words_model = 1'b0;
    end
    if (out.header_writes == 2 && !list_words_model)
      fail($sformatf("%s: final header\n  seen    %s\n  expected%s", label,
                     header_text(out.final_header), header_text(model.final_header)));
    if (out.header_writes == 1 && !list_words_model && !list_words_zero)
      fail($sformatf("%s: list header words of the final header neither read nor zero:%s", label,
                     header_text(out.final_header)));
    if (check_registers) check_reg(REG_IRQ_STATUS, 32'h3, {label, ": IRQ_STATUS"});
  end else if (out.final_header != model.final_header) begin
    fail($sformatf("%s: final header\n  seen    %s\n  expected%s", label,
                   header_text(out.final_header), header_text(model.final_header)));
  end
  if (!check_registers) begin
    $display("%s: %0d header writes, %0d entries written, flags %h, checked", label, out.header_writes,
             out.entry_writes, flags);
    return;
  end
  check_reg(REG_LAST_FLAGS, flags, {label, ": LAST_FLAGS"});
  read_counters(after);
  if (after.jobs - prior.jobs != 1) fail($sformatf("%s: JOBS_DONE grew by %0d", label, after.jobs - prior.jobs));
  if (after.entries - prior.entries != 32'(out.entry_writes))
    fail($sformatf("%s: ENTRIES_DONE grew by %0d for %0d written", label, after.entries - prior.entries,
                   out.entry_writes));
  $display("%s: %0d header writes, %0d entries written, flags %h, checked", label, out.header_writes,
           out.entry_writes, flags);
  reg_write(REG_IRQ_STATUS, 32'h3);
endtask

// ABORT in one phase of a job with another job queued behind it, then a clean
// job. The header phases run on fixed slow memory so that the abort lands
// while those reads are out.
task automatic abort_case(string phase, ref int slot);
  lh_aoa_model model = new();
  lh_aoa_scene scene = small_scene(slot++, 24);
  lh_aoa_scene queued = small_scene(slot++, 4);
  lh_aoa_scene clean = small_scene(slot++, 5);
  counters_t prior;
  int lat_min = u_mem.lat_min;
  int lat_max = u_mem.lat_max;

  read_counters(prior);
  load(scene);
  load(queued);
  clear_bursts();
  if (phase == "header reads") u_mem.set_latency(150, 150);
  if (phase == "second header read") u_mem.set_latency(60, 60);
  write_job_registers(scene.job);
  write_tables(scene.job);
  push();
  if (phase != "final header") begin
    write_job_registers(queued.job);
    push();
  end
  case (phase)
    "header reads": `POLL(u_mem.num_bursts() >= 1)
    "entries": `POLL(w_beats.size() >= 4 + 6)
    "last entries": `POLL(w_beats.size() >= 4 + 21)
    "second header read": `POLL(reads_at(scene.job.list) >= 2)
    default: `POLL(writes_at(scene.job.result) >= 2)
  endcase
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  wait_idle({"abort in ", phase});
  u_mem.set_latency(lat_min, lat_max);
  check_abort({"abort in ", phase}, scene, queued, model, prior, phase != "final header");
  run_job({"after abort in ", phase}, clean, model);
endtask

task automatic test_abort();
  string phases[$] = '{"header reads", "entries", "last entries", "final header"};
  int slot = 0;
  foreach (phases[k]) abort_case(phases[k], slot);
endtask

// ABORT in the second header read, with no job running, and swept across the
// end of one job and the start of the next. For the sweep the final header's
// response of the first job is held, and the abort write starts from six
// cycles ahead of its release to five cycles after it, a cycle later at each
// step. The abort then lands while the first job still runs, as it ends, as
// the queued job starts, or in that job's header reads.
task automatic test_abort_phases();
  lh_aoa_model model = new();
  lh_aoa_scene clean;
  counters_t prior;
  counters_t after;
  burst_t bursts[$];
  logic [31:0] status;
  int slot = 0;
  int started = 0;

  abort_case("second header read", slot);

  // No job running
  read_counters(prior);
  clear_bursts();
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  repeat (50) @(posedge clk);
  check_reg(REG_STATUS, 32'h1, "abort while idle: STATUS");
  check_reg(REG_IRQ_STATUS, 32'h0, "abort while idle: IRQ_STATUS");
  read_counters(after);
  if (after.jobs != prior.jobs) fail("abort while idle: JOBS_DONE grew");
  if (u_mem.num_bursts() != 0) fail($sformatf("abort while idle: %0d bursts", u_mem.num_bursts()));
  clean = small_scene(slot++, 5);
  run_job("after abort while idle", clean, model);

  // Across a job's end and the next job's start
  u_mem.set_latency(40, 40);
  for (int delay = 0; delay < 12; delay++) begin
    lh_aoa_scene first = small_scene(slot++, 2);
    lh_aoa_scene second = small_scene(slot++, 3);
    lh_aoa_model second_model = new();
    written_t out;
    string label = $sformatf("abort step %0d", delay);
    logic [31:0] expected_flags;

    read_counters(prior);
    load(first);
    load(second);
    clear_bursts();
    write_job_registers(first.job);
    write_tables(first.job);
    push();
    write_job_registers(second.job);
    push();
    `POLL(writes_done_at(first.job.result) >= 1)
    u_mem.add_hold_range(first.job.result, first.job.result + 64);
    `POLL(writes_at(first.job.result) >= 2)
    repeat (60) @(posedge clk);
    fork
      begin
        repeat ((delay > 6) ? delay - 6 : 0) @(posedge clk);
        reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
      end
      begin
        repeat ((delay < 6) ? 6 - delay : 0) @(posedge clk);
        u_mem.clear_hold_ranges();
      end
    join
    wait_idle(label);

    // The first job ran to its end
    model.run(first.job, first.image, first.image);
    check_job({label, ", first job"}, first, model, prior, 0, 0);
    expected_flags = model.final_header[3];

    // The second job either never started or wrote its final header alone
    second_model.run(second.job, second.image, second.image);
    collect(bursts);
    gather(second.job, bursts, out);
    if (out.header_writes != 0 || out.entry_writes != 0) begin
      bit list_words_zero = 1'b1;
      bit list_words_model = 1'b1;
      bit other_words_zero = 1'b1;
      started++;
      if (out.header_writes != 1 || out.entry_writes != 0)
        fail($sformatf("%s: the second job wrote %0d headers and %0d entries", label, out.header_writes,
                       out.entry_writes));
      foreach (out.final_header[w]) begin
        if (w inside {1, 5, 6, 7, 12, 13}) begin
          if (out.final_header[w] != 0) list_words_zero = 1'b0;
          if (out.final_header[w] != second_model.final_header[w]) list_words_model = 1'b0;
        end else if (!(w inside {0, 3, 4}) && out.final_header[w] != 0) begin
          other_words_zero = 1'b0;
        end
      end
      if (out.final_header[0] != second_model.final_header[0] ||
          out.final_header[4] != second_model.final_header[4] || !other_words_zero ||
          !(list_words_zero || list_words_model) ||
          (out.final_header[3] & ~F_HEADERS_ONLY) != (F_VALID | F_ABORTED))
        fail($sformatf("%s: final header of the second job:%s", label, header_text(out.final_header)));
      expected_flags = out.final_header[3];
    end else begin
      foreach (bursts[i]) begin
        if (!bursts[i].write && bursts[i].addr == second.job.list)
          fail($sformatf("%s: the second job read its list but wrote nothing", label));
      end
    end
    reg_read(REG_STATUS, status);
    if (status != 32'h1) fail($sformatf("%s: STATUS %h", label, status));
    check_reg(REG_LAST_FLAGS, expected_flags, {label, ": LAST_FLAGS"});
    read_counters(after);
    if (after.jobs - prior.jobs != 32'(1 + (out.header_writes != 0)))
      fail($sformatf("%s: JOBS_DONE grew by %0d", label, after.jobs - prior.jobs));
    if (after.entries - prior.entries != 32'(model.final_header[2]))
      fail($sformatf("%s: ENTRIES_DONE grew by %0d for %0d", label, after.entries - prior.entries,
                     model.final_header[2]));
    if (after.axi_errors != prior.axi_errors) fail($sformatf("%s: AXI_ERRORS grew", label));
    $display("%s: second job %s, checked", label, (out.header_writes != 0) ? "aborted" : "never started");
    reg_write(REG_IRQ_STATUS, 32'h3);
  end
  if (started == 0 || started == 12) fail($sformatf("the sweep started the second job %0d times of 12", started));
  u_mem.set_latency(2, 20);
  clean = small_scene(slot++, 5);
  run_job("after the sweep", clean, model);
endtask

// Fit corners: column 0 alone is flat along u, row 0 alone along v, and
// element 0 alone along both, with every grid point tied. Only index 0 of
// the twiddle table is exact, so another column, row or element alone is
// close to flat but not flat. No noise, and DECERR on an element read and an
// entry write.
task automatic test_fit_axes();
  lh_aoa_model model = new();
  lh_aoa_scene scene = new_scene(0, 256);
  lh_aoa_scene clean = small_scene(1, 5);
  logic [31:0] word0;
  longint unsigned addr;

  scene.noise_sigma = 0.0;
  scene.add_target(0.4, -0.3, 700.0, 4'hF, 4'b0001);
  scene.add_target(-0.55, 0.2, 700.0, 4'hF, 4'b0100);
  scene.add_target(0.4, -0.3, 700.0, 4'b0001, 4'hF);
  scene.add_target(0.1, 0.65, 700.0, 4'b0010, 4'hF);
  scene.add_target(0.25, 0.25, 900.0, 4'b0001, 4'b0001);
  scene.add_target(-0.7, 0.5, 900.0, 4'b1000, 4'b0010);
  scene.add_target(0.3, 0.3);
  scene.add_target(-0.2, 0.8);
  scene.write_headers();

  clear_errors(model);
  word0 = scene.position(7);
  addr = lh_aoa_model::element_addr(scene.job, 9, int'(word0[15:0]), int'(word0[31:16]), scene.m);
  u_mem.add_error_range(addr & ~64'hF, (addr & ~64'hF) + 16, 2'b11, 1'b0, 1'b1);
  model.add_read_error(addr & ~64'hF, (addr & ~64'hF) + 16);
  u_mem.add_error_range(scene.job.result + 64 + 16 * 6, scene.job.result + 64 + 16 * 7, 2'b11, 1'b1, 1'b0);
  run_job("fit axes", scene, model, null, 0, 1);
  clear_errors(model);

  // A flat axis gives a zero offset
  for (int i = 0; i < 6; i++) begin
    logic [15:0] u = model.entries[i][1][15:0];
    logic [15:0] v = model.entries[i][1][31:16];
    bit flat_u = (i == 0 || i == 4);
    bit flat_v = (i == 2 || i == 4);
    if (flat_u && u[11:0] != 12'h000) fail($sformatf("fit axes: entry %0d u %h off the grid", i, u));
    if (flat_v && v[11:0] != 12'h000) fail($sformatf("fit axes: entry %0d v %h off the grid", i, v));
  end
  run_job("after fit axes", clean, model);
endtask

// Reset in mid-job with the memory reset with it, an APB access in the first
// cycle after reset, then a clean job
task automatic test_reset();
  lh_aoa_model model = new();
  lh_aoa_scene scene = small_scene(0, 40);
  lh_aoa_scene clean = small_scene(1, 8);
  logic [31:0] id;
  logic slverr;
  load(scene);
  clear_bursts();
  write_job_registers(scene.job);
  write_tables(scene.job);
  reg_write(REG_CAP, 32'd30);
  push();
  `POLL(w_beats.size() >= 4 + 9)
  `POLL(u_mem.outstanding(0) > 0)
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  u_apb.read(REG_ID, id, slverr);
  if (id != ID_VALUE || slverr) fail($sformatf("first access after reset: ID %h, PSLVERR %b", id, slverr));
  check_reg(REG_STATUS, 32'h1, "STATUS after reset");
  check_reg(REG_CAP, 32'd1024, "CAP after reset");
  check_reg(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
  check_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  check_reg(REG_LAST_FLAGS, 32'h0, "LAST_FLAGS after reset");
  check_reg(REG_JOBS_DONE, 32'h0, "JOBS_DONE after reset");
  check_reg(REG_ENTRIES_DONE, 32'h0, "ENTRIES_DONE after reset");
  check_reg(REG_ELEM_MAP0, ELEM_MAP0_RESET, "ELEM_MAP0 after reset");
  reg_write(REG_IRQ_ENABLE, 32'h3);
  run_job("after reset", clean, model);
endtask

// ABORT swept over the cycles after the second header read of a 12-entry
// job, k cycles from its last R beat to the abort's setup phase, each
// followed by a clean job with no reset in between. Memory answers every
// burst after a fixed latency. The clock gate is left to the block
// (CG_CTRL at reset, i_test_en low), because forcing it open hides faults of
// its enable.
localparam int LATE_LATENCY = 4;
localparam int LATE_LIMIT = 20_000;

function automatic bit is_header(lh_aoa_job job, longint unsigned addr);
  return addr == job.list || addr inside {job.header[0], job.header[1], job.header[2], job.header[3]};
endfunction

task automatic test_abort_late();
  lh_aoa_model model = new();
  int delays[$];
  int slot = 0;
  int aborted = 0;
  logic [31:0] status;

  for (int k = 1; k <= 3; k++) delays.push_back(k);
  for (int k = 7; k < 200; k += 7) delays.push_back(k);
  delays.push_back(199);
  delays.push_back(200);

  check_reg(REG_CG_CTRL, 32'h0, "abort late: CG_CTRL");
  u_mem.set_latency(LATE_LATENCY, LATE_LATENCY);
  u_mem.set_ready(100, 100, 100);
  u_mem.set_valid(100, 100);

  foreach (delays[d]) begin
    int k = delays[d];
    string label = $sformatf("abort %0d cycles after the second header read", k);
    lh_aoa_scene scene = small_scene(slot++, 12);
    lh_aoa_scene clean = small_scene(slot++, 5);
    longint unsigned pending[$];
    int headers_done = 0;
    int header_writes = 0;
    longint beat_cycle;
    longint deadline;
    counters_t prior;
    burst_t bursts[$];
    written_t out;
    logic [31:0] expected[16];
    int flagged = 0;

    // Aborted job, with reads matched to their RLAST in issue order
    read_counters(prior);
    load(scene);
    clear_bursts();
    write_job_registers(scene.job);
    write_tables(scene.job);
    deadline = cycle + LATE_LIMIT;
    fork
      push();
      while (headers_done < 10 && cycle < deadline) begin
        @(negedge clk);
        if (arvalid && arready) pending.push_back(64'(araddr));
        if (awvalid && awready && 64'(awaddr) == scene.job.result) header_writes++;
        if (rvalid && rready && rlast && pending.size() > 0 && is_header(scene.job, pending.pop_front()))
          headers_done++;
      end
    join
    if (headers_done < 10) begin
      fail($sformatf("%s: %0d of 10 header reads done after %0d cycles", label, headers_done, LATE_LIMIT));
      return;
    end
    beat_cycle = cycle;
    while (cycle < beat_cycle + k - 1) begin
      @(negedge clk);
      if (awvalid && awready && 64'(awaddr) == scene.job.result) header_writes++;
    end
    fork
      reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
      repeat (2) begin
        @(negedge clk);
        if (awvalid && awready && 64'(awaddr) == scene.job.result) header_writes++;
      end
    join
    if (apb_setup_cycle != beat_cycle + k)
      fail($sformatf("%s: the abort's setup phase in cycle %0d, %0d after the last header beat", label,
                     apb_setup_cycle, apb_setup_cycle - beat_cycle));
    wait_idle(label, LATE_LIMIT);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_IDLE]) return;
    if (irq !== 1'b1) fail($sformatf("%s: o_irq %b after the job ended", label, irq));
    check_abort(label, scene, null, model, prior, header_writes < 2);

    // Every word of the aborted job's final header
    collect(bursts);
    gather(scene.job, bursts, out);
    for (int i = 0; i < out.entry_writes; i++) if (model.entries[i][3][3:0] != 0) flagged++;
    expected = model.final_header;
    if (out.final_header[3][1]) begin
      aborted++;
      expected[2] = 32'(out.entry_writes);
      expected[3] = model.final_header[3] | F_ABORTED;
      expected[8] = 32'(flagged);
    end
    if (out.final_header != expected)
      fail($sformatf("%s: final header\n  seen    %s\n  expected%s", label, header_text(out.final_header),
                     header_text(expected)));

    // Clean job, bit for bit against the model
    label = {label, ", next job"};
    read_counters(prior);
    load(clean);
    clear_bursts();
    write_job_registers(clean.job);
    write_tables(clean.job);
    push();
    wait_idle(label, LATE_LIMIT);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_IDLE]) return;
    model.run(clean.job, clean.image, clean.image);
    check_job(label, clean, model, prior);
  end
  $display("abort late: %0d of %0d jobs aborted, the others had issued their final header", aborted,
           delays.size());
  if (aborted == 0) fail("abort late: no job of the sweep was aborted");
endtask

// One APB transfer in the host's direct mode that meets a reset. In the window
// of cycles t = 0, 1, .. i_rst_n is low from reset_at for low cycles, the
// setup phase is in setup_at and the master holds the access until PREADY.
// The first cycle out of reset is the transfer's new setup phase, so it must
// complete in the second cycle out of reset, with PREADY low in reset.
task automatic apb_reset_case(string label, bit write, logic [11:0] addr, logic [31:0] data,
                              int reset_at, int low, int setup_at, bit read_back = 1'b1);
  int expected_at = reset_at + low + 1;
  int limit = expected_at + 20;
  int done_at = -1;
  int ready_in_reset = -1;
  logic [31:0] rdata = '0;
  logic slverr = 1'b0;

  u_apb.lock.get(1);
  @(negedge clk);
  for (int t = 0; t < limit && done_at < 0; t++) begin
    bit in_reset = (t >= reset_at && t < reset_at + low);
    @(posedge clk);
    rst_n <= !in_reset;
    if (t == setup_at) u_apb.drive_setup(write, addr, data);
    else if (t > setup_at) u_apb.drive_access();
    @(negedge clk);
    if (in_reset && pready && ready_in_reset < 0) ready_in_reset = t;
    if (t > setup_at && pready) begin
      done_at = t;
      rdata   = prdata;
      slverr  = pslverr;
    end
  end
  @(posedge clk);
  rst_n <= 1'b1;
  u_apb.drive_idle();
  @(negedge clk);
  u_apb.lock.put(1);

  if (ready_in_reset >= 0)
    fail($sformatf("%s: PREADY high in reset, %0d cycles after reset fell", label,
                   ready_in_reset - reset_at));
  if (done_at < 0)
    fail($sformatf("%s: no PREADY within %0d cycles after reset, expected in the second", label,
                   limit - reset_at - low));
  else if (done_at != expected_at)
    fail($sformatf("%s: PREADY in cycle %0d after reset, expected in the second", label,
                   done_at - reset_at - low + 1));
  else if (slverr) fail($sformatf("%s: PSLVERR", label));
  else if (!write && rdata != 32'h4C41_0100)
    fail($sformatf("%s: read %h, expected the ID 4c410100", label, rdata));
  if (write && read_back) check_reg(addr, data, {label, ", read back"});
endtask

// APB transfers that meet a reset: setup phase in each cycle of a reset of
// one to three cycles, and a reset of one to six cycles from the first
// access cycle. Reads of ID and writes of CAP.
task automatic test_reset_apb();
  int count = 0;
  for (int low = 1; low <= 3; low++) begin
    for (int setup = 0; setup < low; setup++) begin
      string text = $sformatf("setup in reset cycle %0d of %0d", setup + 1, low);
      apb_reset_case({"ID read, ", text}, 1'b0, REG_ID, '0, 2, low, 2 + setup);
      apb_reset_case($sformatf("CAP write of %0d, %s", 16 + count, text), 1'b1, REG_CAP, 32'(16 + count),
                     2, low, 2 + setup);
      count++;
    end
  end
  for (int low = 1; low <= 6; low++) begin
    string text = $sformatf("reset for %0d cycles from the first access cycle", low);
    apb_reset_case({"ID read, ", text}, 1'b0, REG_ID, '0, 3, low, 2);
    apb_reset_case($sformatf("CAP write of %0d, %s", 16 + count, text), 1'b1, REG_CAP, 32'(16 + count), 3,
                   low, 2);
    count++;
  end
  check_reg(REG_STATUS, 32'h1, "STATUS after the resets");
  $display("reset apb: %0d transfers across a reset, checked", 2 * count);
endtask

// ABORT while reads are out on slow memory, so that the job drains for a
// while, one cycle after an element read is offered. In the first case the
// ABORT comes with PUSH and a full queue, and a job pushed during the drain
// must wait for it and then run as the model has it. In the second case three
// ABORTs and a PUSH meet the same drain.
localparam int DRAIN_LATENCY = 150;

// The ABORT follows an element read on AR, so that more reads are due
task automatic wait_element_offer(lh_aoa_scene scene);
  do @(negedge clk); while (!(arvalid && scene.owns_element(64'(araddr))));
endtask

task automatic test_abort_drain();
  lh_aoa_model model = new();
  lh_aoa_scene scene[8];
  counters_t prior;
  counters_t after;
  burst_t bursts[$];
  written_t out;
  logic [31:0] status;
  logic [31:0] expected;
  longint abort_at;
  longint ended;
  longint drained;
  longint next_start;
  longint aborts[3];
  int written;

  foreach (scene[j]) scene[j] = small_scene(j, (j == 0 || j == 4) ? 24 : 5);
  foreach (scene[j]) load(scene[j]);
  u_mem.set_latency(DRAIN_LATENCY, DRAIN_LATENCY);

  // Full queue, then PUSH with ABORT, then a push in the drain
  read_counters(prior);
  clear_bursts();
  watch_clear();
  write_tables(scene[0].job);
  for (int j = 0; j < 3; j++) begin
    write_job_registers(scene[j].job);
    push();
  end
  write_job_registers(scene[3].job);
  `POLL(w_beats.size() >= 4 + 4)
  wait_element_offer(scene[0]);
  if (u_mem.outstanding(0) == 0 && !arvalid) fail("drain: no read outstanding at the abort");
  reg_write(REG_CTRL, (32'h1 << CTRL_PUSH) | (32'h1 << CTRL_ABORT));
  abort_at = last_access();
  reg_read(REG_STATUS, status);
  if (status[STATUS_QUEUED_LSB+:2] != 0) fail($sformatf("drain: STATUS %h, queue not emptied", status));
  if (first_irq_from(abort_at) < 0 && (status[STATUS_IDLE] || !status[STATUS_BUSY]))
    fail($sformatf("drain: STATUS %h while the aborted job drains", status));
  push();
  if (first_irq_from(abort_at) < 0) begin
    reg_read(REG_STATUS, status);
    if (first_irq_from(abort_at) < 0 && status != ((32'h1 << STATUS_QUEUED_LSB) | (32'h1 << STATUS_BUSY)))
      fail($sformatf("drain: STATUS %h with one job pushed in the drain", status));
  end else begin
    fail("drain: the aborted job ended before the push, so the push did not meet the drain");
  end
  wait_idle("drain");

  check_abort("drain, aborted job", scene[0], scene[1], model, prior, 1'b1, '0, 1'b0);
  check_never_ran("drain, second queued job", scene[2]);
  if (reads_after(scene[0], abort_at + 1) != 0)
    fail($sformatf("drain: %0d entry or element reads offered after the abort's access cycle %0d",
                   reads_after(scene[0], abort_at + 1), abort_at));
  ended = first_irq_from(abort_at);
  drained = last_completion(scene[0]);
  next_start = first_ar_at(scene[3].job.list);
  if (ended < drained)
    fail($sformatf("drain: JOB_DONE in cycle %0d, the aborted job's last burst completed in %0d", ended,
                   drained));
  if (next_start <= drained)
    fail($sformatf("drain: the pushed job read at cycle %0d, the aborted job's last burst completed in %0d",
                   next_start, drained));
  collect(bursts);
  gather(scene[0].job, bursts, out);
  written = out.entry_writes;
  model.run(scene[3].job, scene[3].image, scene[3].image);
  check_job("drain, job pushed in the drain", scene[3], model, prior, 0, 0);
  expected = model.final_header[3];
  check_reg(REG_LAST_FLAGS, expected, "drain: LAST_FLAGS");
  check_reg(REG_IRQ_STATUS, 32'h3, "drain: IRQ_STATUS");
  check_reg(REG_STATUS, 32'h1, "drain: STATUS");
  read_counters(after);
  if (after.jobs - prior.jobs != 2) fail($sformatf("drain: JOBS_DONE grew by %0d for 2", after.jobs - prior.jobs));
  if (after.entries - prior.entries != 32'(written + int'(model.final_header[2])))
    fail($sformatf("drain: ENTRIES_DONE grew by %0d for %0d", after.entries - prior.entries,
                   written + int'(model.final_header[2])));
  $display("drain: abort in cycle %0d, last entry or element read offered %0d, end %0d, last burst %0d, %s %0d",
           abort_at, last_read_offer(scene[0]), ended, drained, "next job's first read", next_start);
  reg_write(REG_IRQ_STATUS, 32'h3);

  // ABORT, ABORT, PUSH, ABORT
  read_counters(prior);
  clear_bursts();
  watch_clear();
  write_job_registers(scene[4].job);
  push();
  write_job_registers(scene[5].job);
  push();
  write_job_registers(scene[6].job);
  `POLL(w_beats.size() >= 4 + 4)
  wait_element_offer(scene[4]);
  if (u_mem.outstanding(0) == 0 && !arvalid) fail("aborts: no read outstanding at the first abort");
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  aborts[0] = last_access();
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  aborts[1] = last_access();
  push();
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  aborts[2] = last_access();
  if (first_irq_from(aborts[0]) >= 0 && first_irq_from(aborts[0]) <= aborts[2])
    fail("aborts: the job ended before the last ABORT, so the writes did not meet the drain");
  wait_idle("aborts");
  check_abort("aborts, aborted job", scene[4], scene[5], model, prior, 1'b1);
  check_never_ran("aborts, job pushed between the aborts", scene[6]);
  if (reads_after(scene[4], aborts[0] + 1) != 0)
    fail($sformatf("aborts: %0d entry or element reads offered after the first abort's access cycle %0d",
                   reads_after(scene[4], aborts[0] + 1), aborts[0]));
  $display("aborts: first abort in cycle %0d, last entry or element read offered %0d", aborts[0],
           last_read_offer(scene[4]));
  if (irq_rises.size() != 1) fail($sformatf("aborts: o_irq rose %0d times", irq_rises.size()));
  else if (irq_rises[0] < last_completion(scene[4]))
    fail($sformatf("aborts: JOB_DONE in cycle %0d, the last burst completed in %0d", irq_rises[0],
                   last_completion(scene[4])));

  u_mem.set_latency(2, 20);
  run_job("aborts, next job", scene[7], model);
endtask

// ABORT around the final header. With fixed memory timing a reference run
// gives the cycle F, counted from the push, in which the final header's AW is
// first offered. The same job is then run again with a job queued behind it
// and the ABORT's access cycle at F - 11 to F + 2. Up to F - 3 the job must
// end aborted, and from F - 2 it must end as the model has it, with its final
// header offered in F. The queued job never starts.
localparam int EDGE_LATENCY = 4;

task automatic test_abort_edge();
  lh_aoa_model model = new();
  lh_aoa_model queued_model = new();
  lh_aoa_scene first = small_scene(0, 3);
  lh_aoa_scene queued = small_scene(1, 2);
  port_event_t reference_reads[$];
  longint reference_final = -1;
  int aborted = 0;

  u_mem.set_latency(EDGE_LATENCY, EDGE_LATENCY);
  u_mem.set_ready(100, 100, 100);
  u_mem.set_valid(100, 100);
  load(first);
  load(queued);
  write_tables(first.job);

  for (int offset = -12; offset <= 2; offset++) begin
    bit reference = (offset == -12);
    string label = reference ? "edge reference" : $sformatf("abort at F%s%0d", (offset < 0) ? "" : "+", offset);
    counters_t prior;
    burst_t bursts[$];
    written_t out;
    longint push_at;
    longint target;
    longint final_at;

    read_counters(prior);
    clear_bursts();
    watch_clear();
    write_job_registers(first.job);
    push();
    push_at = last_access();
    write_job_registers(queued.job);
    push();

    if (reference) begin
      wait_idle(label);
      model.run(first.job, first.image, first.image);
      check_job({label, ", first job"}, first, model, prior, 0, 0);
      queued_model.run(queued.job, queued.image, queued.image);
      check_job({label, ", queued job"}, queued, queued_model, prior, 0, 0);
      reference_final = aw_offer_at(first.job.result, 1) - push_at;
      foreach (ar_offers[i]) begin
        port_event_t read = ar_offers[i];
        read.cycle -= push_at;
        reference_reads.push_back(read);
      end
      if (aw_offer_at(first.job.result, 1) < 0) begin
        fail("edge reference: no final header");
        return;
      end
      reg_write(REG_IRQ_STATUS, 32'h3);
      $display("%s: final header offered %0d cycles after the push", label, reference_final);
      continue;
    end

    // ABORT with its access cycle at F + offset
    target = push_at + reference_final + offset;
    if (cycle > target - 2) begin
      fail($sformatf("%s: the queued job's registers took too long", label));
      continue;
    end
    while (cycle < target - 2) @(negedge clk);
    reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    if (last_access() != target)
      fail($sformatf("%s: access cycle %0d, expected %0d", label, last_access() - push_at,
                     target - push_at));
    wait_idle(label);

    // The run matches the reference up to the abort
    foreach (ar_offers[i]) begin
      if (ar_offers[i].cycle >= target) break;
      if (i >= reference_reads.size() || ar_offers[i].cycle - push_at != reference_reads[i].cycle ||
          ar_offers[i].addr != reference_reads[i].addr) begin
        fail($sformatf("%s: read %0d at %h in cycle %0d differs from the reference run", label, i,
                       ar_offers[i].addr, ar_offers[i].cycle - push_at));
        break;
      end
    end

    collect(bursts);
    gather(first.job, bursts, out);
    final_at = aw_offer_at(first.job.result, 1);
    check_abort(label, first, queued, model, prior, offset <= -3);
    if (out.final_header[3][1]) begin
      aborted++;
      if (offset > -3)
        fail($sformatf("%s: the job ended aborted, its final header offered %0d cycles from F, %s", label,
                       final_at - push_at - reference_final, "expected to end normally"));
    end else if (final_at - push_at != reference_final) begin
      fail($sformatf("%s: the job ended normally with its final header offered %0d cycles from F", label,
                     final_at - push_at - reference_final));
    end
  end
  if (aborted != 9) fail($sformatf("abort edge: %0d of 14 jobs aborted, expected 9", aborted));
endtask

// Requests swept across the end of a one-entry job on fixed memory timing,
// one request per run, with its access cycle t counted from the push. A
// reference run gives the final header's response B and the o_irq rise I.
// The W1C of JOB_DONE and COUNT_CLEAR each find the cycle E in which the job
// ends: the bit stays set up to E, and a clear from E on leaves 0. The read
// of JOBS_DONE returns the count before the increment up to E, or up to E + 1
// if it samples in its setup cycle, which the specification leaves open. PUSH with one job queued is always accepted and runs
// after it, and PUSH with two queued is refused while two were queued in its
// setup cycle, which holds at least up to t = E + 1.
localparam int END_LATENCY = 4;

// Start one run: the job registers of the given scenes pushed in order, the
// first one running, and the registers of last written but not pushed
task automatic end_run_start(lh_aoa_scene jobs[$], lh_aoa_scene last, output counters_t prior,
                             output longint push_at);
  read_counters(prior);
  clear_bursts();
  watch_clear();
  foreach (jobs[j]) begin
    write_job_registers(jobs[j].job);
    push();
    if (j == 0) push_at = last_access();
  end
  if (last != null) write_job_registers(last.job);
endtask

// Waits until the next transfer has its access cycle in push_at + t
task automatic end_run_wait(string label, longint push_at, int t, output bit late);
  late = (cycle > push_at + t - 2);
  if (late) fail($sformatf("%s: the registers took too long to reach cycle %0d", label, t));
  while (cycle < push_at + t - 2) @(negedge clk);
endtask

// The first job must run as in the reference up to its final header
task automatic end_run_finish(string label, lh_aoa_scene first, longint push_at, int t, int reference_final);
  if (last_access() != push_at + t)
    fail($sformatf("%s: access in cycle %0d, expected %0d", label, last_access() - push_at, t));
  wait_idle(label);
  if (aw_offer_at(first.job.result, 1) - push_at != reference_final)
    fail($sformatf("%s: final header offered in cycle %0d, %0d in the reference", label,
                   aw_offer_at(first.job.result, 1) - push_at, reference_final));
endtask

task automatic test_end_requests();
  lh_aoa_model model = new();
  lh_aoa_scene scene[4];
  lh_aoa_scene alone[$];
  counters_t prior;
  counters_t after;
  logic [31:0] value;
  int reference_b;
  int reference_final;
  int reference_irq;
  int first_t;
  int last_t;
  int end_w1c = -1;
  int end_read = -1;
  int end_clear = -1;
  int end_cycle;
  bit late;
  bit seen_change[3] = '{default: 0};
  bit refused_last;

  foreach (scene[j]) scene[j] = small_scene(j, 1);
  foreach (scene[j]) load(scene[j]);
  alone.push_back(scene[0]);
  u_mem.set_latency(END_LATENCY, END_LATENCY);
  u_mem.set_ready(100, 100, 100);
  u_mem.set_valid(100, 100);
  write_tables(scene[0].job);
  reg_write(REG_IRQ_STATUS, 32'h3);

  // Reference
  begin
    longint push_at;
    end_run_start(alone, null, prior, push_at);
    wait_idle("end reference");
    model.run(scene[0].job, scene[0].image, scene[0].image);
    check_job("end reference", scene[0], model, prior);
    reference_b = int'(b_cycles[$] - push_at);
    reference_final = int'(aw_offer_at(scene[0].job.result, 1) - push_at);
    reference_irq = int'(irq_rises[0] - push_at);
    $display("end reference: final header response in cycle %0d, o_irq in %0d", reference_b, reference_irq);
  end
  first_t = reference_b - 2;
  last_t = reference_irq + 3;

  // W1C, counter read and COUNT_CLEAR
  for (int kind = 0; kind < 3; kind++) begin
    bit prev = 1'b0;
    for (int t = first_t; t <= last_t; t++) begin
      string name[3] = '{"W1C of JOB_DONE", "read of JOBS_DONE", "COUNT_CLEAR"};
      string label = $sformatf("%s in cycle %0d", name[kind], t);
      longint push_at;
      bit changed;
      end_run_start(alone, null, prior, push_at);
      end_run_wait(label, push_at, t, late);
      case (kind)
        0: reg_write(REG_IRQ_STATUS, 32'h1);
        1: reg_read(REG_JOBS_DONE, value);
        default: reg_write(REG_CTRL, 32'h1 << CTRL_COUNT_CLEAR);
      endcase
      end_run_finish(label, scene[0], push_at, t, reference_final);
      case (kind)
        0: begin
          reg_read(REG_IRQ_STATUS, value);
          if (value[1]) fail($sformatf("%s: IRQ_STATUS %h after a clean job", label, value));
          changed = !value[0];
        end
        1: begin
          if (value != prior.jobs && value != prior.jobs + 1)
            fail($sformatf("%s: %0d, before the job %0d", label, value, prior.jobs));
          changed = (value == prior.jobs + 1);
        end
        default: begin
          reg_read(REG_JOBS_DONE, value);
          if (value > 1) fail($sformatf("%s: JOBS_DONE %0d afterwards", label, value));
          changed = (value == 0);
        end
      endcase
      if (prev && !changed) fail($sformatf("%s: the outcome went back", label));
      if (changed && !prev) begin
        case (kind)
          0: end_w1c = t - 1;
          1: end_read = t - 1;
          default: end_clear = t;
        endcase
      end
      prev = changed;
      reg_write(REG_IRQ_STATUS, 32'h3);
    end
    if (!prev) fail($sformatf("kind %0d: no change of outcome from cycle %0d to %0d", kind, first_t, last_t));
  end
  $display("end requests: job end in cycle %0d by the W1C, %0d by the read, %0d by COUNT_CLEAR", end_w1c,
           end_read, end_clear);
  if (end_w1c != end_clear || (end_read != end_clear && end_read != end_clear + 1))
    fail($sformatf("end requests: the job ends in cycle %0d by the W1C, %0d by the read, %0d by COUNT_CLEAR",
                   end_w1c, end_read, end_clear));
  end_cycle = end_clear;
  if (end_cycle < reference_b || end_cycle > reference_irq)
    fail($sformatf("end requests: job end in cycle %0d, outside the final response %0d to o_irq %0d",
                   end_cycle, reference_b, reference_irq));

  // PUSH with one and with two jobs queued
  for (int queued = 1; queued <= 2; queued++) begin
    refused_last = 1'b1;
    for (int t = first_t; t <= last_t; t++) begin
      string label = $sformatf("PUSH in cycle %0d with %0d queued", t, queued);
      lh_aoa_scene jobs[$];
      lh_aoa_scene pushed = scene[queued + 1];
      longint push_at;
      logic slverr;
      bit accepted;
      longint order[$];
      for (int j = 0; j <= queued; j++) jobs.push_back(scene[j]);
      end_run_start(jobs, pushed, prior, push_at);
      end_run_wait(label, push_at, t, late);
      u_apb.write(REG_CTRL, 32'h1 << CTRL_PUSH, slverr);
      end_run_finish(label, scene[0], push_at, t, reference_final);
      accepted = !slverr;
      if (queued == 1 && !accepted) fail($sformatf("%s: refused", label));
      if (queued == 2 && !accepted && t >= end_cycle + 4) fail($sformatf("%s: refused", label));
      if (queued == 2 && accepted && t <= end_cycle + 1) fail($sformatf("%s: accepted", label));
      if (queued == 2 && !accepted && !refused_last) fail($sformatf("%s: refused after an accepted one", label));
      refused_last = !accepted;

      // Every job that ran, bit for bit and in push order
      if (accepted) jobs.push_back(pushed);
      else check_never_ran(label, pushed);
      foreach (jobs[j]) begin
        model.run(jobs[j].job, jobs[j].image, jobs[j].image);
        check_job($sformatf("%s, job %0d", label, j), jobs[j], model, prior, 0, 0);
        order.push_back(first_ar_at(jobs[j].job.list));
        if (j > 0 && order[j] <= order[j-1]) fail($sformatf("%s: job %0d started before job %0d", label, j, j - 1));
      end
      read_counters(after);
      if (after.jobs - prior.jobs != 32'(jobs.size()))
        fail($sformatf("%s: JOBS_DONE grew by %0d for %0d", label, after.jobs - prior.jobs, jobs.size()));
      check_reg(REG_STATUS, 32'h1, {label, ": STATUS"});
      if (queued == 2) $display("%s: %s", label, accepted ? "accepted" : "refused");
      reg_write(REG_IRQ_STATUS, 32'h3);
    end
  end
endtask

// Writes that the state of their setup cycle would refuse, cut by a reset in
// their access phase: PUSH with two jobs queued, and CFG while a job runs.
// Each completes after the reset as a new transfer and is accepted. The PUSH
// pushes the job registers as reset left them, a job that reads its headers
// at address 0 and fails the header check. Neither the interrupted job nor
// the two queued jobs make a burst after the reset, and the counters count
// from 0.
function automatic void check_no_bursts(string label, lh_aoa_scene scene);
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    longint unsigned addr = 64'(u_mem.burst_addr(i));
    if (is_header(scene.job, addr) || scene.owns_element(addr) ||
        (addr >= scene.job.list && addr < scene.job.list + 64 + 16 * ENTRY_MAX) ||
        (addr >= scene.job.result && addr < scene.job.result + 64 + 16 * ENTRY_MAX))
      fail($sformatf("%s: burst at %h after the reset", label, addr));
  end
endfunction

task automatic test_reset_busy();
  lh_aoa_model model = new();
  lh_aoa_scene scene[5];
  lh_aoa_scene blank = new_scene(5);
  counters_t zero = '{default: 0};
  logic [31:0] status;

  foreach (scene[j]) scene[j] = small_scene(j, (j == 0 || j == 3) ? 20 : 6);
  foreach (scene[j]) load(scene[j]);
  blank.job.list = 0;
  blank.job.result = 0;
  for (int s = 0; s < NUM_SRC; s++) begin
    blank.job.row_base[s] = 0;
    blank.job.header[s] = 0;
  end

  // PUSH with a full queue
  write_tables(scene[0].job);
  for (int j = 0; j < 3; j++) begin
    write_job_registers(scene[j].job);
    push();
  end
  `POLL(w_beats.size() >= 4 + 4)
  reg_read(REG_STATUS, status);
  if (status != ((32'h2 << STATUS_QUEUED_LSB) | (32'h1 << STATUS_BUSY)))
    fail($sformatf("reset busy: STATUS %h before the reset, expected a job running and two queued", status));
  fork
    begin
      @(negedge rst_n);
      clear_bursts();
      watch_clear();
    end
  join_none
  apb_reset_case("PUSH cut by a reset with two jobs queued", 1'b1, REG_CTRL, 32'h1 << CTRL_PUSH, 3, 3, 2, 1'b0);
  reg_write(REG_IRQ_ENABLE, 32'h3);
  wait_idle("reset busy, PUSH");
  model.run(blank.job, blank.image, blank.image);
  check_job("job of the registers after reset", blank, model, zero);
  for (int j = 0; j < 3; j++) check_no_bursts($sformatf("job %0d before the reset", j), scene[j]);

  // CFG while a job runs
  write_job_registers(scene[3].job);
  push();
  `POLL(w_beats.size() >= 4 + 4)
  fork
    begin
      @(negedge rst_n);
      clear_bursts();
      watch_clear();
    end
  join_none
  apb_reset_case("CFG write cut by a reset while a job runs", 1'b1, REG_CFG, 32'h1 << CFG_CAL_EN, 3, 2, 2);
  reg_write(REG_IRQ_ENABLE, 32'h3);
  write_job_registers(scene[4].job);
  push();
  wait_idle("reset busy, CFG");
  scene[4].job.cal_en = 1'b1;
  model.run(scene[4].job, scene[4].image, scene[4].image);
  check_job("job with CFG from across the reset", scene[4], model, zero);
  check_no_bursts("job running at the second reset", scene[3]);
endtask

// ABORT after an error response that the job has already taken: failed
// result entry writes, a failed opening header write, and a failed second
// read of the list header while the other four headers are still out on slow
// memory. The aborted job's final header must carry AXI_ERROR with ABORTED,
// and AXI_ERRORS counts each burst that got an error response.
function automatic int error_bursts();
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) if (u_mem.burst_resp(i) != 2'b00) count++;
  return count;
endfunction

function automatic bit writes_done_in(longint unsigned lo, longint unsigned hi);
  bit any = 1'b0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    longint unsigned addr = 64'(u_mem.burst_addr(i));
    longint unsigned last = addr + 16 * (64'(u_mem.burst_len(i)) + 1);
    if (!u_mem.burst_write(i) || last <= lo || addr >= hi) continue;
    if (!u_mem.burst_done(i)) return 1'b0;
    any = 1'b1;
  end
  return any;
endfunction

task automatic test_abort_errors();
  lh_aoa_model model = new();
  string names[3] = '{"entry writes", "opening header write", "second list header read"};
  int slot = 0;

  foreach (names[k]) begin
    string label = {"abort after failed ", names[k]};
    lh_aoa_scene scene = small_scene(slot++, 24);
    lh_aoa_scene queued = small_scene(slot++, 3);
    lh_aoa_scene clean = small_scene(slot++, 5);
    longint unsigned hdr = scene.job.result;
    counters_t prior;
    counters_t after;

    clear_errors(model);
    read_counters(prior);
    load(scene);
    load(queued);
    clear_bursts();
    u_mem.set_latency(60, 80);
    case (k)
      0: u_mem.add_error_range(hdr + 64 + 16 * 2, hdr + 64 + 16 * 4, 2'b10, 1'b1, 1'b0);
      1: u_mem.add_error_range(hdr, hdr + 64, 2'b10, 1'b1, 1'b0);
      default: u_mem.set_latency(60, 60);
    endcase
    write_job_registers(scene.job);
    write_tables(scene.job);
    push();
    write_job_registers(queued.job);
    push();
    case (k)
      0: `POLL(writes_done_in(hdr + 64 + 16 * 2, hdr + 64 + 16 * 4) && w_beats.size() >= 4 + 6)
      1: begin
        `POLL(writes_done_at(hdr) >= 1)
        u_mem.clear_error_ranges();
        `POLL(w_beats.size() >= 4 + 2)
      end
      default: begin
        `POLL(reads_done_at(scene.job.list) >= 1)
        u_mem.add_error_range(scene.job.list, scene.job.list + 64, 2'b10, 1'b0, 1'b1);
        `POLL(reads_done_at(scene.job.list) >= 2)
      end
    endcase
    if (k == 2 && reads_done_at(scene.job.header[3]) >= 2) fail($sformatf("%s: the second read is over", label));
    if (k != 2 && u_mem.outstanding(0) == 0) fail($sformatf("%s: no read outstanding", label));
    reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    wait_idle(label);
    u_mem.clear_error_ranges();
    check_abort(label, scene, queued, model, prior, 1'b1, F_AXI_ERROR);
    read_counters(after);
    if (after.axi_errors - prior.axi_errors != 32'(error_bursts()))
      fail($sformatf("%s: AXI_ERRORS grew by %0d for %0d bursts with an error response", label,
                     after.axi_errors - prior.axi_errors, error_bursts()));
    if (error_bursts() == 0) fail($sformatf("%s: no error response", label));
    u_mem.set_latency(2, 20);
    run_job({label, ", next job"}, clean, model);
  end
endtask

task automatic run_test(string name);
  case (name)
    "aoa_scene": test_scene();
    "aoa_list1024": test_list1024();
    "aoa_regs_queue": test_regs_queue();
    "aoa_mismatch": test_mismatch();
    "aoa_stale": test_stale();
    "aoa_errors": test_errors();
    "aoa_abort": test_abort();
    "aoa_reset": test_reset();
    "aoa_abort_phases": test_abort_phases();
    "aoa_fit_axes": test_fit_axes();
    "aoa_abort_late": test_abort_late();
    "aoa_reset_apb": test_reset_apb();
    "aoa_abort_drain": test_abort_drain();
    "aoa_abort_edge": test_abort_edge();
    "aoa_end_requests": test_end_requests();
    "aoa_reset_busy": test_reset_busy();
    "aoa_abort_errors": test_abort_errors();
    default: fail({"unknown test ", name});
  endcase
endtask
