// Read pairing and progress checks of the fetch unit, bound into every lh_aoa_fetch of a simulation
module lh_aoa_fetch_props
  import lh_aoa_pkg::*;
#(
    parameter int MAX_OUTSTANDING = MAX_READS,
    parameter int READ_COUNT_W = 16,
    parameter int CELL_CHECK_W = 8
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic          [READ_COUNT_W-1:0] i_watch,
    input logic                             i_job_start,
    input lh_aoa_job_t                      i_job,
    input logic                             i_abort,
    input logic                             o_axi_arvalid,
    input logic                             i_axi_arready,
    input logic          [      ADDR_W-1:0] o_axi_araddr,
    input logic          [   AXI_LEN_W-1:0] o_axi_arlen,
    input logic                             i_axi_rvalid,
    input logic                             o_axi_rready,
    input logic          [  AXI_DATA_W-1:0] i_axi_rdata,
    input logic          [             1:0] i_axi_rresp,
    input logic                             i_axi_rlast,
    input logic                             o_elem_valid,
    input logic                             i_elem_ready,
    input lh_aoa_elem_t                     o_elem,
    input logic                             o_check_valid,
    input logic                             i_check_ready,
    input lh_aoa_check_t                    o_check,
    input logic                             o_end_valid,
    input logic                             i_end_ready
);

  localparam int NUM_HDR = 1 + NUM_SRC;
  localparam int HDR_TOTAL = NUM_HDR * HDR_BEATS;
  localparam int OPEN_W = $clog2(MAX_OUTSTANDING + 1) + 1;
  localparam int HDR_COUNT_W = $clog2(2 * HDR_TOTAL + 1);
  localparam int WORDS = AXI_DATA_W / CELL_W;
  localparam int WAIT_W = 3;

  // Cycles from job start to the first AR, from the last header beat to the
  // record it completes, from a headers-only check to the end record, and
  // from an element beat on R to the offer of a record
  localparam int FIRST_AR_BOUND = 3;
  localparam int CHECK_BOUND = 3;
  localparam int END_BOUND = 3;
  localparam int RECORD_BOUND = 3;


  typedef enum logic [1:0] {
    READ_HEADER,
    READ_ENTRY,
    READ_ELEMENT
  } read_kind_e;

  // Compared bits of a cell: the top of the exponent and the bottom of I
  function automatic logic [CELL_CHECK_W-1:0] cell_bits(logic [CELL_W-1:0] value);
    return {value[CELL_W-1-:CELL_CHECK_W/2], value[0+:CELL_CHECK_W-CELL_CHECK_W/2]};
  endfunction

  // Handshakes
  logic ar_fire;
  logic r_fire;
  logic r_done;
  logic record_fire;
  logic element_record;

  assign ar_fire = o_axi_arvalid && i_axi_arready;
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_done = r_fire && i_axi_rlast;
  assign record_fire = o_elem_valid && i_elem_ready;
  assign element_record = record_fire && !o_elem.tag.skip;

  // Read kinds. Headers are the five 4-beat header reads, entries follow
  // one another from LIST + 64, and any other read is an element.
  logic [ADDR_W-1:0] next_entry_r;
  logic header_address;
  read_kind_e ar_kind;

  always_comb begin
    header_address = o_axi_araddr == i_job.list;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (o_axi_araddr == i_job.sources[s].header) header_address = 1'b1;
    end
  end

  always_comb begin
    if (o_axi_arlen == AXI_LEN_W'(HDR_BEATS - 1) && header_address) ar_kind = READ_HEADER;
    else if (o_axi_araddr == next_entry_r) ar_kind = READ_ENTRY;
    else ar_kind = READ_ELEMENT;
  end

  // Outstanding bursts, oldest first
  logic [OPEN_W-1:0] open_r;
  read_kind_e [MAX_OUTSTANDING:0] open_kind_r;
  read_kind_e r_kind;
  logic [OPEN_W-1:0] open_slot;

  assign r_kind = open_kind_r[0];
  assign open_slot = open_r - OPEN_W'(r_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + OPEN_W'(ar_fire) - OPEN_W'(r_done);
      if (r_done) begin
        for (int slot = 0; slot < MAX_OUTSTANDING; slot++) open_kind_r[slot] <= open_kind_r[slot+1];
      end
      if (ar_fire && open_slot <= OPEN_W'(MAX_OUTSTANDING)) open_kind_r[open_slot] <= ar_kind;
    end
  end

  // Job counts: reads issued, bursts returned, element reads issued and
  // returned, element records taken, header beats returned
  logic running_r;
  logic aborted_r;
  logic check_taken_r;
  logic headers_only_r;
  logic [READ_COUNT_W-1:0] ar_count_r;
  logic [READ_COUNT_W-1:0] r_count_r;
  logic [READ_COUNT_W-1:0] element_reads_r;
  logic [READ_COUNT_W-1:0] element_returns_r;
  logic [READ_COUNT_W-1:0] records_r;
  logic [HDR_COUNT_W-1:0] header_beats_r;
  logic first_ar_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      aborted_r <= 1'b0;
      check_taken_r <= 1'b0;
      headers_only_r <= 1'b0;
      ar_count_r <= '0;
      r_count_r <= '0;
      element_reads_r <= '0;
      element_returns_r <= '0;
      records_r <= '0;
      header_beats_r <= '0;
      first_ar_r <= 1'b0;
    end else if (i_job_start) begin
      running_r <= 1'b1;
      aborted_r <= 1'b0;
      check_taken_r <= 1'b0;
      headers_only_r <= 1'b0;
      ar_count_r <= '0;
      r_count_r <= '0;
      element_reads_r <= '0;
      element_returns_r <= '0;
      records_r <= '0;
      header_beats_r <= '0;
      first_ar_r <= 1'b0;
      next_entry_r <= i_job.list + ADDR_W'(HDR_BYTES);
    end else begin
      if (i_abort) aborted_r <= 1'b1;
      if (o_end_valid && i_end_ready) running_r <= 1'b0;
      if (o_check_valid && i_check_ready) begin
        check_taken_r  <= 1'b1;
        headers_only_r <= o_check.headers_only;
      end
      if (ar_fire) begin
        ar_count_r <= ar_count_r + 1'b1;
        first_ar_r <= 1'b1;
        if (ar_kind == READ_ENTRY)
          next_entry_r <= next_entry_r + ((ADDR_W'(o_axi_arlen) + 1'b1) << 4);
        if (ar_kind == READ_ELEMENT) element_reads_r <= element_reads_r + 1'b1;
      end
      if (r_done) begin
        r_count_r <= r_count_r + 1'b1;
        if (r_kind == READ_ELEMENT) element_returns_r <= element_returns_r + 1'b1;
      end
      if (r_fire && r_kind == READ_HEADER && header_beats_r != '1)
        header_beats_r <= header_beats_r + 1'b1;
      if (element_record) records_r <= records_r + 1'b1;
    end
  end

  // Watched element read. A proof watches one free element read number for
  // the whole run, a simulation the next read issued after each check.
  logic [READ_COUNT_W-1:0] watch;
  logic watch_issued_r;
  logic watch_returned_r;
  logic [READ_COUNT_W-1:0] watch_burst_r;
  logic [WORDS-1:0][CELL_CHECK_W-1:0] watch_data_r;
  logic watch_error_r;
  logic watch_out;
  logic watch_issue;
  logic watch_return;

  assign watch_issue = ar_fire && ar_kind == READ_ELEMENT && element_reads_r == watch;
  assign watch_return = r_fire && watch_issued_r && !watch_returned_r && r_count_r == watch_burst_r;
  assign watch_out = element_record && records_r == watch;

`ifdef FORMAL
  assign watch = i_watch;
`else
  logic [READ_COUNT_W-1:0] watch_r;

  assign watch = watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) watch_r <= '0;
    else if (watch_out)
      watch_r <= element_reads_r + READ_COUNT_W'(ar_fire && ar_kind == READ_ELEMENT);
  end

  logic unused_watch;
  assign unused_watch = ^i_watch;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      watch_issued_r   <= 1'b0;
      watch_returned_r <= 1'b0;
    end else begin
      if (watch_issue) begin
        watch_issued_r <= 1'b1;
        watch_burst_r  <= ar_count_r;
      end
      if (watch_return) begin
        watch_returned_r <= 1'b1;
        watch_error_r <= i_axi_rresp != AXI_RESP_OKAY;
        for (int w = 0; w < WORDS; w++) watch_data_r[w] <= cell_bits(i_axi_rdata[CELL_W*w+:CELL_W]);
      end
`ifndef FORMAL
      if (watch_out) begin
        watch_issued_r   <= 1'b0;
        watch_returned_r <= 1'b0;
      end
`endif
    end
  end

  // Expected record of the watched read: the cell its entry selects, or the
  // zero cell with the smallest exponent after an error response
  logic [1:0] record_word;
  logic [CELL_CHECK_W-1:0] record_bits;
  logic [CELL_CHECK_W-1:0] expected_bits;

  assign record_word = o_elem.tag.position[DOPPLER_W+:2];
  assign record_bits = cell_bits(o_elem.value);
  assign expected_bits = watch_error_r ? cell_bits(
      {CELL_EXP_MIN, 24'd0}
  ) : watch_data_r[record_word];

  // Waits with bounds
  logic first_ar_due;
  logic check_due;
  logic end_due;
  logic record_due;
  logic [WAIT_W-1:0] first_ar_wait_r;
  logic [WAIT_W-1:0] check_wait_r;
  logic [WAIT_W-1:0] end_wait_r;
  logic [WAIT_W-1:0] record_wait_r;

  assign first_ar_due = running_r && !aborted_r && !first_ar_r && !o_axi_arvalid;
  assign check_due = running_r && !aborted_r && header_beats_r == HDR_COUNT_W'(HDR_TOTAL) &&
      !check_taken_r && !o_check_valid;
  assign end_due = running_r && !aborted_r && !o_end_valid && check_taken_r &&
      (headers_only_r || header_beats_r == HDR_COUNT_W'(2 * HDR_TOTAL));
  assign record_due = !aborted_r && element_returns_r != records_r && !o_elem_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_ar_wait_r <= '0;
      check_wait_r <= '0;
      end_wait_r <= '0;
      record_wait_r <= '0;
    end else begin
      first_ar_wait_r <= first_ar_due ? first_ar_wait_r + 1'b1 : '0;
      check_wait_r <= check_due ? check_wait_r + 1'b1 : '0;
      end_wait_r <= end_due ? end_wait_r + 1'b1 : '0;
      record_wait_r <= record_due ? record_wait_r + 1'b1 : '0;
    end
  end

  // AR held while it waits
  logic ar_wait_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;
  logic rst_done_r;

  always_ff @(posedge i_clk) begin
    ar_wait_r  <= i_rst_n && o_axi_arvalid && !i_axi_arready;
    ar_addr_r  <= o_axi_araddr;
    ar_len_r   <= o_axi_arlen;
    rst_done_r <= i_rst_n;
  end

  // Pairing: the watched read was issued and has returned before its record
  // leaves, and the record carries its element number and the returned cell
  // its entry selects. Element reads are single beats, and no record is lost
  // in a job that was not aborted.
  logic ok_pairing;
  logic ok_single_beat;
  logic ok_none_lost;

  assign ok_pairing = !watch_out || (watch_issued_r && watch_returned_r &&
      o_elem.element == watch[ELEM_W-1:0] && o_elem.error == watch_error_r &&
      record_bits == expected_bits);
  assign ok_single_beat = !(ar_fire && ar_kind == READ_ELEMENT) || o_axi_arlen == '0;
  assign ok_none_lost = !(i_job_start && !running_r && !aborted_r) || records_r == element_reads_r;

  // Progress: R is always ready, AR holds until taken, the outstanding
  // limit holds, and the first read and the records leave within their
  // bounds
  logic ok_rready;
  logic ok_ar_held;
  logic ok_outstanding;
  logic ok_first_ar_bound;
  logic ok_check_bound;
  logic ok_end_bound;
  logic ok_record_bound;

  assign ok_rready = !rst_done_r || o_axi_rready;
  assign ok_ar_held = !ar_wait_r ||
      (o_axi_arvalid && o_axi_araddr == ar_addr_r && o_axi_arlen == ar_len_r);
  assign ok_outstanding = open_r <= OPEN_W'(MAX_OUTSTANDING);
  assign ok_first_ar_bound = first_ar_wait_r <= WAIT_W'(FIRST_AR_BOUND);
  assign ok_check_bound = check_wait_r <= WAIT_W'(CHECK_BOUND);
  assign ok_end_bound = end_wait_r <= WAIT_W'(END_BOUND);
  assign ok_record_bound = record_wait_r <= WAIT_W'(RECORD_BOUND);

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_ORDER
      assert (ok_pairing);
      assert (ok_single_beat);
      assert (ok_none_lost);
`endif
`ifdef CHECK_PROGRESS
      assert (ok_rready);
      assert (ok_ar_held);
      assert (ok_outstanding);
      assert (ok_first_ar_bound);
      assert (ok_check_bound);
      assert (ok_end_bound);
      assert (ok_record_bound);
`endif
    end
  end
`else
  // Pairing
  a_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_out |-> watch_issued_r && watch_returned_r && o_elem.element == watch[ELEM_W-1:0] &&
    o_elem.error == watch_error_r && record_bits == expected_bits)
  else
    $error("lh_aoa_fetch_props: element record %0d does not carry the return of its read", watch);

  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire && ar_kind == READ_ELEMENT |-> o_axi_arlen == '0)
  else $error("lh_aoa_fetch_props: element read of more than one beat at 0x%0h", o_axi_araddr);

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_start && !running_r && !aborted_r |-> records_r == element_reads_r)
  else
    $error(
        "lh_aoa_fetch_props: %0d element records for %0d element reads", records_r, element_reads_r
    );

  // Progress
  a_rready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_done_r |-> o_axi_rready)
  else $error("lh_aoa_fetch_props: RREADY low");

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_wait_r |-> o_axi_arvalid && o_axi_araddr == ar_addr_r && o_axi_arlen == ar_len_r)
  else $error("lh_aoa_fetch_props: AR changed while it waited");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r <= OPEN_W'(MAX_OUTSTANDING))
  else $error("lh_aoa_fetch_props: %0d reads outstanding", open_r);

  a_first_ar_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_ar_wait_r <= WAIT_W'(FIRST_AR_BOUND))
  else $error("lh_aoa_fetch_props: no read within %0d cycles of the job start", FIRST_AR_BOUND);

  a_check_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_wait_r <= WAIT_W'(CHECK_BOUND))
  else $error("lh_aoa_fetch_props: check record not offered within %0d cycles", CHECK_BOUND);

  a_end_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_wait_r <= WAIT_W'(END_BOUND))
  else $error("lh_aoa_fetch_props: end record not offered within %0d cycles", END_BOUND);

  a_record_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_wait_r <= WAIT_W'(RECORD_BOUND))
  else $error("lh_aoa_fetch_props: returned element not offered within %0d cycles", RECORD_BOUND);
`endif

endmodule

`ifndef FORMAL
bind lh_aoa_fetch lh_aoa_fetch_props #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_pairing_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_watch      ('0),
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
    .o_elem_valid (o_elem_valid),
    .i_elem_ready (i_elem_ready),
    .o_elem       (o_elem),
    .o_check_valid(o_check_valid),
    .i_check_ready(i_check_ready),
    .o_check      (o_check),
    .o_end_valid  (o_end_valid),
    .i_end_ready  (i_end_ready)
);
`endif
