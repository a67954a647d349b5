// Test plan cover points of lh_trk, seen from its ports alone
module lh_trk_cover
  import lh_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI at the ports
    input logic                  i_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [    ADDR_W-1:0] i_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] i_axi_awlen,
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
    input logic [ AXI_LEN_W-1:0] i_axi_arlen,
    input logic                  i_axi_rvalid,
    input logic                  i_axi_rready,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,

    // APB at the ports
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic [APB_DATA_W-1:0] i_apb_prdata,
    input logic                  i_apb_pready,
    input logic                  i_apb_pslverr
);

  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_TRACK_CLEAR = 2;
  localparam int CTRL_COUNT_CLEAR = 3;
  localparam int STATUS_CLEARING = 2;
  localparam int FLAG_COUNT = 13;
  localparam int CAUSE_COUNT = 6;
  localparam int CLEAR_WINDOW = 4;
  localparam longint unsigned PAGE_BYTES = 4096;
  localparam logic [ID_COUNT_W-1:0] ID_COUNT_LAST = '1;
  localparam logic [31:0] SPAN_EDGE = 32'd256 << STATE_FRAC;

  typedef enum logic [1:0] {
    RD_FIRST_HEADER,
    RD_ENTRY,
    RD_SECOND_HEADER,
    RD_OTHER
  } read_kind_e;

  typedef enum logic [1:0] {
    WR_OPEN_HEADER,
    WR_FINAL_HEADER,
    WR_ENTRY
  } write_kind_e;

  // Job phase as the bus shows it
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_HEADER,
    PH_ENTRIES,
    PH_SECOND,
    PH_PREDICT,
    PH_COMMIT,
    PH_FINAL
  } phase_e;

  typedef struct {
    bit header;
    longint unsigned base;
    longint unsigned addr;
    int beat;
    bit final_header;
  } aw_info_t;

  // APB transfers
  logic setup;
  logic access;
  logic accepted;
  logic refused;
  logic ctrl_setup;
  logic ctrl_access;
  logic abort_setup;

  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable && i_apb_pready;
  assign accepted = access && !i_apb_pslverr;
  assign refused = access && i_apb_pslverr;
  assign ctrl_setup = setup && i_apb_pwrite && i_apb_paddr == REG_CTRL;
  assign ctrl_access = access && i_apb_pwrite && i_apb_paddr == REG_CTRL;
  assign abort_setup = ctrl_setup && i_apb_pwdata[CTRL_ABORT];

  function automatic bit mapped(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CG_CTRL,
                        REG_LAST_FLAGS, REG_ID_NEXT, REG_LIST_LO, REG_LIST_HI, REG_TRACK_LO,
                        REG_TRACK_HI, REG_TAU_SCALE, REG_QV, REG_QR, REG_R_RANGE, REG_R_VEL,
                        REG_P0_RANGE, REG_P0_VEL, REG_GATE, REG_P_LIMIT, REG_GAP_LIMIT,
                        REG_TRACK_CFG, REG_JOBS_DONE, REG_BIRTHS, REG_DELETIONS, REG_REFUSED,
                        REG_BUSY_CYCLES, REG_AXI_ERRORS};
  endfunction

  function automatic bit read_only(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_STATUS, REG_LAST_FLAGS, REG_JOBS_DONE, REG_BIRTHS, REG_DELETIONS,
                        REG_REFUSED, REG_BUSY_CYCLES, REG_AXI_ERRORS};
  endfunction

  function automatic bit config_reg(logic [APB_ADDR_W-1:0] addr);
    return addr >= REG_TAU_SCALE && addr <= REG_TRACK_CFG;
  endfunction

  logic full_write;
  logic addr_mapped;
  logic addr_read_only;
  logic addr_config;

  assign full_write = i_apb_pwrite && i_apb_pstrb == 4'hF;
  assign addr_mapped = mapped(i_apb_paddr);
  assign addr_read_only = read_only(i_apb_paddr);
  assign addr_config = config_reg(i_apb_paddr);

  // Shadows of the job registers and the addresses of every job pushed
  logic [31:0] list_lo;
  logic [31:0] list_hi;
  logic [31:0] track_lo;
  logic [31:0] track_hi;
  bit known_list[longint unsigned];
  bit known_track[longint unsigned];

  // Bus state
  phase_e phase;
  int pending;
  int header_aws;
  int reads_out;
  int clear_window;
  bit in_reset_before;
  read_kind_e read_kinds[$];
  int r_beat;
  aw_info_t aw_infos[$];
  logic [AXI_DATA_W:0] w_data[$];
  write_kind_e b_kinds[$];
  int last_slot;
  bit last_deleted;
  logic [ID_COUNT_W-1:0] last_born;

  // Events of the last cycle
  bit ev_read_error[4];
  bit ev_write_error[3];
  bit ev_flag[FLAG_COUNT];
  bit ev_cause[CAUSE_COUNT];
  bit ev_count_max;
  bit ev_live_full;
  bit ev_born;
  bit ev_confirmed;
  bit ev_coasting;
  bit ev_refill;
  bit ev_id_wrap;
  bit ev_wrapped;
  bit ev_entry_saturated;
  bit ev_beyond_span;
  bit ev_read_page_split;
  bit ev_write_page_split;

  function automatic read_kind_e read_kind(longint unsigned addr);
    if (known_list.exists(addr)) return RD_FIRST_HEADER;
    foreach (known_list[base]) begin
      if (addr >= base + HDR_BYTES && addr < base + HDR_BYTES + LIST_ENTRY_BYTES * ENTRY_MAX)
        return RD_ENTRY;
    end
    return RD_OTHER;
  endfunction

  function automatic longint unsigned track_base(longint unsigned addr);
    foreach (known_track[base]) begin
      if (addr >= base + HDR_BYTES && addr < base + HDR_BYTES + TRACK_ENTRY_BYTES * LIST_ENTRIES_MAX)
        return base;
    end
    return 0;
  endfunction

  function automatic bit page_split(longint unsigned addr, logic [AXI_LEN_W-1:0] len);
    return len < AXI_LEN_W'(MAX_BURST - 1) && (addr + 16 * (longint'(len) + 1)) % PAGE_BYTES == 0;
  endfunction

  // One write beat with the address of its burst
  function automatic void write_beat(logic [AXI_DATA_W-1:0] data, bit last);
    aw_info_t info = aw_infos[0];
    longint unsigned offset = info.addr + 16 * info.beat - info.base - HDR_BYTES;
    logic [31:0] word0 = data[31:0];
    if (info.header) begin
      if (info.beat == 0) begin
        aw_infos[0].final_header = data[96+LIST_FLAG_VALID];
        info.final_header = data[96+LIST_FLAG_VALID];
        if (info.final_header) for (int f = 0; f < FLAG_COUNT; f++) ev_flag[f] |= data[96+f];
      end
      if (info.beat == 3 && info.final_header && data[64+:TRACK_COUNT_W] == TRACK_COUNT_W'(SLOTS))
        ev_live_full = 1'b1;
    end else if (info.base != 0 && offset % TRACK_ENTRY_BYTES == 0) begin
      bit deleted = word0[9:8] == STATUS_DELETED;
      if (int'(word0[14:12]) < CAUSE_COUNT) ev_cause[word0[14:12]] = 1'b1;
      ev_born |= word0[15];
      ev_confirmed |= word0[9:8] == STATUS_CONFIRMED;
      ev_coasting |= !deleted && word0[31:24] != 0;
      ev_wrapped |= data[96+16];
      ev_entry_saturated |= data[96+17];
      if (word0[15] && last_deleted && last_slot == int'(word0[5:0])) ev_refill = 1'b1;
      if (word0[15]) begin
        if (data[63:38] == ID_COUNT_W'(1) && last_born == ID_COUNT_LAST) ev_id_wrap = 1'b1;
        last_born = data[63:38];
      end
      last_slot = int'(word0[5:0]);
      last_deleted = deleted;
    end else if (info.base != 0 && offset % TRACK_ENTRY_BYTES == 16) begin
      ev_beyond_span |= $signed(data[63:32]) > $signed(SPAN_EDGE) ||
          $signed(data[63:32]) < -$signed(SPAN_EDGE);
    end
    aw_infos[0].beat++;
    if (last) begin
      if (!info.header) b_kinds.push_back(WR_ENTRY);
      else if (info.final_header) b_kinds.push_back(WR_FINAL_HEADER);
      else b_kinds.push_back(WR_OPEN_HEADER);
      void'(aw_infos.pop_front());
    end
  endfunction

  function automatic void start_job();
    header_aws = 0;
    last_slot = -1;
    last_deleted = 1'b0;
    if (pending > 0) pending--;
  endfunction

  // Working variables of the block below, static, so none has an initializer
  read_kind_e kind;
  write_kind_e write_kind;
  aw_info_t info;
  logic [AXI_DATA_W:0] beat;

  always @(posedge i_clk) begin
    foreach (ev_read_error[k]) ev_read_error[k] = 1'b0;
    foreach (ev_write_error[k]) ev_write_error[k] = 1'b0;
    foreach (ev_flag[f]) ev_flag[f] = 1'b0;
    foreach (ev_cause[c]) ev_cause[c] = 1'b0;
    {ev_count_max, ev_live_full, ev_born, ev_confirmed, ev_coasting, ev_refill, ev_id_wrap,
     ev_wrapped, ev_entry_saturated, ev_beyond_span, ev_read_page_split, ev_write_page_split} = '0;
    in_reset_before <= !i_rst_n;

    if (!i_rst_n) begin
      phase = PH_IDLE;
      pending = 0;
      header_aws = 0;
      reads_out = 0;
      clear_window = 0;
      r_beat = 0;
      last_slot = -1;
      last_deleted = 1'b0;
      last_born = '0;
      read_kinds.delete();
      aw_infos.delete();
      w_data.delete();
      b_kinds.delete();
      list_lo  = '0;
      list_hi  = '0;
      track_lo = '0;
      track_hi = '0;
    end else begin
      // Registers and the queue
      if (clear_window > 0) clear_window--;
      if (accepted && i_apb_pwrite) begin
        case (i_apb_paddr)
          REG_LIST_LO: list_lo = i_apb_pwdata;
          REG_LIST_HI: list_hi = i_apb_pwdata;
          REG_TRACK_LO: track_lo = i_apb_pwdata;
          REG_TRACK_HI: track_hi = i_apb_pwdata;
          default: ;
        endcase
      end
      if (ctrl_access && i_apb_pwdata[CTRL_ABORT]) pending = 0;
      else if (ctrl_access && !i_apb_pslverr && i_apb_pwdata[CTRL_PUSH]) begin
        known_list[{list_hi[7:0], list_lo[31:6], 6'h0}] = 1'b1;
        known_track[{track_hi[7:0], track_lo[31:6], 6'h0}] = 1'b1;
        pending++;
      end else if (ctrl_access && !i_apb_pslverr && i_apb_pwdata[CTRL_TRACK_CLEAR]) begin
        clear_window = CLEAR_WINDOW;
      end

      // Reads
      if (i_axi_arvalid && i_axi_arready) begin
        kind = read_kind(i_axi_araddr);
        if (kind == RD_FIRST_HEADER && phase inside {PH_ENTRIES, PH_SECOND})
          kind = RD_SECOND_HEADER;
        if (kind == RD_FIRST_HEADER) begin
          start_job();
          phase = PH_HEADER;
        end
        if (kind == RD_SECOND_HEADER) phase = PH_SECOND;
        if (kind == RD_ENTRY && page_split(i_axi_araddr, i_axi_arlen)) ev_read_page_split = 1'b1;
        read_kinds.push_back(kind);
        reads_out++;
      end
      if (i_axi_rvalid && i_axi_rready && read_kinds.size() != 0) begin
        kind = read_kinds[0];
        if (i_axi_rresp[1]) ev_read_error[kind] = 1'b1;
        if (kind == RD_FIRST_HEADER && r_beat == 0 && i_axi_rdata[64+:32] == 32'(ENTRY_MAX))
          ev_count_max = 1'b1;
        r_beat++;
        if (i_axi_rlast) begin
          void'(read_kinds.pop_front());
          r_beat = 0;
          reads_out--;
          if (kind == RD_FIRST_HEADER && phase == PH_HEADER) phase = PH_ENTRIES;
          if (kind == RD_SECOND_HEADER && phase == PH_SECOND) phase = PH_PREDICT;
        end
      end

      // Writes. The final header is the second header write of a job, or the
      // only one when the job was aborted before its header came back.
      if (i_axi_awvalid && i_axi_awready) begin
        info.header = known_track.exists(i_axi_awaddr);
        info.base = info.header ? i_axi_awaddr : track_base(i_axi_awaddr);
        info.addr = i_axi_awaddr;
        info.beat = 0;
        info.final_header = 1'b0;
        if (info.header) begin
          if (phase == PH_IDLE) begin
            start_job();
            phase = PH_HEADER;
          end
          if (phase == PH_HEADER || header_aws > 0) phase = PH_FINAL;
          header_aws++;
        end else if (phase != PH_FINAL) begin
          phase = PH_COMMIT;
          if (page_split(i_axi_awaddr, i_axi_awlen)) ev_write_page_split = 1'b1;
        end
        aw_infos.push_back(info);
      end
      if (i_axi_wvalid && i_axi_wready) w_data.push_back({i_axi_wlast, i_axi_wdata});
      while (aw_infos.size() != 0 && w_data.size() != 0) begin
        beat = w_data.pop_front();
        write_beat(beat[AXI_DATA_W-1:0], beat[AXI_DATA_W]);
      end
      if (i_axi_bvalid && i_axi_bready && b_kinds.size() != 0) begin
        write_kind = b_kinds.pop_front();
        if (i_axi_bresp[1]) ev_write_error[write_kind] = 1'b1;
        if (write_kind == WR_FINAL_HEADER) phase = PH_IDLE;
      end
    end
  end

  // Final header flags
  c_flag_valid :
  cover property (@(posedge i_clk) ev_flag[0]);
  c_flag_aborted :
  cover property (@(posedge i_clk) ev_flag[1]);
  c_flag_axi_error :
  cover property (@(posedge i_clk) ev_flag[2]);
  c_flag_headers_only :
  cover property (@(posedge i_clk) ev_flag[3]);
  c_flag_overflow :
  cover property (@(posedge i_clk) ev_flag[4]);
  c_flag_input_bad :
  cover property (@(posedge i_clk) ev_flag[5]);
  c_flag_stale :
  cover property (@(posedge i_clk) ev_flag[6]);
  c_flag_format :
  cover property (@(posedge i_clk) ev_flag[7]);
  c_flag_order :
  cover property (@(posedge i_clk) ev_flag[8]);
  c_flag_saturated :
  cover property (@(posedge i_clk) ev_flag[9]);
  c_flag_births_refused :
  cover property (@(posedge i_clk) ev_flag[10]);
  c_flag_updated :
  cover property (@(posedge i_clk) ev_flag[11]);
  c_flag_gap :
  cover property (@(posedge i_clk) ev_flag[12]);
  c_list_count_max :
  cover property (@(posedge i_clk) ev_count_max);
  c_live_full :
  cover property (@(posedge i_clk) ev_live_full);

  // Error responses by kind of access
  c_error_first_header_read :
  cover property (@(posedge i_clk) ev_read_error[RD_FIRST_HEADER]);
  c_error_entry_read :
  cover property (@(posedge i_clk) ev_read_error[RD_ENTRY]);
  c_error_second_header_read :
  cover property (@(posedge i_clk) ev_read_error[RD_SECOND_HEADER]);
  c_error_open_header_write :
  cover property (@(posedge i_clk) ev_write_error[WR_OPEN_HEADER]);
  c_error_entry_write :
  cover property (@(posedge i_clk) ev_write_error[WR_ENTRY]);
  c_error_final_header_write :
  cover property (@(posedge i_clk) ev_write_error[WR_FINAL_HEADER]);

  // Track list entries
  c_entry_born :
  cover property (@(posedge i_clk) ev_born);
  c_entry_confirmed :
  cover property (@(posedge i_clk) ev_confirmed);
  c_entry_coasting :
  cover property (@(posedge i_clk) ev_coasting);
  c_delete_gap :
  cover property (@(posedge i_clk) ev_cause[CAUSE_GAP]);
  c_delete_determinant :
  cover property (@(posedge i_clk) ev_cause[CAUSE_DETERMINANT]);
  c_delete_covariance :
  cover property (@(posedge i_clk) ev_cause[CAUSE_COVARIANCE]);
  c_delete_unconfirmed :
  cover property (@(posedge i_clk) ev_cause[CAUSE_UNCONFIRMED]);
  c_delete_misses :
  cover property (@(posedge i_clk) ev_cause[CAUSE_MISSES]);
  c_slot_refilled :
  cover property (@(posedge i_clk) ev_refill);
  c_id_wrap :
  cover property (@(posedge i_clk) ev_id_wrap);
  c_innovation_wrapped :
  cover property (@(posedge i_clk) ev_wrapped);
  c_entry_saturated :
  cover property (@(posedge i_clk) ev_entry_saturated);
  c_velocity_beyond_span :
  cover property (@(posedge i_clk) ev_beyond_span);

  // Bursts
  c_reads_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_out == MAX_READS);
  c_entry_read_page_end :
  cover property (@(posedge i_clk) ev_read_page_split);
  c_entry_write_page_end :
  cover property (@(posedge i_clk) ev_write_page_split);

  // ABORT by job phase
  c_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_IDLE && pending == 0);
  c_abort_job_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_IDLE && pending != 0);
  c_abort_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_HEADER);
  c_abort_entries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_ENTRIES);
  c_abort_second_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_SECOND);
  c_abort_predict_assoc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_PREDICT);
  c_abort_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_COMMIT);
  c_abort_final_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase == PH_FINAL);
  c_abort_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_setup && phase != PH_IDLE && pending != 0);

  // Register refusals and requests
  c_refused_partial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused && i_apb_pwrite && i_apb_pstrb != 4'hF);
  c_refused_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused && !addr_mapped);
  c_refused_read_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused && full_write && addr_read_only);
  c_refused_variance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && i_apb_pstrb == 4'hF && i_apb_paddr inside {REG_R_RANGE, REG_R_VEL});
  c_refused_track_cfg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && i_apb_pstrb == 4'hF && i_apb_paddr == REG_TRACK_CFG);
  c_refused_id_next_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && i_apb_pstrb == 4'hF && i_apb_paddr == REG_ID_NEXT && i_apb_pwdata[ID_COUNT_W-1:0] == '0);
  c_refused_id_next_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && i_apb_pstrb == 4'hF && i_apb_paddr == REG_ID_NEXT && i_apb_pwdata[ID_COUNT_W-1:0] != '0);
  c_refused_push_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && ctrl_access && i_apb_pstrb == 4'hF && i_apb_pwdata[3:0] == 4'h1 << CTRL_PUSH);
  c_refused_clear_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && ctrl_access && i_apb_pstrb == 4'hF && i_apb_pwdata[3:0] == 4'h1 << CTRL_TRACK_CLEAR);
  c_refused_push_and_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      refused && ctrl_access && i_apb_pstrb == 4'hF && i_apb_pwdata[3:0] == 4'h5);
  c_abort_with_push :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted && ctrl_access && i_apb_pwdata[CTRL_ABORT] && i_apb_pwdata[CTRL_PUSH]);
  c_count_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accepted && ctrl_access && i_apb_pwdata[CTRL_COUNT_CLEAR]);
  c_push_during_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted && ctrl_access && i_apb_pwdata[CTRL_PUSH] && clear_window > 0);
  c_status_clearing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      access && !i_apb_pwrite && i_apb_paddr == REG_STATUS && i_apb_prdata[STATUS_CLEARING]);
  c_config_during_job :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accepted && i_apb_pwrite && addr_config && phase != PH_IDLE);
  c_id_next_near_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted && i_apb_pwrite && i_apb_paddr == REG_ID_NEXT && i_apb_pwdata[ID_COUNT_W-1:4] == '1);
  c_apb_first_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) setup && in_reset_before);

