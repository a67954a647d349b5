// Tests of tb_trk, chosen by +test=

`define POLL(cond) while (!(cond)) @(posedge clk);

// A frame of 128 symbols, 351,000 clocks, in 1 ns ticks
localparam longint unsigned FRAME_TICKS_M128 = 1_142_578;
localparam int TR1_JOBS = 2000;

longint unsigned now = 64'd5_000_000_000;
int seq = 1;

function automatic bit contains(int values[$], int value);  /*verilator no_inline_task*/
  foreach (values[i]) if (values[i] == value) return 1'b1;
  return 1'b0;
endfunction

// Entry fields
function automatic int e_slot(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return int'(w[0][5:0]);
endfunction

function automatic int e_status(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return int'(w[0][9:8]);
endfunction

function automatic int e_cause(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return int'(w[0][14:12]);
endfunction

function automatic bit e_born(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return w[0][BORN_BIT];
endfunction

function automatic int e_misses(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return int'(w[0][31:24]);
endfunction

function automatic bit e_assigned(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return w[2][31];
endfunction

function automatic int e_meas(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return int'(w[2][25:16]);
endfunction

function automatic real e_r(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return $itor($signed(w[4])) / 65536.0;
endfunction

function automatic real e_v(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return $itor($signed(w[5])) / 65536.0;
endfunction

function automatic bit e_live_confirmed(bit [31:0] w[12]);  /*verilator no_inline_task*/
  return e_status(w) == int'(STATUS_CONFIRMED);
endfunction

// Flags a directed case must and must not set, checked on the model
function automatic void expect_flags(string label, lh_trk_job_out out, logic [31:0] set_mask,
                                     logic [31:0] clear_mask);  /*verilator no_inline_task*/
  logic [31:0] flags = out.final_hdr[TW_FLAGS];
  if ((flags & set_mask) != set_mask || (flags & clear_mask) != 0)
    fail(
        $sformatf(
        "%s: the model's flags %h, expected %h set and %h clear", label, flags, set_mask, clear_mask
        ));
endfunction

// Stationary targets at rows 4, 4 + step, ... and Doppler bin 0, then
// clutter in rows 200 to 255, far in velocity from every target
function automatic lh_trk_job_in target_list(int targets, int clutter = 0, int m = 512,
                                             longint unsigned dt = 1_000_000,
                                             int row_step = 3);  /*verilator no_inline_task*/
  lh_trk_job_in in;
  now += dt;
  in = new_list(seq++, now, m);
  for (int i = 0; i < targets; i++) add_entry(in, 4 + row_step * i, 0, 1.0e6 + 1000.0 * i);
  for (int i = 0; i < clutter; i++) begin
    add_entry(in, 200 + $urandom_range(55, 0), m / 8 + $urandom_range(m * 3 / 4, 0), 100.0 + i);
  end
  seal(in);
  return in;
endfunction

// Jobs of stationary targets until they are confirmed
task automatic build_tracks(lh_trk_model model, int targets,
                            int jobs = 3);  /*verilator no_inline_task*/
  lh_trk_job_out out;
  for (int j = 0; j < jobs; j++)
    run_job($sformatf("base job %0d", j), slot_addr(j % 2), target_list(targets), model, out);
endtask

// Job of a scene into one of four list slots
task automatic scene_job(string label, lh_trk_scene scene, lh_trk_model model, int slot,
                         output lh_trk_job_in in,
                         output lh_trk_job_out out);  /*verilator no_inline_task*/
  in = new();
  scene.next_list(in);
  run_job(label, slot_addr(slot % 4), in, model, out);
endtask

// Count of the confirmed tracks near target k, with the velocity taken
// modulo the span unless unwrapped is set
function automatic int near_tracks(lh_trk_job_out out, real r_true, real v_true, real r_bound,
                                   real v_bound,
                                   bit unwrapped = 1'b0);  /*verilator no_inline_task*/
  int count = 0;
  foreach (out.entries[i]) begin
    real dv;
    if (!e_live_confirmed(out.entries[i])) continue;
    dv = e_v(out.entries[i]) - v_true;
    if (!unwrapped) dv = dv - 512.0 * $floor(dv / 512.0 + 0.5);
    if ((e_r(out.entries[i]) - r_true) ** 2 <= r_bound ** 2 && dv ** 2 <= v_bound ** 2) count++;
  end
  return count;
endfunction

// Confirmed tracks that took a measurement this job and are near no target
function automatic int stray_tracks(lh_trk_job_out out, lh_trk_scene scene, real r_bound,
                                    real v_bound);  /*verilator no_inline_task*/
  int count = 0;
  foreach (out.entries[i]) begin
    bit matched = 1'b0;
    if (!e_live_confirmed(out.entries[i]) || !e_assigned(out.entries[i])) continue;
    for (int k = 0; k < scene.num_truth(); k++) begin
      real dr = e_r(out.entries[i]) - scene.truth_r(k);
      real dv = e_v(out.entries[i]) - scene.truth_v(k);
      dv = dv - 512.0 * $floor(dv / 512.0 + 0.5);
      if (scene.truth_present(k) && dr ** 2 <= r_bound ** 2 && dv ** 2 <= v_bound ** 2)
        matched = 1'b1;
    end
    if (!matched) count++;
  end
  return count;
endfunction

// TAU_SCALE, QV and QR for a scene, in the model's copy and the registers
task automatic scene_cfg(lh_trk_scene scene, int tau_scale, logic [31:0] qv,
                         logic [31:0] qr);  /*verilator no_inline_task*/
  lh_trk_cfg_t cfg = cfg_regs;
  cfg.tau_scale = TAU_SCALE_W'(tau_scale);
  cfg.qv = qv;
  cfg.qr = qr;
  scene.set_tau_scale(tau_scale);
  write_cfg(cfg);
endtask

// Moving, manoeuvring, crossing, appearing and vanishing targets with
// clutter, M and RANGE_START changing at list boundaries, a gap above
// GAP_LIMIT and one equal to it, every job against the model and the
// confirmed tracks against the truth
task automatic test_scene();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_scene scene = new(11);
  lh_trk_job_in in;
  lh_trk_job_out out;
  int eligible = 0;
  int found = 0;
  int confirmed_hits = 0;
  int strays = 0;
  int gaps = 0;
  int since_event = 0;

  scene_cfg(scene, 270_000, 32'h0055_E63B, QR_RESET);
  scene.add_target(30.0, 40.0, 0.0, 0, 499, 0.95);
  scene.add_target(200.0, -60.0, 0.0, 0, 499, 0.95);
  scene.add_target(80.0, 10.0, 0.05, 20, 300, 0.9);
  scene.add_target(120.0, -150.0, 0.0, 50, 450, 1.0);
  scene.add_target(100.0, 120.0, 0.0, 40, 470, 1.0);
  scene.add_target(160.0, 248.0, 0.03, 0, 499, 1.0);
  scene.add_target(60.0, 5.0, 0.0, 0, 400, 0.95);
  scene.add_target(62.0, -5.0, 0.05, 0, 400, 0.95);
  scene.add_target(220.0, -30.0, 0.0, 100, 130, 1.0);
  scene.add_target(140.0, 70.0, 0.0, 0, 499, 0.7);
  scene.add_manoeuvre(1, 200, 260, -0.2);
  scene.set_clutter(8);

  for (int j = 0; j < 500; j++) begin
    int step;
    case (j)
      150: scene.set_frame(256, 0);
      300: scene.set_frame(128, 16);
      400: scene.set_frame(512, 4);
      default: ;
    endcase
    if (j == 250) scene.set_interval(longint'(cfg_regs.gap_limit) + 1);
    else if (j == 350) scene.set_interval(longint'(cfg_regs.gap_limit));
    else scene.set_interval(1_000_000);
    scene_job($sformatf("scene job %0d", j), scene, model, j, in, out);
    if (out.final_hdr[TW_FLAGS] & F_GAP) gaps++;
    if (j inside {150, 250, 300, 350, 400}) since_event = 0;
    else since_event++;

    // Targets seen long enough, away from an event, have a confirmed track
    step = 512 / scene.m;
    for (int k = 0; k < scene.num_truth(); k++) begin
      int row = $rtoi($floor(scene.truth_r(k) + 0.5)) - scene.range_start;
      if (!scene.truth_present(k) || scene.p_detect[k] < 0.9 || row < 2 || row > 253) continue;
      if (scene.lists - 1 - scene.first_list[k] < 10 || since_event < 10) continue;
      eligible++;
      if (near_tracks(out, scene.truth_r(k), scene.truth_v(k), 1.5, 1.5 * step + 1.0) > 0) found++;
    end
    foreach (out.entries[i]) begin
      if (e_live_confirmed(out.entries[i]) && e_assigned(out.entries[i])) confirmed_hits++;
    end
    strays += stray_tracks(out, scene, 1.5, 1.5 * step + 1.0);
  end
  $display("MEASURE trk_scene_found %0d of %0d", found, eligible);
  $display("MEASURE trk_scene_stray %0d of %0d", strays, confirmed_hits);
  if (gaps != 1) fail($sformatf("scene: %0d jobs with GAP, expected 1", gaps));
  if (eligible < 2000 || found < eligible * 98 / 100)
    fail($sformatf("scene: %0d of %0d target sightings have a confirmed track", found, eligible));
  if (strays > confirmed_hits / 100)
    fail($sformatf(
         "scene: %0d of %0d confirmed tracks hit away from every target", strays, confirmed_hits));
endtask

// Full table: 64 births of 70 candidates, strongest first, then slots freed
// and refilled in the same job, then no free slot at all
function automatic void strongest(lh_trk_job_in in, int first, int count, int take,
                                  ref int started[$]);  /*verilator no_inline_task*/
  int order[$];
  for (int i = first; i < first + count; i++) order.push_back(i);
  for (int rank = 0; rank < take && rank < order.size(); rank++) begin
    int best = rank;
    for (int other = rank + 1; other < order.size(); other++) begin
      if (in.entries[order[other]][1] > in.entries[order[best]][1] ||
          (in.entries[order[other]][1] == in.entries[order[best]][1] && order[other] < order[best]))
        best = other;
    end
    started.push_back(order[best]);
    order[best] = order[rank];
    order[rank] = started[$];
  end
  started.sort();
endfunction

// Births worked out here: the chosen entries, in entry order in ascending
// slots, their IDs and the refused count
task automatic check_births(string label, lh_trk_job_in in, lh_trk_job_out out, int expected[$],
                            int unsigned id_first, int refused);  /*verilator no_inline_task*/
  int seen[$];
  int last_slot = -1;
  foreach (out.entries[i]) begin
    bit [31:0] w[12] = out.entries[i];
    int row;
    if (!e_born(w)) continue;
    row = $rtoi(e_r(w) + 0.5);
    for (int k = 0; k < in.entries.size(); k++) begin
      if (int'(in.entries[k][0][15:0]) == row) seen.push_back(k);
    end
    if (e_slot(w) <= last_slot) fail($sformatf("%s: births out of slot order", label));
    last_slot = e_slot(w);
    if (w[1] != {ID_COUNT_W'(id_first + seen.size() - 1), SLOT_W'(e_slot(w))})
      fail($sformatf("%s: born track in slot %0d has ID %h", label, e_slot(w), w[1]));
  end
  if (seen != expected)
    fail($sformatf("%s: born from entries %p, expected %p", label, seen, expected));
  if (out.final_hdr[TW_REFUSED] != 32'(refused) || out.final_hdr[TW_FLAGS][10] != (refused > 0))
    fail($sformatf(
         "%s: %0d refused, flags %h, expected %0d refused",
         label,
         out.final_hdr[TW_REFUSED],
         out.final_hdr[TW_FLAGS],
         refused
         ));
endtask

task automatic test_full_table();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t cfg = cfg_regs;
  lh_trk_job_in in;
  lh_trk_job_out out;
  int started[$];
  int dropped[4] = '{3, 17, 40, 63};
  int index_low = -1;
  int index_high = -1;
  int lower;
  int upper;
  logic [31:0] status;

  // Confirmation at two hits of two, so one miss deletes a new track
  cfg.confirm_m = 2;
  cfg.confirm_n = 2;
  write_cfg(cfg);

  // 70 candidates, the 64th and 65th strongest of equal power
  now += 1_000_000;
  in = new_list(seq++, now);
  for (int i = 0; i < 70; i++) add_entry(in, 4 + 3 * i, 0, 1000.0 + 10.0 * ((i * 37) % 70));
  for (int i = 0; i < 70; i++) begin
    if ((i * 37) % 70 == 5) index_low = i;
    if ((i * 37) % 70 == 6) index_high = i;
  end
  in.entries[index_low][1] = in.entries[index_high][1];
  seal(in);
  strongest(in, 0, 70, 64, started);
  run_job("64 of 70 born", slot_addr(0), in, model, out);
  check_births("64 of 70 born", in, out, started, 1, 6);
  lower = (index_low < index_high) ? index_low : index_high;
  upper = (index_low < index_high) ? index_high : index_low;
  if (!contains(started, lower) || contains(started, upper))
    fail($sformatf("64 of 70 born: the tie of entries %0d and %0d for the last slot", lower, upper
         ));

  // Four targets gone and seven new candidates: four slots freed and
  // refilled in the same job, three refused
  now += 1_000_000;
  in = new_list(seq++, now);
  foreach (out.entries[i]) begin
    int row = $rtoi(e_r(out.entries[i]) + 0.5);
    if (!(e_slot(out.entries[i]) inside {dropped[0], dropped[1], dropped[2], dropped[3]}))
      add_entry(in, row, 0, 5000.0);
  end
  for (int i = 0; i < 7; i++)
    add_entry(in, 214 + 6 * i, 0, (i == 2 || i == 5) ? 777.0 : 700.0 + 20.0 * i);
  seal(in);
  started.delete();
  strongest(in, 60, 7, 4, started);
  run_job("four slots refilled", slot_addr(1), in, model, out);
  check_births("four slots refilled", in, out, started, 65, 3);
  foreach (dropped[k]) begin
    int seen = 0;
    foreach (out.entries[i]) begin
      bit [31:0] w[12] = out.entries[i];
      bit deletion = e_status(w) == int'(STATUS_DELETED) && e_cause(w) == int'(CAUSE_UNCONFIRMED);
      if (e_slot(w) != dropped[k]) continue;
      if (seen == 0 && !deletion)
        fail($sformatf("four slots refilled: slot %0d's first entry is not the deletion", dropped[k]
             ));
      if (seen == 1 && !e_born(w))
        fail($sformatf("four slots refilled: slot %0d's second entry is not a birth", dropped[k]));
      seen++;
    end
    if (seen != 2)
      fail($sformatf("four slots refilled: slot %0d has %0d entries", dropped[k], seen));
  end

  // Every slot live: every candidate refused
  now += 1_000_000;
  in = new_list(seq++, now);
  foreach (out.entries[i])
    if (e_status(out.entries[i]) != int'(STATUS_DELETED))
      add_entry(in, $rtoi(e_r(out.entries[i]) + 0.5), 0, 5000.0);
  add_entry(in, 252, 100, 9.0e9);
  add_entry(in, 255, 300, 8.0e9);
  seal(in);
  started.delete();
  run_job("no free slot", slot_addr(2), in, model, out);
  check_births("no free slot", in, out, started, 69, 2);
  if (out.final_hdr[TW_LIVE] != {9'd0, 7'd64, 9'd0, 7'd64})
    fail($sformatf(
         "no free slot: live word %h, expected 64 live and 64 confirmed", out.final_hdr[TW_LIVE]));
  reg_read(REG_STATUS, status);
  if (status[14:8] != 7'd64) fail($sformatf("no free slot: STATUS.LIVE %0d", status[14:8]));
endtask

// 1,024 entries against 64 confirmed tracks, with three rounds of
// association: pairs of tracks one bin apart claim the same measurement
task automatic test_list1024();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_out out;
  counters_t prior;
  longint pushed;
  longint ended;
  job_addr_t a = slot_addr(5);

  for (int j = 0; j < 3; j++) begin
    now += 1_000_000;
    in = new_list(seq++, now);
    for (int k = 0; k < 32; k++) begin
      add_entry(in, 4 * k, 0, 5000.0);
      add_entry(in, 4 * k + 1, 0, 5000.0);
    end
    seal(in);
    run_job($sformatf("pairs job %0d", j), slot_addr(j), in, model, out);
  end

  now += 1_000_000;
  in = new_list(seq++, now);
  for (int k = 0; k < 32; k++) begin
    add_entry(in, 4 * k, 0, 5000.0);
    add_entry(in, 4 * k + 2, 0, 5000.0);
  end
  while (in.entries.size() < ENTRY_MAX)
    add_entry(in, 140 + $urandom_range(115, 0), 40 + $urandom_range(430, 0),
              50.0 + in.entries.size());
  seal(in);

  read_counters(prior);
  load_list(a.list, in);
  clear_bursts();
  write_job_registers(a);
  push();
  pushed = cycle;
  wait_irq("list1024", ended, 2 * JOB_CLOCKS_TARGET);
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  check_job("list1024", a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);
  $display("MEASURE trk_job_clocks %0d", ended - pushed);
  $display("MEASURE trk_read_peak %0d", read_peak);
  if (ended == 0 || ended - pushed > JOB_CLOCKS_TARGET)
    fail($sformatf(
         "1024 entries against 64 tracks took %0d clocks, target %0d",
         ended - pushed,
         JOB_CLOCKS_TARGET
         ));
  if (out.final_hdr[TW_ASSIGNED] != 64 || out.final_hdr[TW_REFUSED] != 960)
    fail($sformatf(
         "list1024: %0d assigned and %0d refused, expected 64 and 960",
         out.final_hdr[TW_ASSIGNED],
         out.final_hdr[TW_REFUSED]
         ));
  for (int k = 0; k < 32; k++) begin
    if (!e_assigned(out.entries[2*k+1]) || e_meas(out.entries[2*k+1]) != 2 * k + 1)
      fail($sformatf("list1024: track %0d did not take its second-round measurement", 2 * k + 1));
  end
endtask

// Error responses
// Bursts of the log at addresses [lo, hi), only those answered when answered is set
function automatic int bursts_in(bit write, longint unsigned lo, longint unsigned hi,
                                 bit answered = 1'b0);  /*verilator no_inline_task*/
  int count = 0;
  for (int i = 0; i < u_mem.num_bursts(); i++) begin
    longint unsigned addr = u_mem.burst_addr(i);
    bit kind = u_mem.burst_write(i) == write;
    bit done = u_mem.burst_done(i);
    if (kind && addr >= lo && addr < hi && (done || !answered)) count++;
  end
  return count;
endfunction

function automatic int writes_done_at(longint unsigned addr);  /*verilator no_inline_task*/
  return bursts_in(1'b1, addr, addr + 1, 1'b1);
endfunction

function automatic int writes_at(longint unsigned addr);  /*verilator no_inline_task*/
  return bursts_in(1'b1, addr, addr + 1);
endfunction

function automatic int reads_done_at(longint unsigned addr);  /*verilator no_inline_task*/
  return bursts_in(1'b0, addr, addr + 1, 1'b1);
endfunction

function automatic int reads_at(longint unsigned addr);  /*verilator no_inline_task*/
  return bursts_in(1'b0, addr, addr + 1);
endfunction

function automatic int reads_from(longint unsigned lo,
                                  longint unsigned hi);  /*verilator no_inline_task*/
  return bursts_in(1'b0, lo, hi);
endfunction

function automatic int writes_from(longint unsigned lo,
                                   longint unsigned hi);  /*verilator no_inline_task*/
  return bursts_in(1'b1, lo, hi);
endfunction

task automatic test_errors();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  string names[$] = '{
      "first header read",
      "entry read",
      "second header read",
      "opening header write",
      "entry write",
      "final header write"
  };
  counters_t start;
  counters_t after;
  int error_total = 0;

  u_mem.set_latency(4, 30);
  build_tracks(model, 8);
  read_counters(start);
  foreach (names[k]) begin
    job_addr_t a = slot_addr(k % 3);
    lh_trk_job_in in = target_list(8, 12);
    lh_trk_job_in clean;
    lh_trk_job_out out;
    counters_t prior;
    disturb_t d = clean_run();
    longint pushed;
    longint ended;

    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    case (names[k])
      "first header read": begin
        u_mem.add_error_range(a.list + 16, a.list + 48, 2'b10, 1'b0, 1'b1);
        in.hdr_read_error = 1'b1;
      end
      "entry read": begin
        u_mem.add_error_range(a.list + HDR_BYTES + 32, a.list + HDR_BYTES + 48, 2'b11, 1'b0, 1'b1);
        in.entry_read_error = 1'b1;
      end
      "second header read": in.hdr2_read_error = 1'b1;
      "opening header write": begin
        u_mem.add_error_range(a.track, a.track + HDR_BYTES, 2'b10, 1'b1, 1'b0);
        d.open_write_error = 1'b1;
      end
      "entry write": begin
        u_mem.add_error_range(a.track + HDR_BYTES + 64, a.track + HDR_BYTES + 80, 2'b10, 1'b1,
                              1'b0);
        d.entry_write_error = 1'b1;
      end
      "final header write": d.final_write_error = 1'b1;
      default: ;
    endcase
    write_job_registers(a);
    push();
    pushed = cycle;
    if (names[k] == "second header read") begin
      `POLL(reads_done_at(a.list) >= 1)
      u_mem.add_error_range(a.list, a.list + HDR_BYTES, 2'b10, 1'b0, 1'b1);
      if (reads_at(a.list) > 1) fail("second header read: issued before the error range was set");
    end
    if (names[k] == "opening header write") begin
      `POLL(writes_done_at(a.track) >= 1)
      u_mem.clear_error_ranges();
    end
    if (names[k] == "final header write") begin
      `POLL(writes_done_at(a.track) >= 1)
      u_mem.add_error_range(a.track, a.track + HDR_BYTES, 2'b10, 1'b1, 1'b0);
    end
    wait_irq(names[k], ended);
    u_mem.clear_error_ranges();
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(names[k], a, in, out, model, prior, d, (ended > 0) ? ended - pushed : -1);
    if (k < 3) expect_flags(names[k], out, F_AXI_ERROR | F_HEADERS_ONLY, F_UPDATED);
    else expect_flags(names[k], out, F_UPDATED, F_AXI_ERROR | F_HEADERS_ONLY);
    error_total++;

    clean = target_list(8, 2);
    run_job({names[k], ", next job"}, slot_addr(3), clean, model, out);
    expect_flags({names[k], ", next job"}, out, F_UPDATED, F_ERROR_MASK);
  end
  read_counters(after);
  if (after.axi_errors - start.axi_errors != 32'(error_total))
    fail($sformatf(
         "AXI_ERRORS grew by %0d over %0d failed bursts",
         after.axi_errors - start.axi_errors,
         error_total
         ));
endtask

// An error response on one beat of a header read, for every beat of the
// first and of the second header read, and on the first and the last entry
// beat. SLVERR and DECERR alternate.
task automatic test_error_beats();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  counters_t start;
  counters_t after;

  u_mem.set_latency(4, 30);
  build_tracks(model, 8);
  read_counters(start);
  for (int k = 0; k < 10; k++) begin
    job_addr_t a = slot_addr(k % 3);
    lh_trk_job_in in = target_list(8, 12);
    lh_trk_job_out out;
    counters_t prior;
    logic [1:0] resp = (k % 2 == 0) ? 2'b10 : 2'b11;
    longint unsigned lo;
    longint pushed;
    longint ended;
    string label;

    if (k < 4) begin
      label = $sformatf("first header read, beat %0d", k);
      lo = a.list + 16 * k;
      in.hdr_read_error = 1'b1;
    end else if (k < 8) begin
      label = $sformatf("second header read, beat %0d", k - 4);
      lo = a.list + 16 * (k - 4);
      in.hdr2_read_error = 1'b1;
    end else begin
      label = (k == 8) ? "first entry beat" : "last entry beat";
      lo = a.list + HDR_BYTES + ((k == 8) ? 0 : LIST_ENTRY_BYTES * (in.entries.size() - 1));
      in.entry_read_error = 1'b1;
    end

    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    if (!in.hdr2_read_error) u_mem.add_error_range(lo, lo + 16, resp, 1'b0, 1'b1);
    write_job_registers(a);
    push();
    pushed = cycle;
    if (in.hdr2_read_error) begin
      `POLL(reads_done_at(a.list) >= 1)
      u_mem.add_error_range(lo, lo + 16, resp, 1'b0, 1'b1);
      if (reads_at(a.list) > 1) fail({label, ": issued before the error range was set"});
    end
    wait_irq(label, ended);
    u_mem.clear_error_ranges();
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(label, a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);
    expect_flags(label, out, F_AXI_ERROR | F_HEADERS_ONLY, F_UPDATED | F_INPUT_BAD);

    run_job({label, ", next job"}, slot_addr(3), target_list(8, 2), model, out);
    expect_flags({label, ", next job"}, out, F_UPDATED, F_ERROR_MASK);
  end
  read_counters(after);
  if (after.axi_errors - start.axi_errors != 32'd10)
    fail($sformatf("AXI_ERRORS grew by %0d over 10 failed bursts", after.axi_errors - start.axi_errors));
endtask

// Every list check and malformed entries, each bad list followed by a
// clean one that must see the table as it was
task automatic test_input_flags();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  string names[$] = '{
      "bad magic",
      "VALID clear",
      "ABORTED",
      "AXI_ERROR",
      "HEADERS_ONLY",
      "OVERFLOW",
      "count 1025",
      "count all ones",
      "M 384",
      "M 0",
      "M 1024",
      "RANGE_START 769",
      "RANGE_START 768",
      "count 0",
      "row 256",
      "row all ones",
      "Doppler bin M",
      "Doppler bin M at 128",
      "Doppler bin all ones",
      "every entry malformed"
  };
  logic [31:0] status;

  build_tracks(model, 6);
  foreach (names[k]) begin
    lh_trk_job_in in = target_list(6, 3, (names[k] == "Doppler bin M at 128") ? 128 : 512);
    lh_trk_job_out out;
    logic [31:0] must_set = 0;
    logic [31:0] must_clear = 0;
    case (names[k])
      "bad magic": in.hdr[LW_MAGIC] = 32'h5444_484D;
      "VALID clear": in.hdr[LW_FLAGS] = 32'h0;
      "ABORTED": in.hdr[LW_FLAGS] = 32'h3;
      "AXI_ERROR": in.hdr[LW_FLAGS] = 32'h5;
      "HEADERS_ONLY": in.hdr[LW_FLAGS] = 32'h9;
      "OVERFLOW": in.hdr[LW_FLAGS] = 32'h11;
      "count 1025": in.hdr[LW_COUNT] = 32'd1025;
      "count all ones": in.hdr[LW_COUNT] = 32'hFFFF_FFFF;
      "M 384": in.hdr[LW_M] = 32'd384;
      "M 0": in.hdr[LW_M] = 32'd0;
      "M 1024": in.hdr[LW_M] = 32'd1024;
      "RANGE_START 769": in.hdr[LW_RANGE_START] = 32'd769;
      "RANGE_START 768": in.hdr[LW_RANGE_START] = 32'd768;
      "count 0": in.hdr[LW_COUNT] = 32'd0;
      "row 256": in.entries[1][0][15:0] = 16'd256;
      "row all ones": in.entries[4][0][15:0] = 16'hFFFF;
      "Doppler bin M": in.entries[2][0][31:16] = 16'd512;
      "Doppler bin M at 128": begin
        in.entries[0][0][31:16] = 16'd128;
        in.entries[3][0][31:16] = 16'd127;
      end
      "Doppler bin all ones": in.entries[5][0][31:16] = 16'hFFFF;
      "every entry malformed": foreach (in.entries[i]) in.entries[i][0][15:0] = 16'h0100 + 16'(i);
      default: ;
    endcase
    in.hdr2 = in.hdr;
    if (k < 5 || names[k] inside {"count 1025", "count all ones", "M 384", "M 0", "M 1024", "RANGE_START 769"}) begin
      must_set   = F_VALID | F_INPUT_BAD | F_HEADERS_ONLY;
      must_clear = F_UPDATED | F_FORMAT | F_ORDER;
    end else if (names[k] == "OVERFLOW") begin
      must_set   = F_OVERFLOW | F_UPDATED;
      must_clear = F_INPUT_BAD;
    end else if (names[k] inside {"RANGE_START 768", "count 0"}) begin
      must_set   = F_UPDATED;
      must_clear = F_INPUT_BAD | F_FORMAT;
    end else begin
      must_set   = F_UPDATED | F_FORMAT;
      must_clear = F_INPUT_BAD;
    end
    run_job(names[k], slot_addr(k % 4), in, model, out);
    expect_flags(names[k], out, must_set, must_clear);
    if ((must_set & F_FORMAT) != 0) begin
      int skipped = (names[k] == "every entry malformed") ? in.entries.size() : 1;
      if (out.final_hdr[TW_SKIPPED] != 32'(skipped))
        fail($sformatf(
             "%s: the model skipped %0d, expected %0d", names[k], out.final_hdr[TW_SKIPPED], skipped
             ));
    end
    run_job({names[k], ", next job"}, slot_addr(4), target_list(6), model, out);
  end
  reg_read(REG_STATUS, status);
  if (status[14:8] == 0) fail("input flags: no track left at the end");
endtask

// The list rewritten while the job reads it, timed from the AR channel:
// the header is changed once the first entry read is out
task automatic test_stale();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  string names[$] = '{
      "VALID cleared",
      "time stamp changed",
      "time stamp high word changed",
      "sequence number changed"
  };

  u_mem.set_latency(10, 40);
  build_tracks(model, 6);
  foreach (names[k]) begin
    job_addr_t a = slot_addr(k % 2);
    lh_trk_job_in in = target_list(6, 40);
    lh_trk_job_out out;
    counters_t prior;
    longint pushed;
    longint ended;

    in.hdr2 = in.hdr;
    case (names[k])
      "VALID cleared": in.hdr2[LW_FLAGS] = 32'h0;
      "time stamp changed": in.hdr2[LW_TIME_LO] = in.hdr[LW_TIME_LO] + 32'd1_000_000;
      "time stamp high word changed": in.hdr2[LW_TIME_HI] = in.hdr[LW_TIME_HI] + 32'd1;
      "sequence number changed": in.hdr2[LW_SEQ] = in.hdr[LW_SEQ] + 32'd1;
      default: ;
    endcase
    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    write_job_registers(a);
    push();
    pushed = cycle;
    `POLL(reads_at(a.list + HDR_BYTES) >= 1)
    poke_header(a.list, in.hdr2);
    if (reads_at(a.list) != 1)
      fail($sformatf("%s: second header read before the rewrite", names[k]));
    wait_irq(names[k], ended);
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(names[k], a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);
    if (k < 3) expect_flags(names[k], out, F_STALE | F_HEADERS_ONLY, F_UPDATED);
    else expect_flags(names[k], out, F_UPDATED, F_STALE);
    run_job({names[k], ", next job"}, slot_addr(2), target_list(6), model, out);
  end
endtask

// OVERFLOW beside a failed list check, a failed first header read and
// STALE, and STALE on a list with no entry and on lists with malformed
// entries. A list with no entry is rewritten once its second header read is
// out, which the memory answers from its contents at the R beat.
task automatic test_flag_mix();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  string names[$] = '{
      "OVERFLOW, bad magic",
      "OVERFLOW, VALID clear",
      "OVERFLOW, M 384",
      "OVERFLOW, time stamp equal",
      "OVERFLOW, first header read error",
      "OVERFLOW, STALE",
      "STALE, no entry",
      "STALE, no entry, time stamp changed",
      "STALE, two entries malformed",
      "STALE, OVERFLOW, every entry malformed"
  };

  u_mem.set_latency(10, 40);
  build_tracks(model, 6);
  foreach (names[k]) begin
    job_addr_t a = slot_addr(k % 3);
    lh_trk_job_in in = target_list(6, 40);
    lh_trk_job_out out;
    counters_t prior;
    longint pushed;
    longint ended;
    logic [31:0] must_set;
    logic [31:0] must_clear;
    int skipped = 0;
    bit empty = 1'b0;
    bit stale = 1'b0;

    case (names[k])
      "OVERFLOW, bad magic": in.hdr[LW_MAGIC] = 32'h5444_484D;
      "OVERFLOW, VALID clear": in.hdr[LW_FLAGS] = 32'h0;
      "OVERFLOW, M 384": in.hdr[LW_M] = 32'd384;
      "OVERFLOW, time stamp equal": set_time(in.hdr, model.last_ts);
      "OVERFLOW, first header read error": in.hdr_read_error = 1'b1;
      "STALE, no entry", "STALE, no entry, time stamp changed": begin
        in.entries.delete();
        seal(in);
        empty = 1'b1;
      end
      "STALE, two entries malformed": begin
        in.entries[1][0][15:0] = 16'd256;
        in.entries[4][0][31:16] = 16'd512;
        skipped = 2;
      end
      "STALE, OVERFLOW, every entry malformed": begin
        foreach (in.entries[i]) in.entries[i][0][15:0] = 16'h0100 + 16'(i);
        skipped = in.entries.size();
      end
      default: ;
    endcase
    if (names[k].substr(0, 7) == "OVERFLOW" || names[k] == "STALE, OVERFLOW, every entry malformed")
      in.hdr[LW_FLAGS] |= 32'h1 << LIST_FLAG_OVERFLOW;
    in.hdr2 = in.hdr;
    stale = names[k] inside {"OVERFLOW, STALE", "STALE, no entry", "STALE, no entry, time stamp changed",
                             "STALE, two entries malformed", "STALE, OVERFLOW, every entry malformed"};
    if (names[k] == "STALE, no entry, time stamp changed")
      in.hdr2[LW_TIME_LO] = in.hdr[LW_TIME_LO] + 32'd1;
    else if (stale) in.hdr2[LW_FLAGS] = 32'h0;

    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    if (in.hdr_read_error) u_mem.add_error_range(a.list, a.list + 16, 2'b10, 1'b0, 1'b1);
    write_job_registers(a);
    push();
    pushed = cycle;
    if (stale && !empty) begin
      `POLL(reads_at(a.list + HDR_BYTES) >= 1)
      poke_header(a.list, in.hdr2);
      if (reads_at(a.list) != 1) fail({names[k], ": second header read before the rewrite"});
    end else if (stale) begin
      `POLL(reads_at(a.list) >= 2)
      poke_header(a.list, in.hdr2);
      if (reads_done_at(a.list) != 1) fail({names[k], ": second header answered before the rewrite"});
    end
    wait_irq(names[k], ended);
    u_mem.clear_error_ranges();
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(names[k], a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);

    // Flags and words the specification gives
    must_set = F_VALID | F_HEADERS_ONLY;
    must_clear = F_UPDATED;
    if (in.hdr_read_error) begin
      must_set |= F_AXI_ERROR;
      must_clear |= F_OVERFLOW | F_INPUT_BAD;
    end else begin
      if (in.hdr[LW_FLAGS][LIST_FLAG_OVERFLOW]) must_set |= F_OVERFLOW;
      else must_clear |= F_OVERFLOW;
    end
    if (stale) must_set |= F_STALE;
    else must_clear |= F_STALE | F_FORMAT;
    if (!stale && !in.hdr_read_error) must_set |= F_INPUT_BAD;
    if (names[k] == "OVERFLOW, time stamp equal") must_set |= F_ORDER;
    if (skipped > 0) must_set |= F_FORMAT;
    else must_clear |= F_FORMAT;
    expect_flags(names[k], out, must_set, must_clear);
    if (out.final_hdr[TW_READ] != (stale ? 32'(in.entries.size()) : 32'h0) ||
        out.final_hdr[TW_SKIPPED] != 32'(skipped) || out.final_hdr[TW_ENTRIES] != 0 ||
        out.final_hdr[TW_BIRTHS] != 0 || out.final_hdr[TW_LIVE] != 0)
      fail($sformatf("%s: the model's words 2, 4, 6, 9 and 14 are %0d %0d %0d %0d %h", names[k],
                     out.final_hdr[TW_ENTRIES], out.final_hdr[TW_READ], out.final_hdr[TW_BIRTHS],
                     out.final_hdr[TW_SKIPPED], out.final_hdr[TW_LIVE]));

    run_job({names[k], ", next job"}, slot_addr(3), target_list(6), model, out);
    expect_flags({names[k], ", next job"}, out, F_UPDATED, F_ERROR_MASK | F_ORDER);
  end
  u_mem.set_latency(2, 20);
endtask

// Time stamps behind and equal to the last committed one leave the table as
// it was, and the next good list predicts over the whole interval
task automatic test_order();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_out out;
  longint unsigned committed;

  build_tracks(model, 6);
  committed = now;

  in = target_list(6, 2);
  set_time(in.hdr, committed - 1);
  in.hdr2 = in.hdr;
  run_job("time stamp behind", slot_addr(0), in, model, out);
  expect_flags("time stamp behind", out, F_ORDER | F_INPUT_BAD | F_HEADERS_ONLY, F_UPDATED);

  in = target_list(6, 2);
  set_time(in.hdr, committed);
  in.hdr2 = in.hdr;
  run_job("time stamp equal", slot_addr(1), in, model, out);
  expect_flags("time stamp equal", out, F_ORDER | F_INPUT_BAD | F_HEADERS_ONLY, F_UPDATED);

  in = target_list(6, 2);
  set_time(in.hdr, 64'h0);
  in.hdr2 = in.hdr;
  run_job("time stamp zero", slot_addr(2), in, model, out);
  expect_flags("time stamp zero", out, F_ORDER | F_INPUT_BAD, F_UPDATED);

  // A wrong interval shows in P-, which the model compares bit for bit
  now = committed + 3_000_000;
  in  = new_list(seq++, now);
  for (int i = 0; i < 6; i++) add_entry(in, 4 + 3 * i, 0, 1.0e6);
  seal(in);
  run_job("next good list", slot_addr(3), in, model, out);
  expect_flags("next good list", out, F_UPDATED, F_ORDER | F_INPUT_BAD);
  if (out.final_hdr[TW_ASSIGNED] != 6) fail("next good list: the tracks lost their measurements");

  in = target_list(6, 1, 512, 1);
  run_job("interval of one tick", slot_addr(4), in, model, out);
  expect_flags("interval of one tick", out, F_UPDATED, F_ORDER);
endtask

// Later time stamps of jobs that end before the commit leave the last time
// stamp alone. Then the order and the interval as 64-bit values across the
// word boundary, intervals of 2^28 and 2^32 ticks against the largest
// GAP_LIMIT, and a GAP_LIMIT of 0.
task automatic test_order_gap();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t cfg = cfg_regs;
  lh_trk_job_in in;
  lh_trk_job_out out;
  longint unsigned committed;
  longint unsigned high;
  int live;
  string names[$] = '{"M 384", "STALE", "entry read error", "ABORT"};

  u_mem.set_latency(10, 40);
  build_tracks(model, 6);
  committed = now;
  now = committed + 4_000_000;

  // Failed jobs at committed + 5 M to 8 M ticks
  foreach (names[k]) begin
    job_addr_t a = slot_addr(k % 3);
    counters_t prior;
    longint pushed;
    longint ended;
    string label = {"later stamp, ", names[k]};

    in = target_list(6, 40);
    case (names[k])
      "M 384": in.hdr[LW_M] = 32'd384;
      "STALE": in.hdr2[LW_FLAGS] = 32'h0;
      "entry read error": in.entry_read_error = 1'b1;
      "ABORT": in.abort_before_commit = 1'b1;
      default: ;
    endcase
    if (names[k] != "STALE") in.hdr2 = in.hdr;
    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    if (in.entry_read_error)
      u_mem.add_error_range(a.list + HDR_BYTES + 48, a.list + HDR_BYTES + 64, 2'b10, 1'b0, 1'b1);
    write_job_registers(a);
    push();
    pushed = cycle;
    if (names[k] inside {"STALE", "ABORT"}) begin
      `POLL(reads_at(a.list + HDR_BYTES) >= 1)
      if (names[k] == "STALE") poke_header(a.list, in.hdr2);
      else reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
      if (reads_at(a.list) != 1) fail({label, ": second header read before the change"});
    end
    wait_irq(label, ended);
    u_mem.clear_error_ranges();
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(label, a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);
    expect_flags(label, out, F_HEADERS_ONLY, F_UPDATED | F_ORDER);
  end

  now = committed;
  in  = target_list(6, 2);
  run_job("stamp between", slot_addr(3), in, model, out);
  expect_flags("stamp between", out, F_UPDATED, F_ORDER | F_INPUT_BAD | F_GAP);
  if (out.final_hdr[TW_ASSIGNED] != 6) fail("stamp between: the tracks lost their measurements");

  // High word smaller, low word larger
  high = now >> 32;
  in = target_list(6, 2, 512, 0);
  set_time(in.hdr, ((high - 1) << 32) | 64'hFFFF_FFFF);
  in.hdr2 = in.hdr;
  run_job("high word behind", slot_addr(0), in, model, out);
  expect_flags("high word behind", out, F_ORDER | F_INPUT_BAD | F_HEADERS_ONLY, F_UPDATED);

  // A short interval across the carry into the high word
  now = ((high << 32) | 64'hFFFF_FF00) - 3_000_000;
  build_tracks(model, 6, 3);
  in = target_list(6, 2, 512, 512);
  if (now >> 32 != high + 1) fail("carry: the stamp did not cross into the high word");
  run_job("interval across the carry", slot_addr(1), in, model, out);
  expect_flags("interval across the carry", out, F_UPDATED, F_ORDER | F_GAP);
  if (out.final_hdr[TW_ASSIGNED] != 6) fail("interval across the carry: tracks lost");

  // Intervals beyond 28 bits against the largest GAP_LIMIT
  cfg.gap_limit = 28'hFFF_FFFF;
  write_cfg(cfg);
  live = model.live_count();
  in = target_list(6, 0, 512, 64'h1_0000_0064);
  run_job("interval of 2^32 + 100", slot_addr(2), in, model, out);
  expect_flags("interval of 2^32 + 100", out, F_UPDATED | F_GAP, F_ORDER);
  if (out.final_hdr[TW_DELETIONS] != 32'(live))
    fail($sformatf("interval of 2^32 + 100: not %0d gap deletions", live));
  build_tracks(model, 6, 2);
  in = target_list(6, 0, 512, 64'hFFF_FFFF);
  run_job("interval at the largest GAP_LIMIT", slot_addr(3), in, model, out);
  expect_flags("interval at the largest GAP_LIMIT", out, F_UPDATED, F_GAP | F_ORDER);
  if (out.final_hdr[TW_ASSIGNED] != 6 || out.final_hdr[TW_DELETIONS] != 0)
    fail("interval at the largest GAP_LIMIT: tracks lost");
  in = target_list(6, 0, 512, 64'h1000_0000);
  run_job("interval of 2^28", slot_addr(4), in, model, out);
  expect_flags("interval of 2^28", out, F_UPDATED | F_GAP, F_ORDER);
  if (out.final_hdr[TW_DELETIONS] != 6) fail("interval of 2^28: not six gap deletions");

  // Every interval is a gap
  build_tracks(model, 6, 2);
  cfg.gap_limit = 28'h0;
  write_cfg(cfg);
  in = target_list(6, 0, 512, 1);
  run_job("GAP_LIMIT 0", slot_addr(0), in, model, out);
  expect_flags("GAP_LIMIT 0", out, F_UPDATED | F_GAP, F_ORDER);
  if (out.final_hdr[TW_DELETIONS] != 6) fail("GAP_LIMIT 0: not six gap deletions");
  write_cfg(lh_trk_model::cfg_reset());
  run_job("after GAP_LIMIT 0", slot_addr(1), target_list(6), model, out);
  expect_flags("after GAP_LIMIT 0", out, F_UPDATED, F_GAP | F_ORDER);
  u_mem.set_latency(2, 20);
endtask

// ABORT in one phase, with two jobs queued behind, then a clean job
typedef enum {
  AB_HEADER,
  AB_ENTRIES,
  AB_SECOND_HEADER,
  AB_PREDICT,
  AB_ASSOCIATION,
  AB_COMMIT,
  AB_FINAL_HEADER
} abort_phase_e;

task automatic abort_case(abort_phase_e phase, lh_trk_model model);  /*verilator no_inline_task*/
  job_addr_t a = slot_addr(0);
  job_addr_t queued[2] = '{slot_addr(1), slot_addr(2)};
  lh_trk_job_in in = target_list(64, (phase inside {AB_PREDICT, AB_ASSOCIATION}) ? 600 : 40);
  lh_trk_job_in other = target_list(64, 1);
  lh_trk_job_out out;
  counters_t prior;
  disturb_t d = clean_run();
  string label = $sformatf("abort in %s", phase.name());
  burst_t bursts[$];
  written_t written;
  int entry_writes;

  read_counters(prior);
  load_list(a.list, in);
  foreach (queued[q]) load_list(queued[q].list, other);
  clear_bursts();
  case (phase)
    AB_HEADER: u_mem.set_latency(200, 200);
    AB_SECOND_HEADER: u_mem.set_latency(60, 60);
    AB_COMMIT: begin
      u_mem.set_ready(10, 30, 75);
      u_mem.set_latency(20, 40);
    end
    default: ;
  endcase
  write_job_registers(a);
  push();
  foreach (queued[q]) begin
    write_job_registers(queued[q]);
    push();
  end
  case (phase)
    AB_HEADER: `POLL(reads_at(a.list) >= 1)
    AB_ENTRIES: `POLL(reads_at(a.list + HDR_BYTES) >= 1)
    AB_SECOND_HEADER: `POLL(reads_at(a.list) >= 2)
    AB_PREDICT: begin
      `POLL(reads_done_at(a.list) >= 2)
      repeat (4) @(posedge clk);
    end
    AB_ASSOCIATION: begin
      `POLL(reads_done_at(a.list) >= 2)
      repeat (3000) @(posedge clk);
    end
    AB_COMMIT: `POLL(writes_from(a.track + HDR_BYTES, a.track + TRACK_LIST_BYTES) >= 1)
    default: `POLL(writes_at(a.track) >= 2)
  endcase
  entry_writes = writes_from(a.track + HDR_BYTES, a.track + TRACK_LIST_BYTES);
  if (phase inside {AB_PREDICT, AB_ASSOCIATION} && entry_writes != 0)
    fail($sformatf("%s: entries written before the abort", label));
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  wait_idle(label);
  u_mem.set_latency(2, 20);
  u_mem.set_ready(75, 75, 75);

  in.abort_before_open = (phase == AB_HEADER);
  in.abort_before_commit = (phase inside {AB_HEADER, AB_ENTRIES, AB_SECOND_HEADER, AB_PREDICT, AB_ASSOCIATION});
  d.abort_in_commit = (phase == AB_COMMIT);
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  check_job(label, a, in, out, model, prior, d);

  // The queued jobs never started
  collect(bursts);
  foreach (queued[q]) begin
    int queued_reads = reads_from(queued[q].list, queued[q].list + LIST_BYTES);
    gather(queued[q].track, bursts, written);
    if (written.header_writes != 0 || written.beats_written != 0 || queued_reads != 0)
      fail($sformatf("%s: queued job %0d ran", label, q));
  end
  if (phase == AB_COMMIT) begin
    gather(a.track, bursts, written);
    $display("%s: %0d of %0d entries written", label, written.beats_written / TRACK_ENTRY_BEATS,
             out.entries.size());
    if (written.beats_written / TRACK_ENTRY_BEATS >= out.entries.size())
      fail($sformatf("%s: the abort came after the last entry write was issued", label));
  end
  run_job({label, ", next job"}, slot_addr(3), target_list(64), model, out);
  expect_flags({label, ", next job"}, out, F_UPDATED, F_ERROR_MASK);
endtask

// ABORT a few cycles after a PUSH with the job's header slow to return:
// the job is either dropped from the queue or started and aborted with only
// its final header written
task automatic abort_start_sweep(lh_trk_model model);  /*verilator no_inline_task*/
  int dropped = 0;
  int started = 0;
  u_mem.set_latency(100, 100);
  for (int gap = 0; gap < 6; gap++) begin
    job_addr_t a = slot_addr(gap % 3);
    lh_trk_job_in in = target_list(64, 2);
    lh_trk_job_out out;
    counters_t prior;
    counters_t after;
    apb_op_t ops[$];
    string label = $sformatf("abort %0d cycles after the push", 2 * gap + 2);

    read_counters(prior);
    load_list(a.list, in);
    clear_bursts();
    write_job_registers(a);
    ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_PUSH));
    for (int i = 0; i < gap; i++) ops.push_back(apb_op(1'b0, REG_ID));
    ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
    direct_transfers(ops);
    foreach (ops[i]) begin
      if (ops[i].slverr || ops[i].waits != 0)
        fail($sformatf("%s: transfer %0d refused or held", label, i));
    end
    wait_idle(label);
    read_counters(after);
    if (u_mem.num_bursts() == 0) begin
      dropped++;
      if (after.jobs != prior.jobs) fail($sformatf("%s: a dropped job counted", label));
      check_reg(REG_IRQ_STATUS, 32'h0, {label, ": IRQ_STATUS"});
      if (started > 0) fail($sformatf("%s: dropped after a shorter delay started the job", label));
      $display("%s: dropped from the queue", label);
    end else begin
      disturb_t d = clean_run();
      started++;
      in.abort_before_open = 1'b1;
      in.abort_before_commit = 1'b1;
      model.cfg = cfg_regs;
      out = new();
      model.run_job(in, out);
      check_job(label, a, in, out, model, prior, d);
    end
  end
  u_mem.set_latency(2, 20);
  $display("abort after push: %0d dropped, %0d started", dropped, started);
  if (started == 0) fail("abort after push: no job started before its abort");
endtask

task automatic test_abort();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_out out;
  counters_t prior;
  counters_t after;
  build_tracks(model, 64);

  // Nothing to abort
  read_counters(prior);
  clear_bursts();
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  repeat (40) @(posedge clk);
  check_reg(REG_STATUS, 32'h1 | (32'd64 << STATUS_LIVE_LSB), "abort while idle: STATUS");
  check_reg(REG_IRQ_STATUS, 32'h0, "abort while idle: IRQ_STATUS");
  read_counters(after);
  if (after.jobs != prior.jobs || u_mem.num_bursts() != 0) fail("abort while idle: a job ran");

  for (int p = AB_HEADER; p <= AB_FINAL_HEADER; p++) abort_case(abort_phase_e'(p), model);
  abort_start_sweep(model);
  run_job("after the sweep", slot_addr(3), target_list(64), model, out);
endtask

// CTRL writes with ABORT while a job runs in its entry phase. A partial
// write is refused whatever its strobes and aborts nothing, so the running
// job and the one queued behind it end as the model says. With every strobe
// set, ABORT wins over PUSH and TRACK_CLEAR of the same write without
// PSLVERR: the job stops before its commit, the queue empties, and neither
// the pushed job nor a clear follows.
task automatic test_ctrl_abort();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_in second;
  lh_trk_job_out out;
  lh_trk_job_out second_out;
  counters_t prior;
  counters_t after;
  burst_t bursts[$];
  written_t written;
  disturb_t d = clean_run();
  job_addr_t a = slot_addr(0);
  job_addr_t b = slot_addr(1);
  logic [3:0] strobes[5] = '{4'h0, 4'h1, 4'h7, 4'hB, 4'hE};
  logic [31:0] words[3] = '{
      (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_PUSH),
      (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_PUSH),
      (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_PUSH) | (32'h1 << CTRL_TRACK_CLEAR)
  };
  int queued_count[3] = '{0, 2, 1};
  logic [31:0] value;

  build_tracks(model, 6);

  // Partial writes
  in = target_list(6, 200);
  second = target_list(6, 3);
  read_counters(prior);
  load_list(a.list, in);
  load_list(b.list, second);
  clear_bursts();
  u_mem.set_latency(40, 80);
  write_job_registers(a);
  push();
  write_job_registers(b);
  push();
  `POLL(reads_at(a.list + HDR_BYTES) >= 1)
  foreach (strobes[i]) begin
    u_apb.strobe = strobes[i];
    reg_write(REG_CTRL, (32'h1 << CTRL_ABORT) | ((i % 2 == 1) ? (32'h1 << CTRL_PUSH) : 32'h0), 1'b1);
  end
  u_apb.strobe = 4'hF;
  reg_read(REG_STATUS, value);
  if (reads_at(a.list) != 1) fail("partial ABORT: the second header was read before the last write");
  if (!value[STATUS_BUSY] || value[5:4] != 2'd1)
    fail($sformatf("partial ABORT: STATUS %h after the writes, expected one job running and one queued",
                   value));
  wait_idle("partial ABORT");
  u_mem.set_latency(2, 20);
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  second_out = new();
  model.run_job(second, second_out);
  d.check_registers = 1'b0;
  d.shared_log = 1'b1;
  check_job("partial ABORT, running job", a, in, out, model, prior, d);
  check_job("partial ABORT, queued job", b, second, second_out, model, prior, d);
  expect_flags("partial ABORT", second_out, F_UPDATED, F_ERROR_MASK);
  check_reg(REG_IRQ_STATUS, IRQ_JOB_DONE, "partial ABORT: IRQ_STATUS");
  read_counters(after);
  if (after.jobs - prior.jobs != 2)
    fail($sformatf("partial ABORT: JOBS_DONE grew by %0d for 2", after.jobs - prior.jobs));
  reg_write(REG_IRQ_STATUS, IRQ_ALL);

  // ABORT with PUSH, and with PUSH and TRACK_CLEAR
  foreach (words[k]) begin
    string label = $sformatf("CTRL %h with %0d queued", words[k], queued_count[k]);
    job_addr_t pushed = slot_addr(4);
    lh_trk_job_in other = target_list(6, 3);
    in = target_list(6, 200);
    read_counters(prior);
    load_list(a.list, in);
    for (int q = 0; q <= queued_count[k]; q++) load_list(slot_addr(q + 1).list, other);
    load_list(pushed.list, other);
    clear_bursts();
    u_mem.set_latency(40, 80);
    write_job_registers(a);
    push();
    for (int q = 0; q < queued_count[k]; q++) begin
      write_job_registers(slot_addr(q + 1));
      push();
    end
    write_job_registers(pushed);
    `POLL(reads_at(a.list + HDR_BYTES) >= 1)
    reg_write(REG_CTRL, words[k]);
    if (reads_at(a.list) != 1) fail({label, ": the second header was read before the abort"});
    wait_idle(label);
    u_mem.set_latency(2, 20);

    // Only the running job, stopped before its commit, with no clear
    in.abort_before_commit = 1'b1;
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    check_job(label, a, in, out, model, prior, clean_run());
    expect_flags(label, out, F_ABORTED | F_HEADERS_ONLY, F_UPDATED);
    collect(bursts);
    for (int q = 0; q <= queued_count[k]; q++) begin
      job_addr_t other_addr = (q == queued_count[k]) ? pushed : slot_addr(q + 1);
      gather(other_addr.track, bursts, written);
      if (written.header_writes != 0 || reads_from(other_addr.list, other_addr.list + LIST_BYTES) != 0)
        fail($sformatf("%s: the %s job ran", label, (q == queued_count[k]) ? "pushed" : "queued"));
    end
    run_job({label, ", next job"}, slot_addr(3), target_list(6), model, out);
    expect_flags({label, ", next job"}, out, F_UPDATED, F_ERROR_MASK);
  end
endtask

// TRACK_CLEAR while idle, refused while a job runs or waits, and a PUSH
// made in the cycle after the clear was taken
task automatic test_clear();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_in second;
  lh_trk_job_out out;
  lh_trk_job_out second_out;
  counters_t prior;
  counters_t after;
  burst_t bursts[$];
  longint unsigned older;
  longint at;
  apb_op_t ops[$];
  job_addr_t a = slot_addr(0);
  job_addr_t b = slot_addr(1);
  disturb_t d = clean_run();

  build_tracks(model, 10);
  older = now - 5_000_000;

  // Idle, with STATUS read back to back with the clear
  read_counters(prior);
  clear_bursts();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b0, REG_STATUS));
  direct_transfers(ops);
  if (ops[0].slverr || ops[1].slverr) fail("clear while idle: refused");
  if (ops[1].irq === 1'b0 && (ops[1].rdata[7:0] != 8'h1 << STATUS_CLEARING))
    fail($sformatf("clear while idle: STATUS %h while the clear runs", ops[1].rdata));
  if (ops[1].irq === 1'b1 && ops[1].rdata[7:0] != 8'h1 << STATUS_IDLE)
    fail($sformatf("clear while idle: STATUS %h after the clear", ops[1].rdata));
  ops.delete();
  wait_irq("clear while idle", at, 1000);
  check_reg(REG_IRQ_STATUS, IRQ_CLEAR_DONE, "clear while idle: IRQ_STATUS");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  check_reg(REG_STATUS, 32'h1, "clear while idle: STATUS");
  check_reg(REG_ID_NEXT, 32'h1, "clear while idle: ID_NEXT");
  read_counters(after);
  if (after.jobs != prior.jobs || after.births != prior.births || after.deletions != prior.deletions ||
      after.refused != prior.refused)
    fail("clear while idle: a job counter moved");
  if (after.busy == prior.busy || after.busy - prior.busy > 200)
    fail($sformatf("clear while idle: BUSY_CYCLES grew by %0d", after.busy - prior.busy));
  if (u_mem.num_bursts() != 0) fail("clear while idle: bus traffic");
  model.track_clear();

  // Births only, and no ORDER against the time stamp from before the clear
  in = new_list(seq++, older);
  for (int i = 0; i < 7; i++) add_entry(in, 10 + 5 * i, 3 * i, 2000.0);
  seal(in);
  run_job("job after the clear", a, in, model, out);
  expect_flags("job after the clear", out, F_UPDATED, F_ORDER | F_INPUT_BAD);
  if (out.final_hdr[TW_BIRTHS] != 7 || out.final_hdr[TW_DELETIONS] != 0 || out.entries.size() != 7)
    fail("job after the clear: not births alone");
  foreach (out.entries[i])
    if (out.entries[i][1] != {ID_COUNT_W'(i + 1), SLOT_W'(i)})
      fail($sformatf("job after the clear: entry %0d ID %h", i, out.entries[i][1]));
  now = older;
  build_tracks(model, 10, 2);

  // Refused while a job runs, and while one runs and one waits
  in = target_list(10, 300);
  second = target_list(10, 5);
  read_counters(prior);
  load_list(a.list, in);
  load_list(b.list, second);
  clear_bursts();
  write_job_registers(a);
  push();
  `POLL(reads_at(a.list) >= 1)
  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR, 1'b1);
  write_job_registers(b);
  push();
  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR, 1'b1);
  reg_write(REG_CTRL, (32'h1 << CTRL_TRACK_CLEAR) | (32'h1 << CTRL_PUSH), 1'b1);
  wait_idle("clear refused");
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  second_out = new();
  model.run_job(second, second_out);
  d.check_registers = 1'b0;
  d.shared_log = 1'b1;
  check_job("clear refused, running job", a, in, out, model, prior, d);
  check_job("clear refused, queued job", b, second, second_out, model, prior, d);
  check_reg(REG_STATUS, 32'h1 | (32'(model.live_count()) << STATUS_LIVE_LSB),
            "clear refused: STATUS");
  check_reg(REG_IRQ_STATUS, IRQ_JOB_DONE, "clear refused: IRQ_STATUS");
  read_counters(after);
  if (after.jobs - prior.jobs != 2)
    fail($sformatf("clear refused: JOBS_DONE grew by %0d", after.jobs - prior.jobs));
  reg_write(REG_IRQ_STATUS, IRQ_ALL);

  // PUSH while the clear runs: only CLEAR_DONE drives o_irq, so a low o_irq
  // at the PUSH shows the clear had not ended
  in = target_list(5, 0);
  load_list(a.list, in);
  clear_bursts();
  write_job_registers(a);
  reg_write(REG_IRQ_ENABLE, IRQ_CLEAR_DONE);
  read_counters(prior);
  first_ar_cycle = 0;
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_PUSH));
  ops.push_back(apb_op(1'b0, REG_STATUS));
  direct_transfers(ops);
  foreach (ops[i])
    if (ops[i].slverr || ops[i].waits != 0)
      fail($sformatf("push during the clear: transfer %0d refused or held", i));
  if (!ops[2].rdata[STATUS_CLEARING] && !ops[2].rdata[STATUS_BUSY] && ops[2].rdata[5:4] == 2'd0)
    fail($sformatf(
         "push during the clear: STATUS %h shows neither the clear nor the job", ops[2].rdata));
  if (ops[1].irq !== 1'b0)
    fail("push during the clear: the clear had ended before the PUSH was taken");
  wait_irq("push during the clear", at, 1000);
  `POLL(first_ar_cycle != 0)
  if (first_ar_cycle < at - 1)
    fail($sformatf(
         "push during the clear: the job read at %0d, the clear ended at %0d", first_ar_cycle, at));
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  wait_idle("push during the clear");
  model.track_clear();
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  d.check_registers = 1'b0;
  d.shared_log = 1'b1;
  check_job("push during the clear", a, in, out, model, prior, d);
  check_reg(REG_IRQ_STATUS, IRQ_JOB_DONE | IRQ_CLEAR_DONE, "push during the clear: IRQ_STATUS");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  if (out.final_hdr[TW_BIRTHS] != 5 || out.final_hdr[TW_DELETIONS] != 0)
    fail("push during the clear: the job did not start on an empty table");
  build_tracks(model, 5, 1);
endtask

// Counters and STATUS read back to back while a job runs, before its commit
// and while its final header waits for its response, a COUNT_CLEAR under
// that job, and a job that drains its reads after an ABORT
function automatic void check_busy_steps(string label, apb_op_t ops[$], int first,
                                         int second);  /*verilator no_inline_task*/
  longint grown = longint'(ops[second].rdata - ops[first].rdata);
  longint span = ops[second].setup_cycle - ops[first].setup_cycle;
  if (grown != span)
    fail($sformatf("%s: BUSY_CYCLES grew by %0d between reads %0d cycles apart", label, grown, span));
endfunction

function automatic void check_counts(string label, apb_op_t ops[$], int first,
                                     counters_t expected);  /*verilator no_inline_task*/
  logic [31:0] values[5] = '{expected.jobs, expected.births, expected.deletions, expected.refused,
                             expected.axi_errors};
  string names[5] = '{"JOBS_DONE", "BIRTHS", "DELETIONS", "REFUSED", "AXI_ERRORS"};
  foreach (values[i])
    if (ops[first+i].rdata !== values[i])
      fail($sformatf("%s: %s reads %0d, expected %0d", label, names[i], ops[first+i].rdata, values[i]));
endfunction

task automatic test_busy_reads();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_out out;
  counters_t prior;
  counters_t zero = '{default: 0};
  apb_op_t ops[$];
  job_addr_t a = slot_addr(0);
  logic [31:0] flags_before;
  int unsigned id_before;
  int live_before;
  longint pushed;
  longint ended;
  burst_t bursts[$];
  longint unsigned last_read = 0;
  longint unsigned final_b = 0;
  logic [11:0] reads[11] = '{
      REG_STATUS,
      REG_BUSY_CYCLES,
      REG_BUSY_CYCLES,
      REG_JOBS_DONE,
      REG_BIRTHS,
      REG_DELETIONS,
      REG_REFUSED,
      REG_AXI_ERRORS,
      REG_LAST_FLAGS,
      REG_ID_NEXT,
      REG_BUSY_CYCLES
  };

  for (int j = 0; j < 3; j++)
    run_job($sformatf("base job %0d", j), slot_addr(j + 1), target_list(8), model, out);
  flags_before = out.final_hdr[TW_FLAGS];
  id_before = model.get_id_next();
  live_before = model.live_count();

  // Entry phase
  in = target_list(8, 30);
  read_counters(prior);
  load_list(a.list, in);
  clear_bursts();
  u_mem.set_latency(80, 80);
  write_job_registers(a);
  push();
  pushed = cycle;
  `POLL(reads_at(a.list + HDR_BYTES) >= 1)
  foreach (reads[i]) ops.push_back(apb_op(1'b0, reads[i]));
  direct_transfers(ops);
  if (reads_at(a.list) != 1) fail("before the commit: the second header read came first");
  foreach (ops[i]) if (ops[i].slverr) fail($sformatf("before the commit: read %0d PSLVERR", i));
  if (ops[0].rdata !== ((32'h1 << STATUS_BUSY) | (32'(live_before) << STATUS_LIVE_LSB)))
    fail($sformatf("before the commit: STATUS %h with %0d tracks committed", ops[0].rdata, live_before));
  check_busy_steps("before the commit", ops, 1, 2);
  check_busy_steps("before the commit", ops, 2, 10);
  check_counts("before the commit", ops, 3, prior);
  if (ops[8].rdata !== flags_before)
    fail($sformatf("before the commit: LAST_FLAGS %h, expected %h", ops[8].rdata, flags_before));
  if (ops[9].rdata !== 32'(id_before))
    fail($sformatf("before the commit: ID_NEXT %h, expected %h", ops[9].rdata, id_before));

  // Final header written and its response held, so the commit is over and
  // the job still runs
  `POLL(writes_done_at(a.track) >= 1)
  if (writes_at(a.track) != 1) fail("final header: written before the hold was set");
  u_mem.add_hold_range(a.track, a.track + 1);
  `POLL(writes_at(a.track) >= 2)
  repeat (4) @(posedge clk);
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  if (model.get_id_next() == id_before) fail("final header: the model has no birth");
  ops.delete();
  foreach (reads[i]) ops.push_back(apb_op(1'b0, reads[i]));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_COUNT_CLEAR));
  ops.push_back(apb_op(1'b0, REG_BUSY_CYCLES));
  ops.push_back(apb_op(1'b0, REG_JOBS_DONE));
  ops.push_back(apb_op(1'b0, REG_BIRTHS));
  ops.push_back(apb_op(1'b0, REG_BUSY_CYCLES));
  direct_transfers(ops);
  if (writes_done_at(a.track) != 1) fail("final header: answered while held");
  foreach (ops[i]) if (ops[i].slverr) fail($sformatf("final header: transfer %0d PSLVERR", i));
  if (ops[0].rdata[5:0] !== 6'(32'h1 << STATUS_BUSY))
    fail($sformatf("final header: STATUS %h while the job waits for its response", ops[0].rdata));
  check_busy_steps("final header", ops, 1, 2);
  check_busy_steps("final header", ops, 2, 10);
  check_counts("final header", ops, 3, prior);
  if (ops[8].rdata !== flags_before)
    fail($sformatf("final header: LAST_FLAGS %h, expected %h", ops[8].rdata, flags_before));
  if (ops[9].rdata !== 32'(model.get_id_next()))
    fail($sformatf("final header: ID_NEXT %h, expected %h", ops[9].rdata, model.get_id_next()));
  if (ops[12].rdata > 2)
    fail($sformatf("after COUNT_CLEAR: BUSY_CYCLES %0d in the next cycle", ops[12].rdata));
  check_busy_steps("after COUNT_CLEAR", ops, 12, 15);
  if (ops[13].rdata !== 0 || ops[14].rdata !== 0)
    fail($sformatf("after COUNT_CLEAR: JOBS_DONE %0d, BIRTHS %0d", ops[13].rdata, ops[14].rdata));

  // The counts of the job land on the cleared counters
  u_mem.clear_hold_ranges();
  wait_irq("held job", ended);
  check_job("held job", a, in, out, model, zero, clean_run());

  // ABORT in the entry phase with reads slow to return
  a = slot_addr(2);
  in = target_list(8, 120);
  in.abort_before_commit = 1'b1;
  read_counters(prior);
  load_list(a.list, in);
  clear_bursts();
  u_mem.set_latency(40, 400);
  write_job_registers(a);
  push();
  pushed = cycle;
  `POLL(reads_at(a.list + HDR_BYTES) >= 1 && u_mem.outstanding(0) >= 4)
  ops.delete();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
  ops.push_back(apb_op(1'b0, REG_STATUS));
  direct_transfers(ops);
  if (u_mem.outstanding(0) == 0) fail("abort drain: no read left outstanding at the STATUS read");
  if (ops[1].rdata[STATUS_IDLE] || !ops[1].rdata[STATUS_BUSY])
    fail($sformatf("abort drain: STATUS %h with reads outstanding", ops[1].rdata));
  wait_irq("abort drain", ended);
  if (u_mem.outstanding(0) != 0 || u_mem.outstanding(1) != 0)
    fail("abort drain: o_irq with bursts outstanding");
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  check_job("abort drain", a, in, out, model, prior, clean_run(), (ended > 0) ? ended - pushed : -1);
  collect(bursts);
  foreach (bursts[i]) begin
    if (!bursts[i].write && bursts[i].done_cycle > last_read) last_read = bursts[i].done_cycle;
    if (bursts[i].write && bursts[i].addr == a.track) final_b = bursts[i].done_cycle;
  end
  $display("abort drain: final header answered %0d cycles after the last read",
           longint'(final_b) - longint'(last_read));
  u_mem.set_latency(2, 20);
  run_job("after the drain", slot_addr(3), target_list(8), model, out);
endtask

// Register values after reset
task automatic check_reset_values(string label, logic [31:0] gate);  /*verilator no_inline_task*/
  check_reg(REG_ID, ID_VALUE, {label, ": ID"});
  check_reg(REG_CTRL, 32'h0, {label, ": CTRL"});
  check_reg(REG_STATUS, 32'h1, {label, ": STATUS"});
  check_reg(REG_IRQ_STATUS, 32'h0, {label, ": IRQ_STATUS"});
  check_reg(REG_IRQ_ENABLE, 32'h0, {label, ": IRQ_ENABLE"});
  check_reg(REG_CG_CTRL, 32'h0, {label, ": CG_CTRL"});
  check_reg(REG_LAST_FLAGS, 32'h0, {label, ": LAST_FLAGS"});
  check_reg(REG_ID_NEXT, 32'h1, {label, ": ID_NEXT"});
  check_reg(REG_LIST_LO, 32'h0, {label, ": LIST_LO"});
  check_reg(REG_LIST_HI, 32'h0, {label, ": LIST_HI"});
  check_reg(REG_TRACK_LO, 32'h0, {label, ": TRACK_LO"});
  check_reg(REG_TRACK_HI, 32'h0, {label, ": TRACK_HI"});
  check_reg(REG_TAU_SCALE, 32'(TAU_SCALE_RESET), {label, ": TAU_SCALE"});
  check_reg(REG_QV, QV_RESET, {label, ": QV"});
  check_reg(REG_QR, QR_RESET, {label, ": QR"});
  check_reg(REG_R_RANGE, 32'(R_RANGE_RESET), {label, ": R_RANGE"});
  check_reg(REG_R_VEL, 32'(R_VEL_RESET), {label, ": R_VEL"});
  check_reg(REG_P0_RANGE, 32'(P0_RANGE_RESET), {label, ": P0_RANGE"});
  check_reg(REG_P0_VEL, 32'(P0_VEL_RESET), {label, ": P0_VEL"});
  check_reg(REG_GATE, gate, {label, ": GATE"});
  check_reg(REG_P_LIMIT, 32'(P_LIMIT_RESET), {label, ": P_LIMIT"});
  check_reg(REG_GAP_LIMIT, 32'(GAP_LIMIT_RESET), {label, ": GAP_LIMIT"});
  check_reg(REG_TRACK_CFG, 32'h0000_0553, {label, ": TRACK_CFG"});
  check_reg(REG_JOBS_DONE, 32'h0, {label, ": JOBS_DONE"});
  check_reg(REG_BIRTHS, 32'h0, {label, ": BIRTHS"});
  check_reg(REG_DELETIONS, 32'h0, {label, ": DELETIONS"});
  check_reg(REG_REFUSED, 32'h0, {label, ": REFUSED"});
  check_reg(REG_BUSY_CYCLES, 32'h0, {label, ": BUSY_CYCLES"});
  check_reg(REG_AXI_ERRORS, 32'h0, {label, ": AXI_ERRORS"});
endtask

// Reset in mid-job with the memory reset with it, a write in the first
// cycle out of reset, then a clean job on an empty table
task automatic test_reset();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_out out;
  apb_op_t ops[$];
  job_addr_t a = slot_addr(0);

  build_tracks(model, 12);
  in = target_list(12, 200);
  load_list(a.list, in);
  clear_bursts();
  u_mem.set_latency(30, 60);
  write_job_registers(a);
  push();
  `POLL(reads_from(a.list + HDR_BYTES, a.list + LIST_BYTES) >= 2)
  `POLL(u_mem.outstanding(0) > 1)
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (8) @(posedge clk);
  if (u_mem.outstanding(0) != 0 || u_mem.outstanding(1) != 0)
    fail("reset: bursts survived in the memory");
  if (irq !== 1'b0) fail("reset: o_irq high in reset");

  // First cycle out of reset
  ops.push_back(apb_op(1'b1, REG_GATE, 32'h0000_0500));
  ops.push_back(apb_op(1'b0, REG_ID));
  direct_transfers(ops, 1'b1);
  if (ops[0].slverr || ops[0].waits != 0)
    fail($sformatf(
         "first write out of reset: PSLVERR %b after %0d waits", ops[0].slverr, ops[0].waits));
  if (ops[1].rdata != ID_VALUE || ops[1].slverr || ops[1].waits != 0)
    fail($sformatf("read after the first write: ID %h, PSLVERR %b", ops[1].rdata, ops[1].slverr));
  clear_bursts();
  check_reset_values("after reset", 32'h0000_0500);
  repeat (200) @(posedge clk);
  if (u_mem.num_bursts() != 0) fail("reset: bus traffic after reset");

  cfg_regs = lh_trk_model::cfg_reset();
  cfg_regs.gate = 16'h0500;
  model.reset();
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  in = target_list(12, 3);
  run_job("after reset", slot_addr(1), in, model, out);
  if (out.final_hdr[TW_BIRTHS] != 15 || out.final_hdr[TW_DELETIONS] != 0)
    fail("after reset: not births alone");
  run_job("after reset, second job", slot_addr(2), target_list(12), model, out);
endtask

// Register access rules, the queue, the configuration copy, interrupts and
// counters
task automatic test_regs();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t first_cfg;
  lh_trk_cfg_t second_cfg;
  lh_trk_job_in lists[3];
  lh_trk_job_out outs[3];
  job_addr_t slots[3];
  counters_t prior;
  counters_t after;
  disturb_t d = clean_run();
  logic [31:0] value;
  logic [11:0] unmapped[9] = '{
      12'h030,
      12'h03C,
      12'h06C,
      12'h0FC,
      12'h118,
      12'h200,
      12'hFFC,
      12'h042,
      12'h101
  };
  logic [11:0] read_only[9] = '{
      REG_ID,
      REG_STATUS,
      REG_LAST_FLAGS,
      REG_JOBS_DONE,
      REG_BIRTHS,
      REG_DELETIONS,
      REG_REFUSED,
      REG_BUSY_CYCLES,
      REG_AXI_ERRORS
  };
  logic [31:0] bad_cfg[5] = '{
      32'h0000_0550,
      32'h0000_0524,
      32'h0000_0593,
      32'h0000_0033,
      32'h0000_05F3
  };
  logic [31:0] good_cfg[3] = '{32'h0000_0111, 32'h0000_FF88, 32'h0000_0A83};

  reg_write(REG_IRQ_ENABLE, 32'h0);
  check_reset_values("reset", 32'(GATE_RESET));
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);

  // Refusals that change nothing
  foreach (read_only[i]) reg_write(read_only[i], 32'h5A5A_5A5A, 1'b1);
  check_reg(REG_ID, ID_VALUE, "ID after a write");
  check_reg(REG_JOBS_DONE, 32'h0, "JOBS_DONE after a write");
  check_reg(REG_LAST_FLAGS, 32'h0, "LAST_FLAGS after a write");
  foreach (unmapped[i]) begin
    reg_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    reg_read(unmapped[i], value, 1'b1);
    if (value != 0) fail($sformatf("unmapped %h reads %h", unmapped[i], value));
  end
  u_apb.strobe = 4'h7;
  reg_write(REG_GATE, 32'h0000_0123, 1'b1);
  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR, 1'b1);
  u_apb.strobe = 4'hF;
  check_reg(REG_GATE, 32'(GATE_RESET), "GATE after a partial write");
  repeat (20) @(posedge clk);
  check_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a partial CTRL write");
  reg_write(REG_R_RANGE, 32'h0000_00FF, 1'b1);
  reg_write(REG_R_VEL, 32'h0000_0000, 1'b1);
  check_reg(REG_R_RANGE, 32'(R_RANGE_RESET), "R_RANGE after a refused write");
  check_reg(REG_R_VEL, 32'(R_VEL_RESET), "R_VEL after a refused write");
  reg_write(REG_R_RANGE, 32'hFF00_0100);
  check_reg(REG_R_RANGE, 32'h0000_0100, "R_RANGE at its least");
  reg_write(REG_R_RANGE, 32'(R_RANGE_RESET));
  foreach (bad_cfg[i]) reg_write(REG_TRACK_CFG, bad_cfg[i], 1'b1);
  check_reg(REG_TRACK_CFG, 32'h0000_0553, "TRACK_CFG after refused writes");
  foreach (good_cfg[i]) begin
    reg_write(REG_TRACK_CFG, good_cfg[i] | 32'hFFFF_0000);
    check_reg(REG_TRACK_CFG, good_cfg[i], "TRACK_CFG");
  end
  reg_write(REG_TRACK_CFG, 32'h0000_0553);
  reg_write(REG_ID_NEXT, 32'h0, 1'b1);
  check_reg(REG_ID_NEXT, 32'h1, "ID_NEXT after a write of 0");
  reg_write(REG_ID_NEXT, 32'hFFFF_FFFF);
  check_reg(REG_ID_NEXT, 32'h03FF_FFFF, "ID_NEXT at its largest");
  reg_write(REG_ID_NEXT, 32'h1);
  reg_write(REG_CTRL, (32'h1 << CTRL_TRACK_CLEAR) | (32'h1 << CTRL_PUSH), 1'b1);
  repeat (20) @(posedge clk);
  check_reg(REG_STATUS, 32'h1, "STATUS after PUSH with TRACK_CLEAR");
  check_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after PUSH with TRACK_CLEAR");
  reg_write(REG_CTRL, (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_PUSH) | (32'h1 << CTRL_TRACK_CLEAR));
  repeat (20) @(posedge clk);
  check_reg(REG_STATUS, 32'h1, "STATUS after ABORT with PUSH");
  check_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after ABORT with TRACK_CLEAR");
  if (u_mem.num_bursts() != 0) fail("ABORT with PUSH: a job ran");

  // Fields and unused bits
  reg_write(REG_LIST_LO, 32'hFFFF_FFFF);
  check_reg(REG_LIST_LO, 32'hFFFF_FFC0, "LIST_LO");
  reg_write(REG_LIST_HI, 32'hFFFF_FFFF);
  check_reg(REG_LIST_HI, 32'h0000_00FF, "LIST_HI");
  reg_write(REG_TRACK_LO, 32'hFFFF_FFFF);
  check_reg(REG_TRACK_LO, 32'hFFFF_FFC0, "TRACK_LO");
  reg_write(REG_TRACK_HI, 32'hFFFF_FFFF);
  check_reg(REG_TRACK_HI, 32'h0000_00FF, "TRACK_HI");
  reg_write(REG_CG_CTRL, 32'hFFFF_FFFF);
  check_reg(REG_CG_CTRL, 32'h1, "CG_CTRL");
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  check_reg(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear of nothing");
  reg_write(REG_TAU_SCALE, 32'hFFFF_FFFF);
  check_reg(REG_TAU_SCALE, 32'h00FF_FFFF, "TAU_SCALE");
  reg_write(REG_GATE, 32'hFFFF_FFFF);
  check_reg(REG_GATE, 32'h0000_FFFF, "GATE");
  reg_write(REG_P_LIMIT, 32'hFFFF_FFFF);
  check_reg(REG_P_LIMIT, 32'h7FFF_FFFF, "P_LIMIT");
  reg_write(REG_GAP_LIMIT, 32'hFFFF_FFFF);
  check_reg(REG_GAP_LIMIT, 32'h0FFF_FFFF, "GAP_LIMIT");
  reg_write(REG_R_VEL, 32'hFFFF_FFFF);
  check_reg(REG_R_VEL, 32'h00FF_FFFF, "R_VEL");
  reg_write(REG_P0_VEL, 32'hFFFF_FFFF);
  check_reg(REG_P0_VEL, 32'h00FF_FFFF, "P0_VEL");
  reg_write(REG_QV, 32'hFFFF_FFFF);
  check_reg(REG_QV, 32'hFFFF_FFFF, "QV");
  write_cfg(lh_trk_model::cfg_reset());
  reg_write(REG_CG_CTRL, 32'h0);
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);

  // One job runs and two wait, a fourth push and a write of ID_NEXT are
  // refused, and the configuration changes under the running job
  build_tracks(model, 8, 2);
  first_cfg = cfg_regs;
  second_cfg = cfg_regs;
  second_cfg.gate = 16'h0400;
  second_cfg.qr = 32'h0001_0000;
  second_cfg.confirm_m = 2;
  foreach (lists[j]) begin
    lists[j] = target_list(8, (j == 0) ? 200 : 6);
    slots[j] = slot_addr(j + 4);
    load_list(slots[j].list, lists[j]);
  end
  read_counters(prior);
  clear_bursts();
  foreach (lists[j]) begin
    write_job_registers(slots[j]);
    push();
  end
  reg_read(REG_STATUS, value);
  if (value[STATUS_IDLE] || !value[STATUS_BUSY] || value[5:4] != 2'd2)
    fail($sformatf("STATUS %h with one job running and two queued", value));
  push(1'b1);
  reg_write(REG_ID_NEXT, 32'h55, 1'b1);
  write_cfg(second_cfg);
  reg_read(REG_STATUS, value);
  if (value[5:4] != 2'd2)
    fail($sformatf("STATUS %h: the first job ended before the configuration changed", value));
  wait_idle("queue");
  d.check_registers = 1'b0;
  d.shared_log = 1'b1;
  foreach (lists[j]) begin
    model.cfg = (j == 0) ? first_cfg : second_cfg;
    outs[j]   = new();
    model.run_job(lists[j], outs[j]);
    check_job($sformatf("queued job %0d", j), slots[j], lists[j], outs[j], model, prior, d);
  end
  check_reg(REG_ID_NEXT, 32'(model.get_id_next()), "ID_NEXT after the queue");
  check_reg(REG_STATUS, 32'h1 | (32'(model.live_count()) << STATUS_LIVE_LSB),
            "STATUS after the queue");
  check_reg(REG_LAST_FLAGS, outs[2].final_hdr[TW_FLAGS], "LAST_FLAGS after the queue");
  read_counters(after);
  if (after.jobs - prior.jobs != 3)
    fail($sformatf("JOBS_DONE grew by %0d for 3", after.jobs - prior.jobs));
  if (after.births - prior.births != outs[0].final_hdr[TW_BIRTHS] + outs[1].final_hdr[TW_BIRTHS] +
      outs[2].final_hdr[TW_BIRTHS])
    fail("BIRTHS over the queue");

  // Interrupt enables and W1C
  check_reg(REG_IRQ_STATUS, IRQ_JOB_DONE, "IRQ_STATUS after three clean jobs");
  reg_write(REG_IRQ_ENABLE, IRQ_ERROR | IRQ_CLEAR_DONE);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) fail("o_irq high with JOB_DONE masked");
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) fail("o_irq low with JOB_DONE pending and enabled");
  reg_write(REG_IRQ_STATUS, IRQ_ERROR);
  check_reg(REG_IRQ_STATUS, IRQ_JOB_DONE, "IRQ_STATUS after a W1C of another bit");
  reg_write(REG_IRQ_STATUS, IRQ_JOB_DONE);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) fail("o_irq high after the clear");

  // Counter clear
  reg_write(REG_CTRL, 32'h1 << CTRL_COUNT_CLEAR);
  read_counters(after);
  if (after.jobs != 0 || after.births != 0 || after.deletions != 0 || after.refused != 0 || after.busy != 0 ||
      after.axi_errors != 0)
    fail("counters not zero after COUNT_CLEAR");
  check_reg(REG_STATUS, 32'h1 | (32'(model.live_count()) << STATUS_LIVE_LSB),
            "STATUS after COUNT_CLEAR");
  check_reg(REG_LAST_FLAGS, outs[2].final_hdr[TW_FLAGS], "LAST_FLAGS after COUNT_CLEAR");

  // CG_CTRL forces the clock and changes no result
  reg_write(REG_CG_CTRL, 32'h1);
  build_tracks(model, 8, 1);
  reg_write(REG_CG_CTRL, 32'h0);
endtask

// R_VEL, R_RANGE and ID_NEXT at their limits and one past, also with unused
// bits set: unused bits ignore writes, so the field alone is judged. Then
// jobs at the least R_RANGE and R_VEL, at M = 512 and 128, and with no
// process noise and zero initial variances, which by the specification's
// bound on S^-1 saturate nothing.
typedef struct {
  logic [11:0] addr;
  logic [31:0] data;
  bit refused;
  logic [31:0] value;
} limit_write_t;

task automatic test_reg_limits();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t cfg = cfg_regs;
  lh_trk_job_out out;
  limit_write_t writes[$] = '{
      '{REG_R_VEL, 32'h0000_00FF, 1'b1, 32'(R_VEL_RESET)},
      '{REG_R_VEL, 32'h0000_0100, 1'b0, 32'h0000_0100},
      '{REG_R_VEL, 32'h0100_00FF, 1'b1, 32'h0000_0100},
      '{REG_R_VEL, 32'h0000_0101, 1'b0, 32'h0000_0101},
      '{REG_R_VEL, 32'hFF00_0100, 1'b0, 32'h0000_0100},
      '{REG_R_VEL, 32'hFFFF_FFFF, 1'b0, 32'h00FF_FFFF},
      '{REG_R_RANGE, 32'h0100_00FF, 1'b1, 32'(R_RANGE_RESET)},
      '{REG_R_RANGE, 32'h0000_0100, 1'b0, 32'h0000_0100},
      '{REG_R_RANGE, 32'h8000_00FF, 1'b1, 32'h0000_0100},
      '{REG_ID_NEXT, 32'h0400_0000, 1'b1, 32'h0000_0001},
      '{REG_ID_NEXT, 32'h0400_0001, 1'b0, 32'h0000_0001},
      '{REG_ID_NEXT, 32'hFC00_0000, 1'b1, 32'h0000_0001}
  };

  foreach (writes[i]) begin
    string label = $sformatf("write of %h to %h", writes[i].data, writes[i].addr);
    reg_write(writes[i].addr, writes[i].data, writes[i].refused);
    check_reg(writes[i].addr, writes[i].value, label);
  end
  write_cfg(cfg);

  // Least measurement variances
  cfg.r_range = 24'h00_0100;
  cfg.r_vel = 24'h00_0100;
  write_cfg(cfg);
  for (int j = 0; j < 6; j++) begin
    string label = $sformatf("least R, job %0d", j);
    run_job(label, slot_addr(j % 3), target_list(6, 3, (j < 3) ? 512 : 128), model, out);
    expect_flags(label, out, F_UPDATED, F_SATURATED | F_ERROR_MASK);
  end
  cfg.p0_range = 24'h0;
  cfg.p0_vel = 24'h0;
  cfg.qv = 32'h0;
  cfg.qr = 32'h0;
  write_cfg(cfg);
  for (int j = 0; j < 4; j++) begin
    string label = $sformatf("least R and no other variance, job %0d", j);
    run_job(label, slot_addr(j % 3), target_list(6, 3, (j % 2 == 0) ? 128 : 512), model, out);
    expect_flags(label, out, F_UPDATED, F_SATURATED | F_ERROR_MASK);
  end
  write_cfg(lh_trk_model::cfg_reset());
endtask

// TR1: slow targets at each M for 2,000 jobs without a miss, at the reset
// registers. Detections are free of noise, so a target whose Doppler bin
// misstates its velocity sits on one row and then jumps a whole bin. That
// jump stays in the gate only while p_rr- is above about 0.025 bin^2, which
// takes a QR near 2^21 or more.
function automatic lh_trk_scene tr1_scene(int m);  /*verilator no_inline_task*/
  lh_trk_scene scene = new(100 + m);
  real speeds[4] = '{1.0, 1.9, -1.3, 3.0};
  scene.set_frame(m, 0);
  scene.set_interval(FRAME_TICKS_M128 * longint'(m / 128));
  foreach (speeds[k]) scene.add_target(40.0 + 60.0 * k, speeds[k], 0.0, 0, TR1_JOBS, 1.0);
  return scene;
endfunction

task automatic tr1_run(int m);  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_scene scene = tr1_scene(m);
  lh_trk_job_in in;
  lh_trk_job_out out;
  int ids[4];
  int misses = 0;
  real worst_r = 0.0;
  real worst_v = 0.0;
  string label;

  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR);
  wait_idle("TR1 clear");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  scene_cfg(scene, 270_000, QV_RESET, QR_RESET);
  for (int j = 0; j < TR1_JOBS; j++) begin
    label = $sformatf("TR1 M %0d job %0d", m, j);
    scene_job(label, scene, model, j, in, out);
    if (j == 0) continue;
    if (out.entries.size() != 4 || out.final_hdr[TW_ASSIGNED] != 4 || out.final_hdr[TW_BIRTHS] != 0) begin
      misses++;
      if (misses < 5)
        fail($sformatf(
             "%s: %0d entries, %0d assigned, %0d births",
             label,
             out.entries.size(),
             out.final_hdr[TW_ASSIGNED],
             out.final_hdr[TW_BIRTHS]
             ));
      continue;
    end
    foreach (out.entries[k]) begin
      bit [31:0] w[12] = out.entries[k];
      real dr = e_r(w) - scene.truth_r(k);
      real dv = e_v(w) - scene.truth_v(k);
      string text = entry_text(w);
      bit kept;
      if (j == 1) ids[k] = int'(w[1]);
      kept = int'(w[1]) == ids[k] && e_assigned(w) && e_misses(w) == 0;
      if (!kept || (j >= 2 && !e_live_confirmed(w))) begin
        misses++;
        if (misses < 5) fail($sformatf("%s: target %0d, entry %s", label, k, text));
      end
      if (misses == 0 && j >= 20 && dr * dr > worst_r * worst_r) worst_r = dr;
      if (misses == 0 && j >= 20 && dv * dv > worst_v * worst_v) worst_v = dv;
    end
  end
  $display("MEASURE trk_tr1_m%0d_misses %0d", m, misses);
  $display("MEASURE trk_tr1_m%0d_worst_r %0.3f worst_v %0.3f", m, worst_r, worst_v);
  if (misses != 0) fail($sformatf("TR1 M %0d: %0d misses", m, misses));
  if (worst_r * worst_r > 1.0 || worst_v * worst_v > real'(512 / m) ** 2)
    fail($sformatf(
         "TR1 M %0d: error against the truth up to %0.3f bins and %0.3f units", m, worst_r, worst_v
         ));
endtask

task automatic test_tr1();  /*verilator no_inline_task*/
  tr1_run(128);
  tr1_run(256);
  tr1_run(512);
endtask

// TR2: targets accelerating through +256 and -256 units keep their tracks
task automatic test_tr2();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_scene scene = new(21);
  lh_trk_job_in in;
  lh_trk_job_out out;
  int ids[2] = '{-1, -1};
  int wraps = 0;
  real worst_r = 0.0;
  real worst_v = 0.0;
  real rising;
  real falling;

  scene_cfg(scene, 270_000, 32'h01AD_7F2A, QR_RESET);
  scene.add_target(60.0, 236.0, 0.35, 0, 159, 1.0);
  scene.add_target(190.0, -236.0, -0.35, 0, 159, 1.0);
  for (int j = 0; j < 160; j++) begin
    string label = $sformatf("TR2 job %0d", j);
    scene_job(label, scene, model, j, in, out);
    if (out.entries.size() != 2 || out.final_hdr[TW_BIRTHS] != ((j == 0) ? 2 : 0)) begin
      fail($sformatf(
           "%s: %0d entries, %0d births", label, out.entries.size(), out.final_hdr[TW_BIRTHS]));
      continue;
    end
    foreach (out.entries[k]) begin
      real dr = e_r(out.entries[k]) - scene.truth_r(k);
      real dv = e_v(out.entries[k]) - scene.truth_v(k);
      if (j == 0) ids[k] = int'(out.entries[k][1]);
      if (int'(out.entries[k][1]) != ids[k] || (j > 0 && !e_assigned(out.entries[k])))
        fail($sformatf("%s: target %0d lost its track", label, k));
      wraps += out.entries[k][3][16];
      if (j >= 10 && dr * dr > worst_r * worst_r) worst_r = dr;
      if (j >= 10 && dv * dv > worst_v * worst_v) worst_v = dv;
    end
  end
  $display("MEASURE trk_tr2_wrapped %0d worst_r %0.3f worst_v %0.3f", wraps, worst_r, worst_v);
  if (scene.truth_v(0) < 280.0 || scene.truth_v(1) > -280.0)
    fail("TR2: the targets did not cross the span");
  rising  = e_v(out.entries[0]);
  falling = e_v(out.entries[1]);
  if (rising < 270.0 || falling > -270.0)
    fail($sformatf("TR2: track velocities %0.2f and %0.2f, not beyond the span", rising, falling));
  if (wraps < 50) fail($sformatf("TR2: %0d wrapped innovations", wraps));
  if (worst_r * worst_r > 1.0 || worst_v * worst_v > 4.0)
    fail($sformatf("TR2: error against the truth up to %0.3f bins and %0.3f units", worst_r, worst_v
         ));
endtask

// TR3: the ID counter preloaded near 2^26 wraps to 1 with tracks live
// across the wrap
task automatic test_tr3();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_scene scene = new(31);
  lh_trk_job_in in;
  lh_trk_job_out out;
  int unsigned counter = (1 << ID_COUNT_W) - 5;
  int unsigned first_ids[3];
  int born_after_wrap = 0;

  reg_write(REG_ID_NEXT, 32'(counter));
  model.set_id_next(counter);
  for (int k = 0; k < 3; k++) scene.add_target(30.0 + 50.0 * k, 20.0 - 15.0 * k, 0.0, 0, 40, 1.0);
  for (int k = 0; k < 6; k++) scene.add_target(190.0 + 10.0 * k, 0.0, 0.0, 2 + k, 40, 1.0);
  for (int j = 0; j < 12; j++) begin
    string label = $sformatf("TR3 job %0d", j);
    int live_ids[$];
    scene_job(label, scene, model, j, in, out);
    foreach (out.entries[i]) begin
      bit [31:0] w[12] = out.entries[i];
      if (w[1][31:6] == 0) fail($sformatf("%s: ID %h with a zero counter", label, w[1]));
      if (w[1][5:0] != 6'(e_slot(w)))
        fail($sformatf("%s: ID %h in slot %0d", label, w[1], e_slot(w)));
      if (e_born(w)) begin
        if (w[1][31:6] != 26'(counter))
          fail($sformatf("%s: born with ID %h, counter %h", label, w[1], counter));
        counter = (counter == (1 << ID_COUNT_W) - 1) ? 1 : counter + 1;
        if (w[1][31:6] < 26'd100) born_after_wrap++;
      end
      if (e_status(w) != int'(STATUS_DELETED)) begin
        if (contains(live_ids, int'(w[1]))) fail($sformatf("%s: ID %h twice", label, w[1]));
        live_ids.push_back(int'(w[1]));
      end
    end
    if (j == 0) foreach (first_ids[k]) first_ids[k] = out.entries[k][1];
    check_reg(REG_ID_NEXT, 32'(counter), {label, ": ID_NEXT against the count of births"});
  end
  foreach (first_ids[k])
    if (out.entries[k][1] != first_ids[k] || e_status(out.entries[k]) != int'(STATUS_CONFIRMED))
      fail($sformatf("TR3: the track born with ID %h did not live across the wrap", first_ids[k]));
  if (counter > 10 || born_after_wrap < 2)
    fail($sformatf("TR3: counter %0d, %0d births after the wrap", counter, born_after_wrap));
endtask

// TR4: the table full of clutter, a far target appearing later is started
// and confirmed
task automatic test_tr4();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_scene scene = new(41);
  lh_trk_job_in in;
  lh_trk_job_out out;
  int confirmed_at = -1;
  bit refused_seen = 1'b0;

  scene_cfg(scene, 270_000, QV_RESET, QR_RESET);
  scene.set_frame(128, 0);
  scene.set_interval(FRAME_TICKS_M128);
  scene.set_clutter(400);
  scene.add_target(232.0, 20.0, 0.0, 3, 40, 1.0);
  for (int j = 0; j < 12; j++) begin
    string label = $sformatf("TR4 job %0d", j);
    scene_job(label, scene, model, j, in, out);
    if (j >= 3 && (out.final_hdr[TW_FLAGS] & F_BIRTHS_REFUSED) != 0) refused_seen = 1'b1;
    if (j == 2 && out.final_hdr[TW_LIVE][6:0] != 7'd64)
      fail("TR4: the clutter did not fill the table");
    if (confirmed_at < 0 && near_tracks(out, scene.truth_r(0), scene.truth_v(0), 1.0, 4.0) > 0)
      confirmed_at = j;
  end
  $display("MEASURE trk_tr4_confirmed_at %0d", confirmed_at);
  if (!refused_seen) fail("TR4: no birth refused while the target was waiting");
  if (confirmed_at < 0 || confirmed_at > 10)
    fail($sformatf("TR4: far target confirmed at job %0d", confirmed_at));
  if (near_tracks(out, scene.truth_r(0), scene.truth_v(0), 1.0, 4.0) == 0)
    fail("TR4: the target lost its track");
endtask

// TR5: TRACK_CLEAR while idle then a job, and intervals equal to GAP_LIMIT
// and one tick above it
task automatic test_tr5();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t cfg = cfg_regs;
  lh_trk_job_in in;
  lh_trk_job_out out;
  longint at;
  int ids[$];

  cfg.gap_limit = 28'd3_000_000;
  write_cfg(cfg);
  build_tracks(model, 5, 2);
  reg_write(REG_CG_CTRL, 32'h0);
  repeat (100) @(posedge clk);
  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR);
  wait_irq("TR5 clear", at, 1000);
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  check_reg(REG_STATUS, 32'h1, "TR5: STATUS after the clear");
  model.track_clear();
  build_tracks(model, 5, 3);
  if (model.get_id_next() != 6) fail("TR5: the clear did not restart the IDs");

  in = target_list(5, 0, 512, 3_000_000);
  run_job("interval at GAP_LIMIT", slot_addr(0), in, model, out);
  expect_flags("interval at GAP_LIMIT", out, F_UPDATED, F_GAP);
  if (out.final_hdr[TW_ASSIGNED] != 5 || out.final_hdr[TW_DELETIONS] != 0)
    fail("interval at GAP_LIMIT: tracks lost");
  foreach (out.entries[i]) ids.push_back(out.entries[i][1]);

  in = target_list(5, 0, 512, 3_000_001);
  run_job("interval above GAP_LIMIT", slot_addr(1), in, model, out);
  expect_flags("interval above GAP_LIMIT", out, F_UPDATED | F_GAP, 0);
  if (out.final_hdr[TW_DELETIONS] != 5 || out.final_hdr[TW_BIRTHS] != 5 || out.entries.size() != 10)
    fail("interval above GAP_LIMIT: not five deletions and five births");
  foreach (out.entries[i]) begin
    if (i % 2 == 0 && (e_cause(out.entries[i]) != int'(CAUSE_GAP) || out.entries[i][1] != ids[i/2]))
      fail($sformatf("interval above GAP_LIMIT: entry %0d is not the gap deletion", i));
    if (i % 2 == 1 && !e_born(out.entries[i]))
      fail($sformatf("interval above GAP_LIMIT: entry %0d not born", i));
  end
  run_job("after the gap", slot_addr(2), target_list(5), model, out);
  expect_flags("after the gap", out, F_UPDATED, F_GAP);
  if (out.final_hdr[TW_ASSIGNED] != 5) fail("after the gap: tracks lost");
endtask

// Saturation and the deletions it causes. The largest P0_VEL at M = 128
// with a tau near 4 saturates p_rr- and makes D negative, a tiny P_LIMIT
// deletes for the covariance, and the largest QV over 2^27 ticks saturates
// q_vv for every track of the job.
task automatic sat_job(string label, lh_trk_model model, longint unsigned dt, int slot,
                       output lh_trk_job_out out);  /*verilator no_inline_task*/
  lh_trk_job_in in;
  now += dt;
  in = new_list(seq++, now, 128);
  add_entry(in, 20, 0, 3000.0);
  add_entry(in, 60, 5, 3000.0);
  add_entry(in, 100, 120, 3000.0);
  seal(in);
  run_job(label, slot_addr(slot), in, model, out);
endtask

function automatic int count_cause(lh_trk_job_out out,
                                   lh_trk_cause_e cause);  /*verilator no_inline_task*/
  int count = 0;
  foreach (out.entries[i]) begin
    bit [31:0] w[12] = out.entries[i];
    if (e_status(w) == int'(STATUS_DELETED) && e_cause(w) == int'(cause)) count++;
  end
  return count;
endfunction

task automatic test_sat_limits();  /*verilator no_inline_task*/
  lh_trk_model   model = new();
  lh_trk_cfg_t   cfg = cfg_regs;
  lh_trk_job_out out;

  cfg.p0_vel = 24'hFF_FFFF;
  cfg.tau_scale = 24'h7F_FFFF;
  cfg.gap_limit = 28'h800_0000;
  write_cfg(cfg);
  sat_job("wide new tracks", model, 1_000_000, 0, out);
  sat_job("determinant", model, 64'h800_0000, 1, out);
  expect_flags("determinant", out, F_SATURATED | F_UPDATED, 0);
  if (count_cause(out, CAUSE_DETERMINANT) != 3)
    fail("determinant: not three deletions for the determinant");

  cfg = lh_trk_model::cfg_reset();
  cfg.p_limit = 31'h0000_1000;
  write_cfg(cfg);
  sat_job("covariance", model, 1_000_000, 2, out);
  if (count_cause(out, CAUSE_COVARIANCE) != 3)
    fail("covariance: not three deletions for the covariance");
  write_cfg(lh_trk_model::cfg_reset());
  sat_job("births after the covariance", model, 1_000_000, 1, out);

  cfg = lh_trk_model::cfg_reset();
  cfg.qv = 32'hFFFF_FFFF;
  cfg.gap_limit = 28'h800_0000;
  write_cfg(cfg);
  sat_job("process noise saturated", model, 64'h800_0000, 0, out);
  expect_flags("process noise saturated", out, F_SATURATED, 0);
  foreach (out.entries[i])
    if (!e_born(out.entries[i]) && !out.entries[i][3][17])
      fail($sformatf("process noise saturated: entry %0d not marked", i));
  write_cfg(lh_trk_model::cfg_reset());
  sat_job("after the saturation", model, 1_000_000, 1, out);
endtask

// Saturation in some tracks of a job only. At M = 128 with the largest
// P0_VEL a new track has p_vv = 256 unit^2, and a tau near 3 takes its p_rr-
// past 2,048 bin^2 (9 x 256), while a track updated a few times stays far
// below. With the reset R_VEL the clamped p_rr- leaves D negative, so the
// young tracks are deleted for their determinant and their slots refilled.
// With the largest R_VEL they are updated instead, and their p_vv update
// goes negative and is clamped to 0 then and in the next job.
task automatic sat_partial_job(string label, lh_trk_model model, longint unsigned dt, int rows[$],
                               int marked[$], int slot);  /*verilator no_inline_task*/
  lh_trk_job_in in;
  lh_trk_job_out out;
  int seen[$];
  int clear = 0;
  now += dt;
  in = new_list(seq++, now, 128);
  foreach (rows[i]) add_entry(in, rows[i], 0, 3000.0);
  seal(in);
  run_job(label, slot_addr(slot), in, model, out);

  // The model's marks are the ones intended
  foreach (out.entries[i]) begin
    if (out.entries[i][3][17]) seen.push_back(e_slot(out.entries[i]));
    else if (!e_born(out.entries[i])) clear++;
  end
  if (seen != marked)
    fail($sformatf("%s: the model marks slots %p, expected %p", label, seen, marked));
  if (marked.size() > 0 && clear == 0) fail($sformatf("%s: every older track saturated", label));
  if (marked.size() > 0) expect_flags(label, out, F_SATURATED | F_UPDATED, F_ERROR_MASK);
  else expect_flags(label, out, F_UPDATED, F_SATURATED | F_ERROR_MASK);
endtask

task automatic test_sat_partial();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_cfg_t cfg = cfg_regs;
  longint unsigned jump = 64'h600_0000;

  cfg.tau_scale = 24'h7F_FFFF;
  cfg.p0_vel = 24'hFF_FFFF;
  cfg.gap_limit = 28'h800_0000;
  write_cfg(cfg);
  sat_partial_job("two born", model, 1_000_000, '{20, 60}, '{}, 0);
  sat_partial_job("two more born", model, 1_000_000, '{20, 60, 100, 140}, '{}, 1);
  sat_partial_job("young tracks saturated and deleted", model, jump, '{20, 60, 100, 140},
                  '{2, 3}, 2);
  sat_partial_job("after the deletions", model, 1_000_000, '{20, 60, 100, 140}, '{}, 3);

  cfg.r_vel = 24'hFF_FFFF;
  write_cfg(cfg);
  sat_partial_job("two more born, wide R_VEL", model, 1_000_000, '{20, 60, 100, 140, 180, 220},
                  '{}, 0);
  sat_partial_job("young tracks saturated and updated", model, jump,
                  '{20, 60, 100, 140, 180, 220}, '{4, 5}, 1);
  sat_partial_job("update saturated", model, 1_000_000, '{20, 60, 100, 140, 180, 220}, '{4, 5}, 2);
  write_cfg(lh_trk_model::cfg_reset());
endtask

`include "trk_simul_tests.svh"

// One APB transfer in the host's direct mode that meets a reset. In the window
// of cycles t = 0, 1, .. i_rst_n is low from reset_at for low cycles, the
// setup phase is in setup_at and the master holds the access until PREADY.
// The first cycle out of reset is the transfer's new setup phase, so it must
// complete in the second cycle out of reset, with PREADY low in reset.
task automatic apb_reset_case(string label, bit write, logic [11:0] addr, logic [31:0] data,
                              int reset_at, int low, int setup_at);  /*verilator no_inline_task*/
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
    fail($sformatf(
         "%s: PREADY high in reset, %0d cycles after reset fell", label, ready_in_reset - reset_at
         ));
  if (done_at < 0)
    fail($sformatf(
         "%s: no PREADY within %0d cycles after reset, expected in the second",
         label,
         limit - reset_at - low
         ));
  else if (done_at != expected_at)
    fail($sformatf(
         "%s: PREADY in cycle %0d after reset, expected in the second",
         label,
         done_at - reset_at - low + 1
         ));
  else if (slverr) fail($sformatf("%s: PSLVERR", label));
  else if (!write && rdata != 32'h4C54_0100)
    fail($sformatf("%s: read %h, expected the ID 4c540100", label, rdata));
  if (write) check_reg(addr, data, {label, ", read back"});
endtask

// APB transfers that meet a reset: setup phase in each cycle of a reset of
// one to three cycles, and a reset of one to six cycles from the first
// access cycle. Reads of ID and writes of GATE.
task automatic test_reset_apb();  /*verilator no_inline_task*/
  int count = 0;
  for (int low = 1; low <= 3; low++) begin
    for (int setup = 0; setup < low; setup++) begin
      string text = $sformatf("setup in reset cycle %0d of %0d", setup + 1, low);
      apb_reset_case({"ID read, ", text}, 1'b0, REG_ID, '0, 2, low, 2 + setup);
      apb_reset_case($sformatf("GATE write of %h, %s", 16'h0500 + count, text), 1'b1, REG_GATE,
                     32'h0500 + 32'(count), 2, low, 2 + setup);
      count++;
    end
  end
  for (int low = 1; low <= 6; low++) begin
    string text = $sformatf("reset for %0d cycles from the first access cycle", low);
    apb_reset_case({"ID read, ", text}, 1'b0, REG_ID, '0, 3, low, 2);
    apb_reset_case($sformatf("GATE write of %h, %s", 16'h0500 + count, text), 1'b1, REG_GATE,
                   32'h0500 + 32'(count), 3, low, 2);
    count++;
  end
  $display("reset apb: %0d transfers across a reset, checked", 2 * count);
endtask

task automatic run_test(string name);  /*verilator no_inline_task*/
  case (name)
    "trk_scene": test_scene();
    "trk_full_table": test_full_table();
    "trk_list1024": test_list1024();
    "trk_errors": test_errors();
    "trk_error_beats": test_error_beats();
    "trk_input_flags": test_input_flags();
    "trk_stale": test_stale();
    "trk_order": test_order();
    "trk_order_gap": test_order_gap();
    "trk_abort": test_abort();
    "trk_clear": test_clear();
    "trk_reset": test_reset();
    "trk_regs": test_regs();
    "trk_busy_reads": test_busy_reads();
    "trk_tr1_slow": test_tr1();
    "trk_tr2_span": test_tr2();
    "trk_tr3_id_wrap": test_tr3();
    "trk_tr4_clutter": test_tr4();
    "trk_tr5_gap": test_tr5();
    "trk_sat_limits": test_sat_limits();
    "trk_sat_partial": test_sat_partial();
    "trk_ctrl_abort": test_ctrl_abort();
    "trk_flag_mix": test_flag_mix();
    "trk_reg_limits": test_reg_limits();
    "trk_simul_irq": test_simul_irq();
    "trk_simul_start": test_simul_start();
    "trk_simul_abort": test_simul_abort();
    "trk_simul_clear": test_simul_clear();
    "trk_simul_idle": test_simul_idle();
    "trk_simul_abort_phases": test_simul_abort_phases();
    "trk_simul_w1c": test_simul_w1c();
    "trk_simul_counts": test_simul_counts();
    "trk_test_en": test_test_en();
    "trk_reset_apb": test_reset_apb();
    default: fail({"unknown test ", name});
  endcase
endtask
