// Detector, detection list and latency tests of tb_isac

// Settings for the three-target scene at 20 dB per channel. A scale is
// 256 x T / (training cells) for an average threshold of T, and 256 x T for
// the ordered statistic. The thresholds sit between the weakest target and
// the strongest other peak of the model maps of scenes 1 and 2, with at
// least 5 dB to spare on either side. At M = 128 the range test decides, and
// the targets at rows 5 and 8 train on each other. At M = 512 the Doppler
// sidelobes of the target at -8.5 bins need the Doppler test, and a guard of
// 2 cells keeps the slow target at bin 2.6 above its own leakage.
function automatic lh_cfar_cfg_t scene_settings(int num_symbols, bit os_mode);
  lh_cfar_cfg_t cfg;
  cfg = CFAR_RESET;
  cfg.os_mode = os_mode;
  if (num_symbols == 128) begin
    // 12 dB in range, 15 dB in Doppler, rank 8 of 16
    cfg.alpha_r = 16'h0200;
    cfg.alpha_d = os_mode ? 16'h1F9D : 16'h01FA;
    cfg.k = 5'd8;
  end else begin
    // 14 dB in range, 13 dB in Doppler over the mean or 12 dB over rank 8
    cfg.guard_d = 3'd2;
    cfg.alpha_r = 16'h0323;
    cfg.alpha_d = os_mode ? 16'h0FD9 : 16'h013F;
    cfg.k = 5'd8;
  end
  return cfg;
endfunction

// The list holds exactly the scene's three targets at their own bins
function automatic void check_scene_targets(frame_rec f);
  int rows[$];
  int columns[$];
  int listed[NUM_TARGETS];
  logic [AXI_DATA_W-1:0] entry;

  for (int p = 0; p < NUM_TARGETS; p++) begin
    rows.push_back(f.scene.expected_row(p, f.range_start));
    columns.push_back(f.scene.expected_column(p, f.num_symbols));
  end
  listed = '{default: 0};
  if (f.list_entries.num() != NUM_TARGETS)
    fail($sformatf(
         "frame %0d: %0d list entries, the scene has %0d targets",
         f.seq,
         f.list_entries.num(),
         NUM_TARGETS
         ));
  foreach (f.list_entries[i]) begin
    bit known;
    entry = f.list_entries[i];
    known = 1'b0;
    for (int p = 0; p < NUM_TARGETS; p++) begin
      if (int'(entry[7:0]) == rows[p] && int'(entry[24:16]) == columns[p]) begin
        listed[p]++;
        known = 1'b1;
      end
    end
    $display("frame %0d entry %0d: row %0d Doppler %0d, power %g, SR %g, SD %g%s", f.seq, i,
             entry[7:0], entry[24:16], bits_value(entry[63:32]), bits_value(entry[95:64]),
             bits_value(entry[127:96]), known ? "" : ", not a target");
    if (!known)
      fail($sformatf(
           "frame %0d: entry at (%0d, %0d) is not a scene target", f.seq, entry[7:0], entry[24:16]
           ));
  end
  for (int p = 0; p < NUM_TARGETS; p++) begin
    if (listed[p] != 1)
      fail($sformatf(
           "frame %0d: target %0d at (%0d, %0d) listed %0d times",
           f.seq,
           p,
           rows[p],
           columns[p],
           listed[p]
           ));
  end
  if (f.list_expected.size() != NUM_TARGETS)
    fail($sformatf("frame %0d: the model finds %0d detections", f.seq, f.list_expected.size()));
  foreach (f.list_expected[i])
  if (!(f.list_expected[i].row inside {rows}) || !(f.list_expected[i].doppler inside {columns}))
    fail($sformatf(
         "frame %0d: model detection at (%0d, %0d) is not a scene target",
         f.seq,
         f.list_expected[i].row,
         f.list_expected[i].doppler
         ));
endfunction

