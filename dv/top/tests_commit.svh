// Commit, frame context and base refusal around a frame start, read back to back

localparam int COMMIT_M = 128;
localparam int COMMIT_FIRST_OFFSET = 401;
localparam int COMMIT_CANCEL_READS = 40;
localparam logic [31:0] CT_BASE_ALT = CT_BASE[31:0] ^ 32'h0010_0000;

// One APB transfer with its access phase in a given cycle, and what came back
class timed_transfer;
  bit write;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  longint access_cycle;
  logic [31:0] rdata = '0;
  longint done_cycle = -1;
  logic slverr = 1'b0;
endclass

function automatic timed_transfer timed_read(logic [APB_ADDR_W-1:0] addr, longint access_cycle);
  timed_transfer transfer;
  transfer = new();
  transfer.write = 1'b0;
  transfer.addr = addr;
  transfer.wdata = '0;
  transfer.access_cycle = access_cycle;
  return transfer;
endfunction

function automatic timed_transfer timed_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                              longint access_cycle);
  timed_transfer transfer;
  transfer = timed_read(addr, access_cycle);
  transfer.write = 1'b1;
  transfer.wdata = data;
  return transfer;
endfunction

function automatic string transfer_kind(bit write);
  if (write) return "write";
  return "read";
endfunction

function automatic string reg_name(logic [APB_ADDR_W-1:0] addr);
  case (addr)
    REG_CTRL: return "CTRL";
    REG_STATUS: return "STATUS";
    REG_FRAME_SEQ: return "FRAME_SEQ";
    REG_CT_BASE_LO: return "CT_BASE_LO";
    default: return $sformatf("%h", addr);
  endcase
endfunction

// Transfers placed in their access cycles, in order. Two transfers two
// cycles apart run back to back, the second's setup phase in the first's
// last cycle. Apart from apb_transfer_at, which places one transfer and
// then holds the port idle for a cycle, this can put a setup phase right
// after an access phase. A transfer that cannot be placed (too late, or
// PREADY late) is a failure, because its case is then not covered.
task automatic apb_transfers_at(timed_transfer transfers[$]);  /*verilator no_inline_task*/
  timed_transfer transfer;
  if (transfers.size() == 0) return;
  while (cycle < transfers[0].access_cycle - APB_LOCK_LEAD) @(posedge clk);
  u_apb.lock.get(1);

  foreach (transfers[i]) begin
    transfer = transfers[i];
    if (cycle > transfer.access_cycle - 2)
      fail($sformatf(
           "%s %s for cycle %0d placed too late, setup phase in cycle %0d",
           transfer_kind(
               transfer.write
           ),
           reg_name(
               transfer.addr
           ),
           transfer.access_cycle,
           cycle + 1
           ));
    if (cycle < transfer.access_cycle - 2) begin
      u_apb.drive_idle();
      while (cycle < transfer.access_cycle - 2) @(posedge clk);
    end
    apb_drive_transfer(transfer.write, transfer.addr, transfer.wdata, transfer.access_cycle,
                       transfer.rdata, transfer.done_cycle, transfer.slverr);
    if (transfer.done_cycle != transfer.access_cycle)
      fail($sformatf(
           "%s %s with its access phase in cycle %0d ended %s, so the case is not covered",
           transfer_kind(
               transfer.write
           ),
           reg_name(
               transfer.addr
           ),
           transfer.access_cycle,
           transfer.done_cycle < 0 ? "without PREADY" : $sformatf(
               "in cycle %0d", transfer.done_cycle
           )
           ));
    if (!transfer.write && transfer.slverr)
      fail($sformatf("read %s in cycle %0d: PSLVERR", reg_name(transfer.addr), transfer.done_cycle
           ));
  end
  u_apb.drive_idle();
  @(posedge clk);
  u_apb.lock.put(1);
endtask

