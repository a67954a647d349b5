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
                           counters_t prior, bit must_abort);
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
    if (!flags[0] || (flags & (F_AXI_ERROR | F_MISMATCH | F_STALE | F_FORMAT)) != 0)
      fail($sformatf("%s: final flags %h, expected VALID and ABORTED without an error flag", label, flags));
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
    check_reg(REG_IRQ_STATUS, 32'h3, {label, ": IRQ_STATUS"});
  end else if (out.final_header != model.final_header) begin
    fail($sformatf("%s: final header\n  seen    %s\n  expected%s", label,
                   header_text(out.final_header), header_text(model.final_header)));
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
                              int reset_at, int low, int setup_at);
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
  if (write) check_reg(addr, data, {label, ", read back"});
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
    default: fail({"unknown test ", name});
  endcase
endtask
