// Read channel progress checks of the tracker fetch unit, bound into every lh_trk_fetch of a simulation
module lh_trk_fetch_props
  import lh_trk_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_job_start,
    input lh_trk_job_t                  i_job,
    input logic                         i_abort,
    input logic                         o_axi_arvalid,
    input logic                         i_axi_arready,
    input logic        [    ADDR_W-1:0] o_axi_araddr,
    input logic        [ AXI_LEN_W-1:0] o_axi_arlen,
    input logic                         i_axi_rvalid,
    input logic                         o_axi_rready,
    input logic        [AXI_DATA_W-1:0] i_axi_rdata,
    input logic        [           1:0] i_axi_rresp,
    input logic                         i_axi_rlast,
    input logic                         o_done
);

  localparam int OPEN_W = $clog2(MAX_READS + 1) + 1;
  localparam int BEATS_W = COUNT_W + 1;
  localparam int WAIT_W = 4;

  // Cycles from the step that owes a read to its AR, or to the done pulse.
  // The header is checked over three cycles after its last beat, and the
  // second header read waits for the last entry to be counted.
  localparam int FIRST_BOUND = 1;
  localparam int CHECK_BOUND = 4;
  localparam int ENTRY_BOUND = 1;
  localparam int RECHECK_BOUND = 3;
  localparam int DONE_BOUND = 4;

  // Handshakes. A read is counted when it first shows on AR, because the
  // unit counts it against MAX_READS from then on.
  logic ar_wait_r;
  logic ar_new;
  logic r_fire;
  logic r_error;
  logic [BEATS_W-1:0] ar_beats;

  assign ar_new   = o_axi_arvalid && !ar_wait_r;
  assign r_fire   = i_axi_rvalid && o_axi_rready;
  assign r_error  = r_fire && i_axi_rresp != AXI_RESP_OKAY;
  assign ar_beats = BEATS_W'(o_axi_arlen) + 1'b1;

  // Job as the ports show it. The first read is the list header, its first
  // beat carries the entry count, every read after it is an entry read until
  // the header is read again, and every beat in between is an entry.
  logic running_r;
  logic aborted_r;
  logic error_r;
  logic stopped;
  logic [ADDR_W-1:0] base_r;
  logic first_issued_r;
  logic [2:0] head_beats_r;
  logic head_back;
  logic check_acted_r;
  logic entries_on_r;
  logic recheck_issued_r;
  logic [COUNT_W-1:0] count_r;
  logic [BEATS_W-1:0] requested_r;
  logic [BEATS_W-1:0] received_r;
  logic [OPEN_W-1:0] open_r;

  assign stopped   = aborted_r || error_r || i_abort || r_error;
  assign head_back = head_beats_r == 3'(HDR_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      open_r <= '0;
    end else begin
      if (i_job_start) running_r <= 1'b1;
      else if (o_done) running_r <= 1'b0;
      open_r <= open_r + OPEN_W'(ar_new) - OPEN_W'(r_fire && i_axi_rlast);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      aborted_r <= i_rst_n && i_abort;
      error_r <= 1'b0;
      first_issued_r <= 1'b0;
      head_beats_r <= '0;
      check_acted_r <= 1'b0;
      entries_on_r <= 1'b0;
      recheck_issued_r <= 1'b0;
      requested_r <= '0;
      received_r <= '0;
    end else begin
      if (i_abort && running_r) aborted_r <= 1'b1;
      if (r_error) error_r <= 1'b1;
      if (ar_new) begin
        first_issued_r <= 1'b1;
        if (head_back) check_acted_r <= 1'b1;
        if (first_issued_r && o_axi_araddr != base_r) begin
          entries_on_r <= 1'b1;
          requested_r  <= requested_r + ar_beats;
        end
        if (first_issued_r && o_axi_araddr == base_r) recheck_issued_r <= 1'b1;
      end
      if (r_fire && !head_back) begin
        head_beats_r <= head_beats_r + 1'b1;
        if (head_beats_r == '0) count_r <= COUNT_W'(i_axi_rdata[32*LW_COUNT+:32]);
      end
      if (r_fire && head_back && !recheck_issued_r) received_r <= received_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) base_r <= {i_job.list_addr, ADDR_LO'(0)};
  end

  // Owed steps: the first read after the start, a step once the header is
  // back, entry reads while entries are left and a read may be added, the
  // second header read once every entry is back, and the done pulse once
  // nothing is outstanding after a stop or the second header read
  logic room;
  logic first_due;
  logic check_due;
  logic entry_due;
  logic recheck_due;
  logic done_due;
  logic [WAIT_W-1:0] first_wait_r;
  logic [WAIT_W-1:0] check_wait_r;
  logic [WAIT_W-1:0] entry_wait_r;
  logic [WAIT_W-1:0] recheck_wait_r;
  logic [WAIT_W-1:0] done_wait_r;

  assign room = running_r && !stopped && !o_axi_arvalid && open_r < OPEN_W'(MAX_READS);
  assign first_due = room && !first_issued_r;
  assign check_due = running_r && !stopped && !o_axi_arvalid && head_back && !check_acted_r &&
      !o_done;
  assign entry_due = room && entries_on_r && requested_r < BEATS_W'(count_r);
  assign recheck_due = room && entries_on_r && !recheck_issued_r && received_r == BEATS_W'(count_r);
  assign done_due = running_r && !o_axi_arvalid && open_r == '0 && !o_done &&
      (aborted_r || error_r || recheck_issued_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_wait_r <= '0;
      check_wait_r <= '0;
      entry_wait_r <= '0;
      recheck_wait_r <= '0;
      done_wait_r <= '0;
    end else begin
      first_wait_r <= first_due ? first_wait_r + 1'b1 : '0;
      check_wait_r <= check_due ? check_wait_r + 1'b1 : '0;
      entry_wait_r <= entry_due ? entry_wait_r + 1'b1 : '0;
      recheck_wait_r <= recheck_due ? recheck_wait_r + 1'b1 : '0;
      done_wait_r <= done_due ? done_wait_r + 1'b1 : '0;
    end
  end

  // Payload of the previous cycle
  logic [ADDR_W-1:0] araddr_r;
  logic [AXI_LEN_W-1:0] arlen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_wait_r <= 1'b0;
    else ar_wait_r <= o_axi_arvalid && !i_axi_arready;
    araddr_r <= o_axi_araddr;
    arlen_r  <= o_axi_arlen;
  end

  // AR holds until taken, R is ready whenever a read is outstanding, no read
  // follows an ABORT or an error response, and each owed step comes within
  // its bound
  logic ok_ar_held;
  logic ok_rready;
  logic ok_stop_reads;
  logic ok_first_bound;
  logic ok_check_bound;
  logic ok_entry_bound;
  logic ok_recheck_bound;
  logic ok_done_bound;

  assign ok_ar_held = !ar_wait_r ||
      (o_axi_arvalid && o_axi_araddr == araddr_r && o_axi_arlen == arlen_r);
  assign ok_rready = open_r == '0 || o_axi_rready;
  assign ok_stop_reads = !ar_new || !(aborted_r || error_r);
  assign ok_first_bound = first_wait_r <= WAIT_W'(FIRST_BOUND);
  assign ok_check_bound = check_wait_r <= WAIT_W'(CHECK_BOUND);
  assign ok_entry_bound = entry_wait_r <= WAIT_W'(ENTRY_BOUND);
  assign ok_recheck_bound = recheck_wait_r <= WAIT_W'(RECHECK_BOUND);
  assign ok_done_bound = done_wait_r <= WAIT_W'(DONE_BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_PROGRESS
      assert (ok_ar_held);
      assert (ok_rready);
      assert (ok_stop_reads);
      assert (ok_first_bound);
      assert (ok_check_bound);
      assert (ok_entry_bound);
      assert (ok_recheck_bound);
      assert (ok_done_bound);
`endif
    end
  end
`else
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_wait_r |-> o_axi_arvalid && o_axi_araddr == araddr_r && o_axi_arlen == arlen_r)
  else $error("lh_trk_fetch_props: AR changed before ARREADY");

  a_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r != '0 |-> o_axi_rready)
  else $error("lh_trk_fetch_props: RREADY low with %0d reads outstanding", open_r);

  a_stop_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_new |-> !(aborted_r || error_r))
  else $error("lh_trk_fetch_props: read issued after an abort or an error response");

  a_first_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait_r <= WAIT_W'(FIRST_BOUND))
  else $error("lh_trk_fetch_props: header read not on AR within %0d cycles", FIRST_BOUND);

  a_check_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_wait_r <= WAIT_W'(CHECK_BOUND))
  else $error("lh_trk_fetch_props: no read or done within %0d cycles of the header", CHECK_BOUND);

  a_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_wait_r <= WAIT_W'(ENTRY_BOUND))
  else $error("lh_trk_fetch_props: entry read not on AR within %0d cycles", ENTRY_BOUND);

  a_recheck_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recheck_wait_r <= WAIT_W'(RECHECK_BOUND))
  else $error("lh_trk_fetch_props: second header read not on AR within %0d cycles", RECHECK_BOUND);

  a_done_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_wait_r <= WAIT_W'(DONE_BOUND))
  else $error("lh_trk_fetch_props: done not within %0d cycles of the last read", DONE_BOUND);
`endif

endmodule

`ifndef FORMAL
bind lh_trk_fetch lh_trk_fetch_props u_progress_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_job_start  (i_job_start),
    .i_job        (i_job),
    .i_abort      (i_abort),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .o_axi_araddr (o_axi_araddr),
    .o_axi_arlen  (o_axi_arlen),
    .i_axi_rvalid (i_axi_rvalid),
    .o_axi_rready (o_axi_rready),
    .i_axi_rdata  (i_axi_rdata),
    .i_axi_rresp  (i_axi_rresp),
    .i_axi_rlast  (i_axi_rlast),
    .o_done       (o_done)
);
`endif
