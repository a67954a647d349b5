// Job queue checks of the tracker control unit, bound into every lh_trk_ctrl of a simulation
module lh_trk_ctrl_props
  import lh_trk_pkg::*;
#(
    parameter int INDEX_W = 3,
    parameter int FIELD_BITS = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [     INDEX_W-1:0] i_watch,
    input logic                    i_apb_psel,
    input logic                    i_apb_penable,
    input logic                    i_apb_pwrite,
    input logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input logic [             3:0] i_apb_pstrb,
    input logic                    o_apb_pready,
    input logic                    o_apb_pslverr,
    input logic                    o_job_start,
    input lh_trk_job_t             o_job,
    input logic                    o_clear,
    input logic                    i_job_done,
    input logic                    i_clear_done
);

  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_TRACK_CLEAR = 2;
  localparam int TAG_W = 2 * FIELD_BITS;

  // A queued job leaves the queue in the first cycle with no job or clear
  // running, and its start pulse follows in the next cycle
  localparam int START_BOUND = 1;
  localparam int WAIT_W = 3;

  // APB phases. ABORT acts in its setup phase, every other command in its
  // access phase. An access phase without PREADY, whose setup phase fell in
  // reset, is judged as a setup phase, as the unit does.
  logic setup;
  logic access;
  logic write_ok;
  logic ctrl_setup;
  logic ctrl_access;
  logic abort_setup;
  logic push_write;
  logic push;
  logic refused;

  assign setup = i_apb_psel && (!i_apb_penable || !o_apb_pready);
  assign access = i_apb_psel && i_apb_penable && o_apb_pready;
  assign write_ok = access && i_apb_pwrite && !o_apb_pslverr && i_apb_pstrb == 4'hF;
  assign ctrl_setup = setup && i_apb_pwrite && i_apb_paddr == REG_CTRL && i_apb_pstrb == 4'hF;
  assign ctrl_access = access && i_apb_pwrite && i_apb_paddr == REG_CTRL && i_apb_pstrb == 4'hF;
  assign abort_setup = ctrl_setup && i_apb_pwdata[CTRL_ABORT];
  assign push_write = ctrl_access && i_apb_pwdata[CTRL_PUSH] && !i_apb_pwdata[CTRL_ABORT] &&
      !i_apb_pwdata[CTRL_TRACK_CLEAR];
  assign push = push_write && !o_apb_pslverr;
  assign refused = push_write && o_apb_pslverr;

  // Low address bits of the job registers as software wrote them
  function automatic logic [TAG_W-1:0] job_tag(lh_trk_job_t job);
    return {job.list_addr[ADDR_LO+:FIELD_BITS], job.track_addr[ADDR_LO+:FIELD_BITS]};
  endfunction

  logic [TAG_W-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (write_ok) begin
      if (i_apb_paddr == REG_LIST_LO)
        written_r[FIELD_BITS+:FIELD_BITS] <= i_apb_pwdata[ADDR_LO+:FIELD_BITS];
      if (i_apb_paddr == REG_TRACK_LO) written_r[0+:FIELD_BITS] <= i_apb_pwdata[ADDR_LO+:FIELD_BITS];
    end
  end

  // Queue model: pushes are numbered, the oldest unstarted number starts
  // next, and ABORT passes every number still queued. A job taken from the
  // queue in the cycle before the ABORT setup phase starts in that phase and
  // is not passed.
  logic [INDEX_W-1:0] push_count_r;
  logic [INDEX_W-1:0] next_start_r;
  logic [INDEX_W-1:0] queued;
  logic [INDEX_W-1:0] queued_now;
  logic full_at_setup_r;

  assign queued = push_count_r - next_start_r;
  assign queued_now = queued - INDEX_W'(o_job_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_count_r <= '0;
      next_start_r <= '0;
      full_at_setup_r <= 1'b0;
    end else begin
      if (push) push_count_r <= push_count_r + 1'b1;
      if (abort_setup) next_start_r <= push_count_r;
      else if (o_job_start) next_start_r <= next_start_r + 1'b1;
      if (setup) full_at_setup_r <= queued_now >= INDEX_W'(QUEUE_DEPTH);
    end
  end

  // Job or track clear running, as the ports show it
  logic busy_r;
  logic busy;

  assign busy = busy_r || o_job_start || o_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) busy_r <= 1'b0;
    else busy_r <= busy && !i_job_done && !i_clear_done;
  end

  // Watched push. A proof watches one free push number for the whole run. A
  // simulation watches the next push after each watched one has started or
  // been passed by an ABORT.
  logic [INDEX_W-1:0] watch;
  logic [INDEX_W-1:0] watch_nxt;
  logic watch_in_r;
  logic [TAG_W-1:0] watch_tag_r;
  logic watch_start;

  assign watch_start = o_job_start && next_start_r == watch;