endmodule

bind lh_trk lh_trk_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .i_axi_awaddr (o_axi_awaddr),
    .i_axi_awlen  (o_axi_awlen),
    .i_axi_wvalid (o_axi_wvalid),
    .i_axi_wready (i_axi_wready),
    .i_axi_wdata  (o_axi_wdata),
    .i_axi_wlast  (o_axi_wlast),
    .i_axi_bvalid (i_axi_bvalid),
    .i_axi_bready (o_axi_bready),
    .i_axi_bresp  (i_axi_bresp),
    .i_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_araddr (o_axi_araddr),
    .i_axi_arlen  (o_axi_arlen),
    .i_axi_rvalid (i_axi_rvalid),
    .i_axi_rready (o_axi_rready),
    .i_axi_rdata  (i_axi_rdata),
    .i_axi_rresp  (i_axi_rresp),
    .i_axi_rlast  (i_axi_rlast),
    .i_apb_psel   (i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite (i_apb_pwrite),
    .i_apb_paddr  (i_apb_paddr),
    .i_apb_pwdata (i_apb_pwdata),
    .i_apb_pstrb  (i_apb_pstrb),
    .i_apb_prdata (o_apb_prdata),
    .i_apb_pready (o_apb_pready),
    .i_apb_pslverr(o_apb_pslverr)
);
