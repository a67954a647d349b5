// Result writer order and progress checks, bound into every lh_aoa_wr of a simulation
module lh_aoa_wr_props
  import lh_aoa_pkg::*;
#(
    parameter int FIFO_DEPTH = MAX_BURST,
    parameter int MAX_OUTSTANDING = 16,
    parameter int CHECK_ADDR_W = ADDR_W,
    parameter int TAG_W = 8
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic           [   COUNT_W-1:0] i_watch,
    input logic                            i_job_start,
    input lh_aoa_job_t                     i_job,
    input logic                            i_abort,
    input logic                            i_check_valid,
    input logic                            o_check_ready,
    input lh_aoa_check_t                   i_check,
    input logic                            i_end_valid,
    input logic                            o_end_ready,
    input logic                            i_result_valid,
    input logic                            o_result_ready,
    input lh_aoa_result_t                  i_result,
    input logic                            o_axi_awvalid,
    input logic                            i_axi_awready,
    input logic           [    ADDR_W-1:0] o_axi_awaddr,
    input logic           [ AXI_LEN_W-1:0] o_axi_awlen,
    input logic                            o_axi_wvalid,
    input logic                            i_axi_wready,
    input logic           [AXI_DATA_W-1:0] o_axi_wdata,
    input logic                            o_axi_wlast,
    input logic                            i_axi_bvalid,
    input logic                            o_axi_bready,
    input logic                            o_job_done
);

  localparam int OPEN_W = $clog2(MAX_OUTSTANDING + 1) + 1;
  localparam int WAIT_W = 3;
  localparam int HEADER_VALID_BIT = 96;

  // Each wait below is the number of cycles the writer may take to act once
  // nothing outside it holds the step back
  localparam int AW_BOUND = 1;
  localparam int FINAL_BOUND = 2;

  // Handshakes
  logic result_fire;
  logic check_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic aw_header;
  logic entry_beat;
  logic [TAG_W-1:0] result_tag;
  logic [TAG_W-1:0] beat_tag;

  assign result_fire = i_result_valid && o_result_ready;
  assign check_fire = i_check_valid && o_check_ready;
  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign b_fire = i_axi_bvalid && o_axi_bready;

  // The tag is a few bits from both ends of the beat
  assign result_tag = {i_result.beat[AXI_DATA_W-1-:TAG_W/2], i_result.beat[0+:TAG_W-TAG_W/2]};
  assign beat_tag = {o_axi_wdata[AXI_DATA_W-1-:TAG_W/2], o_axi_wdata[0+:TAG_W-TAG_W/2]};

  // Job as the ports show it
  logic running_r;
  logic aborted_r;
  logic have_check_r;
  logic have_end_r;
  logic [CHECK_ADDR_W-1:0] base_r;
  logic [COUNT_W-1:0] entries_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      aborted_r <= 1'b0;
      have_check_r <= 1'b0;
      have_end_r <= 1'b0;
      base_r <= '0;
      entries_r <= '0;
    end else if (i_job_start) begin
      running_r <= 1'b1;
      aborted_r <= 1'b0;
      have_check_r <= 1'b0;
      have_end_r <= 1'b0;
      base_r <= i_job.result[CHECK_ADDR_W-1:0];
      entries_r <= '0;
    end else begin
      if (o_job_done) running_r <= 1'b0;
      if (i_abort && running_r) aborted_r <= 1'b1;
      if (check_fire) begin
        have_check_r <= 1'b1;
        entries_r <= i_check.entries;
      end
      if (i_end_valid && o_end_ready) have_end_r <= 1'b1;
    end
  end

  // Bursts on AW whose beats are still owed, oldest first. A burst at the
  // result base is a header, any other carries entries.
  logic [1:0] pending_r;
  logic [1:0] pending_entry_r;
  logic head_entry;
  logic [OPEN_W-1:0] open_r;
  logic [OPEN_W-1:0] bursts_r;
  logic [OPEN_W-1:0] responses_r;
  logic [AXI_LEN_W-1:0] beat_r;
  logic final_issued_r;
  logic pending_slot;

  assign aw_header = o_axi_awaddr[CHECK_ADDR_W-1:0] == base_r;
  assign head_entry = pending_entry_r[0];
  assign entry_beat = w_fire && pending_r != '0 && head_entry;
  assign pending_slot = pending_r[0] ^ (w_fire && o_axi_wlast);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      open_r <= '0;
      beat_r <= '0;
    end else begin
      pending_r <= pending_r + 2'(aw_fire) - 2'(w_fire && o_axi_wlast);
      if (w_fire && o_axi_wlast) pending_entry_r[0] <= pending_entry_r[1];
      if (aw_fire) pending_entry_r[pending_slot] <= !aw_header;
      open_r <= open_r + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
      if (w_fire) beat_r <= o_axi_wlast ? '0 : beat_r + 1'b1;
    end
  end

  // Entry counts of the job: taken from peak, announced on AW, sent on W
  logic [COUNT_W-1:0] in_count_r;
  logic [COUNT_W-1:0] aw_count_r;
  logic [COUNT_W-1:0] out_count_r;
  logic [COUNT_W-1:0] held;

  assign held = in_count_r - out_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      in_count_r <= '0;
      aw_count_r <= '0;
      out_count_r <= '0;
      bursts_r <= '0;
      responses_r <= '0;
      final_issued_r <= 1'b0;
    end else begin
      if (result_fire) in_count_r <= in_count_r + 1'b1;
      if (aw_fire && !aw_header) aw_count_r <= aw_count_r + COUNT_W'(o_axi_awlen) + 1'b1;
      if (entry_beat) out_count_r <= out_count_r + 1'b1;
      if (aw_fire && bursts_r != '1) bursts_r <= bursts_r + 1'b1;
      if (b_fire && responses_r != '1) responses_r <= responses_r + 1'b1;
      if (aw_fire && aw_header && (bursts_r != '0 || aborted_r)) final_issued_r <= 1'b1;
    end
  end

  // Watched entry. A proof watches one free entry number for the whole run.
  // A simulation watches the next entry to arrive after each check.
  logic [COUNT_W-1:0] watch;
  logic watch_in_r;
  logic [TAG_W-1:0] watch_tag_r;
  logic watch_out;

  assign watch_out = entry_beat && out_count_r == watch;

`ifdef FORMAL
  assign watch = i_watch;
`else
  logic [COUNT_W-1:0] watch_r;

  assign watch = watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) watch_r <= '0;
    else if (watch_out) watch_r <= in_count_r + COUNT_W'(result_fire);
  end

  logic unused_watch;
  assign unused_watch = ^i_watch;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      watch_in_r <= 1'b0;
    end else begin
      if (result_fire && in_count_r == watch) begin
        watch_in_r  <= 1'b1;
        watch_tag_r <= result_tag;
      end
`ifndef FORMAL
      if (watch_out) watch_in_r <= 1'b0;
`endif
    end
  end

  // Waits for the writer's own steps. Entries wait when results are held
  // behind an acknowledged opening header with the channels idle and room
  // for another burst. The final header waits when everything it reports
  // is in and nothing is outstanding.
  logic entry_due;
  logic final_due;
  logic [WAIT_W-1:0] entry_wait_r;
  logic [WAIT_W-1:0] final_wait_r;

  assign entry_due = running_r && !aborted_r && held != '0 && responses_r != '0 &&
      pending_r == '0 && !o_axi_awvalid && open_r < OPEN_W'(MAX_OUTSTANDING);
  assign final_due = running_r && have_check_r && have_end_r && !final_issued_r &&
      (responses_r != '0 || (aborted_r && bursts_r == '0)) && held == '0 &&
      (aborted_r || in_count_r == entries_r) && open_r == '0 && pending_r == '0 &&
      !o_axi_awvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_wait_r <= '0;
      final_wait_r <= '0;
    end else begin
      entry_wait_r <= entry_due ? entry_wait_r + 1'b1 : '0;
      final_wait_r <= final_due ? final_wait_r + 1'b1 : '0;
    end
  end

  // Order: the watched entry leaves as the entry beat of its own number, and
  // no beat leaves before its result came in
  logic ok_order;
  logic ok_no_extra;
  logic ok_address;
  logic ok_beats_follow;
  logic ok_none_lost;
  logic ok_count_written;

  assign ok_order = !watch_out || (watch_in_r && beat_tag == watch_tag_r);
  assign ok_no_extra = !entry_beat || out_count_r < in_count_r;
  assign ok_address = !(aw_fire && !aw_header) || o_axi_awaddr[CHECK_ADDR_W-1:0] ==
      base_r + CHECK_ADDR_W'(HDR_BYTES) + (CHECK_ADDR_W'(aw_count_r) << 4);
  assign ok_beats_follow = !o_axi_wvalid || pending_r != '0;
  assign ok_none_lost = !(o_job_done && !aborted_r) ||
      (have_check_r && in_count_r == entries_r && out_count_r == in_count_r);
  assign ok_count_written = !(o_axi_wvalid && pending_r != '0 && !head_entry && beat_r == '0 &&
      o_axi_wdata[HEADER_VALID_BIT]) || o_axi_wdata[95:64] == 32'(out_count_r);

  // Progress: records and responses are taken at once, owed beats are
  // offered at once, and bursts start within their bounds
  logic ok_check_taken;
  logic ok_end_taken;
  logic ok_result_taken;
  logic ok_b_taken;
  logic ok_w_offered;
  logic ok_entry_bound;
  logic ok_final_bound;

  assign ok_check_taken = !(i_check_valid && running_r && !have_check_r) || o_check_ready;
  assign ok_end_taken = !(i_end_valid && running_r && !have_end_r) || o_end_ready;
  assign ok_result_taken = !(i_result_valid && running_r && !aborted_r && have_check_r &&
      in_count_r < entries_r && held < COUNT_W'(FIFO_DEPTH)) || o_result_ready;
  assign ok_b_taken = !(i_axi_bvalid && open_r != '0) || o_axi_bready;
  assign ok_w_offered = pending_r == '0 || o_axi_wvalid;
  assign ok_entry_bound = entry_wait_r <= WAIT_W'(AW_BOUND);
  assign ok_final_bound = final_wait_r <= WAIT_W'(FINAL_BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_ORDER
      assert (ok_order);
      assert (ok_no_extra);
      assert (ok_address);
      assert (ok_beats_follow);
      assert (ok_none_lost);
      assert (ok_count_written);
`endif
`ifdef CHECK_PROGRESS
      assert (ok_check_taken);
      assert (ok_end_taken);
      assert (ok_result_taken);
      assert (ok_b_taken);
      assert (ok_w_offered);
      assert (ok_entry_bound);
      assert (ok_final_bound);
`endif
    end
  end
`else
  // Order
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_out |-> watch_in_r && beat_tag == watch_tag_r)
  else
    $error(
        "lh_aoa_wr_props: entry beat %0d is not the result taken as entry %0d", out_count_r, watch
    );

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_beat |-> out_count_r < in_count_r)
  else
    $error("lh_aoa_wr_props: entry beat %0d sent with %0d results taken", out_count_r, in_count_r);

  a_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire && !aw_header |-> o_axi_awaddr[CHECK_ADDR_W-1:0] ==
    base_r + CHECK_ADDR_W'(HDR_BYTES) + (CHECK_ADDR_W'(aw_count_r) << 4))
  else $error("lh_aoa_wr_props: entry burst at 0x%0h after %0d entries", o_axi_awaddr, aw_count_r);

  a_beats_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> pending_r != '0)
  else $error("lh_aoa_wr_props: W beat without its address");

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_done && !aborted_r |-> have_check_r && in_count_r == entries_r && out_count_r == in_count_r)
  else
    $error(
        "lh_aoa_wr_props: job done with %0d of %0d results taken and %0d written",
        in_count_r,
        entries_r,
        out_count_r
    );

  a_count_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && pending_r != '0 && !head_entry && beat_r == '0 && o_axi_wdata[HEADER_VALID_BIT]
    |-> o_axi_wdata[95:64] == 32'(out_count_r))
  else
    $error(
        "lh_aoa_wr_props: final header counts %0d entries, %0d were written",
        o_axi_wdata[95:64],
        out_count_r
    );

  // Progress
  a_check_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_valid && running_r && !have_check_r |-> o_check_ready)
  else $error("lh_aoa_wr_props: check record waits");

  a_end_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end_valid && running_r && !have_end_r |-> o_end_ready)
  else $error("lh_aoa_wr_props: end record waits");

  a_result_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && running_r && !aborted_r && have_check_r && in_count_r < entries_r &&
    held < COUNT_W'(FIFO_DEPTH) |-> o_result_ready)
  else $error("lh_aoa_wr_props: result waits with %0d held", held);

  a_b_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid && open_r != '0 |-> o_axi_bready)
  else $error("lh_aoa_wr_props: write response waits");

  a_w_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r != '0 |-> o_axi_wvalid)
  else $error("lh_aoa_wr_props: owed W beat not offered");

  a_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_wait_r <= WAIT_W'(AW_BOUND))
  else $error("lh_aoa_wr_props: entry burst not started within %0d cycles", AW_BOUND);

  a_final_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_wait_r <= WAIT_W'(FINAL_BOUND))
  else $error("lh_aoa_wr_props: final header not started within %0d cycles", FINAL_BOUND);
`endif

endmodule

`ifndef FORMAL
bind lh_aoa_wr lh_aoa_wr_props #(
    .FIFO_DEPTH     (FIFO_DEPTH),
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_order_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_watch       ('0),
    .i_job_start   (i_job_start),
    .i_job         (i_job),
    .i_abort       (i_abort),
    .i_check_valid (i_check_valid),
    .o_check_ready (o_check_ready),
    .i_check       (i_check),
    .i_end_valid   (i_end_valid),
    .o_end_ready   (o_end_ready),
    .i_result_valid(i_result_valid),
    .o_result_ready(o_result_ready),
    .i_result      (i_result),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .o_axi_awaddr  (o_axi_awaddr),
    .o_axi_awlen   (o_axi_awlen),
    .o_axi_wvalid  (o_axi_wvalid),
    .i_axi_wready  (i_axi_wready),
    .o_axi_wdata   (o_axi_wdata),
    .o_axi_wlast   (o_axi_wlast),
    .i_axi_bvalid  (i_axi_bvalid),
    .o_axi_bready  (o_axi_bready),
    .o_job_done    (o_job_done)
);
`endif