`ifdef FORMAL
  assign watch = i_watch;
  assign watch_nxt = i_watch;
`else
  logic [INDEX_W-1:0] watch_r;

  assign watch = watch_r;
  assign watch_nxt = (watch_start || abort_setup) ? push_count_r : watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) watch_r <= '0;
    else watch_r <= watch_nxt;
  end

  logic unused_watch;
  assign unused_watch = ^i_watch;
`endif

  // The number the watch moves to is the next one pushed, so a push in the
  // cycle the watch moves is already the watched one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_in_r <= 1'b0;
    end else if (push && push_count_r == watch_nxt) begin
      watch_in_r  <= 1'b1;
      watch_tag_r <= written_r;
    end else if (watch_nxt != watch) begin
      watch_in_r <= 1'b0;
    end
  end

  // Start wait
  logic start_due;
  logic [WAIT_W-1:0] start_wait_r;

  assign start_due = queued_now != '0 && !busy && !abort_setup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_wait_r <= '0;
    else start_wait_r <= start_due ? start_wait_r + 1'b1 : '0;
  end

  // Every start takes a queued push, the watched push starts with the job
  // registers it was pushed with, a push is refused exactly when two jobs
  // were queued in its setup cycle, and a queued job starts within its bound
  logic ok_start_queued;
  logic ok_start_order;
  logic ok_push_room;
  logic ok_refused_full;
  logic ok_queue_bound;
  logic ok_start_bound;

  assign ok_start_queued = !o_job_start || queued != '0;
  assign ok_start_order = !watch_start || (watch_in_r && job_tag(o_job) == watch_tag_r);
  assign ok_push_room = !push || !full_at_setup_r;
  assign ok_refused_full = !refused || full_at_setup_r;
  assign ok_queue_bound = queued <= INDEX_W'(QUEUE_DEPTH);
  assign ok_start_bound = start_wait_r <= WAIT_W'(START_BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_ORDER
      assert (ok_start_queued);
      assert (ok_start_order);
      assert (ok_push_room);
      assert (ok_refused_full);
      assert (ok_queue_bound);
      assert (ok_start_bound);
`endif
    end
  end
`else
  a_start_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |-> queued != '0)
  else $error("lh_trk_ctrl_props: job start with no job queued");

  a_start_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_start |-> watch_in_r && job_tag(o_job) == watch_tag_r)
  else $error("lh_trk_ctrl_props: push %0d starts with other job registers", watch);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full_at_setup_r)
  else $error("lh_trk_ctrl_props: push accepted with two jobs queued");

  a_refused_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused |-> full_at_setup_r)
  else $error("lh_trk_ctrl_props: push refused with room in the queue");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= INDEX_W'(QUEUE_DEPTH))
  else $error("lh_trk_ctrl_props: %0d jobs queued", queued);

  a_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_wait_r <= WAIT_W'(START_BOUND))
  else $error("lh_trk_ctrl_props: queued job not started within %0d cycles", START_BOUND);
`endif

endmodule

`ifndef FORMAL
bind lh_trk_ctrl lh_trk_ctrl_props u_queue_props (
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
    .o_clear      (o_clear),
    .i_job_done   (i_job_done),
    .i_clear_done (i_clear_done)
);
`endif
