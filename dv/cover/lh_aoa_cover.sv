// Test plan cover points of lh_aoa, bound into tb_aoa
module lh_aoa_cover
  import lh_aoa_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI at the ports
    input logic                  i_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [    ADDR_W-1:0] i_axi_awaddr,
    input logic                  i_axi_wvalid,
    input logic                  i_axi_wready,
    input logic [AXI_DATA_W-1:0] i_axi_wdata,
    input logic                  i_axi_wlast,
    input logic                  i_axi_bvalid,
    input logic                  i_axi_bready,
    input logic [           1:0] i_axi_bresp,
    input logic                  i_axi_arvalid,
    input logic                  i_axi_arready,
    input logic [    ADDR_W-1:0] i_axi_araddr,
    input logic                  i_axi_rvalid,
    input logic                  i_axi_rready,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,

    // APB at the ports
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,

    // Control
    input logic              job_start,
    input lh_aoa_job_t       job,
    input logic              abort,
    input logic              abort_request,
    input logic              abort_pending,
    input logic              running,
    input logic        [1:0] queued,

    // Job phase at the abort pulse
    input logic fetch_header_phase,
    input logic fetch_run_phase,
    input logic fetch_reread_phase,
    input logic fetch_reads_done,
    input logic final_issued,

    // Peak unit
    input logic                   fit_stage3_valid,
    input logic                   fit_stage3_axis_v,
    input logic                   fit_stage3_zero,
    input logic                   fit_skip,
    input logic                   power_valid,
    input logic                   power_last,
    input logic [BEAM_IDX_W-1:0]  power_index,
    input logic [   POWER_W-1:0]  power,
    input logic [   POWER_W-1:0]  running_max,
    input logic                   power_skip
);

  localparam int FLAGS_WORD_LSB = 96;
  localparam int HEADER_READS = 1 + NUM_SRC;
  localparam int FLAG_INVISIBLE = 0;
  localparam int FAILED_LSB = 24;

  typedef enum logic [2:0] {
    RD_LIST_HEADER,
    RD_MAP_HEADER,
    RD_ENTRY,
    RD_ELEMENT,
    RD_HEADER_REREAD
  } read_kind_e;

  typedef enum logic [1:0] {
    WR_OPEN_HEADER,
    WR_ENTRY,
    WR_FINAL_HEADER
  } write_kind_e;

  // Read bursts by the address they were issued to
  read_kind_e read_kinds[$];
  int header_reads;
  logic ar_taken;
  logic r_taken;
  logic r_error;
  logic r_known;
  read_kind_e r_kind;
  read_kind_e ar_kind;
  logic ar_header;

  assign ar_taken = i_axi_arvalid && i_axi_arready;
  assign r_taken  = i_axi_rvalid && i_axi_rready;
  assign r_error  = r_taken && i_axi_rresp[1];
  assign r_known  = read_kinds.size() != 0;
  assign r_kind   = r_known ? read_kinds[0] : RD_ELEMENT;

  always_comb begin
    ar_header = i_axi_araddr == job.list;
    for (int s = 0; s < NUM_SRC; s++) ar_header = ar_header || i_axi_araddr == job.sources[s].header;
    if (ar_header && header_reads >= HEADER_READS) ar_kind = RD_HEADER_REREAD;
    else if (ar_header && i_axi_araddr == job.list) ar_kind = RD_LIST_HEADER;
    else if (ar_header) ar_kind = RD_MAP_HEADER;
    else if (i_axi_araddr >= job.list + ADDR_W'(HDR_BYTES) &&
             i_axi_araddr < job.list + ADDR_W'(HDR_BYTES + ENTRY_BYTES * ENTRY_MAX))
      ar_kind = RD_ENTRY;
    else ar_kind = RD_ELEMENT;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_kinds.delete();
      header_reads <= 0;
    end else begin
      if (r_taken && i_axi_rlast && r_known) void'(read_kinds.pop_front());
      if (ar_taken) read_kinds.push_back(ar_kind);
      if (job_start) header_reads <= 0;
      else if (ar_taken && ar_header) header_reads <= header_reads + 1;
    end
  end

  // Write bursts: header or entry by address, opening or final header by
  // the VALID flag of its first beat
  logic w_header_queue[$];
  write_kind_e write_kinds[$];
  int w_beat;
  logic w_final;
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  logic w_known;
  logic w_header;
  logic w_header_first;
  logic w_entry;
  logic [31:0] w_flags;
  logic b_error;
  logic b_known;
  write_kind_e b_kind;

  assign aw_taken = i_axi_awvalid && i_axi_awready;
  assign w_taken = i_axi_wvalid && i_axi_wready;
  assign b_taken = i_axi_bvalid && i_axi_bready;
  assign w_known = w_header_queue.size() != 0;
  assign w_header = w_known && w_header_queue[0];
  assign w_header_first = w_taken && w_header && w_beat == 0;
  assign w_entry = w_taken && w_known && !w_header_queue[0];
  assign w_flags = i_axi_wdata[FLAGS_WORD_LSB+:32];
  assign b_error = b_taken && i_axi_bresp[1];
  assign b_known = write_kinds.size() != 0;
  assign b_kind = b_known ? write_kinds[0] : WR_ENTRY;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_header_queue.delete();
      write_kinds.delete();
      w_beat  <= 0;
      w_final <= 1'b0;
    end else begin
      if (b_taken && b_known) void'(write_kinds.pop_front());
      if (w_header_first) w_final <= w_flags[0];
      if (w_taken && w_known) begin
        w_beat <= i_axi_wlast ? 0 : w_beat + 1;
        if (i_axi_wlast) begin
          if (!w_header_queue[0]) write_kinds.push_back(WR_ENTRY);
          else if (w_beat == 0 ? w_flags[0] : w_final) write_kinds.push_back(WR_FINAL_HEADER);
          else write_kinds.push_back(WR_OPEN_HEADER);
          void'(w_header_queue.pop_front());
        end
      end
      if (aw_taken) w_header_queue.push_back(i_axi_awaddr == job.result);
    end
  end

  // Final header flags
  c_flag_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[0]);
  c_flag_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[1]);
  c_flag_axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[2]);
  c_flag_headers_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[3]);
  c_flag_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[4]);
  c_flag_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[5]);
  c_flag_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[6]);
  c_flag_format :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[7]);
  c_flag_list_axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[8]);
  c_flag_list_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_header_first && w_flags[9]);

  // Error responses by kind of access. The specification gives SLVERR and
  // DECERR the same outcome, so each point takes either.
  c_error_list_header_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_error && r_known && r_kind == RD_LIST_HEADER);
  c_error_map_header_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_error && r_known && r_kind == RD_MAP_HEADER);
  c_error_entry_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_error && r_known && r_kind == RD_ENTRY);
  c_error_element_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_error && r_known && r_kind == RD_ELEMENT);
  c_error_header_reread :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_error && r_known && r_kind == RD_HEADER_REREAD);
  c_error_entry_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_error && b_known && b_kind == WR_ENTRY);
  c_error_open_header_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_error && b_known && b_kind == WR_OPEN_HEADER);
  c_error_final_header_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_error && b_known && b_kind == WR_FINAL_HEADER);

  // Queue full, seen as a refused push
  logic push_setup;

  assign push_setup = i_apb_psel && !i_apb_penable && i_apb_pwrite && i_apb_paddr == REG_CTRL &&
      i_apb_pwdata[CTRL_PUSH] && !i_apb_pwdata[CTRL_ABORT];

  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) push_setup && queued == 2'(QUEUE_DEPTH));

  // ABORT by job phase
  c_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_request && !running && queued == '0);
  c_abort_job_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_pending);
  c_abort_header_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && fetch_header_phase);
  c_abort_entries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && fetch_run_phase);
  c_abort_header_reread :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && fetch_reread_phase);
  c_abort_results :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && fetch_reads_done && !final_issued);
  c_abort_final_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && final_issued);

  // Zero fit denominator by axis. The u fit enters the pipeline two cycles
  // ahead of the v fit of the same entry, so its outcome waits for it here.
  logic zero_u;
  logic fit_v;

  always @(posedge i_clk) begin
    if (fit_stage3_valid && !fit_stage3_axis_v) zero_u <= fit_stage3_zero;
  end

  assign fit_v = fit_stage3_valid && fit_stage3_axis_v && !fit_skip;

  c_fit_zero_u :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fit_v && zero_u && !fit_stage3_zero);
  c_fit_zero_v :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fit_v && !zero_u && fit_stage3_zero);
  c_fit_zero_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fit_v && zero_u && fit_stage3_zero);

  // Tie in the maximum: a later grid point equal to the running maximum,
  // which still holds after grid point 255. A zero maximum does not count.
  logic tie_r;
  logic tie_nxt;

  always_comb begin
    tie_nxt = tie_r;
    if (power_index == '0 || power > running_max) tie_nxt = 1'b0;
    else if (power == running_max) tie_nxt = 1'b1;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) tie_r <= 1'b0;
    else if (power_valid) tie_r <= tie_nxt;
  end

  c_max_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      power_valid && power_last && tie_nxt && !power_skip && running_max != '0);

  // Refined direction outside the visible region, on a cell with at least one element
  c_entry_invisible :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      w_entry && w_flags[FLAG_INVISIBLE] && w_flags[FAILED_LSB+:5] != 5'(NUM_ELEM));

endmodule

bind lh_aoa lh_aoa_cover u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_axi_awvalid     (o_axi_awvalid),
    .i_axi_awready     (i_axi_awready),
    .i_axi_awaddr      (o_axi_awaddr),
    .i_axi_wvalid      (o_axi_wvalid),
    .i_axi_wready      (i_axi_wready),
    .i_axi_wdata       (o_axi_wdata),
    .i_axi_wlast       (o_axi_wlast),
    .i_axi_bvalid      (i_axi_bvalid),
    .i_axi_bready      (o_axi_bready),
    .i_axi_bresp       (i_axi_bresp),
    .i_axi_arvalid     (o_axi_arvalid),
    .i_axi_arready     (i_axi_arready),
    .i_axi_araddr      (o_axi_araddr),
    .i_axi_rvalid      (i_axi_rvalid),
    .i_axi_rready      (o_axi_rready),
    .i_axi_rresp       (i_axi_rresp),
    .i_axi_rlast       (i_axi_rlast),
    .i_apb_psel        (i_apb_psel),
    .i_apb_penable     (i_apb_penable),
    .i_apb_pwrite      (i_apb_pwrite),
    .i_apb_paddr       (i_apb_paddr),
    .i_apb_pwdata      (i_apb_pwdata),
    .job_start         (job_start),
    .job               (job),
    .abort             (abort),
    .abort_request     (u_ctrl.abort_req),
    .abort_pending     (u_ctrl.abort_pending_r),
    .running           (u_ctrl.running_r),
    .queued            (u_ctrl.queued_r),
    .fetch_header_phase(u_fetch.state_r == u_fetch.S_HDR || u_fetch.state_r == u_fetch.S_CHECK),
    .fetch_run_phase   (u_fetch.state_r == u_fetch.S_RUN),
    .fetch_reread_phase(u_fetch.state_r == u_fetch.S_HDR2),
    .fetch_reads_done  (u_fetch.state_r == u_fetch.S_END || u_fetch.state_r == u_fetch.S_IDLE),
    .final_issued      (u_wr.final_issued_r),
    .fit_stage3_valid  (u_peak.f_valid_r[3]),
    .fit_stage3_axis_v (u_peak.f_axis_r[3]),
    .fit_stage3_zero   (u_peak.f3_zero_r),
    .fit_skip          (u_peak.fit_tag_r.tag.skip),
    .power_valid       (u_peak.p3_valid_r),
    .power_last        (u_peak.p3_last_r),
    .power_index       (u_peak.p3_index_r),
    .power             (u_peak.p3_power_r),
    .running_max       (u_peak.max_r),
    .power_skip        (u_peak.p3_tag_r.tag.skip)
);