task automatic test_cfar_scene(int num_symbols, bit os_mode, int unsigned seed);  /*verilator no_inline_task*/
  start_block();
  model_cfar = scene_settings(num_symbols, os_mode);
  model_list_vs_tlm = 1'b1;
  run_frames(standard_scene(seed), '{num_symbols}, '{0}, 1'b1, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(num_symbols, 0, 0, 0);
  foreach (frames[i]) check_scene_targets(frames[i]);
  if (list_writes == 0) fail("no list write seen");
endtask

// Every nonzero peak passes with both scales at zero, which overflows a
// small cap in the first rows
task automatic test_cfar_cap();  /*verilator no_inline_task*/
  localparam int CAP = 40;
  logic [31:0] status;

  start_block();
  model_cfar = CFAR_RESET;
  model_cfar.alpha_r = '0;
  model_cfar.alpha_d = '0;
  model_cfar.det_cap = DET_CAP_W'(CAP);
  run_frames(standard_scene(23), '{128}, '{0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(128, 0, 0, 0);

  if (frames[0].entries_found <= CAP)
    fail($sformatf(
         "the model finds %0d detections, the cap of %0d is not reached",
         frames[0].entries_found,
         CAP
         ));
  if (frames[0].list_entries.num() != CAP)
    fail($sformatf("%0d entries written, cap %0d", frames[0].list_entries.num(), CAP));
  if (!frames[0].list_words[3][4]) fail("final list header without OVERFLOW");
  $display("cap %0d: %0d detections, header counts %0d found and %0d written", CAP,
           frames[0].entries_found, frames[0].list_words[8], frames[0].list_words[2]);

  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_LIST_OVERFLOW] || !irq)
    fail($sformatf("IRQ_STATUS %h, o_irq %0b after an overflowing list", status, irq));
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_LIST_OVERFLOW);
  reg_read(REG_IRQ_STATUS, status);
  if (status[IRQ_LIST_OVERFLOW]) fail("LIST_OVERFLOW stays set after clearing");
endtask

// Two frames of 512 symbols back to back at the full input rate, memory
// with random latency and backpressure
task automatic test_latency_m512();  /*verilator no_inline_task*/
  real largest_ms;
  start_block();
  u_radio.gap_percent = 0;
  u_mapper_a.stall_percent = 0;
  run_frames(standard_scene(25), '{512, 512}, '{0, 0}, 1'b0, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(1024, 0, 0, 0);

  largest_ms = -1.0;
  foreach (frames[i]) begin
    real value;
    if (frames[i].last_sample_cycle < 0 || frames[i].list_cycle < 0) continue;
    value = real'(frames[i].list_cycle - frames[i].last_sample_cycle) / CLOCK_HZ * 1.0e3;
    if (value > largest_ms) largest_ms = value;
  end
  if (largest_ms < 0.0) begin
    fail("no list latency measured");
    return;
  end
  $display("MEASURE list_latency_ms %.4f 2.5", largest_ms);
  if (largest_ms > 2.5) fail($sformatf("list written %.4f ms after the last sample", largest_ms));
endtask

// The build without the map export writes lists and no map
task automatic test_nomap_scene();  /*verilator no_inline_task*/
  if (MAP_EXPORT_EN || !CFAR_EN) begin
    fail("top_nomap_scene needs the build without the map export");
    return;
  end
  test_cfar_scene(128, 1'b0, 1);
  if (row_writes != 0) fail($sformatf("%0d map row bursts", row_writes));

  // No channel map without the map export
  begin
    logic [31:0] cfg_before;
    logic [31:0] cfg_after;
    reg_read(REG_FRAME_CFG, cfg_before);
    reg_write(REG_FRAME_CFG, frame_cfg(128) | CFG_CHAN_EN, 1'b1);
    reg_read(REG_FRAME_CFG, cfg_after);
    if (cfg_after != cfg_before)
      fail($sformatf("FRAME_CFG %h after a refused CHAN_EN, was %h", cfg_after, cfg_before));
  end
  if (chan_row_writes != 0) fail($sformatf("%0d channel map row bursts", chan_row_writes));
endtask

// The build without the detector writes maps and no list
task automatic test_cfar0_scene();  /*verilator no_inline_task*/
  if (CFAR_EN || !MAP_EXPORT_EN) begin
    fail("top_cfar0_scene needs the build without the detector");
    return;
  end
  start_block();
  run_frames(standard_scene(1), '{128}, '{0}, 1'b1, 1'b0);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(128, 0, 0, 0);
  if (list_writes != 0) fail($sformatf("%0d list bursts", list_writes));
  if (row_writes == 0) fail("no map row written");
endtask

task automatic run_cfar_test(string name, output bit found);  /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_cfar_ca_m128": test_cfar_scene(128, 1'b0, 1);
    "top_cfar_os_m128": test_cfar_scene(128, 1'b1, 2);
    "top_cfar_ca_m512": test_cfar_scene(512, 1'b0, 1);
    "top_cfar_os_m512": test_cfar_scene(512, 1'b1, 2);
    "top_cfar_cap": test_cfar_cap();
    "top_latency_m512": test_latency_m512();
    "top_nomap_scene": test_nomap_scene();
    "top_cfar0_scene": test_cfar0_scene();
    default: found = 1'b0;
  endcase
endtask
