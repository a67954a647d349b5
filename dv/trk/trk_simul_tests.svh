// Simultaneous requests, swept cycle by cycle around port events

// Every run of a sweep starts from reset with a memory of fixed latency and
// no backpressure, so a run repeats the probe run cycle for cycle up to the
// swept access. The access is placed from the events of the probe run.
localparam int SWEEP_LATENCY = 12;
localparam longint unsigned SWEEP_TIME = 64'd7_000_000_000;
localparam logic [31:0] SWEEP_TRACK_CFG = 32'h0000_0522;
localparam logic [23:0] SWEEP_P0_RANGE = 24'h02_0000;
localparam logic [31:0] SWEEP_ID_NEXT = 32'h0000_1234;

typedef enum {
  SW_PUSH_FULL,
  SW_PUSH_ONE,
  SW_W1C,
  SW_COUNT_READ,
  SW_COUNT_CLEAR,
  SW_ABORT_END,
  SW_CFG_START,
  SW_ABORT_COMMIT,
  SW_ABORT_FINAL,
  SW_STATUS_END,
  SW_CLEAR_END,
  SW_ID_NEXT_END,
  SW_W1C_HEADER_ERROR,
  SW_W1C_ENTRY_ERROR,
  SW_BIRTHS_READ,
  SW_DELETIONS_READ,
  SW_REFUSED_READ,
  SW_AXI_ERRORS_READ
} sweep_kind_e;

// Port events of one run, as edges after the release of reset, 0 when unseen
typedef struct {
  longint final_b;
  longint final_aw;
  longint final_w;
  longint irq;
  longint next_ar;
  longint entry_aw;
  longint second_r;
} sweep_events_t;

typedef struct {
  int offset;
  int outcome;
} sweep_point_t;

longint restart_cycle = 0;

// Targets added to every sweep list, to fill the table
int sweep_fill = 0;

function automatic void sweep_memory();  /*verilator no_inline_task*/
  u_mem.set_latency(SWEEP_LATENCY, SWEEP_LATENCY);
  u_mem.set_ready(100, 100, 100);
  u_mem.set_valid(100, 100);
endfunction

function automatic void default_memory();  /*verilator no_inline_task*/
  u_mem.set_latency(2, 20);
  u_mem.set_ready(75, 75, 75);
  u_mem.set_valid(90, 90);
endfunction

task automatic sweep_restart(lh_trk_model model);  /*verilator no_inline_task*/
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  restart_cycle = cycle;
  @(posedge clk);
  clear_bursts();
  watch_clear();
  watch_on = 1'b1;
  model.reset();
  cfg_regs = lh_trk_model::cfg_reset();
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
endtask

// Lists of fixed content and time stamps. Job 0 starts six tracks, job 1
// keeps four, loses two and starts two, and the later jobs start one more
// each. With a fill of 58 job 0 fills the table, and job 1 has three
// candidates for two free slots.
function automatic lh_trk_job_in sweep_list(int job);  /*verilator no_inline_task*/
  lh_trk_job_in in = new_list(100 + job, SWEEP_TIME + 64'(job) * 64'd1_000_000);
  int kept = (job == 0) ? 6 : 4;
  for (int i = 0; i < kept; i++) add_entry(in, 10 + 6 * i, 0, 1.0e6 + 1000.0 * i);
  for (int i = 0; i < sweep_fill; i++) add_entry(in, 160 + 3 * (i % 29), 16 + 16 * (i / 29), 5.0e5);
  if (job >= 1 && sweep_fill > 0) add_entry(in, 200, 0, 2.0e5);
  if (job >= 1) begin
    add_entry(in, 100, 40, 3.0e5);
    add_entry(in, 110, 40, 3.1e5);
  end
  if (job >= 2) add_entry(in, 130 + 10 * job, 0, 2.0e5);
  seal(in);
  return in;
endfunction

function automatic lh_trk_model model_copy(lh_trk_model from);  /*verilator no_inline_task*/
  lh_trk_model copy = new();
  copy.cfg = from.cfg;
  copy.tracks = from.tracks;
  copy.live = from.live;
  copy.has_last_ts = from.has_last_ts;
  copy.last_ts = from.last_ts;
  copy.id_next = from.id_next;
  return copy;
endfunction

function automatic bit ran(job_addr_t a);  /*verilator no_inline_task*/
  return reads_from(a.list, a.list + LIST_BYTES) != 0 ||
      writes_from(a.track, a.track + TRACK_LIST_BYTES) != 0;
endfunction

function automatic longint first_ar_at(longint unsigned addr);  /*verilator no_inline_task*/
  foreach (ar_seen[i]) if (ar_seen[i].addr == addr) return ar_seen[i].cycle - restart_cycle;
  return 0;
endfunction

// B of the last header write at a track list, relative to the restart
function automatic longint final_b_at(longint unsigned track);  /*verilator no_inline_task*/
  longint at = 0;
  foreach (aw_seen[i])
    if (aw_seen[i].addr == track && i < b_seen.size()) at = b_seen[i] - restart_cycle;
  return at;
endfunction

function automatic sweep_events_t sweep_events(job_addr_t a, job_addr_t b);  /*verilator no_inline_task*/
  sweep_events_t ev = '{default: 0};
  int header_reads = 0;
  foreach (aw_seen[i]) begin
    longint at = aw_seen[i].cycle - restart_cycle;
    if (aw_seen[i].addr == a.track) begin
      ev.final_aw = at;
      ev.final_w  = (i < w_first_seen.size()) ? w_first_seen[i] - restart_cycle : 0;
      ev.final_b  = (i < b_seen.size()) ? b_seen[i] - restart_cycle : 0;
    end else if (aw_seen[i].addr > a.track && aw_seen[i].addr < a.track + TRACK_LIST_BYTES &&
                 ev.entry_aw == 0) begin
      ev.entry_aw = at;
    end
  end
  foreach (ar_seen[i]) begin
    if (ar_seen[i].addr != a.list) continue;
    header_reads++;
    if (header_reads == 2 && i < rlast_seen.size()) ev.second_r = rlast_seen[i] - restart_cycle;
  end
  ev.next_ar = first_ar_at(b.list);
  ev.irq = (irq_rises.size() > 0) ? irq_rises[0] - restart_cycle : 0;
  return ev;
endfunction

function automatic string events_text(sweep_events_t ev);  /*verilator no_inline_task*/
  return $sformatf(
      "second header R %0d, first entry AW %0d, final header AW %0d, its first W %0d, its B %0d, o_irq %0d, next job AR %0d",
      ev.second_r,
      ev.entry_aw,
      ev.final_aw,
      ev.final_w,
      ev.final_b,
      ev.irq,
      ev.next_ar
  );
endfunction

// Port event each sweep is timed from
function automatic longint reference(sweep_kind_e kind, sweep_events_t ev);  /*verilator no_inline_task*/
  case (kind)
    SW_ABORT_COMMIT: return ev.entry_aw;
    SW_ABORT_FINAL: return ev.final_aw;
    default: return ev.final_b;
  endcase
