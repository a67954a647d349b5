// Formal harness of the tracker list writer: control, fetch, update and an AXI slave around it
module lh_trk_wr_formal
  import lh_trk_pkg::*;
#(
    parameter int ENTRY_DEPTH = 6,
    parameter int MAX_WRITES = 2,
    parameter int ENTRY_LIMIT = 16,
    localparam int OPEN_W = 4,
    localparam int LIMIT_W = $clog2(ENTRY_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input logic       i_job_start,
    input logic [5:0] i_track_page,
    input logic       i_abort,
    input logic       i_finish,

    // Fetch
    input logic i_info_valid,
    input logic i_info_open,
    input logic i_info_seq,
    input logic i_fetch_done,

    // Update
    input logic       i_commit,
    input logic       i_entry_valid,
    input logic [1:0] i_entry_bits,
    input logic       i_update_done,

    // AXI slave
    input logic       i_axi_awready,
    input logic       i_axi_wready,
    input logic       i_axi_bvalid,
    input logic [1:0] i_axi_bresp
);

  // The track list lies in a 4 KB page at a granule picked by i_track_page,
  // so that entry bursts meet the page boundary. Only the W bits that the
  // free entry and header bits reach are compared while W waits.
  localparam logic [AXI_DATA_W-1:0] DATA_MASK = AXI_DATA_W'({1'b1, 32'd1});
  lh_trk_job_t job;
  lh_trk_list_info_t info;
  lh_trk_fetch_result_t fetch_result;
  lh_trk_update_result_t update_result;
  lh_trk_entry_t entry;

  always_comb begin
    job = '0;
    job.track_addr[ADDR_LO+:6] = i_track_page;
    info = '0;
    info.open = i_info_open;
    info.seq[0] = i_info_seq;
    fetch_result = '0;
    update_result = '0;
    entry = '0;
    entry.id[0] = i_entry_bits[0];
    entry.p_vv[0] = i_entry_bits[1];
  end

  // Design under test
  logic entry_ready;
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;
  logic job_done;
  lh_trk_hdr_flags_t done_flags;
  logic done_header_error;
  logic axi_error;

  lh_trk_wr #(
      .ENTRY_DEPTH(ENTRY_DEPTH),
      .MAX_WRITES (MAX_WRITES)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_job_start        (i_job_start),
      .i_job              (job),
      .i_abort            (i_abort),
      .i_info_valid       (i_info_valid),
      .i_info             (info),
      .i_fetch_done       (i_fetch_done),
      .i_fetch_result     (fetch_result),
      .i_update_done      (i_update_done),
      .i_update_result    (update_result),
      .i_entry_valid      (i_entry_valid),
      .o_entry_ready      (entry_ready),
      .i_entry            (entry),
      .i_finish           (i_finish),
      .o_axi_awvalid      (awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (awid),
      .o_axi_awaddr       (awaddr),
      .o_axi_awlen        (awlen),
      .o_axi_awsize       (awsize),
      .o_axi_awburst      (awburst),
      .o_axi_wvalid       (wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (wdata),
      .o_axi_wstrb        (wstrb),
      .o_axi_wlast        (wlast),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (bready),
      .i_axi_bid          (AXI_ID_WRITE),
      .i_axi_bresp        (i_axi_bresp),
      .o_job_done         (job_done),
      .o_done_flags       (done_flags),
      .o_done_header_error(done_header_error),
      .o_axi_error        (axi_error)
  );

  lh_trk_wr_props #(
      .ENTRY_DEPTH(ENTRY_DEPTH),
      .MAX_WRITES (MAX_WRITES),
      .DATA_MASK  (DATA_MASK)
  ) u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_start  (i_job_start),
      .i_job        (job),
      .i_abort      (i_abort),
      .i_info_valid (i_info_valid),
      .i_info       (info),
      .i_entry_valid(i_entry_valid),
      .o_entry_ready(entry_ready),
      .i_finish     (i_finish),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (wdata),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (bready),
      .o_job_done   (job_done)
  );

  // Control and datapath as the writer sees them: the list header once, the
  // fetch outcome once, then either a commit that streams at most
  // ENTRY_LIMIT entries and ends with update done, or no commit, and finish
  // last. A commit starts only with the opening header wanted and no ABORT
  // so far, and ABORT comes at most once a job and never with finish or job
  // done.
  logic [LIMIT_W-1:0] entries_r;
  logic job_r;
  logic info_r;
  logic fetch_r;
  logic committing_r;
  logic committed_r;
  logic finish_r;
  logic abort_r;

  always @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      job_r <= i_rst_n && i_job_start;
      info_r <= 1'b0;
      fetch_r <= 1'b0;
      committing_r <= 1'b0;
      committed_r <= 1'b0;
      finish_r <= 1'b0;
      abort_r <= i_rst_n && i_abort;
      entries_r <= '0;
    end else begin
      if (i_entry_valid && entry_ready) entries_r <= entries_r + 1'b1;
      if (job_done) job_r <= 1'b0;
      if (i_info_valid) info_r <= 1'b1;
      if (i_fetch_done) fetch_r <= 1'b1;
      if (i_commit) committing_r <= 1'b1;
      if (i_update_done) begin
        committing_r <= 1'b0;
        committed_r  <= 1'b1;
      end
      if (i_finish) finish_r <= 1'b1;
      if (i_abort) abort_r <= 1'b1;
    end
  end

  // Slave
  logic [OPEN_W-1:0] read_open;
  logic [1:0][AXI_LEN_W-1:0] read_len;
  logic [1:0] read_tag;
  logic [AXI_LEN_W-1:0] read_beat;
  logic read_last;
  logic r_held;
  logic [3:0][OPEN_W-1:0] write_open;
  logic [OPEN_W-1:0] written;
  logic b_held;

  lh_axi_slave_formal #(
      .READ_EN(1'b0),
      .ID_W   (AXI_ID_W),
      .DATA_W (AXI_DATA_W),
      .LEN_W  (AXI_LEN_W),
      .COUNT_W(OPEN_W)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_arvalid(1'b0),
      .i_axi_arready(1'b0),
      .i_axi_arlen  ('0),
      .i_ar_tag     (1'b0),
      .i_axi_rvalid (1'b0),
      .i_axi_rready (1'b0),
      .i_axi_rid    ('0),
      .i_axi_rdata  ('0),
      .i_axi_rresp  ('0),
      .i_axi_rlast  (1'b0),
      .i_axi_awvalid(awvalid),
      .i_axi_awready(i_axi_awready),
      .i_axi_awid   (awid),
      .i_axi_wvalid (wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_wlast  (wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .i_axi_bready (bready),
      .i_axi_bid    (AXI_ID_WRITE),
      .i_axi_bresp  (i_axi_bresp),
      .o_read_open  (read_open),
      .o_read_len   (read_len),
      .o_read_tag   (read_tag),
      .o_read_beat  (read_beat),
      .o_rlast      (read_last),
      .o_r_held     (r_held),
      .o_write_open (write_open),
      .o_written    (written),
      .o_b_held     (b_held)
  );

  // Entries held with their payload until taken
  logic entry_hold_r;
  logic [1:0] entry_hold_bits_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) entry_hold_r <= 1'b0;
    else entry_hold_r <= i_entry_valid && !entry_ready;
    entry_hold_bits_r <= i_entry_bits;
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);

    if (i_rst_n) begin
      if (i_job_start) assume (!job_r);
      if (i_abort)
        assume ((job_r || i_job_start) && !(abort_r && !i_job_start) && !job_done);
      if (i_info_valid) assume (job_r && !i_job_start && !info_r);
      if (i_info_valid && !i_info_open) assume (abort_r || i_abort);
      if (i_fetch_done) assume (job_r && !i_job_start && info_r && !fetch_r);
      if (i_commit) begin
        assume (job_r && !i_job_start && fetch_r && u_props.open_want_r && !abort_r);
        assume (!committing_r && !committed_r && !finish_r);
      end
      if (i_entry_valid) assume (committing_r && entries_r < LIMIT_W'(ENTRY_LIMIT));
      if (i_update_done) assume (committing_r && !i_entry_valid);
      if (i_finish) begin
        assume (job_r && !i_job_start && fetch_r && !finish_r && !committing_r && !i_commit);
      end

      if (entry_hold_r) assume (i_entry_valid && i_entry_bits == entry_hold_bits_r);
    end
  end
`endif

`ifdef CHECK_PROGRESS
  // Invariants that close the induction. The model of the properties counts
  // a burst from the cycle it shows on AW, the writer from the cycle before.
  localparam logic [1:0] KIND_OPEN = 2'd0;
  localparam logic [1:0] KIND_ENTRY = 2'd1;
  localparam logic [1:0] KIND_FINAL = 2'd2;
  localparam int BEATS_W = 8;

  logic aw_new;
  logic [ADDR_W-1:0] entry_offset;
  int split_left;
  logic [BEATS_W-1:0] aw_beats;
  logic [BEATS_W-1:0] aw_entry_beats;
  logic [BEATS_W-1:0] fifo_beats;
  logic [BEATS_W-1:0] fifo_entry_beats;
  logic [5:0] head_burst;
  logic [5:0] next_burst;
  logic [1:0] burst_count;

  assign aw_new = u_props.aw_new;
  assign entry_offset = u_props.next_addr_r - u_props.base_r;
  assign split_left = u_props.entry_phase_r == '0 ? 0 : 3 - int'(u_props.entry_phase_r);
  assign aw_beats = awvalid ? BEATS_W'(awlen) + 1'b1 : '0;
  assign aw_entry_beats = (awvalid && u_dut.aw_kind_r == KIND_ENTRY) ? aw_beats : '0;
  assign burst_count = u_dut.u_bursts.count_r;
  assign head_burst = u_dut.u_bursts.store_r[u_dut.u_bursts.rd_ptr_r];
  assign next_burst = u_dut.u_bursts.store_r[!u_dut.u_bursts.rd_ptr_r];

  always_comb begin
    fifo_beats = '0;
    fifo_entry_beats = '0;
    if (burst_count != '0) begin
      fifo_beats = BEATS_W'(head_burst[3:0]) + 1'b1 - BEATS_W'(u_dut.beat_r);
      if (head_burst[5:4] == KIND_ENTRY) fifo_entry_beats = fifo_beats;
    end
    if (burst_count == 2'd2) begin
      fifo_beats = fifo_beats + BEATS_W'(next_burst[3:0]) + 1'b1;
      if (next_burst[5:4] == KIND_ENTRY)
        fifo_entry_beats = fifo_entry_beats + BEATS_W'(next_burst[3:0]) + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Job state
      assert (job_r == u_props.active_r && info_r == u_props.info_seen_r);
      assert (finish_r == u_props.finish_seen_r && (!u_props.aborted_r || abort_r));
      assert (u_dut.active_r == (u_props.active_r && !u_props.final_done_r));
      assert (u_dut.info_seen_r == u_props.info_seen_r && u_dut.finish_r == u_props.finish_seen_r);
      assert (u_dut.open_want_r == u_props.open_want_r && u_dut.abort_r == u_props.aborted_r);
      assert (u_dut.open_started_r == (u_props.open_issued_r || u_props.open_new));
      assert (u_dut.final_started_r == (u_props.final_issued_r || u_props.final_new));
      assert (!u_props.final_done_r || u_props.final_issued_r);
      assert (!committing_r || (fetch_r && u_props.open_want_r && !finish_r));
      assert (!(committing_r || committed_r) || !u_props.open_want_r || info_r);
      assert (!u_props.open_want_r || info_r);
      assert (!fetch_r || info_r);
      assert (!finish_r || fetch_r);
      assert (!u_props.final_issued_r || finish_r);

      // Records the harness drives with zero
      assert (u_dut.fetch_r == '0 && u_dut.update_r == '0);
      assert (u_dut.info_r.seq[SEQ_W-1:1] == '0 && u_dut.info_r.time_stamp == '0);
      assert (u_dut.info_r.m == '0 && u_dut.info_r.range_start == '0);
      assert (!committing_r || !u_props.final_issued_r);

      // Bursts and beats
      assert (int'(u_dut.bursts_r) == int'(u_props.open_r) + int'(aw_new));
      assert (int'(u_props.open_r) == int'(awvalid && !aw_new) + int'(burst_count) + int'(written));
      assert (int'(write_open[AXI_ID_WRITE]) == int'(burst_count) + int'(written));
      assert (int'(u_dut.bursts_r) <= MAX_WRITES);
      assert (int'(u_dut.pending_r) == int'(u_props.owed_r) + int'(aw_beats));
      assert (int'(u_props.owed_r) == int'(fifo_beats));
      assert (u_dut.u_bursts.wr_ptr_r == (u_dut.u_bursts.rd_ptr_r ^ burst_count[0]));
      assert (int'(u_dut.u_entries.rd_ptr_r) < ENTRY_DEPTH && int'(u_dut.u_entries.wr_ptr_r) < ENTRY_DEPTH);
      assert (int'(u_dut.u_entries.wr_ptr_r) ==
          (int'(u_dut.u_entries.rd_ptr_r) + int'(u_dut.entry_count)) % ENTRY_DEPTH);
      assert (burst_count <= 2'd2 && u_dut.beat_r <= head_burst[3:0]);
      assert (burst_count != '0 || u_dut.beat_r == '0);
      assert (burst_count == '0 || (head_burst[5:4] != 2'd3 &&
          (head_burst[5:4] == KIND_ENTRY || head_burst[3:0] == 4'(HDR_BEATS - 1))));
      assert (burst_count != 2'd2 || (next_burst[5:4] != 2'd3 &&
          (next_burst[5:4] == KIND_ENTRY || next_burst[3:0] == 4'(HDR_BEATS - 1))));
      assert (!(u_props.open_issued_r || u_props.open_new) || u_props.info_seen_r);
      assert (burst_count == '0 || head_burst[5:4] != KIND_OPEN || u_props.open_issued_r);
      assert (burst_count != 2'd2 || next_burst[5:4] != KIND_OPEN || u_props.open_issued_r);
      assert (!(awvalid && u_dut.aw_kind_r == KIND_OPEN) || u_props.open_issued_r || aw_new);
      assert (burst_count == '0 || head_burst[5:4] != KIND_FINAL ||
          (burst_count == 2'd1 && !awvalid && u_props.final_issued_r));
      assert (burst_count != 2'd2 || next_burst[5:4] != KIND_FINAL ||
          (!awvalid && u_props.final_issued_r));
      assert (!(awvalid && u_dut.aw_kind_r == KIND_FINAL) || u_props.final_issued_r || aw_new);
      assert (!u_dut.final_started_r || !u_dut.open_want_r || u_dut.open_started_r || u_dut.abort_r);
      assert (!u_dut.final_started_r || (u_dut.entry_count == '0 && u_dut.unplanned_r == '0 &&
          u_dut.plan_phase_r == '0 && u_dut.bursts_r <= 1 && !u_props.final_done_r == (u_dut.bursts_r == 1)));
      assert (!(awvalid && u_dut.aw_kind_r != KIND_FINAL) || !u_props.final_issued_r);
      assert (burst_count == '0 || head_burst[5:4] == KIND_FINAL || !u_props.final_issued_r ||
          awvalid || burst_count == 2'd2);
      assert (!awvalid || (u_dut.aw_kind_r != 2'd3 &&
          (u_dut.aw_kind_r == KIND_ENTRY || awlen == AXI_LEN_W'(HDR_BEATS - 1))));
      assert (u_dut.entry_phase_r < 2'd3 && u_dut.plan_phase_r < 2'd3 && u_props.entry_phase_r < 2'd3);
      assert (3 * int'(u_dut.entry_count) - int'(u_dut.entry_phase_r) ==
          int'(u_dut.unplanned_r) + int'(fifo_entry_beats) + int'(aw_entry_beats));
      assert (int'(u_dut.plan_phase_r) ==
          (int'(u_dut.entry_phase_r) + int'(fifo_entry_beats) + int'(aw_entry_beats)) % 3);
      assert (u_dut.plan_phase_r == 2'((int'(u_props.entry_phase_r) +
          int'(aw_new && !u_props.aw_header ? aw_beats : '0)) % 3));
      assert (u_props.aborted_r || int'(u_dut.unplanned_r) ==
          int'(u_props.unplanned_r) - int'(aw_new && !u_props.aw_header ? aw_beats : '0));
      assert (int'(u_dut.entry_count) <= ENTRY_DEPTH);

      // Addresses
      assert (!u_props.active_r || u_dut.base_r == u_props.base_r);
      assert (!u_props.active_r || u_dut.next_addr_r ==
          u_props.next_addr_r + (aw_new && !u_props.aw_header ? ADDR_W'(aw_beats) << 4 : '0));
      assert (!u_props.active_r || (entry_offset >= ADDR_W'(HDR_BYTES) &&
          entry_offset <= ADDR_W'(HDR_BYTES + TRACK_ENTRY_BYTES * ENTRY_LIMIT) &&
          int'(entry_offset[15:0]) + 16 * (u_props.aborted_r ? split_left : int'(u_props.unplanned_r))
          <= HDR_BYTES + TRACK_ENTRY_BYTES * int'(entries_r)));
      assert (u_props.aborted_r || int'(u_props.unplanned_r) >= split_left);
      assert ((!u_props.active_r || u_props.next_addr_r[3:0] == u_props.base_r[3:0]) &&
          int'(entries_r) <= ENTRY_LIMIT);
      assert (!awvalid || ((u_dut.aw_kind_r == KIND_ENTRY) == !u_props.aw_header));

      // Idle between jobs
      assert (u_props.active_r || (!awvalid && burst_count == '0 && u_dut.entry_count == '0 &&
          u_dut.unplanned_r == '0 && u_dut.plan_phase_r == '0 && u_dut.entry_phase_r == '0 &&
          u_dut.beat_r == '0 && written == '0 && u_props.open_r == '0));

      // Kinds on the data side and entries held
      assert (int'(u_props.accepted_r) == int'(burst_count));
      assert (burst_count == '0 || u_props.kind_entry_r[0] == (head_burst[5:4] == KIND_ENTRY));
      assert (burst_count != 2'd2 || u_props.kind_entry_r[1] == (next_burst[5:4] == KIND_ENTRY));
      assert (u_props.aborted_r ||
          int'(u_props.held_r) == 3 * int'(u_dut.entry_count) - int'(u_dut.entry_phase_r));

      // Entries come only with a commit, once the opening header has started
      assert (!job_r || !(committing_r || committed_r) || u_dut.open_started_r);
      assert (!job_r || u_dut.open_started_r || u_dut.final_started_r ||
          (u_dut.bursts_r == '0 && !awvalid));
      assert (!job_r || committing_r || committed_r ||
          (u_dut.entry_count == '0 && u_dut.unplanned_r == '0));

      // Waits
      assert (!u_props.final_due || u_props.aborted_r ||
          (u_dut.entry_count == '0 && u_props.final_wait_r == '0));
      assert (!u_props.final_due ||
          int'(u_props.final_wait_r) + int'(u_dut.entry_count) <= ENTRY_DEPTH);
      assert (!u_props.done_due || job_done);
    end
  end
`endif

`ifdef CHECK_REACH
  // Reach: an entry burst is issued and meets a page end, a split entry is
  // finished after an ABORT, a job that wrote two entries ends, and the
  // waits for AW reach their bounds, so no bound is loose
  logic page_end;

  assign page_end = awaddr[11:4] + 8'(awlen) == 8'hFF;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (u_props.aw_new && !u_props.aw_header);
      cover (u_props.aw_new && !u_props.aw_header && page_end && awlen != '0);
      cover (u_props.aw_new && !u_props.aw_header && u_props.aborted_r);
      cover (job_done && committed_r && entries_r > LIMIT_W'(1) && !abort_r);
      cover (int'(u_props.open_wait_r) == u_props.OPEN_BOUND);
      cover (int'(u_props.entry_wait_r) == u_props.ENTRY_BOUND);
      cover (int'(u_props.final_wait_r) == u_props.FINAL_BOUND);
    end
  end
`endif

  logic unused;
  assign unused = ^{awsize, awburst, wstrb, done_flags, done_header_error, axi_error, read_open,
                    read_len, read_tag, read_beat, read_last, r_held, b_held};

endmodule
