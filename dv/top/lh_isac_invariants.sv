// Invariants of the requirements, watched at the ports of lh_isac
//
// A bus monitor follows the AW, W and B channels and keeps, for the map, the
// channel map and the list region of each context, whether an opening header has been
// answered and whether the final header has been sent. Base addresses come
// from accepted APB writes. Every check below is a concurrent assertion. Most
// assert a flag that the monitor raises in the clock after the offending
// transfer, because pairing W beats with their burst needs the monitor's
// queues. The equality SYM_FRAMED = SYM_DONE + SYM_DROPPED at an idle point
// and each header's dropped count against the model are scoreboard checks of
// the testbench, because they need the block to be idle or the model.
module lh_isac_invariants
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [    ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic                  i_wlast,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_bid,

    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W-1:0] i_prdata,
    input logic                  i_pready,
    input logic                  i_pslverr
);

  typedef enum logic [1:0] {
    REGION_CLOSED,
    REGION_OPENING,
    REGION_OPEN,
    REGION_CLOSING
  } region_state_e;

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_MAP_HEADER,
    TARGET_MAP_ROWS,
    TARGET_LIST_HEADER,
    TARGET_LIST_ENTRIES,
    TARGET_CHAN_HEADER,
    TARGET_CHAN_ROWS,
    TARGET_OTHER
  } target_e;

  // Map-like regions, kept apart by kind
  localparam int KIND_MAP = 0;
  localparam int KIND_CHAN = 1;
  localparam int KINDS = 2;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int len;
    int beats;
    longint index;
    int pending_rows;
    bit header_final;
  } burst_t;

  localparam int HEADER_WORDS = 16;
  localparam int LIST_FLAGS_WORD = 3;
  localparam int MAP_FLAGS_WORD = 4;
  localparam int FLAG_OVERFLOW = 4;

  // Base addresses from accepted APB writes
  logic [ADDR_W-1:0] map_base;
  logic [ADDR_W-1:0] list_base;
  logic [ADDR_W-1:0] chan_base;
  logic apb_write_done;
  logic apb_read_done;

  assign apb_write_done = i_psel && i_penable && i_pready && i_pwrite && !i_pslverr;
  assign apb_read_done  = i_psel && i_penable && i_pready && !i_pwrite && !i_pslverr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_base  <= '0;
      list_base <= '0;
      chan_base <= '0;
    end else if (apb_write_done) begin
      case (i_paddr)
        REG_MAP_BASE_LO: map_base[31:12] <= i_pwdata[31:12];
        REG_MAP_BASE_HI: map_base[39:32] <= i_pwdata[7:0];
        REG_LIST_BASE_LO: list_base[31:12] <= i_pwdata[31:12];
        REG_LIST_BASE_HI: list_base[39:32] <= i_pwdata[7:0];
        REG_CHAN_BASE_LO: chan_base[31:12] <= i_pwdata[31:12];
        REG_CHAN_BASE_HI: chan_base[39:32] <= i_pwdata[7:0];
        default: ;
      endcase
    end
  end

  // Address classes
  function automatic target_e classify(logic [AXI_ID_W-1:0] id, logic [ADDR_W-1:0] addr,
                                       output int ctx);
    logic [ADDR_W-1:0] header_base;
    ctx = -1;
    header_base = map_base + MAP_HDR_OFFSET;
    if (id == AXI_ID_MAP) begin
      if (addr >= chan_base + CHAN_HDR_OFFSET &&
          addr < chan_base + CHAN_HDR_OFFSET + 40'(NUM_CTX * MAP_HDR_BYTES)) begin
        ctx = int'((addr - chan_base - CHAN_HDR_OFFSET) / 40'(MAP_HDR_BYTES));
        return TARGET_CHAN_HEADER;
      end
      if (addr >= chan_base && addr < chan_base + 40'(NUM_CTX) * CHAN_CTX_STRIDE) begin
        ctx = int'((addr - chan_base) / CHAN_CTX_STRIDE);
        return TARGET_CHAN_ROWS;
      end
      if (addr >= header_base && addr < header_base + 40'(NUM_CTX * MAP_HDR_BYTES)) begin
        ctx = int'((addr - header_base) / 40'(MAP_HDR_BYTES));
        return TARGET_MAP_HEADER;
      end
      if (addr >= map_base && addr < map_base + 40'(NUM_CTX) * MAP_CTX_STRIDE) begin
        ctx = int'((addr - map_base) / MAP_CTX_STRIDE);
        return TARGET_MAP_ROWS;
      end
      return TARGET_OTHER;
    end
    if (id == AXI_ID_LIST) begin
      if (addr >= list_base && addr < list_base + 40'(NUM_CTX) * LIST_CTX_STRIDE) begin
        ctx = int'((addr - list_base) / LIST_CTX_STRIDE);
        if (addr - list_base - 40'(ctx) * LIST_CTX_STRIDE < 40'(LIST_HDR_BYTES))
          return TARGET_LIST_HEADER;
        return TARGET_LIST_ENTRIES;
      end
      return TARGET_OTHER;
    end
    return TARGET_NONE;
  endfunction

  function automatic int kind_of(target_e target);
    return (target == TARGET_CHAN_HEADER || target == TARGET_CHAN_ROWS) ? KIND_CHAN : KIND_MAP;
  endfunction

  // Monitor state
  region_state_e map_state[KINDS][NUM_CTX];
  region_state_e list_state[NUM_CTX];
  logic [HEADER_WORDS-1:0][31:0] map_header[KINDS][NUM_CTX];
  logic [HEADER_WORDS-1:0][31:0] list_header[NUM_CTX];
  logic [31:0] map_open_seq[KINDS][NUM_CTX];
  logic [31:0] list_open_seq[NUM_CTX];
  int map_symbols[KINDS][NUM_CTX];
  int list_cap[NUM_CTX];
  int map_rows_pending[KINDS][NUM_CTX];
  int list_entries_pending[NUM_CTX];
  int list_entries[NUM_CTX];
  longint map_last_row_aw[KINDS][NUM_CTX];
  longint list_last_entry_aw[NUM_CTX];
  burst_t aw_queue[$];
  logic [AXI_DATA_W:0] w_queue[$];
  burst_t b_queue[4][$];
  longint aw_count;

  // Violations, each raised for one clock after the transfer that shows it
  logic bad_region;
  logic bad_row_closed;
  logic bad_row_bounds;
  logic bad_entry_closed;
  logic bad_entry_cap;
  logic bad_opening;
  logic bad_final;
  logic bad_final_seq;
  logic bad_final_pending;
  logic bad_list_count;
  logic bad_overflow;
  logic bad_response;
  logic [ADDR_W-1:0] bad_addr;

  // Counter reads, for the symbol invariant
  logic [31:0] seen_done;
  logic [31:0] seen_dropped;
  logic [31:0] seen_framed;
  logic counter_read_framed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_done <= '0;
      seen_dropped <= '0;
      seen_framed <= '0;
    end else if (apb_read_done) begin
      case (i_paddr)
        REG_SYM_DONE: seen_done <= i_prdata;
        REG_SYM_DROPPED: seen_dropped <= i_prdata;
        REG_SYM_FRAMED: seen_framed <= i_prdata;
        default: ;
      endcase
    end
  end

  assign counter_read_framed = apb_read_done && i_paddr == REG_SYM_FRAMED;

  function automatic void monitor_clear();
    aw_queue.delete();
    w_queue.delete();
    for (int id = 0; id < 4; id++) b_queue[id].delete();
    for (int k = 0; k < NUM_CTX; k++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        map_state[kind][k] = REGION_CLOSED;
        map_header[kind][k] = '0;
        map_open_seq[kind][k] = '0;
        map_symbols[kind][k] = 0;
        map_rows_pending[kind][k] = 0;
        map_last_row_aw[kind][k] = -1;
      end
      list_state[k] = REGION_CLOSED;
      list_header[k] = '0;
      list_open_seq[k] = '0;
      list_cap[k] = 0;
      list_entries_pending[k] = 0;
      list_entries[k] = 0;
      list_last_entry_aw[k] = -1;
    end
    aw_count = 0;
  endfunction

  initial monitor_clear();

  // Header words carried by one W beat
  function automatic void header_beat(burst_t burst, logic [AXI_DATA_W-1:0] data, int ctx,
                                      bit is_list, int kind, output bit flags_seen);
    int first_word;
    logic [ADDR_W-1:0] base;
    if (is_list) base = list_base + 40'(ctx) * LIST_CTX_STRIDE;
    else if (kind == KIND_CHAN) base = chan_base + CHAN_HDR_OFFSET + 40'(ctx * MAP_HDR_BYTES);
    else base = map_base + MAP_HDR_OFFSET + 40'(ctx * MAP_HDR_BYTES);
    first_word = int'((burst.addr + 40'(16 * burst.beats) - base) / 4);
    flags_seen = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (first_word + lane >= HEADER_WORDS) continue;
      if (is_list) list_header[ctx][first_word+lane] = data[32*lane+:32];
      else map_header[kind][ctx][first_word+lane] = data[32*lane+:32];
      if (first_word + lane == (is_list ? LIST_FLAGS_WORD : MAP_FLAGS_WORD)) flags_seen = 1'b1;
    end
  endfunction

  always @(posedge i_clk) begin
    logic [ADDR_W-1:0] last_addr;
    burst_t burst;
    target_e target;
    int ctx;
    int kind;
    bit flags_seen;
    logic [31:0] flags;

    bad_region <= 1'b0;
    bad_row_closed <= 1'b0;
    bad_row_bounds <= 1'b0;
    bad_entry_closed <= 1'b0;
    bad_entry_cap <= 1'b0;
    bad_opening <= 1'b0;
    bad_final <= 1'b0;
    bad_final_seq <= 1'b0;
    bad_final_pending <= 1'b0;
    bad_list_count <= 1'b0;
    bad_overflow <= 1'b0;
    bad_response <= 1'b0;

    if (!i_rst_n) monitor_clear();
    else begin
      // Address phase
      if (i_awvalid && i_awready) begin
        burst.id = i_awid;
        burst.addr = i_awaddr;
        burst.len = int'(i_awlen);
        burst.beats = 0;
        burst.index = aw_count;
        burst.pending_rows = 0;
        burst.header_final = 1'b0;
        aw_count++;
        last_addr = i_awaddr + 40'(16 * int'(i_awlen) + 15);
        target = classify(i_awid, i_awaddr, ctx);
        begin
          int last_ctx;
          if (target == TARGET_OTHER || classify(
                  i_awid, last_addr, last_ctx
              ) != target || last_ctx != ctx) begin
            bad_region <= 1'b1;
            bad_addr   <= i_awaddr;
          end
        end
        kind = kind_of(target);
        case (target)
          TARGET_MAP_HEADER, TARGET_CHAN_HEADER: burst.pending_rows = map_rows_pending[kind][ctx];
          TARGET_LIST_HEADER: burst.pending_rows = list_entries_pending[ctx];
          TARGET_MAP_ROWS, TARGET_CHAN_ROWS: begin
            if (map_state[kind][ctx] != REGION_OPEN) bad_row_closed <= 1'b1;
            if (kind == KIND_CHAN ? last_addr >= chan_base + 40'(ctx) * CHAN_CTX_STRIDE +
                40'(NUM_CH * RANGE_BINS * 4 * map_symbols[kind][ctx]) :
                last_addr >= map_base + 40'(ctx) * MAP_CTX_STRIDE +
                40'(RANGE_BINS * 4 * map_symbols[kind][ctx]))
              bad_row_bounds <= 1'b1;
            bad_addr <= i_awaddr;
            map_rows_pending[kind][ctx]++;
            map_last_row_aw[kind][ctx] = burst.index;
          end
          TARGET_LIST_ENTRIES: begin
            if (list_state[ctx] != REGION_OPEN) bad_entry_closed <= 1'b1;
            if (last_addr >= list_base + 40'(ctx) * LIST_CTX_STRIDE +
                40'(LIST_HDR_BYTES + LIST_ENTRY_BYTES * list_cap[ctx]))
              bad_entry_cap <= 1'b1;
            bad_addr <= i_awaddr;
            list_entries_pending[ctx]++;
            list_entries[ctx] += int'(i_awlen) + 1;
            list_last_entry_aw[ctx] = burst.index;
          end
          default: ;
        endcase
        aw_queue.push_back(burst);
      end

      // Data phase, W beats in the order of their bursts
      if (i_wvalid && i_wready) w_queue.push_back({i_wlast, i_wdata});
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [AXI_DATA_W:0] beat;
        beat = w_queue.pop_front();
        target = classify(aw_queue[0].id, aw_queue[0].addr, ctx);
        kind = kind_of(target);
        flags_seen = 1'b0;
        if (target == TARGET_MAP_HEADER || target == TARGET_CHAN_HEADER)
          header_beat(aw_queue[0], beat[AXI_DATA_W-1:0], ctx, 1'b0, kind, flags_seen);
        if (target == TARGET_LIST_HEADER)
          header_beat(aw_queue[0], beat[AXI_DATA_W-1:0], ctx, 1'b1, kind, flags_seen);

        // Opening or final header, decided by VALID
        if (flags_seen && (target == TARGET_MAP_HEADER || target == TARGET_CHAN_HEADER)) begin
          flags = map_header[kind][ctx][MAP_FLAGS_WORD];
          if (!flags[0]) begin
            if (map_state[kind][ctx] != REGION_CLOSED) bad_opening <= 1'b1;
            map_state[kind][ctx] = REGION_OPENING;
            map_open_seq[kind][ctx] = map_header[kind][ctx][1];
            map_symbols[kind][ctx] = int'(map_header[kind][ctx][2]);
          end else begin
            if (map_state[kind][ctx] != REGION_OPEN) bad_final <= 1'b1;
            if (map_header[kind][ctx][1] != map_open_seq[kind][ctx]) bad_final_seq <= 1'b1;
            if (aw_queue[0].pending_rows != 0 || map_last_row_aw[kind][ctx] > aw_queue[0].index)
              bad_final_pending <= 1'b1;
            map_state[kind][ctx] = REGION_CLOSING;
            aw_queue[0].header_final = 1'b1;
          end
          bad_addr <= aw_queue[0].addr;
        end
        if (flags_seen && target == TARGET_LIST_HEADER) begin
          flags = list_header[ctx][LIST_FLAGS_WORD];
          if (!flags[0]) begin
            if (list_state[ctx] != REGION_CLOSED) bad_opening <= 1'b1;
            list_state[ctx] = REGION_OPENING;
            list_open_seq[ctx] = list_header[ctx][1];
            list_entries[ctx] = 0;
          end else begin
            if (list_state[ctx] != REGION_OPEN) bad_final <= 1'b1;
            if (list_header[ctx][1] != list_open_seq[ctx]) bad_final_seq <= 1'b1;
            if (aw_queue[0].pending_rows != 0 || list_last_entry_aw[ctx] > aw_queue[0].index)
              bad_final_pending <= 1'b1;
            list_state[ctx] = REGION_CLOSING;
            aw_queue[0].header_final = 1'b1;
          end
          bad_addr <= aw_queue[0].addr;
        end

        aw_queue[0].beats++;
        if (aw_queue[0].beats == aw_queue[0].len + 1) begin
          burst  = aw_queue.pop_front();
          target = classify(burst.id, burst.addr, ctx);

          // Cap and count of a final list header, once its words are all in
          if (target == TARGET_LIST_HEADER && burst.header_final) begin
            flags = list_header[ctx][LIST_FLAGS_WORD];
            if (list_header[ctx][2] != 32'(list_entries[ctx]) ||
                list_entries[ctx] > int'(list_header[ctx][4]) ||
                list_entries[ctx] > list_cap[ctx])
              bad_list_count <= 1'b1;
            if (list_header[ctx][8] < list_header[ctx][2] ||
                (list_header[ctx][8] > list_header[ctx][2]) != flags[FLAG_OVERFLOW])
              bad_overflow <= 1'b1;
          end
          if (target == TARGET_LIST_HEADER && !burst.header_final &&
              list_state[ctx] == REGION_OPENING)
            list_cap[ctx] = int'(list_header[ctx][4]);
          b_queue[burst.id].push_back(burst);
        end
      end

      // Responses: an opening header opens its region, a final header closes it
      if (i_bvalid && i_bready) begin
        if (b_queue[i_bid].size() == 0) bad_response <= 1'b1;
        else begin
          burst  = b_queue[i_bid].pop_front();
          target = classify(burst.id, burst.addr, ctx);
          kind   = kind_of(target);
          case (target)
            TARGET_MAP_ROWS, TARGET_CHAN_ROWS: map_rows_pending[kind][ctx]--;
            TARGET_LIST_ENTRIES: list_entries_pending[ctx]--;
            TARGET_MAP_HEADER, TARGET_CHAN_HEADER: begin
              if (burst.header_final) map_state[kind][ctx] = REGION_CLOSED;
              else if (map_state[kind][ctx] == REGION_OPENING) map_state[kind][ctx] = REGION_OPEN;
            end
            TARGET_LIST_HEADER: begin
              if (burst.header_final) list_state[ctx] = REGION_CLOSED;
              else if (list_state[ctx] == REGION_OPENING) list_state[ctx] = REGION_OPEN;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Writers that are not built write nothing
  a_no_list_without_detector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> CFAR_EN || i_awid != AXI_ID_LIST)
  else $error("list write at %h in a build without the detector", i_awaddr);

  a_no_map_without_export :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> MAP_EXPORT_EN || i_awid != AXI_ID_MAP)
  else $error("map write at %h in a build without the map export", i_awaddr);

  // Every map and list burst lies whole in one region of one context
  a_write_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_region)
  else $error("map or list burst at %h outside the map, channel map and list regions", bad_addr);

  // No frame's map or list holds data of another frame
  a_row_in_open_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_row_closed)
  else
    $error(
        "map row burst at %h before its opening header response or after its final header", bad_addr
    );

  a_row_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_row_bounds)
  else $error("map row burst at %h past the rows of the frame", bad_addr);

  a_entry_in_open_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_entry_closed)
  else
    $error(
        "list entry burst at %h before its opening header response or after its final header",
        bad_addr
    );

  a_opening_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_opening)
  else $error("opening header at %h while the region is still open", bad_addr);

  a_final_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_final)
  else $error("final header at %h without an answered opening header", bad_addr);

  a_final_same_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_final_seq)
  else $error("final header at %h has another sequence number than its opening header", bad_addr);

  a_final_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_final_pending)
  else $error("final header at %h before every row or entry was answered", bad_addr);

  // The list never exceeds its cap without OVERFLOW
  a_entry_in_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_entry_cap)
  else $error("list entry burst at %h past DET_CAP", bad_addr);

  a_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_list_count)
  else $error("final list header at %h: entry count does not match the entries written", bad_addr);

  a_list_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_overflow)
  else $error("final list header at %h: OVERFLOW does not match found and written", bad_addr);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_response)
  else $error("write response with no burst waiting for it");

  // No symbol ends twice: done and dropped read earlier never pass framed read later
  a_symbols_ended_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    counter_read_framed |-> 33'(seen_done) + 33'(seen_dropped) <= 33'(i_prdata))
  else
    $error(
        "SYM_FRAMED %0d read after SYM_DONE %0d and SYM_DROPPED %0d",
        i_prdata,
        seen_done,
        seen_dropped
    );

  a_counters_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_read_done |-> (i_paddr != REG_SYM_FRAMED || i_prdata >= seen_framed) &&
                      (i_paddr != REG_SYM_DONE || i_prdata >= seen_done) &&
                      (i_paddr != REG_SYM_DROPPED || i_prdata >= seen_dropped))
  else $error("symbol counter %h read %0d, lower than before", i_paddr, i_prdata);

endmodule

bind lh_isac lh_isac_invariants #(
    .CFAR_EN      (CFAR_EN),
    .MAP_EXPORT_EN(MAP_EXPORT_EN)
) u_invariants (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_axi_awvalid),
    .i_awready(i_axi_awready),
    .i_awid   (o_axi_awid),
    .i_awaddr (o_axi_awaddr),
    .i_awlen  (o_axi_awlen),
    .i_wvalid (o_axi_wvalid),
    .i_wready (i_axi_wready),
    .i_wdata  (o_axi_wdata),
    .i_wlast  (o_axi_wlast),
    .i_bvalid (i_axi_bvalid),
    .i_bready (o_axi_bready),
    .i_bid    (i_axi_bid),
    .i_psel   (i_apb_psel),
    .i_penable(i_apb_penable),
    .i_pwrite (i_apb_pwrite),
    .i_paddr  (i_apb_paddr),
    .i_pwdata (i_apb_pwdata),
    .i_prdata (o_apb_prdata),
    .i_pready (o_apb_pready),
    .i_pslverr(o_apb_pslverr)
);