endfunction

function automatic int queued_jobs(sweep_kind_e kind);  /*verilator no_inline_task*/
  case (kind)
    SW_PUSH_FULL, SW_ABORT_END: return 2;
    SW_PUSH_ONE, SW_CFG_START, SW_ABORT_FINAL: return 1;
    default: return 0;
  endcase
endfunction

// Outcome required of an access whose setup phase is sampled at edge setup,
// or -1 where either is allowed. Outcome 0 is the early one.
function automatic int required(sweep_kind_e kind, longint setup,
                                sweep_events_t p);  /*verilator no_inline_task*/
  case (kind)
    SW_PUSH_FULL, SW_ABORT_END: begin
      if (setup <= p.final_b) return 0;
      if (setup > p.next_ar) return 1;
    end
    SW_PUSH_ONE: return 0;
    SW_W1C, SW_COUNT_READ, SW_W1C_HEADER_ERROR, SW_W1C_ENTRY_ERROR, SW_BIRTHS_READ,
        SW_DELETIONS_READ, SW_REFUSED_READ, SW_AXI_ERRORS_READ: begin
      if (setup <= p.final_b) return 0;
      if (setup > p.irq) return 1;
    end
    SW_COUNT_CLEAR: begin
      if (setup < p.final_b) return 0;
      if (setup >= p.irq) return 1;
    end
    SW_CFG_START: begin
      if (setup < p.final_b) return 0;
      if (setup > p.next_ar) return 1;
    end
    SW_ABORT_COMMIT: begin
      if (setup <= p.second_r) return 0;
      if (setup > p.entry_aw) return 1;
    end
    SW_ABORT_FINAL: begin
      if (setup < p.final_aw) return 0;
      if (setup > p.final_aw) return 1;
    end
    SW_STATUS_END, SW_CLEAR_END, SW_ID_NEXT_END: begin
      if (setup <= p.final_b) return 0;
      if (setup > p.irq) return 1;
    end
    default: ;
  endcase
  return -1;
endfunction

