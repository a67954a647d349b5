// APB transfers across reset, drops counted at their decision, COMMIT at a frame start

localparam logic [31:0] IRQ_SYM_DROPPED_BIT = 32'h1 << IRQ_SYM_DROPPED;
localparam longint APB_READY_WAIT = 16;
localparam longint APB_LOCK_LEAD = 40;

// Access cycle of the last CTRL write that requested a commit
longint commit_write_cycle = -1;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL &&
      apb_pwdata[CTRL_COMMIT])
    commit_write_cycle = cycle;
end

// Channel 0 has accepted the beat that holds sample n of the run
function automatic longint ch0_sample_beat(longint sample);
  return marker_beat + sample / 2;
endfunction

task automatic wait_ch0_sample(longint sample);  /*verilator no_inline_task*/
  while (longint'(ch0_cycle.size()) <= ch0_sample_beat(sample)) @(posedge clk);
endtask

// Setup phase now and access phase next, held until PREADY or until the
// wait runs out. The caller owns the port.
task automatic apb_drive_transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                                  longint access_cycle, output logic [31:0] rdata,
                                  output longint done_cycle,
                                  output logic slverr);  /*verilator no_inline_task*/
  done_cycle = -1;
  slverr = 1'b0;
  rdata = '0;
  u_apb.drive_setup(write, addr, wdata);
  @(posedge clk);
  u_apb.drive_access();
  do begin
    @(negedge clk);
    if (apb_pready) begin
      done_cycle = cycle;
      slverr = apb_pslverr;
      rdata = apb_prdata;
    end
    @(posedge clk);
  end while (done_cycle < 0 && cycle < access_cycle + APB_READY_WAIT);
endtask

// One APB transfer driven on the port with its access phase in a given
// cycle. The host is locked out meanwhile, so a transfer of another process
// cannot shift it.
task automatic apb_transfer_at(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                               longint access_cycle, output logic [31:0] rdata,
                               output longint done_cycle,
                               output logic slverr);  /*verilator no_inline_task*/
  done_cycle = -1;
  slverr = 1'b0;
  rdata = '0;
  while (cycle < access_cycle - APB_LOCK_LEAD) @(posedge clk);
  u_apb.lock.get(1);
  if (cycle >= access_cycle - 2) begin
    fail($sformatf(
         "%s %h for cycle %0d asked for too late", write ? "write" : "read", addr, access_cycle));
    u_apb.lock.put(1);
    return;
  end
  while (cycle < access_cycle - 2) @(posedge clk);
  apb_drive_transfer(write, addr, wdata, access_cycle, rdata, done_cycle, slverr);
  u_apb.drive_idle();
  @(posedge clk);
  u_apb.lock.put(1);
  if (done_cycle < 0) fail($sformatf("%s %h: no PREADY", write ? "write" : "read", addr));
endtask