// Reads of one or more registers in turn, back to back from a setup cycle
function automatic void queue_reads(ref timed_transfer transfers[$],
                                    input logic [APB_ADDR_W-1:0] addrs[$], longint first_setup,
                                    int count);
  for (int i = 0; i < count; i++)
  transfers.push_back(timed_read(addrs[i%addrs.size()], first_setup + 1 + 2 * longint'(i)));
endfunction

function automatic logic [NUM_CTX-1:0] ctx_live(logic [31:0] status);
  return status[STATUS_CTX_LIVE_LSB+:NUM_CTX];
endfunction

// Frame start of the run on channel 0, seen after the fact, against the
// cycle that the transfers were placed around
task automatic check_start_seen(longint start_sample, longint t_pred, string what,
                                output longint t_seen);  /*verilator no_inline_task*/
  wait_ch0_sample(start_sample);
  @(posedge clk);
  t_seen = ch0_cycle[ch0_sample_beat(start_sample)];
  if (t_seen != t_pred)
    fail($sformatf(
         "%s: frame start T in cycle %0d, predicted %0d, so the case is not covered",
         what,
         t_seen,
         t_pred
         ));
endtask

// Defect case. COMMIT is pending during frame 0, and CTRL = ABORT lands in
// T of frame 1, which therefore does not start. CTRL and STATUS are then
// read back to back from T + 1 on: COMMIT and COMMIT_PENDING must read 1
// in every read, ENABLE 0, and neither CTX_LIVE nor FRAME_SEQ may show
// frame 1. A RANGE_START written while the block is idle joins the pending
// commit, so the frame of the next run shows that value, where a commit
// applied at the cancelled start would show the one before.
task automatic test_commit_cancel();  /*verilator no_inline_task*/
  localparam int M = COMMIT_M;
  int values[$] = '{20, 7, 31};
  lh_scene scene;
  lh_radio_synth synth;
  frame_rec first;
  frame_rec next_run;
  frame_rec watch[$];
  timed_transfer transfers[$];
  timed_transfer reads[$];
  logic [APB_ADDR_W-1:0] rotation[$] = '{REG_CTRL, REG_STATUS};
  logic [NUM_CTX-1:0] live_before;
  longint start_sample;
  longint t_pred;
  longint t_seen;
  string what;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = '{default: 0};
  scene = commit_scene(83);
  check_rows(scene, values);
  synth = new(scene);

  // Frame 0 with COMMIT written during it
  first = plan_frame(scene, synth, next_seq, 0, M, values[0], 1'b0);
  next_seq++;
  first.any_dropped = 1'b1;
  first.trailing_drops = 1'b1;
  frames.push_back(first);
  watch.push_back(first);
  reg_write(REG_RANGE_START, 32'(values[0]));
  reg_write(REG_FRAME_CFG, frame_cfg(M));
  probe_start(scene, CTRL_RUN_COMMIT, M - 1, M, watch);
  wait_ch0_sample(longint'(scene.marker_offset));
  repeat (100) @(posedge clk);
  check_pending(1'b0, 1, "frame 0 started");
  reg_write(REG_RANGE_START, 32'(values[1]));
  reg_write(REG_CTRL, CTRL_RUN_COMMIT);
  check_pending(1'b1, 1, "CTRL = ENABLE | COMMIT written during frame 0");

  // ABORT in T of frame 1, then reads from T + 1
  start_sample = longint'(scene.marker_offset) + scene.symbol_start(M);
  t_pred = predict_ch0(start_sample);
  while (cycle < t_pred - 3000) @(posedge clk);
  pause_poller();
  transfers.push_back(timed_read(REG_FRAME_SEQ, t_pred - 4));
  transfers.push_back(timed_read(REG_STATUS, t_pred - 2));
  transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred));
  queue_reads(reads, rotation, t_pred + 1, COMMIT_CANCEL_READS);
  reads.push_back(timed_read(REG_FRAME_SEQ, reads[$].access_cycle + 2));
  foreach (reads[i]) transfers.push_back(reads[i]);
  apb_transfers_at(transfers);
  check_start_seen(start_sample, t_pred, "frame 1", t_seen);
  if (abort_write_cycle != t_seen)
    fail($sformatf(
         "ABORT landed in %s of frame 1 instead of T, so the case is not covered",
         offset_text(
             abort_write_cycle - t_seen
         )
         ));

  live_before = ctx_live(transfers[1].rdata);
  $display(
      "cycle %0d: ABORT in cycle %0d, frame 1 T = cycle %0d, before it FRAME_SEQ %0d STATUS %h",
      cycle, abort_write_cycle, t_seen, transfers[0].rdata, transfers[1].rdata);
  if (transfers[0].rdata != 32'(first.seq) || !transfers[1].rdata[STATUS_COMMIT_PENDING] ||
      $countones(
          live_before
      ) != 1)
    fail($sformatf(
         "frame 0 running, COMMIT pending: expected FRAME_SEQ %0d, COMMIT_PENDING 1 and one live context before T of frame 1, seen FRAME_SEQ %0d STATUS %h",
         first.seq,
         transfers[0].rdata,
         transfers[1].rdata
         ));
  foreach (reads[i]) begin
    timed_transfer read;
    read = reads[i];
    what = $sformatf(
        "COMMIT pending and ABORT in T of frame 1, %s read with its setup phase in %s",
        reg_name(
            read.addr
        ),
        offset_text(
            read.access_cycle - 1 - t_seen
        )
    );
    case (read.addr)
      REG_CTRL:
      if (!read.rdata[CTRL_COMMIT] || read.rdata[CTRL_ENABLE] || read.rdata[CTRL_ABORT])
        fail($sformatf("%s: expected COMMIT 1, ENABLE 0, ABORT 0, seen CTRL %h", what, read.rdata));
      REG_STATUS:
      if (!read.rdata[STATUS_COMMIT_PENDING] || ctx_live(read.rdata) != live_before)
        fail($sformatf(
             "%s: expected COMMIT_PENDING 1 and CTX_LIVE %b (frame 0 alone), seen STATUS %h",
             what,
             live_before,
             read.rdata
             ));
      default:
      if (read.rdata != 32'(first.seq))
        fail($sformatf(
             "%s: expected FRAME_SEQ %0d (frame 1 took none), seen %0d", what, first.seq, read.rdata
             ));
    endcase
  end

  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  $display("frame 0 header counts %0d dropped symbols", first.header_dropped);
  if (first.header_dropped < 1 || first.header_dropped > 2)
    fail($sformatf(
         "ABORT in T of frame 1: expected frame 0 to count its last symbol, or its last two, as dropped, seen %0d",
         first.header_dropped
         ));
  check_pending(1'b1, 0, "idle after the cancelled frame start");

  // Next run, started with ENABLE alone
  reg_write(REG_RANGE_START, 32'(values[2]));
  next_run = expect_aborted(scene, M, 0);
  next_run.range_start = values[2];
  watch.delete();
  watch.push_back(next_run);
  probe_start(scene, CTRL_RUN, 0, 0, watch);
  start_sample = longint'(scene.marker_offset);
  t_pred = predict_ch0(start_sample);
  pause_poller();
  transfers.delete();
  transfers.push_back(timed_read(REG_CTRL, t_pred - 1));
  transfers.push_back(timed_read(REG_STATUS, t_pred + 1));
  transfers.push_back(timed_read(REG_CTRL, t_pred + PROBE_STATUS_AT));
  transfers.push_back(timed_read(REG_STATUS, t_pred + PROBE_STATUS_AT + 2));
  transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred + PROBE_ABORT_AT));
  apb_transfers_at(transfers);
  check_start_seen(start_sample, t_pred, "first frame of the next run", t_seen);
  $display("cycle %0d: next run, T = cycle %0d, CTRL %h STATUS %h before, CTRL %h STATUS %h after",
           cycle, t_seen, transfers[0].rdata, transfers[1].rdata, transfers[2].rdata,
           transfers[3].rdata);
  if (!transfers[0].rdata[CTRL_COMMIT] || !transfers[1].rdata[STATUS_COMMIT_PENDING])
    fail($sformatf(
         "next run: expected the commit pending up to T, seen CTRL %h in T - 2 and STATUS %h in T",
         transfers[0].rdata,
         transfers[1].rdata
         ));
  if (transfers[2].rdata[CTRL_COMMIT] || transfers[3].rdata[STATUS_COMMIT_PENDING])
    fail($sformatf(
         "next run: expected the commit applied at its frame start, seen CTRL %h and STATUS %h after it",
         transfers[2].rdata,
         transfers[3].rdata
         ));
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  check_counters(M, -1, 0, 0);
endtask

// First frame of a run, probed at its start T: the given registers read in
// turn from first_setup on, and an ABORT in T + 100 so that the frame ends
// with headers only. The run commits a new RANGE_START, so the frame's
// headers show that it took the commit.
task automatic ctx_start_case(lh_scene scene, int skew[NUM_CH], int range_start,
                              logic [APB_ADDR_W-1:0] addrs[$], longint first_setup,
                              int count);  /*verilator no_inline_task*/
  frame_rec probed;
  frame_rec watch[$];
  timed_transfer transfers[$];
  logic [NUM_CTX-1:0] live_new;
  longint start_sample;
  longint t_pred;
  longint t_seen;
  longint setup;
  int old_seq;
  string what;

  u_radio.skew = skew;
  old_seq = next_seq - 1;
  probed = expect_aborted(scene, COMMIT_M, 0);
  probed.range_start = range_start;
  watch.push_back(probed);
  reg_write(REG_RANGE_START, 32'(range_start));
  probe_start(scene, CTRL_RUN_COMMIT, 0, 0, watch);
  start_sample = longint'(scene.marker_offset);
  t_pred = predict_ch0(start_sample);
  pause_poller();
  queue_reads(transfers, addrs, t_pred + first_setup, count);
  transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred + PROBE_ABORT_AT));
  apb_transfers_at(transfers);
  check_start_seen(start_sample, t_pred, $sformatf("frame %0d", probed.seq), t_seen);

  live_new = '0;
  for (int i = 0; i < count; i++) begin
    timed_transfer read;
    bit shows_new;
    read = transfers[i];
    setup = read.access_cycle - 1 - t_seen;
    what = $sformatf(
        "first frame of a run (sequence number %0d, %s), %s read with its setup phase in %s",
        probed.seq,
        skew_text(
            skew
        ),
        reg_name(
            read.addr
        ),
        offset_text(
            setup
        )
    );
    $display("%s: %h", what, read.rdata);
    shows_new = setup >= 2;
    if (read.addr == REG_FRAME_SEQ) begin
      if (read.rdata != 32'(shows_new ? probed.seq : old_seq))
        fail($sformatf(
             "%s: expected FRAME_SEQ %0d, seen %0d",
             what,
             shows_new ? probed.seq : old_seq,
             read.rdata
             ));
      continue;
    end
    if (!shows_new && ctx_live(read.rdata) != 0)
      fail($sformatf(
           "%s: expected CTX_LIVE 0 (no context live before the run), seen STATUS %h",
           what,
           read.rdata
           ));
    if (shows_new && $countones(ctx_live(read.rdata)) != 1)
      fail($sformatf(
           "%s: expected CTX_LIVE with the frame's context, seen STATUS %h", what, read.rdata));
    if (shows_new && live_new == 0) live_new = ctx_live(read.rdata);
    if (setup <= 0 && !read.rdata[STATUS_COMMIT_PENDING])
      fail($sformatf("%s: expected COMMIT_PENDING 1 up to T, seen STATUS %h", what, read.rdata));
    if (shows_new && read.rdata[STATUS_COMMIT_PENDING])
      fail($sformatf(
           "%s: expected COMMIT_PENDING 0 once the frame has taken its snapshot, seen STATUS %h",
           what,
           read.rdata
           ));
  end

  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  if (live_new != 0 && probed.ctx >= 0 && live_new != NUM_CTX'(1) << probed.ctx)
    fail($sformatf(
         "frame %0d: CTX_LIVE %b from T + 2, but its headers were written at context %0d",
         probed.seq,
         live_new,
         probed.ctx
         ));
endtask

// First frame of a run with COMMIT pending and ABORT in T, so the frame does
// not start. The given registers are read in turn from first_setup on, and
// no read may show the cancelled frame or the commit applied.
task automatic ctx_cancel_case(lh_scene scene, logic [APB_ADDR_W-1:0] addrs[$], longint first_setup,
                               int count);  /*verilator no_inline_task*/
  frame_rec none[$];
  timed_transfer transfers[$];
  longint start_sample;
  longint t_pred;
  longint t_seen;
  int old_seq;
  string what;

  u_radio.skew = '{default: 0};
  old_seq = next_seq - 1;
  probe_start(scene, CTRL_RUN_COMMIT, 0, 0, none);
  start_sample = longint'(scene.marker_offset);
  t_pred = predict_ch0(start_sample);
  pause_poller();
  transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred));
  queue_reads(transfers, addrs, t_pred + first_setup, count);
  apb_transfers_at(transfers);
  check_start_seen(start_sample, t_pred, "cancelled first frame of a run", t_seen);
  if (abort_write_cycle != t_seen)
    fail($sformatf(
         "ABORT landed in %s instead of T, so the case is not covered",
         offset_text(
             abort_write_cycle - t_seen
         )
         ));

  for (int i = 1; i < transfers.size(); i++) begin
    timed_transfer read;
    read = transfers[i];
    what = $sformatf(
        "COMMIT pending and ABORT in T of a run's first frame, %s read with its setup phase in %s",
        reg_name(
            read.addr
        ),
        offset_text(
            read.access_cycle - 1 - t_seen
        )
    );
    case (read.addr)
      REG_CTRL:
      if (!read.rdata[CTRL_COMMIT] || read.rdata[CTRL_ENABLE])
        fail($sformatf("%s: expected COMMIT 1 and ENABLE 0, seen CTRL %h", what, read.rdata));
      REG_STATUS:
      if (!read.rdata[STATUS_COMMIT_PENDING] || ctx_live(read.rdata) != 0)
        fail($sformatf(
             "%s: expected COMMIT_PENDING 1 and CTX_LIVE 0, seen STATUS %h", what, read.rdata));
      default:
      if (read.rdata != 32'(old_seq))
        fail($sformatf(
             "%s: expected FRAME_SEQ %0d (the cancelled frame takes none), seen %0d",
             what,
             old_seq,
             read.rdata
             ));
    endcase
  end
  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
endtask

// STATUS.CTX_LIVE, FRAME_SEQ and COMMIT_PENDING read back to back around
// the start T of a run's first frame. A frame that starts takes its context,
// sequence number and snapshot at the end of T + 1, so reads set up in T + 1
// or earlier show the state before it and reads from T + 2 on show the
// frame. A start cancelled by ABORT in T never shows.
task automatic test_ctx_start();  /*verilator no_inline_task*/
  localparam int READS = 4;
  localparam int CANCEL_READS = 20;
  logic [APB_ADDR_W-1:0] status_only[$] = '{REG_STATUS};
  logic [APB_ADDR_W-1:0] seq_only[$] = '{REG_FRAME_SEQ};
  logic [APB_ADDR_W-1:0] ctrl_only[$] = '{REG_CTRL};
  int values[$] = '{9, 14, 23, 30, 41, 52, 63};
  int flat[NUM_CH] = '{default: 0};
  int early[NUM_CH] = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  lh_scene scene;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = flat;
  scene = standard_scene(85);
  scene.marker_offset = COMMIT_FIRST_OFFSET;
  reg_write(REG_FRAME_CFG, frame_cfg(COMMIT_M));

  // Frame 0, so that FRAME_SEQ moves at the probed starts
  ctx_start_case(scene, flat, values[0], seq_only, 10, 1);

  // Both phases of each register, with and without skew
  ctx_start_case(scene, flat, values[1], status_only, -2, READS);
  ctx_start_case(scene, flat, values[2], status_only, -1, READS);
  ctx_start_case(scene, flat, values[3], seq_only, -2, READS);
  ctx_start_case(scene, flat, values[4], seq_only, -1, READS);
  ctx_start_case(scene, early, values[5], status_only, -1, READS);
  ctx_start_case(scene, early, values[6], seq_only, -2, READS);

  // Cancelled starts, every register in both phases
  ctx_cancel_case(scene, status_only, 1, CANCEL_READS);
  ctx_cancel_case(scene, status_only, 2, CANCEL_READS);
  ctx_cancel_case(scene, seq_only, 1, CANCEL_READS);
  ctx_cancel_case(scene, seq_only, 2, CANCEL_READS);
  ctx_cancel_case(scene, ctrl_only, 1, CANCEL_READS);
  ctx_cancel_case(scene, ctrl_only, 2, CANCEL_READS);

  // The next start takes the next sequence number
  ctx_start_case(scene, flat, values[0], seq_only, 10, 1);
  check_counters(0, 0, 0, 0);
endtask

// Base register writes with their access cycles at given offsets from the
// start T of a run's first frame, with the contexts of every earlier frame
// released. The writes carry another base and the base in turn, so the
// read-back after the run shows the last write taken. With abort_first the
// frame is cancelled by ABORT in T.
task automatic base_start_case(lh_scene scene, int skew[NUM_CH], bit abort_first,
                               longint offsets[$], bit refused[$]);  /*verilator no_inline_task*/
  frame_rec probed;
  frame_rec watch[$];
  timed_transfer transfers[$];
  timed_transfer writes[$];
  logic [31:0] expected;
  logic [31:0] value;
  longint start_sample;
  longint t_pred;
  longint t_seen;
  string what;
  string run_kind;

  u_radio.skew = skew;
  if (abort_first) run_kind = "cancelled by ABORT in T";
  else run_kind = "started";
  wait_status(STATUS_IDLE_BIT, STATUS_IDLE_BIT, DRAIN_LIMIT, "STATUS.IDLE before the run");
  reg_read(REG_CT_BASE_LO, value);
  if (value != CT_BASE[31:0]) fail($sformatf("CT_BASE_LO %h before the run", value));
  if (!abort_first) begin
    probed = expect_aborted(scene, COMMIT_M, 0);
    watch.push_back(probed);
  end
  probe_start(scene, CTRL_RUN, 0, 0, watch);
  start_sample = longint'(scene.marker_offset);
  t_pred = predict_ch0(start_sample);
  pause_poller();
  if (abort_first) transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred));
  expected = CT_BASE[31:0];
  foreach (offsets[i]) begin
    writes.push_back(
        timed_write(REG_CT_BASE_LO, i % 2 == 0 ? CT_BASE_ALT : CT_BASE[31:0], t_pred + offsets[i]));
    transfers.push_back(writes[i]);
    if (!refused[i]) expected = writes[i].wdata;
  end
  if (!abort_first)
    transfers.push_back(timed_write(REG_CTRL, CTRL_ABORT_WRITE, t_pred + PROBE_ABORT_AT));
  apb_transfers_at(transfers);
  check_start_seen(start_sample, t_pred, "first frame of a run", t_seen);
  if (abort_first && abort_write_cycle != t_seen)
    fail($sformatf(
         "ABORT landed in %s instead of T, so the case is not covered",
         offset_text(
             abort_write_cycle - t_seen
         )
         ));

  foreach (writes[i]) begin
    what = $sformatf(
        "run's first frame %s, %s, CT_BASE_LO = %h with its access cycle in %s",
        run_kind,
        skew_text(
            skew
        ),
        writes[i].wdata,
        offset_text(
            offsets[i]
        )
    );
    $display("%s: PSLVERR %0b", what, writes[i].slverr);
    if (refused[i] && !writes[i].slverr)
      fail($sformatf(
           "%s: expected PSLVERR (the frame's context counts as live from T + 1), seen none", what
           ));
    if (!refused[i] && writes[i].slverr)
      fail($sformatf("%s: expected no PSLVERR (no context live), seen PSLVERR", what));
  end

  wait (!u_radio.busy);
  wait_frames_checked(DRAIN_LIMIT);
  reg_read(REG_CT_BASE_LO, value);
  if (value != expected)
    fail($sformatf(
         "run's first frame %s, %s: CT_BASE_LO %h after the run, expected %h from the writes taken",
         run_kind,
         skew_text(
             skew
         ),
         value,
         expected
         ));
  reg_write(REG_CT_BASE_LO, CT_BASE[31:0]);
endtask

// Base writes around the start T of a run's first frame: taken in T,
// refused from T + 1, and taken right after an ABORT in T
task automatic test_base_start();  /*verilator no_inline_task*/
  int flat[NUM_CH] = '{default: 0};
  int early[NUM_CH] = '{0, PROBE_SKEW, PROBE_SKEW, PROBE_SKEW};
  lh_scene scene;

  start_block();
  u_radio.gap_percent = 0;
  u_radio.skew = flat;
  scene = standard_scene(87);
  scene.marker_offset = COMMIT_FIRST_OFFSET;
  reg_write(REG_RANGE_START, 32'h0);
  reg_write(REG_FRAME_CFG, frame_cfg(COMMIT_M));
  reg_write(REG_CTRL, CTRL_COMMIT_WRITE);

  base_start_case(scene, flat, 1'b0, '{0, 2}, '{1'b0, 1'b1});
  base_start_case(scene, flat, 1'b0, '{1, 3}, '{1'b1, 1'b1});
  base_start_case(scene, early, 1'b0, '{0, 2}, '{1'b0, 1'b1});
  base_start_case(scene, early, 1'b0, '{1, 3}, '{1'b1, 1'b1});
  base_start_case(scene, flat, 1'b1, '{2, 4}, '{1'b0, 1'b0});
  check_counters(0, 0, 0, 0);
endtask
