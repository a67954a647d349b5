// Job queue order and progress checks, bound into every lh_aoa_ctrl of a simulation
module lh_aoa_ctrl_props
  import lh_aoa_pkg::*;
#(
    parameter int INDEX_W = 3,
    parameter int FIELD_BITS = 2
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic        [   INDEX_W-1:0] i_watch,
    input logic                         i_apb_psel,
    input logic                         i_apb_penable,
    input logic                         i_apb_pwrite,
    input logic        [APB_ADDR_W-1:0] i_apb_paddr,
    input logic        [APB_DATA_W-1:0] i_apb_pwdata,
    input logic        [           3:0] i_apb_pstrb,
    input logic                         o_apb_pready,
    input logic                         o_apb_pslverr,
    input logic                         o_job_start,
    input lh_aoa_job_t                  o_job,
    input logic                         o_abort,
    input logic                         i_job_done,
    input logic                         i_units_idle,
    input logic                         o_cg_en
);

  // The low address bits of every job field
  localparam int TAG_W = FIELD_BITS * (3 + 2 * NUM_SRC);

  // Cycles from a queued job's first chance to its start pulse, and from an
  // ABORT write to the abort pulse
  localparam int START_BOUND = 1;
  localparam int ABORT_BOUND = 2;
  localparam int WAIT_W = 3;

  // APB phases. A transfer that meets a reset starts again: the first cycle
  // after reset with PSEL high is its setup phase, whatever PENABLE is.
  logic fresh_r;
  logic setup;
  logic held;
  logic access;
  logic write_ok;
  logic write_refused;
  logic ctrl_write;
  logic push_write;
  logic table_setup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fresh_r <= 1'b1;
    else if (i_apb_psel) fresh_r <= 1'b0;
  end

  assign setup = i_apb_psel && (!i_apb_penable || fresh_r);
  assign held = i_apb_psel && i_apb_penable && !fresh_r;
  assign access = i_apb_psel && i_apb_penable && o_apb_pready;
  assign write_ok = access && i_apb_pwrite && !o_apb_pslverr;
  assign ctrl_write = access && i_apb_pwrite && i_apb_paddr == REG_CTRL && i_apb_pstrb == 4'hF;
  assign push_write = ctrl_write && i_apb_pwdata[CTRL_PUSH] && !i_apb_pwdata[CTRL_ABORT];
  assign write_refused = push_write && o_apb_pslverr;
  assign table_setup = setup && i_apb_pwrite && (i_apb_paddr == REG_CFG ||
      i_apb_paddr == REG_ELEM_MAP0 || i_apb_paddr == REG_ELEM_MAP1 ||
      (i_apb_paddr >= REG_CAL_BASE && i_apb_paddr < REG_CAL_BASE + APB_ADDR_W'(4 * NUM_ELEM) &&
       i_apb_paddr[1:0] == 2'b00));

  // Job registers as software wrote them
  function automatic logic [TAG_W-1:0] job_tag(lh_aoa_job_t job);
    logic [TAG_W-1:0] tag;
    tag[0+:FIELD_BITS] = job.list[6+:FIELD_BITS];
    tag[FIELD_BITS+:FIELD_BITS] = job.result[6+:FIELD_BITS];
    tag[2*FIELD_BITS+:FIELD_BITS] = job.cap[0+:FIELD_BITS];
    for (int s = 0; s < NUM_SRC; s++) begin
      tag[(3+2*s)*FIELD_BITS+:FIELD_BITS] = job.sources[s].row_base[12+:FIELD_BITS];
      tag[(4+2*s)*FIELD_BITS+:FIELD_BITS] = job.sources[s].header[6+:FIELD_BITS];
    end
    return tag;
  endfunction

  lh_aoa_job_t written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      written_r.cap <= COUNT_W'(ENTRY_MAX);
    end else if (write_ok && i_apb_pstrb == 4'hF) begin
      if (i_apb_paddr == REG_LIST_LO) written_r.list[6+:FIELD_BITS] <= i_apb_pwdata[6+:FIELD_BITS];
      if (i_apb_paddr == REG_RESULT_LO)
        written_r.result[6+:FIELD_BITS] <= i_apb_pwdata[6+:FIELD_BITS];
      if (i_apb_paddr == REG_CAP) written_r.cap[0+:FIELD_BITS] <= i_apb_pwdata[0+:FIELD_BITS];
      for (int s = 0; s < NUM_SRC; s++) begin
        if (i_apb_paddr == REG_SRC_BASE + APB_ADDR_W'(SRC_STRIDE * s))
          written_r.sources[s].row_base[12+:FIELD_BITS] <= i_apb_pwdata[12+:FIELD_BITS];
        if (i_apb_paddr == REG_SRC_BASE + APB_ADDR_W'(SRC_STRIDE * s + 8))
          written_r.sources[s].header[6+:FIELD_BITS] <= i_apb_pwdata[6+:FIELD_BITS];
      end
    end
  end

  // Queue model: pushes are numbered, the oldest unstarted number is next to
  // start, and ABORT passes every queued number. A job taken from the queue
  // in the cycle of an ABORT write still starts in the next cycle.
  logic push;
  logic abort_write;
  logic [INDEX_W-1:0] push_count_r;
  logic [INDEX_W-1:0] next_start_r;
  logic late_r;
  logic [INDEX_W-1:0] late_index_r;
  logic [INDEX_W-1:0] queued;
  logic [INDEX_W-1:0] queued_now;
  logic [INDEX_W-1:0] start_index;
  logic full_at_setup_r;

  assign push = push_write && !o_apb_pslverr;
  assign abort_write = ctrl_write && !o_apb_pslverr && i_apb_pwdata[CTRL_ABORT];
  assign queued = push_count_r - next_start_r;
  assign queued_now = queued - INDEX_W'(o_job_start && !late_r);
  assign start_index = late_r ? late_index_r : next_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_count_r <= '0;
      next_start_r <= '0;
      late_r <= 1'b0;
      full_at_setup_r <= 1'b0;
    end else begin
      if (push) push_count_r <= push_count_r + 1'b1;
      late_r <= 1'b0;
      if (abort_write) begin
        next_start_r <= push_count_r;
        late_r <= 1'b1;
        late_index_r <= next_start_r + INDEX_W'(o_job_start);
      end else if (o_job_start && !late_r) begin
        next_start_r <= next_start_r + 1'b1;
      end
      if (setup) full_at_setup_r <= queued_now >= INDEX_W'(QUEUE_DEPTH);
    end
  end

  // Running job as the ports show it. It ends with the done pulse, or later
  // once every unit is idle.
  logic running_r;
  logic running;
  logic aborted_r;
  logic done_wait_r;
  logic done_seen;
  logic job_end;

  assign running   = running_r || o_job_start;
  assign done_seen = i_job_done || done_wait_r;
  assign job_end   = running_r && done_seen && i_units_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      aborted_r   <= 1'b0;
      done_wait_r <= 1'b0;
    end else begin
      running_r   <= running && !job_end;
      done_wait_r <= running_r && done_seen && !i_units_idle;
      if (o_job_start) aborted_r <= 1'b0;
      else if (o_abort) aborted_r <= 1'b1;
    end
  end

  // Watched push. A proof watches one free push number for the whole run. A
  // simulation watches the next push after each watched one has started or
  // been passed by an ABORT.
  logic [INDEX_W-1:0] watch;
  logic [INDEX_W-1:0] capture_watch;
  logic watch_moves;
  logic watch_in_r;
  logic [TAG_W-1:0] watch_tag_r;
  logic watch_start;

  assign watch_start = o_job_start && start_index == watch;

`ifdef FORMAL
  assign watch = i_watch;
  assign capture_watch = i_watch;
  assign watch_moves = 1'b0;
`else
  logic [INDEX_W-1:0] watch_r;

  assign watch = watch_r;

  // A push accepted in the cycle the watch moves on is the newly watched one
  assign watch_moves = watch_start || abort_write;
  assign capture_watch = watch_moves ? push_count_r : watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) watch_r <= '0;
    else if (watch_moves) watch_r <= push_count_r;
  end

  logic unused_watch;
  assign unused_watch = ^i_watch;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_in_r <= 1'b0;
    end else if (push && push_count_r == capture_watch) begin
      watch_in_r  <= 1'b1;
      watch_tag_r <= job_tag(written_r);
    end else if (watch_moves) begin
      watch_in_r <= 1'b0;
    end
  end

  // Bounded waits
  logic start_due;
  logic [WAIT_W-1:0] start_wait_r;
  logic [WAIT_W-1:0] abort_wait_r;

  assign start_due = queued_now != '0 && !running && !table_setup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wait_r <= '0;
      abort_wait_r <= '0;
    end else begin
      start_wait_r <= start_due ? start_wait_r + 1'b1 : '0;
      if (o_abort || done_seen || !running) abort_wait_r <= '0;
      else if (abort_wait_r != '0 || (abort_write && !aborted_r))
        abort_wait_r <= abort_wait_r + 1'b1;
    end
  end

  // Order: every start is a queued push, the watched push starts with the
  // job registers it was pushed with, and a push is refused exactly when
  // two jobs were queued in its setup cycle
  logic ok_start_queued;
  logic ok_start_order;
  logic ok_push_room;
  logic ok_refused_full;
  logic ok_queue_bound;

  assign ok_start_queued = !o_job_start || queued != '0 || late_r;
  assign ok_start_order = !watch_start || (watch_in_r && job_tag(o_job) == watch_tag_r);
  assign ok_push_room = !push || !full_at_setup_r;
  assign ok_refused_full = !write_refused || full_at_setup_r;
  assign ok_queue_bound = queued <= INDEX_W'(QUEUE_DEPTH);

  // Progress: PREADY in every access phase, a queued job starts within its
  // bound, and ABORT reaches a running job within its bound
  logic ok_pready;
  logic ok_start_bound;
  logic ok_abort_bound;
  logic ok_abort_running;
  logic ok_gate_running;
  logic ok_gate_units;

  assign ok_pready = !held || o_apb_pready;
  assign ok_start_bound = start_wait_r <= WAIT_W'(START_BOUND);
  assign ok_abort_bound = abort_wait_r <= WAIT_W'(ABORT_BOUND);
  assign ok_abort_running = !o_abort || (running_r && !aborted_r && !o_job_start);
  assign ok_gate_running = !running || o_cg_en;
  assign ok_gate_units = i_units_idle || o_cg_en;

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_ORDER
      assert (ok_start_queued);
      assert (ok_start_order);
      assert (ok_push_room);
      assert (ok_refused_full);
      assert (ok_queue_bound);
`endif
`ifdef CHECK_PROGRESS
      assert (ok_pready);
      assert (ok_start_bound);
      assert (ok_abort_bound);
      assert (ok_abort_running);
      assert (ok_gate_running);
      assert (ok_gate_units);
`endif
    end
  end
`else
  // Order
  a_start_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |-> queued != '0 || late_r)
  else $error("lh_aoa_ctrl_props: job start with no job queued");

  a_start_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_start |-> watch_in_r && job_tag(
      o_job
  ) == watch_tag_r)
  else $error("lh_aoa_ctrl_props: push %0d starts with other job registers", watch);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full_at_setup_r)
  else $error("lh_aoa_ctrl_props: push accepted with two jobs queued");

  a_refused_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_refused |-> full_at_setup_r)
  else $error("lh_aoa_ctrl_props: push refused with room in the queue");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= INDEX_W'(QUEUE_DEPTH))
  else $error("lh_aoa_ctrl_props: %0d jobs queued", queued);

  // Progress
  a_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> o_apb_pready)
  else $error("lh_aoa_ctrl_props: APB access phase with a wait state");

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready)
  else $error("lh_aoa_ctrl_props: PREADY high in reset");

  a_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_wait_r <= WAIT_W'(START_BOUND))
  else $error("lh_aoa_ctrl_props: queued job not started within %0d cycles", START_BOUND);

  a_abort_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_wait_r <= WAIT_W'(ABORT_BOUND))
  else $error("lh_aoa_ctrl_props: abort not passed on within %0d cycles", ABORT_BOUND);

  a_abort_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> running_r && !aborted_r && !o_job_start)
  else $error("lh_aoa_ctrl_props: abort pulse outside a running job");

  // Clock gate: open for the whole job and while any unit holds a record
  a_gate_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running |-> o_cg_en)
  else $error("lh_aoa_ctrl_props: clock gate closed in a job");

  a_gate_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_units_idle |-> o_cg_en)
  else $error("lh_aoa_ctrl_props: clock gate closed while a unit is not idle");
`endif

endmodule

`ifndef FORMAL
bind lh_aoa_ctrl lh_aoa_ctrl_props u_queue_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_watch      ('0),
    .i_apb_psel   (i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite (i_apb_pwrite),
    .i_apb_paddr  (i_apb_paddr),
    .i_apb_pwdata (i_apb_pwdata),
    .i_apb_pstrb  (i_apb_pstrb),
    .o_apb_pready (o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .o_job_start  (o_job_start),
    .o_job        (o_job),
    .o_abort      (o_abort),
    .i_job_done   (i_job_done),
    .i_units_idle (i_units_idle),
    .o_cg_en      (o_cg_en)
);
`endif
