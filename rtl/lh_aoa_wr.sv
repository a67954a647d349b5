// Result writer: result headers and entries on the AW, W and B channels
//
// Results queue in a 16-entry FIFO until the opening header's write response
// is in. From then on each idle cycle turns whatever the FIFO holds into one
// burst, cut at 16 beats and at the next 4 KB boundary, and sends its beats
// straight from the FIFO. Once the fetch unit's end record is in, every
// expected result has been written (or the job was aborted) and no response
// is outstanding, the final header goes out, and its response ends the job.
module lh_aoa_wr
  import lh_aoa_pkg::*;
#(
    parameter int FIFO_DEPTH = MAX_BURST,
    parameter int MAX_OUTSTANDING = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic        i_job_start,
    input lh_aoa_job_t i_job,
    input logic        i_abort,

    // Records from fetch
    input  logic              i_check_valid,
    output logic              o_check_ready,
    input  lh_aoa_check_t     i_check,
    input  logic              i_end_valid,
    output logic              o_end_ready,
    input  lh_aoa_fetch_end_t i_end,

    // Results from peak
    input  logic           i_result_valid,
    output logic           o_result_ready,
    input  lh_aoa_result_t i_result,

    // AXI4 write channels
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [    ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    // Events to control
    output logic              o_job_done,
    output lh_aoa_hdr_flags_t o_done_flags,
    output logic              o_done_header_error,
    output logic              o_entry_written,
    output logic              o_entry_flagged,
    output logic              o_axi_error,
    output logic              o_idle
);

  localparam int FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int RESULT_W = $bits(lh_aoa_result_t);
  localparam int BEAT_W = $clog2(MAX_BURST);
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_STRB_W);
  localparam int PAGE_LOG2 = 12;
  localparam int PAGE_BEATS_W = PAGE_LOG2 - BEAT_BYTES_LOG2;
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_BYTES_LOG2);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDR,
    WR_DATA
  } wr_state_e;

  typedef enum logic [1:0] {
    KIND_OPEN,
    KIND_ENTRY,
    KIND_FINAL
  } kind_e;

  // Job state
  logic active_r;
  logic [ADDR_W-1:0] base_r;
  logic [COUNT_W-1:0] cap_r;
  lh_aoa_check_t check_r;
  logic have_check_r;
  lh_aoa_fetch_end_t end_r;
  logic have_end_r;
  logic abort_r;
  logic write_error_r;
  logic [COUNT_W-1:0] received_r;
  logic [COUNT_W-1:0] issued_r;
  logic [COUNT_W-1:0] flagged_r;
  logic [ADDR_W-1:0] next_addr_r;
  logic open_issued_r;
  logic open_acked_r;
  logic open_skipped_r;
  logic final_issued_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  // Burst state
  wr_state_e state_r;
  kind_e kind_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic [BEAT_W-1:0] aw_len_r;
  logic [BEAT_W-1:0] beat_r;

  // Event outputs
  logic job_done_r;
  lh_aoa_hdr_flags_t done_flags_r;
  logic header_error_r;
  logic entry_written_r;
  logic entry_flagged_r;
  logic axi_error_r;

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_error;
  logic check_fire;
  logic end_fire;
  logic result_fire;

  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign b_fire = i_axi_bvalid && o_axi_bready;
  assign b_error = i_axi_bresp != AXI_RESP_OKAY;
  assign check_fire = i_check_valid && o_check_ready;
  assign end_fire = i_end_valid && o_end_ready;
  assign result_fire = i_result_valid && o_result_ready;

  // Result FIFO
  logic fifo_pop;
  logic fifo_flush;
  logic fifo_empty;
  logic fifo_full;
  logic [FIFO_CW-1:0] fifo_count;
  lh_aoa_result_t fifo_head;
  logic [RESULT_W-1:0] fifo_rdata;

  lh_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (result_fire),
      .i_wdata(i_result),
      .i_pop  (fifo_pop),
      .o_rdata(fifo_rdata),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign fifo_head = lh_aoa_result_t'(fifo_rdata);
  assign fifo_pop = (w_fire && kind_r == KIND_ENTRY) || fifo_flush;

  assign o_check_ready = active_r && !have_check_r;
  assign o_end_ready = active_r && !have_end_r;
  assign o_result_ready = active_r && !abort_r && !fifo_full;

  // Header flags, as the final header carries them
  lh_aoa_hdr_flags_t flags;

  always_comb begin
    flags = '0;
    flags.valid = 1'b1;
    flags.aborted = abort_r || end_r.aborted;
    flags.axi_error = check_r.axi_error || end_r.axi_error || write_error_r;
    flags.headers_only = check_r.headers_only;
    flags.overflow = check_r.overflow;
    flags.mismatch = check_r.mismatch;
    flags.stale = end_r.stale;
    flags.format = end_r.format;
    flags.list_axi_error = check_r.list_axi_error;
    flags.list_overflow = check_r.list_overflow;
  end

  // Header beats. The opening header leaves the count, the flags and the
  // flagged count at zero.
  logic [HDR_BEATS-1:0][AXI_DATA_W-1:0] header;
  logic closing;

  assign closing = kind_r == KIND_FINAL;

  always_comb begin
    header = '0;
    header[0] = {
      closing ? 32'(flags) : 32'd0, closing ? 32'(issued_r) : 32'd0, check_r.seq, RESULT_MAGIC
    };
    header[1] = {32'(check_r.list_count), 32'(check_r.range_start), 32'(check_r.m), 32'(cap_r)};
    header[2][31:0] = closing ? 32'(flagged_r) : 32'd0;
    header[3][63:0] = check_r.time_stamp;
  end

  // Next action in an idle cycle
  logic [PAGE_BEATS_W:0] page_room;
  logic [FIFO_CW-1:0] entry_len;
  logic entries_done;
  logic final_ready;
  logic open_now;
  logic entry_now;
  logic final_now;

  assign page_room = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W)
      - (PAGE_BEATS_W + 1)'(next_addr_r[PAGE_LOG2-1:BEAT_BYTES_LOG2]);
  assign entry_len = ((PAGE_BEATS_W + 1)'(fifo_count) < page_room) ? fifo_count
                                                                     : FIFO_CW'(page_room);
  assign entries_done = abort_r || received_r == check_r.entries;
  assign final_ready = have_check_r && have_end_r && (open_acked_r || open_skipped_r)
      && outstanding_r == '0 && fifo_empty && entries_done && !final_issued_r;

  assign open_now = state_r == WR_IDLE && active_r && have_check_r && !open_issued_r
      && !open_skipped_r && !abort_r;
  assign entry_now = state_r == WR_IDLE && active_r && open_acked_r && !abort_r && !fifo_empty
      && outstanding_r != OUTSTANDING_W'(MAX_OUTSTANDING);
  assign fifo_flush = state_r == WR_IDLE && abort_r && !fifo_empty;
  assign final_now = state_r == WR_IDLE && active_r && final_ready;

  // Bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WR_IDLE;
      kind_r <= KIND_OPEN;
      aw_addr_r <= '0;
      aw_len_r <= '0;
      beat_r <= '0;
    end else begin
      case (state_r)
        WR_IDLE: begin
          beat_r <= '0;
          if (open_now) begin
            state_r <= WR_ADDR;
            kind_r <= KIND_OPEN;
            aw_addr_r <= base_r;
            aw_len_r <= BEAT_W'(HDR_BEATS - 1);
          end else if (entry_now) begin
            state_r <= WR_ADDR;
            kind_r <= KIND_ENTRY;
            aw_addr_r <= next_addr_r;
            aw_len_r <= BEAT_W'(entry_len - 1'b1);
          end else if (final_now) begin
            state_r <= WR_ADDR;
            kind_r <= KIND_FINAL;
            aw_addr_r <= base_r;
            aw_len_r <= BEAT_W'(HDR_BEATS - 1);
          end
        end
        WR_ADDR: if (aw_fire) state_r <= WR_DATA;
        WR_DATA: begin
          if (w_fire) begin
            beat_r <= beat_r + 1'b1;
            if (beat_r == aw_len_r) state_r <= WR_IDLE;
          end
        end
        default: state_r <= WR_IDLE;
      endcase
    end
  end

  // Job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      have_check_r <= 1'b0;
      have_end_r <= 1'b0;
      abort_r <= 1'b0;
      write_error_r <= 1'b0;
      received_r <= '0;
      issued_r <= '0;
      flagged_r <= '0;
      open_issued_r <= 1'b0;
      open_acked_r <= 1'b0;
      open_skipped_r <= 1'b0;
      final_issued_r <= 1'b0;
      outstanding_r <= '0;
      check_r <= '0;
      end_r <= '0;
      base_r <= '0;
      cap_r <= '0;
      next_addr_r <= '0;
    end else if (i_job_start) begin
      active_r <= 1'b1;
      have_check_r <= 1'b0;
      have_end_r <= 1'b0;
      abort_r <= 1'b0;
      write_error_r <= 1'b0;
      received_r <= '0;
      issued_r <= '0;
      flagged_r <= '0;
      open_issued_r <= 1'b0;
      open_acked_r <= 1'b0;
      open_skipped_r <= 1'b0;
      final_issued_r <= 1'b0;
      check_r <= '0;
      end_r <= '0;
      base_r <= i_job.result;
      cap_r <= i_job.cap;
      next_addr_r <= i_job.result + ADDR_W'(HDR_BYTES);
    end else begin
      // An abort that meets the final header's issue or comes after it leaves
      // the job as that header reports it.
      if (i_abort && active_r && !final_issued_r && !final_now) abort_r <= 1'b1;

      if (check_fire) begin
        check_r <= i_check;
        have_check_r <= 1'b1;
      end
      if (end_fire) begin
        end_r <= i_end;
        have_end_r <= 1'b1;
      end
      if (result_fire) received_r <= received_r + 1'b1;

      if (state_r == WR_IDLE && active_r && have_check_r && !open_issued_r && abort_r) begin
        open_skipped_r <= 1'b1;
      end
      if (open_now) open_issued_r <= 1'b1;
      if (final_now) final_issued_r <= 1'b1;

      if (aw_fire && kind_r == KIND_ENTRY) begin
        issued_r <= issued_r + COUNT_W'(aw_len_r) + 1'b1;
        next_addr_r <= next_addr_r + ((ADDR_W'(aw_len_r) + 1'b1) << BEAT_BYTES_LOG2);
      end
      if (w_fire && kind_r == KIND_ENTRY && fifo_head.flagged) flagged_r <= flagged_r + 1'b1;

      outstanding_r <= outstanding_r + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);
      if (b_fire && !final_issued_r) begin
        if (open_issued_r && !open_acked_r) open_acked_r <= 1'b1;
        if (b_error) write_error_r <= 1'b1;
      end
      if (b_fire && final_issued_r) active_r <= 1'b0;
    end
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_done_r <= 1'b0;
      done_flags_r <= '0;
      header_error_r <= 1'b0;
      entry_written_r <= 1'b0;
      entry_flagged_r <= 1'b0;
      axi_error_r <= 1'b0;
    end else begin
      job_done_r <= b_fire && final_issued_r;
      if (b_fire && final_issued_r) begin
        done_flags_r   <= flags;
        header_error_r <= b_error;
      end
      entry_written_r <= w_fire && kind_r == KIND_ENTRY;
      entry_flagged_r <= w_fire && kind_r == KIND_ENTRY && fifo_head.flagged;
      axi_error_r <= b_fire && b_error;
    end
  end

  // AXI outputs, held low in reset
  assign o_axi_awvalid = state_r == WR_ADDR && i_rst_n;
  assign o_axi_awid = AXI_ID_WRITE;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = AXI_LEN_W'(aw_len_r);
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_wvalid = state_r == WR_DATA && i_rst_n;
  assign o_axi_wdata = kind_r == KIND_ENTRY ? fifo_head.beat : header[beat_r[1:0]];
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = beat_r == aw_len_r;
  assign o_axi_bready = outstanding_r != '0 && i_rst_n;

  assign o_job_done = job_done_r;
  assign o_done_flags = done_flags_r;
  assign o_done_header_error = header_error_r;
  assign o_entry_written = entry_written_r;
  assign o_entry_flagged = entry_flagged_r;
  assign o_axi_error = axi_error_r;
  assign o_idle = !active_r && state_r == WR_IDLE && outstanding_r == '0 && fifo_empty;

  logic unused;
  assign unused = ^{i_axi_bid, i_job};

`ifndef SYNTHESIS
  a_no_start_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> !active_r);

  a_entry_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> int'(o_axi_awaddr[PAGE_LOG2-1:BEAT_BYTES_LOG2]) + int'(o_axi_awlen)
                        < (1 << PAGE_BEATS_W));

  a_entry_beats_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && kind_r == KIND_ENTRY |-> !fifo_empty);

  a_results_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_fire && have_check_r |-> received_r < check_r.entries);

  // Address held while it waits
  logic [ADDR_W+AXI_LEN_W:0] aw_request;
  logic [ADDR_W+AXI_LEN_W:0] aw_request_r;
  logic aw_waiting_r;

  assign aw_request = {o_axi_awvalid, o_axi_awaddr, o_axi_awlen};

  always_ff @(posedge i_clk) begin
    aw_request_r <= aw_request;
    aw_waiting_r <= i_rst_n && o_axi_awvalid && !i_axi_awready;
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_waiting_r |-> aw_request == aw_request_r);
`endif

endmodule
