// Write channel progress checks of the tracker list writer, bound into every lh_trk_wr of a simulation
module lh_trk_wr_props
  import lh_trk_pkg::*;
#(
    parameter int ENTRY_DEPTH = 8,
    parameter int MAX_WRITES = 8,
    parameter logic [AXI_DATA_W-1:0] DATA_MASK = '1
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_job_start,
    input lh_trk_job_t                        i_job,
    input logic                               i_abort,
    input logic                               i_info_valid,
    input lh_trk_list_info_t                  i_info,
    input logic                               i_entry_valid,
    input logic                               o_entry_ready,
    input logic                               i_finish,
    input logic                               o_axi_awvalid,
    input logic                               i_axi_awready,
    input logic              [    ADDR_W-1:0] o_axi_awaddr,
    input logic              [ AXI_LEN_W-1:0] o_axi_awlen,
    input logic                               o_axi_wvalid,
    input logic                               i_axi_wready,
    input logic              [AXI_DATA_W-1:0] o_axi_wdata,
    input logic                               o_axi_wlast,
    input logic                               i_axi_bvalid,
    input logic                               o_axi_bready,
    input logic                               o_job_done
);

  localparam int BEATS_W = $clog2(TRACK_ENTRY_BEATS * ENTRY_DEPTH + HDR_BEATS + MAX_BURST + 1) + 1;
  localparam int OPEN_W = $clog2(MAX_WRITES + 1) + 1;
  localparam int SLOT_W = $clog2(MAX_WRITES);
  localparam int WAIT_W = $clog2(ENTRY_DEPTH + 3) + 1;
  localparam int PAGE_BEATS = 256;

  // Cycles from the step that owes a burst to its AW, and from the final
  // response to the done pulse. After an ABORT the final header waits while
  // the dropped entries leave the FIFO one a cycle.
  localparam int OPEN_BOUND = 1;
  localparam int ENTRY_BOUND = 1;
  localparam int FINAL_BOUND = ENTRY_DEPTH + 1;
  localparam int DONE_BOUND = 0;

  // Handshakes. A burst is counted when it first shows on AW, because the
  // writer counts it against MAX_WRITES from then on.
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic entry_fire;
  logic aw_wait_r;
  logic w_wait_r;
  logic aw_new;
  logic aw_header;
  logic [BEATS_W-1:0] aw_beats;

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign entry_fire = i_entry_valid && o_entry_ready;
  assign aw_new = o_axi_awvalid && !aw_wait_r;
  assign aw_beats = BEATS_W'(o_axi_awlen) + 1'b1;

  // Job as the ports show it. An ABORT counts until the final header shows
  // on AW.
  logic active_r;
  logic [ADDR_W-1:0] base_r;
  logic info_seen_r;
  logic open_want_r;
  logic open_issued_r;
  logic final_issued_r;
  logic final_done_r;
  logic finish_seen_r;
  logic aborted_r;
  logic aborted;
  logic open_new;
  logic final_new;

  assign aborted   = aborted_r || (i_abort && active_r && !final_issued_r && !final_new);
  assign aw_header = o_axi_awaddr == base_r;
  assign open_new  = aw_new && aw_header && open_want_r && !open_issued_r && !aborted_r;
  assign final_new = aw_new && aw_header && !open_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      info_seen_r <= 1'b0;
      open_want_r <= 1'b0;
      open_issued_r <= 1'b0;
      final_issued_r <= 1'b0;
      final_done_r <= 1'b0;
      finish_seen_r <= 1'b0;
      aborted_r <= 1'b0;
    end else if (i_job_start) begin
      active_r <= 1'b1;
      base_r <= {i_job.track_addr, ADDR_LO'(0)};
      info_seen_r <= 1'b0;
      open_want_r <= 1'b0;
      open_issued_r <= 1'b0;
      final_issued_r <= 1'b0;
      final_done_r <= 1'b0;
      finish_seen_r <= 1'b0;
      aborted_r <= i_abort;
    end else begin
      if (o_job_done) active_r <= 1'b0;
      if (i_info_valid && active_r) begin
        info_seen_r <= 1'b1;
        open_want_r <= i_info.open;
      end
      if (open_new) open_issued_r <= 1'b1;
      if (final_new) final_issued_r <= 1'b1;
      if (b_fire && final_issued_r) final_done_r <= 1'b1;
      if (i_finish && active_r) finish_seen_r <= 1'b1;
      if (aborted) aborted_r <= 1'b1;
    end
  end

  // Beats: entry beats taken but not yet announced on AW while no ABORT
  // came, entry beats announced modulo three, and beats accepted on AW but
  // not yet sent on W. Bursts are counted from AW to B.
  logic [BEATS_W-1:0] unplanned_r;
  logic [1:0] entry_phase_r;
  logic [1:0] entry_phase_next;
  logic [BEATS_W-1:0] owed_r;
  logic [OPEN_W-1:0] open_r;

  assign entry_phase_next = 2'((int'(entry_phase_r) + int'(aw_beats)) % TRACK_ENTRY_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unplanned_r <= '0;
      entry_phase_r <= '0;
      owed_r <= '0;
      open_r <= '0;
    end else begin
      if (i_job_start) unplanned_r <= '0;
      else if (!aborted)
        unplanned_r <= unplanned_r + (entry_fire ? BEATS_W'(TRACK_ENTRY_BEATS) : '0) -
            (aw_new && !aw_header ? aw_beats : '0);
      if (aw_new && !aw_header) entry_phase_r <= entry_phase_next;
      owed_r <= owed_r + (aw_fire ? aw_beats : '0) - BEATS_W'(w_fire);
      open_r <= open_r + OPEN_W'(aw_new) - OPEN_W'(b_fire);
    end
  end

  // Kinds of the bursts accepted on AW and not yet ended on W, oldest first,
  // and the entry beats the writer holds while no ABORT came
  logic [MAX_WRITES-1:0] kind_entry_r;
  logic [MAX_WRITES-1:0] kind_entry_next;
  logic [OPEN_W-1:0] accepted_r;
  logic [OPEN_W-1:0] accepted_after;
  logic w_entry;
  logic [BEATS_W-1:0] held_r;

  assign accepted_after = accepted_r - OPEN_W'(w_fire && o_axi_wlast);
  assign w_entry = w_fire && accepted_r != '0 && kind_entry_r[0];

  always_comb begin
    kind_entry_next = kind_entry_r;
    if (w_fire && o_axi_wlast) kind_entry_next = kind_entry_r >> 1;
    if (aw_fire) kind_entry_next[accepted_after[SLOT_W-1:0]] = !aw_header;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accepted_r <= '0;
    else accepted_r <= accepted_after + OPEN_W'(aw_fire);
    kind_entry_r <= kind_entry_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      held_r <= '0;
    end else if (!aborted) begin
      held_r <= held_r + (entry_fire ? BEATS_W'(TRACK_ENTRY_BEATS) : '0) - BEATS_W'(w_entry);
    end
  end

  // Address of the next entry beat and the beats to the end of its page
  logic [ ADDR_W-1:0] next_addr_r;
  logic [BEATS_W-1:0] cut;

  always_ff @(posedge i_clk) begin
    if (i_job_start) next_addr_r <= {i_job.track_addr, ADDR_LO'(0)} + ADDR_W'(HDR_BYTES);
    else if (aw_new && !aw_header) next_addr_r <= next_addr_r + (ADDR_W'(aw_beats) << 4);
  end

  always_comb begin
    int room_beats;
    room_beats = PAGE_BEATS - int'(next_addr_r[11:4]);
    cut = BEATS_W'(room_beats < MAX_BURST ? room_beats : MAX_BURST);
  end

  // Owed bursts: the opening header once the list header has returned, an
  // entry burst once a full one waits (16 beats or up to the page end), once
  // no more than two beats are left for W, or at the end of the job, the rest
  // of a split entry after an ABORT, and the final header once every earlier
  // burst is complete
  logic entry_left;
  logic burst_wanted;
  logic room;
  logic open_due;
  logic entry_due;
  logic final_due;
  logic done_due;
  logic [WAIT_W-1:0] open_wait_r;
  logic [WAIT_W-1:0] entry_wait_r;
  logic [WAIT_W-1:0] final_wait_r;
  logic [WAIT_W-1:0] done_wait_r;

  assign entry_left = aborted ? entry_phase_r != '0 : unplanned_r != '0;
  assign room = active_r && !final_issued_r && !o_axi_awvalid && open_r < OPEN_W'(MAX_WRITES);
  assign open_due = room && info_seen_r && open_want_r && !open_issued_r && !aborted;
  assign burst_wanted = aborted || finish_seen_r || owed_r <= BEATS_W'(2) || unplanned_r >= cut;
  assign entry_due = room && open_issued_r && entry_left && burst_wanted;
  assign final_due = room && info_seen_r && finish_seen_r && open_r == '0 && owed_r == '0 &&
      !entry_left && (open_issued_r || !open_want_r || aborted);
  assign done_due = final_done_r && active_r && !o_job_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_wait_r  <= '0;
      entry_wait_r <= '0;
      final_wait_r <= '0;
      done_wait_r  <= '0;
    end else begin
      open_wait_r  <= open_due ? open_wait_r + 1'b1 : '0;
      entry_wait_r <= entry_due ? entry_wait_r + 1'b1 : '0;
      final_wait_r <= final_due ? final_wait_r + 1'b1 : '0;
      done_wait_r  <= done_due ? done_wait_r + 1'b1 : '0;
    end
  end

  // Payload of the previous cycle
  logic [ADDR_W-1:0] awaddr_r;
  logic [AXI_LEN_W-1:0] awlen_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic wlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= o_axi_awvalid && !i_axi_awready;
      w_wait_r  <= o_axi_wvalid && !i_axi_wready;
    end
    awaddr_r <= o_axi_awaddr;
    awlen_r  <= o_axi_awlen;
    wdata_r  <= o_axi_wdata;
    wlast_r  <= o_axi_wlast;
  end

  // AW and W hold until taken, owed W beats and expected responses are
  // offered at once, an entry is taken at once while the FIFO has room, and
  // each owed burst shows on AW within its bound
  logic take_due;
  logic ok_entry_taken;
  logic ok_aw_held;
  logic ok_w_held;
  logic ok_w_offered;
  logic ok_bready;
  logic ok_open_bound;
  logic ok_entry_bound;
  logic ok_final_bound;
  logic ok_done_bound;

  assign take_due = i_entry_valid && active_r && !final_issued_r &&
      (aborted || held_r <= BEATS_W'(TRACK_ENTRY_BEATS * (ENTRY_DEPTH - 1)));
  assign ok_entry_taken = !take_due || o_entry_ready;
  assign ok_aw_held = !aw_wait_r ||
      (o_axi_awvalid && o_axi_awaddr == awaddr_r && o_axi_awlen == awlen_r);
  assign ok_w_held = !w_wait_r ||
      (o_axi_wvalid && (o_axi_wdata & DATA_MASK) == (wdata_r & DATA_MASK) && o_axi_wlast == wlast_r);
  assign ok_w_offered = owed_r == '0 || o_axi_wvalid;
  assign ok_bready = open_r == '0 || o_axi_bready;
  assign ok_open_bound = open_wait_r <= WAIT_W'(OPEN_BOUND);
  assign ok_entry_bound = entry_wait_r <= WAIT_W'(ENTRY_BOUND);
  assign ok_final_bound = final_wait_r <= WAIT_W'(FINAL_BOUND);
  assign ok_done_bound = done_wait_r <= WAIT_W'(DONE_BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_PROGRESS
      assert (ok_entry_taken);
      assert (ok_aw_held);
      assert (ok_w_held);
      assert (ok_w_offered);
      assert (ok_bready);
      assert (ok_open_bound);
      assert (ok_entry_bound);
      assert (ok_final_bound);
      assert (ok_done_bound);
`endif
    end
  end
`else
  a_entry_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_due |-> o_entry_ready)
  else $error("lh_trk_wr_props: entry waits with %0d beats held", held_r);

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_wait_r |-> o_axi_awvalid && o_axi_awaddr == awaddr_r && o_axi_awlen == awlen_r)
  else $error("lh_trk_wr_props: AW changed before AWREADY");

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_wait_r |-> o_axi_wvalid && (o_axi_wdata & DATA_MASK) == (wdata_r & DATA_MASK) &&
    o_axi_wlast == wlast_r)
  else $error("lh_trk_wr_props: W changed before WREADY");

  a_w_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r != '0 |-> o_axi_wvalid)
  else $error("lh_trk_wr_props: %0d W beats owed and WVALID low", owed_r);

  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r != '0 |-> o_axi_bready)
  else $error("lh_trk_wr_props: BREADY low with %0d bursts open", open_r);

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_wait_r <= WAIT_W'(OPEN_BOUND))
  else $error("lh_trk_wr_props: opening header not on AW within %0d cycles", OPEN_BOUND);

  a_entry_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_wait_r <= WAIT_W'(ENTRY_BOUND))
  else $error("lh_trk_wr_props: entry burst not on AW within %0d cycles", ENTRY_BOUND);

  a_final_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_wait_r <= WAIT_W'(FINAL_BOUND))
  else $error("lh_trk_wr_props: final header not on AW within %0d cycles", FINAL_BOUND);

  a_done_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_wait_r <= WAIT_W'(DONE_BOUND))
  else $error("lh_trk_wr_props: job done not in the cycle after the final response");
`endif

endmodule

`ifndef FORMAL
bind lh_trk_wr lh_trk_wr_props #(
    .ENTRY_DEPTH(ENTRY_DEPTH),
    .MAX_WRITES (MAX_WRITES)
) u_progress_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_job_start  (i_job_start),
    .i_job        (i_job),
    .i_abort      (i_abort),
    .i_info_valid (i_info_valid),
    .i_info       (i_info),
    .i_entry_valid(i_entry_valid),
    .o_entry_ready(o_entry_ready),
    .i_finish     (i_finish),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awaddr (o_axi_awaddr),
    .o_axi_awlen  (o_axi_awlen),
    .o_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .o_axi_wdata  (o_axi_wdata),
    .o_axi_wlast  (o_axi_wlast),
    .i_axi_bvalid (i_axi_bvalid),
    .o_axi_bready (o_axi_bready),
    .o_job_done   (o_job_done)
);
`endif
