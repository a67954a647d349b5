// Formal harness of the tracker fetch unit: control and an AXI slave around it
module lh_trk_fetch_formal
  import lh_trk_pkg::*;
#(
    localparam int QUEUE_W = $clog2(MAX_READS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input logic       i_job_start,
    input logic [5:0] i_list_page,
    input logic       i_last_ts_valid,
    input logic [1:0] i_last_ts,
    input logic       i_abort,

    // AXI slave. Every beat carries the same four narrow words, which are
    // enough to pass or fail each header check and to skip an entry.
    input logic       i_axi_arready,
    input logic       i_axi_rvalid,
    input logic [1:0] i_axi_rresp,
    input logic       i_word0_magic,
    input logic [1:0] i_word1_pick,
    input logic [7:0] i_word2,
    input logic [4:0] i_word3
);

  // The list starts at any 64-byte granule of one 4 KB page, picked by
  // i_list_page, so that entry reads meet the page end
  lh_trk_job_t job;
  lh_trk_cfg_t cfg;
  logic [AXI_DATA_W-1:0] rdata;
  logic [31:0] word1;

  always_comb begin
    job = '0;
    job.list_addr[ADDR_LO+:6] = i_list_page;
    cfg = '0;
    cfg.gap_limit = '1;
    unique case (i_word1_pick)
      2'd0: word1 = 32'd128;
      2'd1: word1 = 32'd256;
      2'd2: word1 = 32'd512;
      default: word1 = 32'd3;
    endcase
    rdata = '0;
    rdata[0+:32] = i_word0_magic ? LIST_MAGIC : 32'h0001_0002;
    rdata[32+:32] = word1;
    rdata[64+:32] = 32'(i_word2);
    rdata[96+:32] = 32'(i_word3);
  end

  // Design under test
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;
  logic rlast;
  logic info_valid;
  lh_trk_list_info_t info;
  logic done;
  lh_trk_fetch_result_t result;
  lh_trk_meas_t meas_rd_data;
  logic axi_error;

  lh_trk_fetch u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (i_job_start),
      .i_job          (job),
      .i_cfg          (cfg),
      .i_last_ts      (TIME_W'(i_last_ts)),
      .i_last_ts_valid(i_last_ts_valid),
      .i_abort        (i_abort),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (AXI_ID_READ),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (rlast),
      .o_info_valid   (info_valid),
      .o_info         (info),
      .o_done         (done),
      .o_result       (result),
      .i_meas_rd_en   (1'b0),
      .i_meas_rd_addr ('0),
      .o_meas_rd_data (meas_rd_data),
      .o_axi_error    (axi_error)
  );

  lh_trk_fetch_props u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_start  (i_job_start),
      .i_job        (job),
      .i_abort      (i_abort),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (rready),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (rlast),
      .o_done       (done)
  );

  // Slave
  logic [QUEUE_W:0] queued;
  logic [MAX_READS-1:0][AXI_LEN_W-1:0] read_len;
  logic [MAX_READS-1:0] read_tag;
  logic [AXI_LEN_W-1:0] read_beat;
  logic r_held;
  logic [3:0][QUEUE_W:0] write_open;
  logic [QUEUE_W:0] written;
  logic b_held;

  lh_axi_slave_formal #(
      .WRITE_EN  (1'b0),
      .ID_W      (AXI_ID_W),
      .DATA_W    (AXI_DATA_W),
      .LEN_W     (AXI_LEN_W),
      .READ_DEPTH(MAX_READS),
      .COUNT_W   (QUEUE_W + 1)
  ) u_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_arvalid(arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_arlen  (arlen),
      .i_ar_tag     (1'b0),
      .i_axi_rvalid (i_axi_rvalid),
      .i_axi_rready (rready),
      .i_axi_rid    (AXI_ID_READ),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (rlast),
      .i_axi_awvalid(1'b0),
      .i_axi_awready(1'b0),
      .i_axi_awid   ('0),
      .i_axi_wvalid (1'b0),
      .i_axi_wready (1'b0),
      .i_axi_wlast  (1'b0),
      .i_axi_bvalid (1'b0),
      .i_axi_bready (1'b0),
      .i_axi_bid    ('0),
      .i_axi_bresp  ('0),
      .o_read_open  (queued),
      .o_read_len   (read_len),
      .o_read_tag   (read_tag),
      .o_read_beat  (read_beat),
      .o_rlast      (rlast),
      .o_r_held     (r_held),
      .o_write_open (write_open),
      .o_written    (written),
      .o_b_held     (b_held)
  );

  // Control: one job at a time, with the job and the last time stamp held
  // to its end, and ABORT at most once while it runs and never with the done
  // pulse
  logic job_r;
  logic abort_r;
  logic [5:0] list_page_r;
  logic last_ts_valid_r;
  logic [1:0] last_ts_r;

  always @(posedge i_clk) begin
    list_page_r <= i_list_page;
    last_ts_valid_r <= i_last_ts_valid;
    last_ts_r <= i_last_ts;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r   <= 1'b0;
      abort_r <= 1'b0;
    end else if (i_job_start) begin
      job_r   <= 1'b1;
      abort_r <= i_abort;
    end else begin
      if (done) job_r <= 1'b0;
      if (i_abort) abort_r <= 1'b1;
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);

    if (i_rst_n) begin
      if (i_job_start) assume (!job_r);
      if (job_r && !i_job_start) begin
        assume (i_list_page == list_page_r && i_last_ts_valid == last_ts_valid_r);
        assume (i_last_ts == last_ts_r);
      end
      if (i_abort) assume ((job_r || i_job_start) && !(abort_r && !i_job_start) && !done);
    end
  end
`endif

`ifdef CHECK_PROGRESS
  // Induction lemmas. They tie the unit's state, counters and addresses to
  // the checker and the slave. The state codes copy the unit's own enum, so
  // they must change with it.
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_HEAD = 3'd1;
  localparam logic [2:0] S_DIFF = 3'd2;
  localparam logic [2:0] S_CHECK = 3'd3;
  localparam logic [2:0] S_ENTRIES = 3'd4;
  localparam logic [2:0] S_RECHECK = 3'd5;
  localparam logic [2:0] S_DRAIN = 3'd6;
  localparam int BEATS_W = COUNT_W + 1;

  logic [2:0] state;
  logic quiet;
  int owed;
  int shown;
  int waiting;
  int granted;
  int head_seen;

  assign state = u_dut.state_r;
  assign quiet = u_props.running_r && !u_props.aborted_r && !u_props.error_r;
  assign shown = arvalid ? int'(arlen) + 1 : 0;
  assign waiting = u_props.ar_wait_r ? int'(arlen) + 1 : 0;
  assign granted = int'(u_dut.count_r) - int'(u_dut.left_r);
  assign head_seen = int'(u_dut.head_beat_r) + int'(u_dut.r_valid_q);

  // Beats of the accepted reads still to come
  logic lengths_ok;

  always_comb begin
    owed = -int'(read_beat);
    lengths_ok = 1'b1;
    for (int slot = 0; slot < MAX_READS; slot++) begin
      if (slot < int'(queued)) begin
        owed = owed + int'(read_len[slot]) + 1;
        if (read_len[slot] >= AXI_LEN_W'(MAX_BURST)) lengths_ok = 1'b0;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // Job and bus
      assert (job_r == u_props.running_r && abort_r == u_props.aborted_r);
      assert (u_props.running_r == (state != S_IDLE || u_dut.done_r));
      assert (state <= S_DRAIN);
      assert (u_dut.abort_r == u_props.aborted_r && u_dut.err_r == u_props.error_r);
      assert (!u_dut.head_err_r || u_props.error_r);
      assert (!u_props.running_r || u_props.base_r == ADDR_W'({list_page_r, 6'd0}));
      assert (int'(u_dut.bursts_r) == int'(u_props.open_r) + int'(u_props.ar_new));
      assert (int'(u_props.open_r) == int'(queued) + int'(u_props.ar_wait_r));
      assert (int'(u_dut.bursts_r) <= MAX_READS && !r_held);
      assert (queued != '0 || read_beat == '0);
      assert (queued == '0 || read_beat <= read_len[0]);
      assert (!arvalid || arlen < AXI_LEN_W'(MAX_BURST));
      assert (lengths_ok);
      assert (u_dut.rready_r || (state == S_IDLE && u_dut.bursts_r == '0));
      assert (u_props.head_beats_r <= 3'(HDR_BEATS));
      assert (u_props.head_beats_r == '0 || u_props.count_r < COUNT_W'(256));
      assert (state != S_IDLE || (u_dut.bursts_r == '0 && !arvalid && queued == '0 &&
          !u_dut.r_valid_q && !u_dut.wr_en_r));

      // Header read
      if (u_props.running_r && state == S_HEAD) begin
        assert (!u_props.check_acted_r && !u_props.entries_on_r && !u_props.recheck_issued_r);
        assert (u_props.requested_r == '0 && u_props.received_r == '0 && !u_dut.wr_en_r);
        assert (u_dut.received_r == '0);
        assert (u_dut.head_issued_r == (u_props.first_issued_r || u_props.ar_new));
        assert (!u_props.aborted_r || !u_dut.head_issued_r);
        assert (u_props.first_issued_r || (u_props.head_beats_r == '0 && !u_dut.r_valid_q));
        assert (int'(u_props.head_beats_r) == head_seen);
        assert (int'(u_props.head_beats_r) + owed + shown == (u_dut.head_issued_r ? HDR_BEATS : 0));
        assert (!arvalid || (araddr == u_props.base_r && arlen == AXI_LEN_W'(HDR_BEATS - 1)));
        assert (queued <= 1 && (queued == '0 || read_len[0] == AXI_LEN_W'(HDR_BEATS - 1)));
        assert (u_dut.head_beat_r == '0 || u_dut.count_r == u_props.count_r);
        assert (!(u_dut.head_beat_r == '0 && u_dut.r_valid_q) ||
            COUNT_W'(u_dut.r_data_q[32*LW_COUNT+:32]) == u_props.count_r);
      end

      // Header checks
      if (u_props.running_r && (state == S_DIFF || state == S_CHECK)) begin
        assert (!u_props.aborted_r && u_props.first_issued_r && u_dut.head_issued_r);
        assert (u_props.head_beats_r == 3'(HDR_BEATS) && u_dut.head_beat_r == '0);
        assert (!u_props.check_acted_r && !u_props.entries_on_r && !u_props.recheck_issued_r);
        assert (u_props.requested_r == '0 && u_props.received_r == '0 && u_dut.received_r == '0);
        assert (u_dut.bursts_r == '0 && !arvalid && queued == '0);
        assert (!u_dut.r_valid_q && !u_dut.wr_en_r && u_dut.count_r == u_props.count_r);
      end

      // Entry reads
      if (u_props.running_r && state == S_ENTRIES) begin
        assert (!u_props.aborted_r && u_props.first_issued_r && !u_dut.head_issued_r);
        assert (u_props.head_beats_r == 3'(HDR_BEATS) && u_dut.head_beat_r == '0);
        assert (!u_props.recheck_issued_r && u_dut.count_r == u_props.count_r);
        assert (u_props.count_r != '0 && u_dut.left_r <= u_dut.count_r);
        assert (u_props.check_acted_r == u_props.entries_on_r);
        assert (u_props.entries_on_r == (u_props.requested_r != '0));
        assert (int'(u_props.requested_r) + (u_props.ar_new ? shown : 0) == granted);
        assert (u_dut.entry_addr_r == u_props.base_r + ADDR_W'(HDR_BYTES) + ADDR_W'(granted * 16));
        assert (!arvalid || u_dut.ar_addr_r + ADDR_W'(shown * 16) == u_dut.entry_addr_r);
        assert (int'(u_props.received_r) == int'(u_dut.received_r) + int'(u_dut.r_valid_q));
        assert (owed + waiting == int'(u_props.requested_r) - int'(u_props.received_r));
        assert (u_props.received_r <= u_props.requested_r);
      end

      // Second header read
      if (u_props.running_r && state == S_RECHECK) begin
        assert (!u_props.aborted_r && u_props.first_issued_r);
        assert (u_props.head_beats_r == 3'(HDR_BEATS) && u_dut.count_r == u_props.count_r);
        assert (u_dut.received_r == u_dut.count_r && !u_dut.wr_en_r);
        assert (u_props.received_r == BEATS_W'(u_props.count_r));
        assert (u_props.requested_r == BEATS_W'(u_props.count_r));
        assert (u_props.entries_on_r == (u_props.count_r != '0));
        assert (u_props.check_acted_r == (u_props.entries_on_r || u_props.recheck_issued_r));
        assert (u_dut.head_issued_r == (u_props.recheck_issued_r || u_props.ar_new));
        assert (!arvalid || (araddr == u_props.base_r && arlen == AXI_LEN_W'(HDR_BEATS - 1)));
        assert (queued <= 1 && (queued == '0 || read_len[0] == AXI_LEN_W'(HDR_BEATS - 1)));
        assert (queued == '0 || u_props.recheck_issued_r);
        assert (head_seen + owed + shown == (u_dut.head_issued_r ? HDR_BEATS : 0));
      end

      // End of a job that was not stopped
      if (quiet && (state == S_DRAIN || state == S_IDLE)) begin
        assert (u_props.first_issued_r && u_props.head_beats_r == 3'(HDR_BEATS));
        assert (u_dut.bursts_r == '0 && !arvalid && queued == '0);
        assert (!u_dut.r_valid_q && !u_dut.wr_en_r);
        assert (u_props.check_acted_r == u_props.recheck_issued_r);
        assert (!u_props.entries_on_r || (u_props.requested_r == BEATS_W'(u_props.count_r) &&
            u_props.received_r == BEATS_W'(u_props.count_r)));
      end
      if (state == S_DRAIN) assert (!u_dut.wr_en_r);
    end
  end
`endif

`ifdef CHECK_REACH
  // Reach: an entry read is issued and one meets a page end, the second
  // header read is issued, a job with entries ends, and every wait of the
  // checker reaches its bound, so no bound is loose
  logic later_read;
  logic page_end;

  assign later_read = u_props.ar_new && u_props.first_issued_r;
  assign page_end   = araddr[11:4] + 8'(arlen) == 8'hFF;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (later_read && araddr != u_props.base_r);
      cover (later_read && araddr != u_props.base_r && page_end);
      cover (later_read && araddr == u_props.base_r && u_props.received_r > 1);
      cover (done && u_props.received_r > 1 && !u_props.aborted_r && !u_props.error_r);
      cover (u_props.first_wait_r == 4'(u_props.FIRST_BOUND));
      cover (u_props.check_wait_r == 4'(u_props.CHECK_BOUND));
      cover (u_props.entry_wait_r == 4'(u_props.ENTRY_BOUND));
      cover (u_props.recheck_wait_r == 4'(u_props.RECHECK_BOUND));
      cover (u_props.done_wait_r == 4'(u_props.DONE_BOUND));
    end
  end
`endif

  logic unused;
  assign unused = ^{arid, arsize, arburst, info_valid, info, result, meas_rd_data, axi_error,
                    read_tag, write_open, written, b_held};

endmodule