task automatic apb_write_at(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, longint access_cycle,
                            output longint done_cycle,
                            output logic slverr);  /*verilator no_inline_task*/
  logic [31:0] unused_rdata;
  apb_transfer_at(1'b1, addr, data, access_cycle, unused_rdata, done_cycle, slverr);
endtask

// One transfer that meets a reset, driven cycle by cycle with the master held
// out of reset. With setup_in_reset the setup phase falls in the last cycle of
// a reset and the access phase spends reset_cycles more cycles in reset (0 is
// a release right after the setup phase). Otherwise reset comes in the first
// access cycle and lasts reset_cycles cycles. In both cases the transfer must
// end with PREADY in the second cycle after the last reset cycle, and PREADY
// must stay low in reset.
// A transfer may be expected to end with PSLVERR, a read to return other data
// than the ID, and a write to leave another value than its data (-1: its
// data, -2: not read back).
task automatic apb_across_reset(bit setup_in_reset, int reset_cycles, bit write,
                                logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                bit expect_slverr = 1'b0, logic [31:0] expect_rdata = ID_EXPECTED,
                                longint expect_value = -1);  /*verilator no_inline_task*/
  string stimulus;
  string kind;
  string setup_phase;
  longint setup_cycle;
  longint last_reset;
  longint expected;
  longint ready_cycle;
  longint reset_ready;
  logic [31:0] rdata;
  logic [31:0] value;
  logic slverr;

  if (write) kind = $sformatf("write %h = %h", addr, data);
  else kind = $sformatf("read %h", addr);
  if (setup_in_reset) setup_phase = "in the last reset cycle";
  else setup_phase = "before reset";
  stimulus = $sformatf(
      "APB %s with the setup phase %s and %0d access cycles in reset",
      kind,
      setup_phase,
      reset_cycles
  );
  pause_poller();
  u_apb.lock.get(1);
  reset_ready = -1;
  ready_cycle = -1;

  if (setup_in_reset) begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (!rst_n && apb_pready && reset_ready < 0) reset_ready = cycle;
      @(posedge clk);
    end
  end else @(posedge clk);

  // Setup phase
  setup_cycle = cycle + 1;
  last_reset = setup_cycle + longint'(reset_cycles);
  expected = last_reset + 2;
  u_apb.drive_setup(write, addr, data);

  // Access phase held until PREADY, with reset from the first access cycle
  do begin
    @(negedge clk);
    if (!rst_n && apb_pready && reset_ready < 0) reset_ready = cycle;
    if (rst_n && apb_pready && cycle > setup_cycle) begin
      ready_cycle = cycle;
      rdata = apb_prdata;
      slverr = apb_pslverr;
    end
    @(posedge clk);
    u_apb.drive_access();
    rst_n <= cycle + 1 > last_reset;
  end while (ready_cycle < 0 && cycle < expected + APB_READY_WAIT);

  // A master may drop a transfer without PREADY only in reset
  if (ready_cycle < 0) begin
    rst_n <= 1'b0;
    @(posedge clk);
  end
  u_apb.drive_idle();
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  u_apb.lock.put(1);

  $display("cycle %0d: %s: setup in cycle %0d, reset up to cycle %0d, PREADY %s", cycle, stimulus,
           setup_cycle, last_reset, ready_cycle < 0 ? "never" : $sformatf("in cycle %0d",
                                                                          ready_cycle));
  if (reset_ready >= 0)
    fail($sformatf("%s: PREADY high in reset, in cycle %0d", stimulus, reset_ready));
  if (ready_cycle < 0) begin
    fail($sformatf(
         "%s: expected PREADY in cycle %0d (two after the last reset cycle %0d), seen none up to cycle %0d",
         stimulus,
         expected,
         last_reset,
         expected + APB_READY_WAIT
         ));
  end else begin
    if (ready_cycle != expected)
      fail($sformatf(
           "%s: expected PREADY in cycle %0d (two after the last reset cycle %0d), seen in cycle %0d",
           stimulus,
           expected,
           last_reset,
           ready_cycle
           ));
    if (slverr != expect_slverr)
      fail($sformatf(
           "%s: expected PSLVERR %0b on completion, seen %0b", stimulus, expect_slverr, slverr));
    if (!write && rdata != expect_rdata)
      fail($sformatf("%s: expected PRDATA %h, seen %h", stimulus, expect_rdata, rdata));
  end

  // A write cut by reset takes effect after it, and a refused one changes nothing
  if (write && expect_value != -2) begin
    reg_read(addr, value);
    if (value != (expect_value == -1 ? data : 32'(expect_value)))
      fail($sformatf(
           "%s: register reads %h after the transfer, expected %h",
           stimulus,
           value,
           expect_value == -1 ? data : 32'(expect_value)
           ));
  end
endtask

task automatic test_apb_reset();  /*verilator no_inline_task*/
  logic [31:0] value;

  reset_block(20);

  // Setup phase in reset
  for (int cycles = 0; cycles <= 2; cycles++) apb_across_reset(1'b1, cycles, 1'b0, REG_ID, '0);
  apb_across_reset(1'b1, 0, 1'b1, REG_MARKER_OFFSET, 32'h0000_1230);

  // Reset in the access phase
  for (int cycles = 1; cycles <= 6; cycles++) begin
    apb_across_reset(1'b0, cycles, 1'b0, REG_ID, '0);
    apb_across_reset(1'b0, cycles, 1'b1, REG_MARKER_OFFSET, 32'h0000_1240 + 32'(cycles));
  end

  // The host still gets plain transfers through
  reg_read(REG_ID, value);
  if (value != ID_EXPECTED) fail($sformatf("ID %h after the resets", value));
endtask

// Frame 0 has its references in time and frame 1 gets none, so frame 1's
// symbols 0 and 1 wait in the two symbol buffers and every later symbol is
// dropped at its first useful sample. At the first useful sample of symbol 20
// on channel 0, symbols 2 to 19 must already be counted. An ABORT then drops
// the symbols that wait, so frame 1's header counts every symbol it framed.
task automatic test_drop_count();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam int CHECK_SYMBOL = 20;
  localparam int LEAST_DROPS = CHECK_SYMBOL - 2;
  localparam longint ABORT_DELAY = 500;
  localparam longint BOUNDARY_CLEARANCE = 16;
  lh_scene scene;
  lh_radio_synth synth;
  frame_rec first;
  frame_rec held;
  frame_rec planned[$];
  logic [31:0] dropped;
  logic [31:0] irq_status;
  longint check_cycle;
  longint sample_at;
  int markers_before;
  int beats_before;
  int framed;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  scene = standard_scene(51);
  synth = new(scene);
  first = plan_frame(scene, synth, next_seq, 0, M, 0, 1'b0);
  next_seq++;
  frames.push_back(first);
  planned.push_back(first);
  held = expect_aborted(scene, M, 0);

  u_mapper_a.hold_from = M;
  u_mapper_a.hold = 1'b1;
  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  poll_enable = 1'b1;
  markers_before = marker_count;
  beats_before = marker_beats_seen;
  fork
    u_radio.run(scene, 0, M + CHECK_SYMBOL + 2);
  join_none
  wait (marker_count > markers_before);
  first.marker_cycle = last_marker_cycle;
  wait (marker_beats_seen > beats_before);
  watch_last_samples(planned);
  fork
    begin
      u_mapper_a.send_frame(scene, 0, M);
      u_mapper_a.send_frame(scene, M, M);
    end
  join_none

  // Nothing dropped while frame 0 runs
  wait_ch0_sample(first_useful_sample(scene, M));
  reg_read(REG_SYM_DROPPED, dropped);
  reg_read(REG_IRQ_STATUS, irq_status);
  if (dropped != 0 || (irq_status & IRQ_SYM_DROPPED_BIT) != 0)
    fail($sformatf(
         "frame 0 with its references in time: SYM_DROPPED %0d, IRQ_STATUS %h at the start of frame 1",
         dropped,
         irq_status
         ));

  // Frame 1, symbol 20
  wait_ch0_sample(first_useful_sample(scene, M + CHECK_SYMBOL));
  check_cycle = ch0_cycle[ch0_sample_beat(first_useful_sample(scene, M+CHECK_SYMBOL))];
  reg_read(REG_SYM_DROPPED, dropped);
  reg_read(REG_IRQ_STATUS, irq_status);
  $display(
      "cycle %0d: symbol %0d of frame 1 on channel 0 in cycle %0d, SYM_DROPPED %0d, IRQ_STATUS %h",
      cycle, CHECK_SYMBOL, check_cycle, dropped, irq_status);
  if (dropped < LEAST_DROPS || dropped > LEAST_DROPS + 1)
    fail($sformatf(
         "frame 1 references withheld, first useful sample of its symbol %0d on channel 0 in cycle %0d: expected SYM_DROPPED %0d or %0d (symbols 2 to %0d, and %0d if counted already), seen %0d",
         CHECK_SYMBOL,
         check_cycle,
         LEAST_DROPS,
         LEAST_DROPS + 1,
         CHECK_SYMBOL - 1,
         CHECK_SYMBOL,
         dropped
         ));
  if ((irq_status & IRQ_SYM_DROPPED_BIT) == 0)
    fail($sformatf(
         "frame 1 references withheld, first useful sample of its symbol %0d on channel 0 in cycle %0d: expected IRQ_STATUS.SYM_DROPPED set, seen IRQ_STATUS %h",
         CHECK_SYMBOL,
         check_cycle,
         irq_status
         ));

  // ABORT clear of any symbol start
  while (cycle < check_cycle + ABORT_DELAY) @(posedge clk);
  write_abort();
  framed = 0;
  for (int s = 0; s < M; s++) begin
    if (longint'(ch0_cycle.size()) <= ch0_sample_beat(first_useful_sample(scene, M + s))) break;
    sample_at = ch0_cycle[ch0_sample_beat(first_useful_sample(scene, M+s))];
    if (sample_at < abort_write_cycle) framed++;
    if (sample_at - abort_write_cycle <= BOUNDARY_CLEARANCE &&
        abort_write_cycle - sample_at <= BOUNDARY_CLEARANCE)
      fail($sformatf(
           "ABORT within %0d cycles of symbol %0d, so its outcome is open", BOUNDARY_CLEARANCE, s));
  end
  held.expect_dropped = framed;
  $display("cycle %0d: ABORT in cycle %0d with %0d symbols of frame 1 framed", cycle,
           abort_write_cycle, framed);
  finish_abort(held);
  stop_mapper();
  u_mapper_a.hold_from = -1;
  u_mapper_a.hold = 1'b0;
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M + framed, framed, 0, 0);
  if (first.header_dropped != 0 || held.header_dropped != framed)
    fail($sformatf(
         "headers count %0d and %0d dropped symbols, expected 0 and %0d",
         first.header_dropped,
         held.header_dropped,
         framed
         ));
endtask

function automatic string offset_text(longint offset);
  if (offset == 0) return "T";
  return offset > 0 ? $sformatf("T+%0d", offset) : $sformatf("T-%0d", -offset);
endfunction

// A scene whose reflectors stay inside the kept bins for every first range
// bin the commit test uses
function automatic lh_scene commit_scene(int unsigned seed);
  lh_scene scene;
  real bin_metres;
  scene = new(seed);
  bin_metres = lh_scene::SPEED_OF_LIGHT / (2.0 * FFT_N * scene.spacing_hz);
  scene.add_reflector(55.0 * bin_metres, -10.0, 10.0, 1'b1, 1'b1);
  scene.add_reflector(68.0 * bin_metres, 3.0, 10.0, 1'b1, 1'b1);
  scene.add_reflector(81.0 * bin_metres, 0.0, 10.0, 1'b1, 1'b1);
  scene.marker_offset = MARKER_OFFSET;
  scene.finish();
  return scene;
endfunction

// CTRL = ENABLE | COMMIT with RANGE_START changed, its access phase placed in
// each cycle from T - 2 to T + 2 of a frame start (T being the cycle in which
// channel 0 accepts the beat that holds the frame's first sample). Written
// before T the frame takes the new value. From T on it keeps the old one, and
// the frame after takes the new one. One run of frames covers every case. A
// case that misses its frame start is followed by a frame that shows the
// pending commit applied, because a RANGE_START written while the commit is
// pending would join it.
task automatic test_commit_start();  /*verilator no_inline_task*/
  localparam int M = 128;
  localparam longint WRITE_LEAD = 20_000;
  localparam longint PENDING_DELAY = 100;
  int values[$] = '{20, 7, 31, 12, 44, 5};
  int delta_from;
  int delta_to;
  int cases;
  int num_frames;
  int case_frame[$];
  int starts[$];
  longint deltas[$];
  int expected;
  longint frame_start[$];
  lh_scene scene;
  lh_radio_synth synth;
  frame_rec planned[$];
  int markers_before;
  int beats_before;

  if (!$value$plusargs("delta_from=%d", delta_from)) delta_from = -2;
  if (!$value$plusargs("delta_to=%d", delta_to)) delta_to = 2;
  cases = delta_to - delta_from + 1;
  if (cases < 1 || cases >= values.size()) begin
    fail($sformatf(
         "COMMIT offsets %0d to %0d: 1 to %0d cases", delta_from, delta_to, values.size() - 1));
    return;
  end

  // Frame of each case and first range bin of each frame
  starts.push_back(values[0]);
  for (int i = 0; i < cases; i++) begin
    deltas.push_back(delta_from + i);
    case_frame.push_back(starts.size());
    if (deltas[i] < 0) starts.push_back(values[i+1]);
    else begin
      starts.push_back(values[i]);
      starts.push_back(values[i+1]);
    end
  end
  if (deltas[cases-1] < 0) starts.push_back(values[cases]);
  num_frames = starts.size();

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  scene = commit_scene(53);
  foreach (values[i])
    for (int p = 0; p < NUM_TARGETS; p++)
      if (scene.expected_row(p, values[i]) < 2 || scene.expected_row(p, values[i]) > RANGE_BINS - 3)
        fail($sformatf("reflector %0d outside the kept bins from bin %0d", p, values[i]));
  synth = new(scene);
  for (int k = 0; k < num_frames; k++) begin
    frame_rec f;
    f = plan_frame(scene, synth, next_seq, k * M, M, starts[k], 1'b0);
    next_seq++;
    frames.push_back(f);
    planned.push_back(f);
  end
  $display("cycle %0d: %0d frames planned, first range bins %p", cycle, num_frames, starts);

  reg_write(REG_MARKER_OFFSET, 32'(scene.marker_offset));
  reg_write(REG_RANGE_START, 32'(values[0]));
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  poll_enable = 1'b1;
  markers_before = marker_count;
  beats_before = marker_beats_seen;

  fork
    u_radio.run(scene, 0, num_frames * M - 1);

    begin : mapper
      wait (marker_count > markers_before);
      foreach (planned[i]) planned[i].marker_cycle = last_marker_cycle;
      wait (marker_beats_seen > beats_before);
      watch_last_samples(planned);
      for (int k = 0; k < num_frames; k++) u_mapper_a.send_frame(scene, k * M, M);
    end

    begin : control
      longint start_sample;
      longint predicted;
      longint done_cycle;
      logic [31:0] status;
      logic slverr;
      int frame;

      wait (marker_beats_seen > beats_before);
      wait (longint'(ch0_cycle.size()) > marker_beat);
      for (int i = 0; i < cases; i++) begin
        frame = case_frame[i];
        start_sample = longint'(scene.marker_offset) + scene.symbol_start(frame * M);

        // With no gaps and no skew channel 0 takes a beat every five cycles
        predicted = ch0_cycle[marker_beat] + 5 * (ch0_sample_beat(start_sample) - marker_beat);
        while (cycle < predicted - WRITE_LEAD) @(posedge clk);
        reg_read(REG_STATUS, status);
        if ((status & STATUS_COMMIT_BIT) != 0)
          fail($sformatf(
               "frame %0d: COMMIT still pending before the next case, STATUS %h", frame - 1, status
               ));
        reg_write(REG_RANGE_START, 32'(values[i+1]));

        pause_poller();
        apb_write_at(REG_CTRL, CTRL_RUN_COMMIT, predicted + deltas[i], done_cycle, slverr);
        wait_ch0_sample(start_sample);
        @(posedge clk);
        frame_start.push_back(ch0_cycle[ch0_sample_beat(start_sample)]);
        $display(
            "cycle %0d: RANGE_START %0d to %0d, COMMIT written in cycle %0d, frame %0d starts in cycle %0d",
            cycle, values[i], values[i+1], commit_write_cycle, frame, frame_start[i]);
        if (slverr) fail($sformatf("frame %0d: CTRL write got PSLVERR", frame));
        if (commit_write_cycle != frame_start[i] + deltas[i])
          fail($sformatf(
               "frame %0d: COMMIT landed in %s instead of %s, so the case is not covered",
               frame,
               offset_text(
                   commit_write_cycle - frame_start[i]
               ),
               offset_text(
                   deltas[i]
               )
               ));

        // A commit that missed the frame start waits for the next one
        while (cycle < commit_write_cycle + PENDING_DELAY) @(posedge clk);
        reg_read(REG_STATUS, status);
        if (((status & STATUS_COMMIT_BIT) != 0) != (deltas[i] >= 0))
          fail($sformatf(
               "COMMIT in %s of frame %0d (T = cycle %0d): expected STATUS.COMMIT_PENDING %0b after the frame start, seen STATUS %h",
               offset_text(
                   deltas[i]
               ),
               frame,
               frame_start[i],
               deltas[i] >= 0,
               status
               ));
        poll_enable = 1'b1;
      end

      // ENABLE cleared once the last frame has started
      wait_ch0_sample(longint'(scene.marker_offset) + scene.symbol_start((num_frames - 1) * M));
      repeat (100) @(posedge clk);
      reg_write(REG_CTRL, 0);
    end
  join

  wait_frames_checked(DRAIN_LIMIT);
  check_counters(num_frames * M, 0, 0, 0);

  // The headers of the frame at each COMMIT, and of the frame after a late one
  for (int i = 0; i < cases; i++) begin
    for (int k = case_frame[i]; k <= case_frame[i] + (deltas[i] >= 0 ? 1 : 0); k++) begin
      frame_rec f;
      f = frames[k];
      expected = starts[k];
      if (!f.map_done || !f.list_done) continue;
      if (f.map_words[6] != 32'(expected) || f.list_words[6] != 32'(expected))
        fail($sformatf(
             "RANGE_START %0d committed, %0d written, COMMIT in %s of frame %0d (T = cycle %0d): frame %0d expected RANGE_START %0d, seen %0d in the map header and %0d in the list header",
             values[i],
             values[i+1],
             offset_text(
                 deltas[i]
             ),
             case_frame[i],
             frame_start.size() > i ? frame_start[i] : -1,
             k,
             expected,
             f.map_words[6],
             f.list_words[6]
             ));
    end
  end
endtask