function automatic apb_op_t swept_access(sweep_kind_e kind);  /*verilator no_inline_task*/
  case (kind)
    SW_PUSH_FULL, SW_PUSH_ONE: return apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_PUSH);
    SW_W1C: return apb_op(1'b1, REG_IRQ_STATUS, IRQ_JOB_DONE);
    SW_W1C_HEADER_ERROR, SW_W1C_ENTRY_ERROR: return apb_op(1'b1, REG_IRQ_STATUS, IRQ_ERROR);
    SW_COUNT_READ: return apb_op(1'b0, REG_JOBS_DONE);
    SW_BIRTHS_READ: return apb_op(1'b0, REG_BIRTHS);
    SW_DELETIONS_READ: return apb_op(1'b0, REG_DELETIONS);
    SW_REFUSED_READ: return apb_op(1'b0, REG_REFUSED);
    SW_AXI_ERRORS_READ: return apb_op(1'b0, REG_AXI_ERRORS);
    SW_COUNT_CLEAR: return apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_COUNT_CLEAR);
    SW_CFG_START: return apb_op(1'b1, REG_P0_RANGE, 32'(SWEEP_P0_RANGE));
    SW_STATUS_END: return apb_op(1'b0, REG_STATUS);
    SW_CLEAR_END: return apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR);
    SW_ID_NEXT_END: return apb_op(1'b1, REG_ID_NEXT, SWEEP_ID_NEXT);
    default: return apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_ABORT);
  endcase
endfunction

// Entries a job wrote, compared with a model's without failing
function automatic bit same_list(job_addr_t a, lh_trk_job_out expected);  /*verilator no_inline_task*/
  burst_t bursts[$];
  written_t out;
  collect(bursts);
  gather(a.track, bursts, out);
  if (out.final_header != expected.final_hdr) return 1'b0;
  if (out.beats_written != TRACK_ENTRY_BEATS * expected.entries.size()) return 1'b0;
  foreach (expected.entries[i]) if (out.entries[i] != expected.entries[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic lh_trk_job_out model_job(lh_trk_model model,
                                            lh_trk_job_in in);  /*verilator no_inline_task*/
  lh_trk_job_out out = new();
  model.run_job(in, out);
  return out;
endfunction

// Job ended and the next one started after it
function automatic void check_order(string label, job_addr_t first,
                                    job_addr_t second);  /*verilator no_inline_task*/
  longint ended = final_b_at(first.track);
  longint started = first_ar_at(second.list);
  if (ended == 0 || started == 0 || started <= ended)
    fail($sformatf("%s: job at %h read at %0d, the job before it ended at %0d", label, second.list,
                   started, ended));
endfunction

// One run. A probe run makes no access and only records the events.
task automatic sweep_run(sweep_kind_e kind, bit probe, int offset, sweep_events_t p,
                         output sweep_events_t ev, output int outcome);  /*verilator no_inline_task*/
  lh_trk_model model = new();
  job_addr_t jobs[5];
  lh_trk_job_in lists[5];
  lh_trk_job_out outs[5];
  lh_trk_job_out base_out;
  counters_t prior;
  counters_t after;
  disturb_t d = clean_run();
  apb_op_t op;
  longint setup = 0;
  int queued = queued_jobs(kind);
  string label = $sformatf("%s at %0d", kind.name(), offset);
  logic [31:0] value;

  foreach (jobs[j]) begin
    jobs[j]  = slot_addr(j);
    lists[j] = sweep_list(j);
  end
  outcome = -1;

  // Base job, then A running with up to two behind it
  sweep_restart(model);
  reg_write(REG_TRACK_CFG, SWEEP_TRACK_CFG);
  cfg_regs.confirm_m = 2;
  cfg_regs.confirm_n = 2;
  run_job({label, ": base job"}, jobs[0], lists[0], model, base_out);
  for (int j = 1; j < 5; j++) load_list(jobs[j].list, lists[j]);
  clear_bursts();
  watch_clear();
  read_counters(prior);
  if (kind == SW_W1C_ENTRY_ERROR)
    u_mem.add_error_range(jobs[1].track + HDR_BYTES, jobs[1].track + HDR_BYTES + 16, 2'b10, 1'b1,
                          1'b0);
  for (int j = 1; j <= queued + 1; j++) begin
    write_job_registers(jobs[j]);
    push();
  end
  if (kind inside {SW_PUSH_FULL, SW_PUSH_ONE}) write_job_registers(jobs[queued+2]);

  // The final header of A fails once its opening header is answered
  if (kind inside {SW_W1C_HEADER_ERROR, SW_AXI_ERRORS_READ}) begin
    `POLL(writes_done_at(jobs[1].track) >= 1)
    u_mem.add_error_range(jobs[1].track, jobs[1].track + HDR_BYTES, 2'b10, 1'b1, 1'b0);
  end

  // Access, or the events alone
  if (probe) begin
    `POLL(final_b_at(jobs[1].track) != 0 && irq === 1'b1 &&
          (queued == 0 || first_ar_at(jobs[2].list) != 0))
    repeat (4) @(posedge clk);
  end else begin
    apb_op_t ops[$];
    setup = reference(kind, p) + offset;
    ops.push_back(swept_access(kind));
    @(posedge clk);
    while (cycle < restart_cycle + setup - 2) @(posedge clk);
    direct_transfers(ops);
    op = ops[0];
    if (apb_setups.size() == 0 || apb_setups[$] != restart_cycle + setup)
      fail($sformatf("%s: setup phase sampled at edge %0d, not %0d", label,
                     (apb_setups.size() == 0) ? 0 : apb_setups[$] - restart_cycle, setup));
  end
  wait_idle(label);
  u_mem.clear_error_ranges();
  ev = sweep_events(jobs[1], jobs[2]);
  if (probe) return;
  if (reference(kind, p) < setup && reference(kind, ev) != reference(kind, p))
    fail($sformatf("%s: the run left the probe's timing\n  probe %s\n  run   %s", label,
                   events_text(p), events_text(ev)));

  // Outcome, and the lists it implies against the model
  d.check_registers = 1'b0;
  d.shared_log = 1'b1;
  model.cfg = cfg_regs;
  read_counters(after);
  case (kind)
    SW_PUSH_FULL, SW_PUSH_ONE: begin
      int last = queued + 2;
      outcome = op.slverr ? ((kind == SW_PUSH_ONE) ? 1 : 0) : ((kind == SW_PUSH_ONE) ? 0 : 1);
      if (kind == SW_PUSH_ONE && op.slverr) fail($sformatf("%s: PUSH refused with one job queued", label));
      for (int j = 1; j <= last; j++) begin
        bit runs = (j < last) || !op.slverr;
        if (!runs) begin
          if (ran(jobs[j])) fail($sformatf("%s: the refused job ran", label));
          continue;
        end
        outs[j] = model_job(model, lists[j]);
        check_job($sformatf("%s: job %0d", label, j), jobs[j], lists[j], outs[j], model, prior, d);
        if (j > 1) check_order($sformatf("%s: job %0d", label, j), jobs[j-1], jobs[j]);
      end
      if (after.jobs - prior.jobs != 32'(last - op.slverr))
        fail($sformatf("%s: JOBS_DONE grew by %0d", label, after.jobs - prior.jobs));
    end
    SW_W1C, SW_COUNT_READ, SW_COUNT_CLEAR, SW_W1C_HEADER_ERROR, SW_W1C_ENTRY_ERROR, SW_BIRTHS_READ,
        SW_DELETIONS_READ, SW_REFUSED_READ, SW_AXI_ERRORS_READ: begin
      bit error_end = kind inside {SW_W1C_HEADER_ERROR, SW_W1C_ENTRY_ERROR, SW_AXI_ERRORS_READ};
      d.final_write_error = kind inside {SW_W1C_HEADER_ERROR, SW_AXI_ERRORS_READ};
      d.entry_write_error = (kind == SW_W1C_ENTRY_ERROR);
      outs[1] = model_job(model, lists[1]);
      check_job({label, ": job"}, jobs[1], lists[1], outs[1], model, prior, d);
      if (op.slverr) fail($sformatf("%s: PSLVERR", label));
      reg_read(REG_IRQ_STATUS, value);
      if (kind == SW_W1C) begin
        outcome = (value == IRQ_JOB_DONE) ? 0 : (value == 0) ? 1 : -1;
        if (outcome < 0) fail($sformatf("%s: IRQ_STATUS %h", label, value));
        if (irq !== (outcome == 0)) fail($sformatf("%s: o_irq %b with IRQ_STATUS %h", label, irq, value));
      end else if (error_end) begin
        if (kind != SW_AXI_ERRORS_READ)
          outcome = (value == (IRQ_JOB_DONE | IRQ_ERROR)) ? 0 : (value == IRQ_JOB_DONE) ? 1 : -1;
        else if (value != (IRQ_JOB_DONE | IRQ_ERROR)) outcome = -1;
        if (outcome < 0 && kind != SW_AXI_ERRORS_READ) fail($sformatf("%s: IRQ_STATUS %h", label, value));
        if (value == 0 || irq !== 1'b1) fail($sformatf("%s: o_irq %b, IRQ_STATUS %h", label, irq, value));
        if (after.axi_errors != prior.axi_errors + 1)
          fail($sformatf("%s: AXI_ERRORS grew by %0d for one failed burst", label,
                         after.axi_errors - prior.axi_errors));
        check_reg(REG_LAST_FLAGS, {15'h0, d.final_write_error,
                                   16'(outs[1].final_hdr[TW_FLAGS] | (d.entry_write_error ? F_AXI_ERROR : 0))},
                  {label, ": LAST_FLAGS"});
      end else if (value != IRQ_JOB_DONE) begin
        fail($sformatf("%s: IRQ_STATUS %h", label, value));
      end
      if (kind == SW_COUNT_READ) begin
        outcome = (op.rdata == prior.jobs) ? 0 : (op.rdata == prior.jobs + 1) ? 1 : -1;
        if (outcome < 0)
          fail($sformatf("%s: JOBS_DONE read %0d, before the job %0d", label, op.rdata, prior.jobs));
      end
      if (kind inside {SW_BIRTHS_READ, SW_DELETIONS_READ, SW_REFUSED_READ, SW_AXI_ERRORS_READ}) begin
        logic [31:0] start_value;
        logic [31:0] grown;
        case (kind)
          SW_BIRTHS_READ: {start_value, grown} = {prior.births, outs[1].final_hdr[TW_BIRTHS]};
          SW_DELETIONS_READ: {start_value, grown} = {prior.deletions, outs[1].final_hdr[TW_DELETIONS]};
          SW_REFUSED_READ: {start_value, grown} = {prior.refused, outs[1].final_hdr[TW_REFUSED]};
          default: {start_value, grown} = {prior.axi_errors, 32'd1};
        endcase
        if (grown == 0) fail($sformatf("%s: the job adds nothing to the counter", label));
        outcome = (op.rdata == start_value) ? 0 : (op.rdata == start_value + grown) ? 1 : -1;
        if (outcome < 0)
          fail($sformatf("%s: read %0d, start_value the job %0d, after it %0d", label, op.rdata, start_value,
                         start_value + grown));
      end
      if (kind == SW_COUNT_CLEAR) begin
        bit zero = after.jobs == 0 && after.births == 0 && after.deletions == 0 &&
            after.refused == 0 && after.axi_errors == 0;
        bit counted = after.jobs == 1 && after.births == outs[1].final_hdr[TW_BIRTHS] &&
            after.deletions == outs[1].final_hdr[TW_DELETIONS] &&
            after.refused == outs[1].final_hdr[TW_REFUSED] && after.axi_errors == 0;
        longint left = (ev.irq > setup) ? ev.irq - setup : 0;
        outcome = zero ? 1 : counted ? 0 : -1;
        if (outcome < 0)
          fail($sformatf("%s: counters %0d %0d %0d %0d %0d after the clear", label, after.jobs,
                         after.births, after.deletions, after.refused, after.axi_errors));
        if (longint'(after.busy) > left + 2)
          fail($sformatf("%s: BUSY_CYCLES %0d, the job ended %0d cycles after the clear", label,
                         after.busy, left));
      end else if (after.jobs != prior.jobs + 1 ||
                   after.births != prior.births + outs[1].final_hdr[TW_BIRTHS] ||
                   after.deletions != prior.deletions + outs[1].final_hdr[TW_DELETIONS] ||
                   after.refused != prior.refused + outs[1].final_hdr[TW_REFUSED]) begin
        fail($sformatf("%s: counters %0d %0d %0d %0d", label, after.jobs, after.births,
                       after.deletions, after.refused));
      end
    end
    SW_ABORT_END: begin
      bit next_ran = ran(jobs[2]);
      longint next_read = first_ar_at(jobs[2].list);
      outcome = next_ran ? 1 : 0;
      outs[1] = model_job(model, lists[1]);
      check_job({label, ": running job"}, jobs[1], lists[1], outs[1], model, prior, d);
      if (next_ran) begin
        lh_trk_job_in in = sweep_list(2);
        in.abort_before_open = 1'b1;
        in.abort_before_commit = 1'b1;
        outs[2] = model_job(model, in);
        check_job({label, ": next job"}, jobs[2], in, outs[2], model, prior, d);
        if (next_read != 0 && next_read > setup)
          fail($sformatf("%s: the next job read at %0d, after the abort", label, next_read));
      end
      if (ran(jobs[3])) fail($sformatf("%s: the last queued job ran", label));
      if (after.jobs - prior.jobs != 32'(1 + outcome))
        fail($sformatf("%s: JOBS_DONE grew by %0d", label, after.jobs - prior.jobs));
      check_reg(REG_IRQ_STATUS, next_ran ? (IRQ_JOB_DONE | IRQ_ERROR) : IRQ_JOB_DONE,
                {label, ": IRQ_STATUS"});
    end
    SW_CFG_START: begin
      lh_trk_model older;
      lh_trk_model newer;
      lh_trk_job_out old_out;
      lh_trk_job_out new_out;
      outs[1] = model_job(model, lists[1]);
      check_job({label, ": running job"}, jobs[1], lists[1], outs[1], model, prior, d);
      older = model_copy(model);
      newer = model_copy(model);
      newer.cfg.p0_range = SWEEP_P0_RANGE;
      old_out = model_job(older, lists[2]);
      new_out = model_job(newer, lists[2]);
      if (old_out.entries == new_out.entries)
        fail($sformatf("%s: the new P0_RANGE changes no word of the next job", label));
      if (same_list(jobs[2], new_out)) begin
        outcome = 0;
        check_job({label, ": next job, new value"}, jobs[2], lists[2], new_out, newer, prior, d);
      end else begin
        outcome = same_list(jobs[2], old_out) ? 1 : -1;
        check_job({label, ": next job, old value"}, jobs[2], lists[2], old_out, older, prior, d);
      end
      check_order(label, jobs[1], jobs[2]);
      check_reg(REG_P0_RANGE, 32'(SWEEP_P0_RANGE), {label, ": P0_RANGE"});
    end
    SW_ABORT_COMMIT, SW_ABORT_FINAL: begin
      burst_t bursts[$];
      written_t written;
      lh_trk_job_in in = sweep_list(1);
      collect(bursts);
      gather(jobs[1].track, bursts, written);
      if (kind == SW_ABORT_COMMIT) outcome = (written.final_header[TW_FLAGS] & F_UPDATED) ? 1 : 0;
      else outcome = (written.final_header[TW_FLAGS] & F_ABORTED) ? 0 : 1;
      in.abort_before_commit = (kind == SW_ABORT_COMMIT && outcome == 0);
      d.abort_in_commit = (kind == SW_ABORT_COMMIT && outcome == 1) ||
          (kind == SW_ABORT_FINAL && outcome == 0);
      d.check_registers = 1'b1;
      d.shared_log = 1'b0;
      outs[1] = model_job(model, in);
      check_job({label, ": job"}, jobs[1], in, outs[1], model, prior, d);
      if (kind == SW_ABORT_FINAL && written.beats_written != TRACK_ENTRY_BEATS * outs[1].entries.size())
        fail($sformatf("%s: %0d entry beats written of %0d", label, written.beats_written,
                       TRACK_ENTRY_BEATS * outs[1].entries.size()));
      if (ran(jobs[2])) fail($sformatf("%s: the queued job ran", label));
    end
    SW_STATUS_END, SW_CLEAR_END, SW_ID_NEXT_END: begin
      outs[1] = model_job(model, lists[1]);
      check_job({label, ": job"}, jobs[1], lists[1], outs[1], model, prior, d);
      if (kind == SW_STATUS_END) begin
        outcome = op.rdata[STATUS_IDLE];
        if (op.slverr) fail($sformatf("%s: PSLVERR", label));
        if (outcome == 1 && op.rdata != (32'h1 | (32'(model.live_count()) << STATUS_LIVE_LSB)))
          fail($sformatf("%s: STATUS %h idle", label, op.rdata));
        if (outcome == 0 && op.rdata[5:0] != 6'(32'h1 << STATUS_BUSY))
          fail($sformatf("%s: STATUS %h not idle", label, op.rdata));
      end else begin
        outcome = op.slverr ? 0 : 1;
        if (outcome == 1 && kind == SW_CLEAR_END) model.track_clear();
        if (outcome == 1 && kind == SW_ID_NEXT_END) model.set_id_next(SWEEP_ID_NEXT);
      end
      check_reg(REG_IRQ_STATUS,
                IRQ_JOB_DONE | ((kind == SW_CLEAR_END && outcome == 1) ? IRQ_CLEAR_DONE : 32'h0),
                {label, ": IRQ_STATUS"});
      check_reg(REG_STATUS, 32'h1 | (32'(model.live_count()) << STATUS_LIVE_LSB), {label, ": STATUS"});
      check_reg(REG_ID_NEXT, 32'(model.get_id_next()), {label, ": ID_NEXT"});
      if (after.jobs != prior.jobs + 1 || after.births != prior.births + outs[1].final_hdr[TW_BIRTHS])
        fail($sformatf("%s: counters %0d %0d", label, after.jobs, after.births));
    end
    default: ;
  endcase

  if (outcome >= 0 && required(kind, setup, p) >= 0 && outcome != required(kind, setup, p))
    fail($sformatf("%s: outcome %0d where %0d is required\n  events %s", label, outcome,
                   required(kind, setup, p), events_text(p)));
endtask

// Probe, the window, and the runs across it. A wide window is first swept
// at every eighth cycle and then at every cycle around the change.
function automatic string sweep_name(sweep_kind_e kind);  /*verilator no_inline_task*/
  case (kind)
    SW_PUSH_FULL: return "push_two_queued";
    SW_PUSH_ONE: return "push_one_queued";
    SW_W1C: return "w1c_job_done";
    SW_W1C_HEADER_ERROR: return "w1c_error_header";
    SW_W1C_ENTRY_ERROR: return "w1c_error_entry";
    SW_BIRTHS_READ: return "births_read";
    SW_DELETIONS_READ: return "deletions_read";
    SW_REFUSED_READ: return "refused_read";
    SW_AXI_ERRORS_READ: return "axi_errors_read";
    SW_COUNT_READ: return "count_read";
    SW_COUNT_CLEAR: return "count_clear";
    SW_ABORT_END: return "abort_end";
    SW_CFG_START: return "cfg_start";
    SW_ABORT_COMMIT: return "abort_commit";
    SW_STATUS_END: return "status_end";
    SW_CLEAR_END: return "clear_end";
    SW_ID_NEXT_END: return "id_next_end";
    default: return "abort_final_header";
  endcase
endfunction

task automatic sweep(sweep_kind_e kind, output int boundary);  /*verilator no_inline_task*/
  sweep_events_t p;
  sweep_events_t ev;
  sweep_point_t points[$];
  int lo;
  int hi;
  int step = 1;
  int outcome;
  int changes = 0;
  string text = "";

  boundary = 0;
  sweep_run(kind, 1'b1, 0, p, p, outcome);
  $display("%s probe: %s", kind.name(), events_text(p));
  if (p.final_b == 0 || p.irq == 0 || p.entry_aw == 0 || p.second_r == 0 ||
      (queued_jobs(kind) > 0 && p.next_ar == 0)) begin
    fail($sformatf("%s: the probe run missed an event", kind.name()));
    return;
  end
  case (kind)
    SW_ABORT_COMMIT: begin
      lo = int'(p.second_r - p.entry_aw) - 2;
      hi = 3;
    end
    SW_ABORT_FINAL: begin
      lo = -5;
      hi = 4;
    end
    SW_W1C, SW_COUNT_READ, SW_COUNT_CLEAR, SW_STATUS_END, SW_CLEAR_END, SW_ID_NEXT_END,
        SW_W1C_HEADER_ERROR, SW_W1C_ENTRY_ERROR, SW_BIRTHS_READ, SW_DELETIONS_READ, SW_REFUSED_READ,
        SW_AXI_ERRORS_READ: begin
      lo = -3;
      hi = int'(p.irq - p.final_b) + 3;
    end
    default: begin
      lo = -3;
      hi = int'(p.next_ar - p.final_b) + 3;
    end
  endcase
  if (hi - lo > 40) step = 8;

  for (int offset = lo; offset <= hi; offset += step) begin
    sweep_run(kind, 1'b0, offset, p, ev, outcome);
    points.push_back('{offset, outcome});
  end
  if (step > 1) begin
    int size = points.size();
    for (int i = 1; i < size; i++) begin
      if (points[i].outcome == points[i-1].outcome) continue;
      for (int offset = points[i-1].offset + 1; offset < points[i].offset; offset++) begin
        sweep_run(kind, 1'b0, offset, p, ev, outcome);
        points.push_back('{offset, outcome});
      end
    end
    for (int i = 1; i < points.size(); i++)
      for (int k = i; k > 0 && points[k].offset < points[k-1].offset; k--) begin
        sweep_point_t swap = points[k];
        points[k]   = points[k-1];
        points[k-1] = swap;
      end
  end

  // One change across the window
  foreach (points[i]) begin
    text = {text, $sformatf(" %0d:%0d", points[i].offset, points[i].outcome)};
    if (i > 0 && points[i].outcome != points[i-1].outcome) begin
      changes++;
      boundary = points[i].offset;
    end
  end
  $display("%s outcomes by offset:%s", kind.name(), text);
  if (kind == SW_PUSH_ONE) begin
    if (changes != 0) fail($sformatf("%s: the outcome changes across the window", kind.name()));
    return;
  end
  if (changes != 1) begin
    fail($sformatf("%s: %0d changes of outcome across the window", kind.name(), changes));
    boundary = 9999;
    return;
  end
  text = $sformatf("MEASURE trk_sweep_%s boundary %0d after the reference", sweep_name(kind), boundary);
  if (p.irq != 0) text = {text, $sformatf(", %0d after o_irq", longint'(boundary) + reference(kind, p) - p.irq)};
  if (p.next_ar != 0)
    text = {text, $sformatf(", %0d after the next AR", longint'(boundary) + reference(kind, p) - p.next_ar)};
  $display("%s", text);
endtask

// W1C and COUNT_CLEAR both act on the job's end, so the W1C that first
// clears JOB_DONE comes one cycle after the COUNT_CLEAR that first wins
task automatic test_simul_irq();  /*verilator no_inline_task*/
  int w1c;
  int read;
  int clear;
  sweep_memory();
  sweep(SW_W1C, w1c);
  sweep(SW_COUNT_READ, read);
  sweep(SW_COUNT_CLEAR, clear);
  if (w1c != clear + 1)
    fail($sformatf("W1C boundary at %0d, COUNT_CLEAR boundary at %0d", w1c, clear));
  default_memory();
endtask

// TRACK_CLEAR with its setup phase at edge start, then a STATUS read or a
// W1C of CLEAR_DONE with its setup phase at start + offset, on an empty
// table. The o_irq rise is given from start, 0 when unseen.
task automatic clear_and_access(apb_op_t access, int offset, output apb_op_t done,
                                output longint rise,
                                output logic [31:0] irq_status);  /*verilator no_inline_task*/
  apb_op_t ops[$];
  longint start;

  watch_clear();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  if (offset == 2) ops.push_back(access);
  direct_transfers(ops);
  start = (apb_setups.size() > 0) ? apb_setups[0] : 0;
  if (ops[0].slverr) fail($sformatf("clear at %0d: TRACK_CLEAR refused", offset));
  if (offset > 2) begin
    ops.delete();
    ops.push_back(access);
    repeat (offset - 3) @(posedge clk);
    direct_transfers(ops);
  end
  done = ops[$];
  if (apb_setups.size() != 2 || apb_setups[1] - apb_setups[0] != offset)
    fail($sformatf("clear at %0d: access not placed at that offset", offset));
  repeat (40) @(posedge clk);
  rise = (irq_rises.size() > 0) ? irq_rises[0] - start : 0;
  reg_read(REG_IRQ_STATUS, irq_status);
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
endtask

// The clear runs in every setup cycle whose STATUS shows CLEARING, so it
// ends no earlier than the last of them, and a W1C whose access cycle is no
// later must leave CLEAR_DONE set. A W1C set up after o_irq rose must clear
// it. In between we only ask for one change of outcome.
task automatic w1c_clear_done();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  apb_op_t op;
  longint rise;
  longint first_rise = 0;
  logic [31:0] value;
  int last_clearing = 0;
  int boundary = 0;
  int previous = -1;
  int changes = 0;
  string text = "";

  sweep_restart(model);

  // STATUS behind the clear
  for (int offset = 2; offset < 40; offset++) begin
    clear_and_access(apb_op(1'b0, REG_STATUS), offset, op, rise, value);
    if (first_rise == 0) first_rise = rise;
    if (rise == 0 || rise != first_rise)
      fail($sformatf("clear, STATUS at %0d: o_irq rose at %0d, first at %0d", offset, rise,
                     first_rise));
    if (value != IRQ_CLEAR_DONE) fail($sformatf("clear, STATUS at %0d: IRQ_STATUS %h", offset, value));
    if (op.rdata == (32'h1 << STATUS_CLEARING)) begin
      if (last_clearing != offset - 1 && offset > 2)
        fail($sformatf("clear, STATUS at %0d: CLEARING again after IDLE", offset));
      last_clearing = offset;
    end else if (op.rdata != (32'h1 << STATUS_IDLE)) begin
      fail($sformatf("clear, STATUS at %0d: %h", offset, op.rdata));
    end
    if (op.rdata[STATUS_IDLE] && offset > first_rise + 1) break;
  end
  $display("clear: CLEARING read up to %0d after the TRACK_CLEAR setup, o_irq rose at %0d",
           last_clearing, first_rise);

  // W1C of CLEAR_DONE behind the clear
  for (int offset = 2; offset <= first_rise + 3; offset++) begin
    int outcome;
    clear_and_access(apb_op(1'b1, REG_IRQ_STATUS, IRQ_CLEAR_DONE), offset, op, rise, value);
    if (op.slverr) fail($sformatf("clear, W1C at %0d: PSLVERR", offset));
    if (rise != first_rise)
      fail($sformatf("clear, W1C at %0d: o_irq rose at %0d, first at %0d", offset, rise, first_rise));
    outcome = (value == IRQ_CLEAR_DONE) ? 0 : (value == 0) ? 1 : -1;
    if (outcome < 0) fail($sformatf("clear, W1C at %0d: IRQ_STATUS %h", offset, value));
    if (offset + 1 <= last_clearing && outcome != 0)
      fail($sformatf("clear, W1C at %0d: CLEAR_DONE cleared, the clear ran up to %0d", offset,
                     last_clearing));
    if (offset > first_rise && outcome != 1)
      fail($sformatf("clear, W1C at %0d: CLEAR_DONE kept, o_irq rose at %0d", offset, first_rise));
    if (previous >= 0 && outcome != previous) begin
      changes++;
      boundary = offset;
    end
    previous = outcome;
    text = {text, $sformatf(" %0d:%0d", offset, outcome)};
  end
  $display("SW_W1C_CLEAR_DONE outcomes by offset:%s", text);
  if (changes != 1) fail($sformatf("clear, W1C: %0d changes of outcome", changes));
  $display("MEASURE trk_sweep_w1c_clear_done boundary %0d after the TRACK_CLEAR setup, %0d after the last CLEARING, %0d after o_irq",
           boundary, boundary - last_clearing, boundary - first_rise);
endtask

// JOB_DONE and ERROR are raised together when the job ends, so the W1C of
// ERROR at the end of a job whose final header write fails, or one of its
// entry writes, changes outcome where the W1C of JOB_DONE does. Then the
// W1C of CLEAR_DONE behind a track clear.
task automatic test_simul_w1c();  /*verilator no_inline_task*/
  int job_done;
  int header_error;
  int entry_error;
  sweep_memory();
  sweep(SW_W1C, job_done);
  sweep(SW_W1C_HEADER_ERROR, header_error);
  sweep(SW_W1C_ENTRY_ERROR, entry_error);
  if (header_error != job_done || entry_error != job_done)
    fail($sformatf("W1C boundary of JOB_DONE at %0d, of ERROR at %0d (final header) and %0d (entry)",
                   job_done, header_error, entry_error));
  w1c_clear_done();
  default_memory();
endtask

// BIRTHS, DELETIONS and REFUSED add their job's counts when it ends, as
// JOBS_DONE counts it, so a read of each changes outcome where a read of
// JOBS_DONE does. REFUSED is swept on a full table, against JOBS_DONE on the
// same lists. AXI_ERRORS is read across the end of a job whose final header
// write fails, its only failed burst.
task automatic test_simul_counts();  /*verilator no_inline_task*/
  int jobs;
  int births;
  int deletions;
  int axi_errors;
  int jobs_full;
  int refused;
  sweep_memory();
  sweep(SW_COUNT_READ, jobs);
  sweep(SW_BIRTHS_READ, births);
  sweep(SW_DELETIONS_READ, deletions);
  sweep(SW_AXI_ERRORS_READ, axi_errors);
  sweep_fill = 58;
  sweep(SW_COUNT_READ, jobs_full);
  sweep(SW_REFUSED_READ, refused);
  sweep_fill = 0;
  if (births != jobs || deletions != jobs)
    fail($sformatf("read boundary of JOBS_DONE at %0d, of BIRTHS at %0d, of DELETIONS at %0d", jobs,
                   births, deletions));
  if (refused != jobs_full)
    fail($sformatf("read boundary on the full table of JOBS_DONE at %0d, of REFUSED at %0d",
                   jobs_full, refused));
  $display("MEASURE trk_sweep_axi_errors_read boundary %0d, JOBS_DONE at %0d", axi_errors, jobs);
  default_memory();
endtask

// PUSH and ABORT are both judged by the queue in their setup cycle, so the
// first accepted PUSH and the first ABORT that finds the next job started
// fall in the same cycle
task automatic test_simul_start();  /*verilator no_inline_task*/
  int push_full;
  int push_one;
  int abort_end;
  int cfg_start;
  sweep_memory();
  sweep(SW_PUSH_FULL, push_full);
  sweep(SW_PUSH_ONE, push_one);
  sweep(SW_ABORT_END, abort_end);
  sweep(SW_CFG_START, cfg_start);
  if (push_full != abort_end)
    fail($sformatf("PUSH boundary at %0d, ABORT boundary at %0d", push_full, abort_end));
  default_memory();
endtask

task automatic test_simul_abort();  /*verilator no_inline_task*/
  int commit;
  int final_header;
  sweep_memory();
  sweep(SW_ABORT_COMMIT, commit);
  sweep(SW_ABORT_FINAL, final_header);
  default_memory();
endtask

// IDLE read, TRACK_CLEAR and an ID_NEXT write around the end of the only
// job are all judged by STATUS.IDLE in their setup cycle, so they change
// outcome at the same cycle
task automatic test_simul_idle();  /*verilator no_inline_task*/
  int status;
  int clear;
  int id_next;
  sweep_memory();
  sweep(SW_STATUS_END, status);
  sweep(SW_CLEAR_END, clear);
  sweep(SW_ID_NEXT_END, id_next);
  if (clear != status || id_next != status)
    fail($sformatf("IDLE read boundary at %0d, TRACK_CLEAR at %0d, ID_NEXT at %0d", status, clear,
                   id_next));
  default_memory();
endtask

// ABORT at every cycle from the return of the second header read until
// the commit, through the starts of prediction and association. Each run
// must stop before the commit until the first that reaches it, and every
// later one must commit.
task automatic test_simul_abort_phases();  /*verilator no_inline_task*/
  sweep_events_t p;
  sweep_events_t ev;
  int outcome;
  int runs = 0;
  int committed = 0;
  int first_commit = 0;
  sweep_memory();
  sweep_run(SW_ABORT_COMMIT, 1'b1, 0, p, p, outcome);
  $display("%s probe: %s", "SW_ABORT_COMMIT", events_text(p));
  if (p.second_r == 0 || p.entry_aw == 0) begin
    fail("abort phases: the probe run missed an event");
    return;
  end
  for (int offset = int'(p.second_r - p.entry_aw) - 2; offset <= 3 && committed < 4; offset++) begin
    sweep_run(SW_ABORT_COMMIT, 1'b0, offset, p, ev, outcome);
    runs++;
    if (outcome == 1) begin
      if (committed == 0) first_commit = offset;
      committed++;
    end else if (committed > 0) begin
      fail($sformatf("abort phases: abort at %0d stopped before the commit, one at %0d did not",
                     offset, first_commit));
    end
  end
  if (committed == 0) fail("abort phases: no abort reached the commit");
  $display("MEASURE trk_sweep_abort_phases %0d runs, first commit at %0d after the first entry AW",
           runs, first_commit);
  default_memory();
endtask

// Requests that meet a running track clear, and a clear and a push in the
// first cycle out of reset. Only CLEAR_DONE drives o_irq around each clear,
// so o_irq low in an access cycle shows that the clear still ran in the
// setup cycle before it.
task automatic test_simul_clear();  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_in in;
  lh_trk_job_out out;
  counters_t prior;
  counters_t after;
  counters_t zero = '{default: 0};
  apb_op_t ops[$];
  job_addr_t a = slot_addr(0);
  job_addr_t reset_addr = '{list: 0, track: 0};
  disturb_t d = clean_run();
  longint at;
  logic [31:0] value;
  bit expect_error[5] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};

  // ABORT behind the clear
  build_tracks(model, 6, 3);
  reg_write(REG_IRQ_ENABLE, IRQ_CLEAR_DONE);
  read_counters(prior);
  clear_bursts();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
  direct_transfers(ops);
  foreach (ops[i])
    if (ops[i].slverr || ops[i].waits != 0)
      fail($sformatf("abort behind the clear: transfer %0d refused or held", i));
  $display("abort behind the clear: o_irq %b in the ABORT's access cycle", ops[1].irq);
  wait_irq("abort behind the clear", at, 1000);
  check_reg(REG_IRQ_STATUS, IRQ_CLEAR_DONE, "abort behind the clear: IRQ_STATUS");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  check_reg(REG_STATUS, 32'h1, "abort behind the clear: STATUS");
  check_reg(REG_ID_NEXT, 32'h1, "abort behind the clear: ID_NEXT");
  read_counters(after);
  if (after.jobs != prior.jobs || after.births != prior.births || after.deletions != prior.deletions)
    fail("abort behind the clear: a job counter moved");
  if (u_mem.num_bursts() != 0) fail("abort behind the clear: bus traffic");
  model.track_clear();
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  in = new_list(seq++, now - 5_000_000);
  for (int i = 0; i < 6; i++) add_entry(in, 10 + 5 * i, 2 * i, 2000.0);
  seal(in);
  run_job("job after the aborted clear", a, in, model, out);
  expect_flags("job after the aborted clear", out, F_UPDATED, F_ORDER | F_INPUT_BAD);
  if (out.final_hdr[TW_BIRTHS] != 6 || out.entries.size() != 6)
    fail("job after the aborted clear: not births alone");

  // A second clear and an ID_NEXT write behind the clear
  build_tracks(model, 6, 2);
  for (int k = 0; k < 2; k++) begin
    string label = (k == 0) ? "clear behind the clear" : "ID_NEXT behind the clear";
    reg_write(REG_IRQ_ENABLE, IRQ_CLEAR_DONE);
    ops.delete();
    ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
    ops.push_back((k == 0) ? apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR) :
                             apb_op(1'b1, REG_ID_NEXT, 32'h55));
    direct_transfers(ops);
    if (ops[0].slverr) fail({label, ": the first clear refused"});
    if (ops[1].irq === 1'b0 && !ops[1].slverr) fail({label, ": accepted while the clear ran"});
    $display("%s: o_irq %b, PSLVERR %b", label, ops[1].irq, ops[1].slverr);
    wait_irq(label, at, 1000);
    repeat (40) @(posedge clk);
    check_reg(REG_IRQ_STATUS, IRQ_CLEAR_DONE, {label, ": IRQ_STATUS"});
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    model.track_clear();
    if (k == 1 && !ops[1].slverr) model.set_id_next(32'h55);
    check_reg(REG_ID_NEXT, 32'(model.get_id_next()), {label, ": ID_NEXT"});
    check_reg(REG_STATUS, 32'h1, {label, ": STATUS"});
    reg_write(REG_IRQ_ENABLE, IRQ_ALL);
    build_tracks(model, 6, 2);
  end

  // PUSH behind the clear, then a clear, an ID_NEXT write and an ABORT
  in = target_list(6, 2);
  load_list(a.list, in);
  clear_bursts();
  u_mem.set_latency(100, 100);
  write_job_registers(a);
  read_counters(prior);
  reg_write(REG_IRQ_ENABLE, IRQ_CLEAR_DONE);
  ops.delete();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_PUSH));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b1, REG_ID_NEXT, 32'h55));
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
  direct_transfers(ops);
  foreach (ops[i])
    if (ops[i].slverr !== expect_error[i] || ops[i].waits != 0)
      fail($sformatf("push behind the clear: transfer %0d PSLVERR %b after %0d waits", i,
                     ops[i].slverr, ops[i].waits));
  wait_idle("push behind the clear");
  model.track_clear();
  read_counters(after);
  reg_read(REG_IRQ_STATUS, value);
  if (u_mem.num_bursts() == 0) begin
    $display("push behind the clear: the job was dropped from the queue");
    if (after.jobs != prior.jobs) fail("push behind the clear: a dropped job counted");
    if (value != IRQ_CLEAR_DONE) fail($sformatf("push behind the clear: IRQ_STATUS %h", value));
  end else begin
    $display("push behind the clear: the job started and was aborted");
    in.abort_before_open = 1'b1;
    in.abort_before_commit = 1'b1;
    model.cfg = cfg_regs;
    out = new();
    model.run_job(in, out);
    d.check_registers = 1'b0;
    check_job("push behind the clear", a, in, out, model, prior, d);
    if (after.jobs != prior.jobs + 1) fail("push behind the clear: JOBS_DONE");
    if (value != (IRQ_CLEAR_DONE | IRQ_JOB_DONE | IRQ_ERROR))
      fail($sformatf("push behind the clear: IRQ_STATUS %h", value));
  end
  check_reg(REG_ID_NEXT, 32'h1, "push behind the clear: ID_NEXT");
  check_reg(REG_STATUS, 32'h1, "push behind the clear: STATUS");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  u_mem.set_latency(2, 20);
  run_job("job after the push behind the clear", slot_addr(1), target_list(6), model, out);
  if (out.final_hdr[TW_BIRTHS] != 6 || out.final_hdr[TW_DELETIONS] != 0)
    fail("job after the push behind the clear: not births alone");

  // TRACK_CLEAR in the first cycle out of reset. IRQ_ENABLE is 0 then.
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  ops.delete();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR));
  ops.push_back(apb_op(1'b0, REG_STATUS));
  direct_transfers(ops, 1'b1);
  model.reset();
  cfg_regs = lh_trk_model::cfg_reset();
  if (ops[0].slverr || ops[0].waits != 0 || ops[1].slverr || ops[1].waits != 0)
    fail("clear out of reset: refused or held");
  if (!(ops[1].rdata inside {32'h1 << STATUS_IDLE, 32'h1 << STATUS_CLEARING}))
    fail($sformatf("clear out of reset: STATUS %h", ops[1].rdata));
  repeat (40) @(posedge clk);
  check_reg(REG_IRQ_STATUS, IRQ_CLEAR_DONE, "clear out of reset: IRQ_STATUS");
  check_reg(REG_STATUS, 32'h1, "clear out of reset: STATUS");
  reg_write(REG_IRQ_STATUS, IRQ_ALL);

  // PUSH of the reset job registers in the first cycle out of reset, onto a
  // list at address 0 that fails its checks, so the track list headers at 0
  // are written after the only read
  in = new_list(seq++, now, 384);
  seal(in);
  load_list(0, in);
  clear_bursts();
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  ops.delete();
  ops.push_back(apb_op(1'b1, REG_CTRL, 32'h1 << CTRL_PUSH));
  ops.push_back(apb_op(1'b0, REG_STATUS));
  direct_transfers(ops, 1'b1);
  model.reset();
  if (ops[0].slverr || ops[0].waits != 0) fail("push out of reset: refused or held");
  if (ops[1].rdata[STATUS_IDLE] || (!ops[1].rdata[STATUS_BUSY] && ops[1].rdata[5:4] != 2'd1))
    fail($sformatf("push out of reset: STATUS %h after the push", ops[1].rdata));
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  wait_irq("push out of reset", at);
  model.cfg = cfg_regs;
  out = new();
  model.run_job(in, out);
  check_job("push out of reset", reset_addr, in, out, model, zero, clean_run());
  expect_flags("push out of reset", out, F_INPUT_BAD | F_HEADERS_ONLY, F_UPDATED);
endtask

// i_test_en high: the same jobs, an abort, an idle stretch and a track clear
// as with it low, each against the model
task automatic test_en_pass(bit enable, output handshake_t log[$],
                            output logic [31:0] busy);  /*verilator no_inline_task*/
  lh_trk_model model = new();
  lh_trk_job_out out;
  lh_trk_job_in in;
  counters_t prior;
  job_addr_t a = slot_addr(2);
  string label = enable ? "i_test_en high" : "i_test_en low";
  longint at;

  test_en = enable;
  sweep_restart(model);
  reg_write(REG_TRACK_CFG, SWEEP_TRACK_CFG);
  cfg_regs.confirm_m = 2;
  cfg_regs.confirm_n = 2;
  check_reg(REG_CG_CTRL, 32'h0, {label, ": CG_CTRL"});
  for (int j = 0; j < 2; j++) run_job($sformatf("%s: job %0d", label, j), slot_addr(j), sweep_list(j), model, out);

  // Abort while the entries are read
  in = sweep_list(2);
  load_list(a.list, in);
  read_counters(prior);
  clear_bursts();
  write_job_registers(a);
  push();
  `POLL(reads_at(a.list + HDR_BYTES) >= 1)
  reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  wait_idle({label, ": abort"});
  in.abort_before_commit = 1'b1;
  model.cfg = cfg_regs;
  out = model_job(model, in);
  check_job({label, ": aborted job"}, a, in, out, model, prior, clean_run());

  // Table held over an idle stretch
  repeat (2000) @(posedge clk);
  run_job({label, ": job 2"}, slot_addr(3), sweep_list(2), model, out);
  run_job({label, ": job 3"}, slot_addr(4), sweep_list(3), model, out);

  // Track clear, then births alone
  reg_write(REG_CTRL, 32'h1 << CTRL_TRACK_CLEAR);
  wait_irq({label, ": clear"}, at, 1000);
  check_reg(REG_IRQ_STATUS, IRQ_CLEAR_DONE, {label, ": IRQ_STATUS after the clear"});
  reg_write(REG_IRQ_STATUS, IRQ_ALL);
  check_reg(REG_STATUS, 32'h1, {label, ": STATUS after the clear"});
  check_reg(REG_ID_NEXT, 32'h1, {label, ": ID_NEXT after the clear"});
  model.track_clear();
  run_job({label, ": job after the clear"}, slot_addr(0), sweep_list(4), model, out);
  if (out.final_hdr[TW_BIRTHS] != 7 || out.final_hdr[TW_DELETIONS] != 0)
    fail($sformatf("%s: the job after the clear did not start on an empty table", label));

  reg_read(REG_BUSY_CYCLES, busy);
  log.delete();
  foreach (aw_seen[i]) log.push_back('{aw_seen[i].cycle - restart_cycle, aw_seen[i].addr});
  foreach (ar_seen[i]) log.push_back('{ar_seen[i].cycle - restart_cycle, ar_seen[i].addr});
endtask

task automatic test_test_en();  /*verilator no_inline_task*/
  handshake_t low[$];
  handshake_t high[$];
  logic [31:0] busy_low;
  logic [31:0] busy_high;
  bit same;

  sweep_memory();
  test_en_pass(1'b0, low, busy_low);
  test_en_pass(1'b1, high, busy_high);
  same = low.size() == high.size() && busy_low == busy_high;
  foreach (low[i]) if (same && (low[i].cycle != high[i].cycle || low[i].addr != high[i].addr)) same = 0;
  $display("MEASURE trk_test_en_same_timing %0d (BUSY_CYCLES %0d and %0d, %0d and %0d handshakes)",
           same, busy_low, busy_high, low.size(), high.size());
  test_en = 1'b0;
  default_memory();
endtask
