// Map export: writes the map rows and the map header of each frame, and with
// CHAN_EN the channel map rows and their header
//
// Cells are packed four to a beat into one of two row banks, and a full bank
// becomes one write burst while the next row fills the other bank. Channel
// map values are converted to cells and written at their natural Doppler
// index into one of two reorder buffers. The buffers share four cell-wide
// two-port lane RAMs, with the buffer as the top address bit, so a cell goes
// into one buffer in the same clock as a beat comes out of the other. Every
// frame starts with its header writes with VALID clear, sends its rows only
// after their B responses, and ends with the final headers once every row
// has its B response. One burst job runs at a time and feeds a short beat
// FIFO from a bank, a buffer or the header registers, so the W beats leave
// without gaps.
module lh_mapx
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame records and cells from the Doppler engine
    input  logic                        i_frame_valid,
    output logic                        o_frame_ready,
    input  lh_be_frame_t                i_frame,
    input  logic                        i_cell_valid,
    output logic                        o_cell_ready,
    input  logic           [CELL_W-1:0] i_cell_data,
    input  lh_cell_tag_t                i_cell_tag,
    input  logic                        i_chan_valid,
    output logic                        o_chan_ready,
    input  lh_chan_value_t              i_chan_data,
    input  lh_chan_tag_t                i_chan_tag,

    // Settings and per-context state
    input logic            [ ADDR_W-1:0]       i_map_base,
    input logic            [ ADDR_W-1:0]       i_chan_base,
    input lh_ctx_cfg_t     [NUM_CTX-1:0]       i_ctx_cfg,
    input lh_frame_flags_t [NUM_CTX-1:0]       i_ctx_flags,
    input logic            [NUM_CTX-1:0][15:0] i_ctx_dropped,

    // Master port client
    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output lh_axi_req_t                  o_wr_req,
    output logic                         o_w_valid,
    input  logic                         i_w_ready,
    output logic        [AXI_DATA_W-1:0] o_w_data,
    output logic                         o_w_last,
    input  logic                         i_b_valid,
    input  logic        [           1:0] i_b_resp,

    output logic             o_hdr_done,
    output logic [CTX_W-1:0] o_hdr_done_ctx,
    output logic             o_axi_err,
    output logic [CTX_W-1:0] o_axi_err_ctx,
    output logic             o_busy
);

  localparam int CELLS_PER_BEAT = AXI_DATA_W / CELL_W;
  localparam int ROW_BEATS_MAX = M_MAX / CELLS_PER_BEAT;
  localparam int ROW_ADDR_W = $clog2(ROW_BEATS_MAX);
  localparam int HDR_WORDS = MAP_HDR_BYTES / 4;
  localparam int HDR_BEATS = MAP_HDR_BYTES / AXI_STRB_W;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PENDING_W = 5;
  localparam int LANE_DEPTH = M_MAX / CELLS_PER_BEAT;
  localparam int LANE_AW = $clog2(LANE_DEPTH);
  localparam int CHAN_ROW_W = CH_W + RANGE_W;

  typedef enum logic [3:0] {
    S_IDLE,
    S_OPEN,
    S_OPEN_CHAN,
    S_OPEN_WAIT,
    S_ROWS,
    S_CLOSE,
    S_CLOSE_CHAN,
    S_CLOSE_WAIT,
    S_DONE
  } state_e;

  // Channel map cell on its way to a reorder buffer
  typedef struct packed {
    logic buffer;
    logic [SYM_W-1:0] doppler;
    logic [CHAN_ROW_W-1:0] row;
    logic row_last;
    logic frame_last;
    logic [CELLS_PER_BEAT-1:0] lane_half;
  } chan_slot_t;

  // Frame record and frame state
  state_e state_r;
  logic [CTX_W-1:0] ctx_r;
  lh_flen_e flen_r;
  logic signed [EXP_W-1:0] frame_exp_r;
  logic headers_only_r;
  logic [SEQ_W-1:0] seq_r;
  logic [STAMP_W-1:0] stamp_r;
  logic [BIN_W-1:0] range_start_r;
  logic [ADDR_W-1:0] frame_base_r;
  logic [ADDR_W-1:0] hdr_addr_r;
  logic chan_en_r;
  logic [ADDR_W-1:0] chan_frame_base_r;
  logic [ADDR_W-1:0] chan_hdr_addr_r;
  logic frame_err_r;
  logic cells_done_r;
  logic frame_take;

  // Burst job
  logic job_active_r;
  logic job_header_r;
  logic job_chan_r;
  logic job_bank_r;
  logic [AXI_LEN_W-1:0] job_len_r;
  logic [AXI_LEN_W-1:0] fetch_beat_r;
  logic fetch_done_r;
  logic req_sent_r;
  logic granted_r;
  logic req_valid_r;
  lh_axi_req_t req_r;
  logic start_open;
  logic start_open_chan;
  logic start_close;
  logic start_close_chan;
  logic start_row;
  logic start_chan_row;
  logic job_start;
  logic grant;
  logic b_error;
  logic [PENDING_W-1:0] b_pending_r;

  // Row banks
  logic [1:0] bank_full_r;
  logic [1:0][ADDR_W-1:0] bank_addr_r;
  logic fill_bank_r;
  logic read_bank_r;
  logic [SYM_W-1:0] cell_index_r;
  logic [RANGE_W:0] rows_in_r;
  logic [RANGE_W-1:0] row_bin_r;
  logic [CELLS_PER_BEAT-2:0][CELL_W-1:0] pack_r;
  logic cell_take;
  logic cell_row_end;
  logic cell_beat_end;

  // Channel map reorder buffers
  logic [1:0] chan_full_r;
  logic [1:0][ADDR_W-1:0] chan_addr_r;
  logic [1:0] chan_claimed_r;
  logic chan_read_r;
  logic chan_fill_r;
  logic chan_done_r;
  logic chan_in_done_r;
  logic [SYM_W-1:0] chan_index_r;
  logic chan_take;
  logic chan_in_row_end;
  logic chan_release;
  logic [SYM_W-1:0] chan_doppler;
  logic [CELLS_PER_BEAT-1:0] chan_lane_half;
  chan_slot_t chan_slot_in;
  chan_slot_t chan_slot;
  logic chan_cell_valid;
  logic [CELL_W-1:0] chan_cell;
  logic chan_cell_row_end;
  logic chan_read_en;

  // Beat path
  logic fetch_en;
  logic fetch_last;
  logic fetch_valid_r;
  logic fetch_header_r;
  logic fetch_chan_r;
  logic fetch_bank_r;
  logic fetch_last_r;
  logic [AXI_DATA_W-1:0] hdr_beat_r;
  logic [1:0][AXI_DATA_W-1:0] bank_rdata;
  logic [AXI_DATA_W-1:0] chan_rdata;
  logic [AXI_DATA_W-1:0] fifo_wdata;
  logic fifo_empty;
  logic fifo_full;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  // Header words
  lh_frame_flags_t close_flags;
  logic [31:0] hdr_magic_r;
  logic [31:0] hdr_flags_r;
  logic [15:0] hdr_dropped_r;
  logic [HDR_WORDS-1:0][31:0] hdr_words;

  function automatic logic [AXI_LEN_W-1:0] row_len(lh_flen_e flen);
    return AXI_LEN_W'(flen_symbols(flen) / CELLS_PER_BEAT - 1);
  endfunction

  // Row n starts at n * M * 4 bytes
  function automatic logic [ADDR_W-1:0] row_offset(lh_flen_e flen, logic [CHAN_ROW_W-1:0] row);
    case (flen)
      FLEN_128: return ADDR_W'(row) << 9;
      FLEN_256: return ADDR_W'(row) << 10;
      default:  return ADDR_W'(row) << 11;
    endcase
  endfunction

  function automatic logic [SYM_W-1:0] natural_doppler(lh_flen_e flen, logic [SYM_W-1:0] slot);
    logic [SYM_W-1:0] reversed;
    for (int b = 0; b < SYM_W; b++) reversed[b] = slot[SYM_W-1-b];
    case (flen)
      FLEN_128: return reversed >> 2;
      FLEN_256: return reversed >> 1;
      default:  return reversed;
    endcase
  endfunction

  // Frame control
  assign o_frame_ready = (state_r == S_IDLE);
  assign frame_take = i_frame_valid && o_frame_ready;
  assign start_open = (state_r == S_OPEN) && !job_active_r;
  assign start_open_chan = (state_r == S_OPEN_CHAN) && !job_active_r;
  assign start_close = (state_r == S_CLOSE) && !job_active_r;
  assign start_close_chan = (state_r == S_CLOSE_CHAN) && !job_active_r;
  assign start_row = (state_r == S_ROWS) && !job_active_r && bank_full_r[read_bank_r];
  assign start_chan_row = (state_r == S_ROWS) && !job_active_r && !start_row &&
      chan_full_r[chan_read_r];
  assign job_start = start_open || start_open_chan || start_close || start_close_chan ||
      start_row || start_chan_row;
  assign grant = req_valid_r && i_wr_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: if (frame_take) state_r <= S_OPEN;
        S_OPEN: if (!job_active_r) state_r <= chan_en_r ? S_OPEN_CHAN : S_OPEN_WAIT;
        S_OPEN_CHAN: if (!job_active_r) state_r <= S_OPEN_WAIT;
        S_OPEN_WAIT:
        if (!job_active_r && b_pending_r == '0) state_r <= headers_only_r ? S_CLOSE : S_ROWS;
        S_ROWS:
        if (cells_done_r && bank_full_r == '0 && (!chan_en_r || (chan_done_r && chan_full_r == '0))
            && !job_active_r && b_pending_r == '0)
          state_r <= S_CLOSE;
        S_CLOSE: if (!job_active_r) state_r <= chan_en_r ? S_CLOSE_CHAN : S_CLOSE_WAIT;
        S_CLOSE_CHAN: if (!job_active_r) state_r <= S_CLOSE_WAIT;
        S_CLOSE_WAIT: if (!job_active_r && b_pending_r == '0) state_r <= S_DONE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r          <= '0;
      headers_only_r <= 1'b0;
      chan_en_r      <= 1'b0;
    end else if (frame_take) begin
      ctx_r          <= i_frame.ctx;
      headers_only_r <= i_frame.headers_only;
      chan_en_r      <= i_ctx_cfg[i_frame.ctx].chan_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      flen_r            <= i_frame.flen;
      frame_exp_r       <= i_frame.frame_exp;
      seq_r             <= i_ctx_cfg[i_frame.ctx].seq;
      stamp_r           <= i_ctx_cfg[i_frame.ctx].stamp;
      range_start_r     <= i_ctx_cfg[i_frame.ctx].range_start;
      frame_base_r      <= i_map_base + ADDR_W'({i_frame.ctx, 19'h0});
      hdr_addr_r        <= i_map_base + (MAP_HDR_OFFSET | ADDR_W'({i_frame.ctx, 6'h0}));
      chan_frame_base_r <= i_chan_base + ADDR_W'({i_frame.ctx, 21'h0});
      chan_hdr_addr_r   <= i_chan_base + (CHAN_HDR_OFFSET | ADDR_W'({i_frame.ctx, 6'h0}));
    end
  end

  // Frame error and the done pulses
  assign b_error = i_b_valid && (i_b_resp == AXI_RESP_SLVERR || i_b_resp == AXI_RESP_DECERR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_err_r <= 1'b0;
      o_axi_err   <= 1'b0;
    end else begin
      if (frame_take) frame_err_r <= 1'b0;
      else if (b_error) frame_err_r <= 1'b1;
      o_axi_err <= b_error;
    end
  end

  assign o_hdr_done = (state_r == S_DONE);
  assign o_axi_err_ctx = ctx_r;
  assign o_hdr_done_ctx = ctx_r;
  assign o_busy = (state_r != S_IDLE);

  // Cells into the row banks
  assign o_cell_ready = (state_r inside {S_OPEN, S_OPEN_CHAN, S_OPEN_WAIT, S_ROWS}) && !headers_only_r &&
      !cells_done_r && !bank_full_r[fill_bank_r];
  assign cell_take = i_cell_valid && o_cell_ready;
  assign cell_row_end = (cell_index_r == SYM_W'(flen_symbols(flen_r) - 1));
  assign cell_beat_end = (cell_index_r[1:0] == 2'(CELLS_PER_BEAT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_index_r <= '0;
      rows_in_r    <= '0;
      cells_done_r <= 1'b0;
      fill_bank_r  <= 1'b0;
    end else if (frame_take) begin
      cell_index_r <= '0;
      rows_in_r    <= '0;
      cells_done_r <= 1'b0;
      fill_bank_r  <= 1'b0;
    end else if (cell_take) begin
      if (cell_row_end) begin
        cell_index_r <= '0;
        rows_in_r    <= rows_in_r + 1'b1;
        fill_bank_r  <= !fill_bank_r;
        cells_done_r <= i_cell_tag.frame_last;
      end else begin
        cell_index_r <= cell_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_take && cell_index_r == '0) row_bin_r <= i_cell_tag.bin;
    if (cell_take && !cell_beat_end) pack_r[cell_index_r[1:0]] <= i_cell_data;
  end

  // A bank stays full from its last cell until the job has read its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_full_r <= '0;
      read_bank_r <= 1'b0;
    end else if (frame_take) begin
      bank_full_r <= '0;
      read_bank_r <= 1'b0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (cell_take && cell_row_end && fill_bank_r == 1'(bank)) bank_full_r[bank] <= 1'b1;
        else if (fetch_last && !job_header_r && !job_chan_r && job_bank_r == 1'(bank))
          bank_full_r[bank] <= 1'b0;
      end
      if (start_row) read_bank_r <= !read_bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_take && cell_row_end)
      bank_addr_r[fill_bank_r] <= frame_base_r + row_offset(flen_r, CHAN_ROW_W'(row_bin_r));
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_en;
    logic read_en;

    assign write_en = cell_take && cell_beat_end && fill_bank_r == 1'(bank);
    assign read_en  = fetch_en && !job_header_r && !job_chan_r && job_bank_r == 1'(bank);

    lh_ram_sp #(
        .DEPTH(ROW_BEATS_MAX),
        .WIDTH(AXI_DATA_W)
    ) u_row (
        .i_clk  (i_clk),
        .i_ce   (write_en || read_en),
        .i_we   (write_en),
        .i_addr (write_en ? cell_index_r[SYM_W-1:2] : fetch_beat_r[ROW_ADDR_W-1:0]),
        .i_wdata({i_cell_data, pack_r}),
        .o_rdata(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_en && read_en));
`endif
  end

  // Channel map input. A row claims a reorder buffer with its first value,
  // and a value is taken only when its row has one, because the conversion
  // pipeline cannot stall.
  assign o_chan_ready = chan_en_r && (state_r inside {S_OPEN, S_OPEN_CHAN, S_OPEN_WAIT, S_ROWS}) &&
      !headers_only_r && !chan_in_done_r && (chan_index_r != '0 || chan_claimed_r != 2'd2);
  assign chan_take = i_chan_valid && o_chan_ready;
  assign chan_in_row_end = (chan_index_r == SYM_W'(flen_symbols(flen_r) - 1));
  assign chan_release = fetch_last && !job_header_r && job_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_index_r   <= '0;
      chan_in_done_r <= 1'b0;
      chan_fill_r    <= 1'b0;
      chan_claimed_r <= '0;
    end else if (frame_take) begin
      chan_index_r   <= '0;
      chan_in_done_r <= 1'b0;
      chan_fill_r    <= 1'b0;
      chan_claimed_r <= '0;
    end else begin
      if (chan_take) begin
        chan_index_r <= chan_in_row_end ? '0 : chan_index_r + 1'b1;
        if (chan_in_row_end) chan_fill_r <= !chan_fill_r;
        if (chan_in_row_end && i_chan_tag.frame_last) chan_in_done_r <= 1'b1;
      end
      chan_claimed_r <= chan_claimed_r + 2'(chan_take && chan_index_r == '0) - 2'(chan_release);
    end
  end

  assign chan_doppler = natural_doppler(flen_r, i_chan_tag.doppler);
  assign chan_slot_in.buffer = chan_fill_r;
  assign chan_slot_in.doppler = chan_doppler;
  assign chan_slot_in.row = {i_chan_tag.ch, i_chan_tag.bin};
  assign chan_slot_in.row_last = chan_in_row_end;
  assign chan_slot_in.frame_last = i_chan_tag.frame_last;
  assign chan_slot_in.lane_half = chan_lane_half;

  // Every lane gets its own register for address bit 0, the bit that picks
  // the half of the macro word through the write mask. One shared register
  // would drive the mask pins of all four macros. Each copy is cleared for
  // the other lanes so that synthesis cannot merge the four.
  always_comb begin
    for (int lane = 0; lane < CELLS_PER_BEAT; lane++) begin
      chan_lane_half[lane] = chan_doppler[2] && chan_doppler[1:0] == 2'(lane);
    end
  end

  lh_mapx_cell #(
      .TAG_W($bits(chan_slot_t))
  ) u_cell (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (chan_take),
      .i_value    (i_chan_data),
      .i_frame_exp(frame_exp_r),
      .i_tag      (chan_slot_in),
      .o_valid    (chan_cell_valid),
      .o_cell     (chan_cell),
      .o_tag      (chan_slot)
  );

  assign chan_cell_row_end = chan_cell_valid && chan_slot.row_last;

  // A buffer is full from its last cell until the job has read its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_full_r <= '0;
      chan_read_r <= 1'b0;
      chan_done_r <= 1'b0;
    end else if (frame_take) begin
      chan_full_r <= '0;
      chan_read_r <= 1'b0;
      chan_done_r <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (chan_cell_row_end && chan_slot.buffer == 1'(buffer)) chan_full_r[buffer] <= 1'b1;
        else if (chan_release && job_bank_r == 1'(buffer)) chan_full_r[buffer] <= 1'b0;
      end
      if (start_chan_row) chan_read_r <= !chan_read_r;
      if (chan_cell_row_end && chan_slot.frame_last) chan_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chan_cell_row_end)
      chan_addr_r[chan_slot.buffer] <= chan_frame_base_r + row_offset(flen_r, chan_slot.row);
  end

  // Reorder buffers, cell d of buffer b in lane d mod 4 at {b, d / 4}
  assign chan_read_en = fetch_en && !job_header_r && job_chan_r;

  for (genvar lane = 0; lane < CELLS_PER_BEAT; lane++) begin : g_chan_lane
    logic write_en;

    assign write_en = chan_cell_valid && chan_slot.doppler[1:0] == 2'(lane);

    lh_ram_tp #(
        .DEPTH(2 * LANE_DEPTH),
        .WIDTH(CELL_W)
    ) u_lane (
        .i_clk  (i_clk),
        .i_we   (write_en),
        .i_waddr({chan_slot.buffer, chan_slot.doppler[SYM_W-1:3], chan_slot.lane_half[lane]}),
        .i_wdata(chan_cell),
        .i_re   (chan_read_en),
        .i_raddr({job_bank_r, fetch_beat_r[LANE_AW-1:0]}),
        .o_rdata(chan_rdata[lane*CELL_W+:CELL_W])
    );
  end

  // Header contents, taken when the header job starts
  always_comb begin
    close_flags = i_ctx_flags[ctx_r];
    close_flags.valid = 1'b1;
    close_flags.axi_error = i_ctx_flags[ctx_r].axi_error || frame_err_r;
    close_flags.headers_only = i_ctx_flags[ctx_r].headers_only || headers_only_r;
  end

  always_ff @(posedge i_clk) begin
    if (start_open || start_open_chan) begin
      hdr_flags_r   <= '0;
      hdr_dropped_r <= i_ctx_dropped[ctx_r];
    end else if (start_close || start_close_chan) begin
      hdr_flags_r   <= close_flags;
      hdr_dropped_r <= i_ctx_dropped[ctx_r];
    end
    if (start_open || start_close) hdr_magic_r <= MAP_HDR_MAGIC;
    else if (start_open_chan || start_close_chan) hdr_magic_r <= CHAN_HDR_MAGIC;
  end

  always_comb begin
    hdr_words    = '0;
    hdr_words[0] = hdr_magic_r;
    hdr_words[1] = seq_r;
    hdr_words[2] = 32'(flen_symbols(flen_r));
    hdr_words[3] = 32'(frame_exp_r);
    hdr_words[4] = hdr_flags_r;
    hdr_words[5] = 32'(hdr_dropped_r);
    hdr_words[6] = 32'(range_start_r);
    hdr_words[7] = 32'(ctx_r);
    hdr_words[HDR_STAMP_WORD] = stamp_r[31:0];
    hdr_words[HDR_STAMP_WORD+1] = stamp_r[63:32];
  end

  // Burst job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      fetch_done_r <= 1'b0;
      req_sent_r   <= 1'b0;
      granted_r    <= 1'b0;
      req_valid_r  <= 1'b0;
    end else if (job_start) begin
      job_active_r <= 1'b1;
      fetch_done_r <= 1'b0;
      req_sent_r   <= 1'b0;
      granted_r    <= 1'b0;
    end else begin
      if (fetch_last) fetch_done_r <= 1'b1;

      // Ask once the first beat is in the FIFO, so the beats follow the grant with no gap
      if (job_active_r && !req_sent_r && fetch_valid_r) begin
        req_valid_r <= 1'b1;
        req_sent_r  <= 1'b1;
      end else if (grant) begin
        req_valid_r <= 1'b0;
        granted_r   <= 1'b1;
      end

      if (fetch_done_r && granted_r) job_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) begin
      job_header_r <= start_open || start_close || start_open_chan || start_close_chan;
      job_chan_r   <= start_chan_row;
      job_bank_r   <= start_chan_row ? chan_read_r : read_bank_r;
      job_len_r    <= (start_row || start_chan_row) ? row_len(flen_r) : AXI_LEN_W'(HDR_BEATS - 1);
      req_r.len    <= (start_row || start_chan_row) ? row_len(flen_r) : AXI_LEN_W'(HDR_BEATS - 1);
      if (start_row) req_r.addr <= bank_addr_r[read_bank_r];
      else if (start_chan_row) req_r.addr <= chan_addr_r[chan_read_r];
      else if (start_open_chan || start_close_chan) req_r.addr <= chan_hdr_addr_r;
      else req_r.addr <= hdr_addr_r;
    end
  end

  assign o_wr_req_valid = req_valid_r;
  assign o_wr_req = req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_pending_r <= '0;
    else b_pending_r <= b_pending_r + PENDING_W'(grant) - PENDING_W'(i_b_valid);
  end

  // Beat fetch, one cycle from the bank or the header registers to the FIFO
  assign fetch_en = job_active_r && !fetch_done_r &&
      (int'(fifo_count) + int'(fetch_valid_r) < FIFO_DEPTH);
  assign fetch_last = fetch_en && (fetch_beat_r == job_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= fetch_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_start) fetch_beat_r <= '0;
    else if (fetch_en) fetch_beat_r <= fetch_beat_r + 1'b1;
    if (fetch_en) begin
      fetch_header_r <= job_header_r;
      fetch_chan_r   <= job_chan_r;
      fetch_bank_r   <= job_bank_r;
      fetch_last_r   <= fetch_last;
      hdr_beat_r     <= hdr_words[4*fetch_beat_r[1:0]+:4];
    end
  end

  assign fifo_wdata = fetch_header_r ? hdr_beat_r
                    : fetch_chan_r ? chan_rdata : bank_rdata[fetch_bank_r];
  assign fifo_pop = o_w_valid && i_w_ready;

  lh_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fetch_valid_r),
      .i_wdata({fifo_wdata, fetch_last_r}),
      .i_pop  (fifo_pop),
      .o_rdata({o_w_data, o_w_last}),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_w_valid = !fifo_empty;

`ifndef SYNTHESIS
  // Client rules
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      {o_w_data, o_w_last}
  ));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_pending_r != '0);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_pending_r != '1);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_valid_r |-> !fifo_full);

  // Cell order: natural Doppler order, rows in range order, one frame at a time
  a_cell_doppler :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take |-> i_cell_tag.doppler == cell_index_r && i_cell_tag.ctx == ctx_r);
  a_cell_row_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take |-> i_cell_tag.row_last == cell_row_end);
  a_cell_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take && cell_index_r == '0 |-> {1'b0, i_cell_tag.bin} == rows_in_r);
  a_cell_frame_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take && i_cell_tag.frame_last |-> cell_row_end);
  a_frame_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take && i_cell_tag.frame_last |-> rows_in_r == (RANGE_W + 1)'(RANGE_BINS - 1));
  a_rows_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_in_r <= (RANGE_W + 1)'(RANGE_BINS));

  // Channel map values: the FFT's order within a row, rows by bin then channel
  logic [CHAN_ROW_W:0] chan_rows_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || frame_take) chan_rows_in_r <= '0;
    else if (chan_take && chan_in_row_end) chan_rows_in_r <= chan_rows_in_r + 1'b1;
  end

  a_chan_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_take |-> i_chan_tag.doppler == chan_index_r && i_chan_tag.ctx == ctx_r
        && i_chan_tag.row_last == chan_in_row_end);
  a_chan_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_take |-> {1'b0, i_chan_tag.bin, i_chan_tag.ch} == chan_rows_in_r);
  a_chan_frame_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_take && i_chan_tag.frame_last |-> chan_in_row_end
        && chan_rows_in_r == (CHAN_ROW_W + 1)'(NUM_CH * RANGE_BINS - 1));
  a_chan_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_claimed_r <= 2'd2);
  a_chan_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_cell_valid |-> !chan_full_r[chan_slot.buffer]);

  // Reorder buffers: a job reads only a full buffer, so a read and a write
  // in one clock are always a buffer apart, in different lane RAM words
  a_chan_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_read_en |-> chan_full_r[job_bank_r]);
  a_chan_buffers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_read_en && chan_cell_valid |-> chan_slot.buffer != job_bank_r);
  a_chan_lane_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_cell_valid |-> chan_slot.lane_half
        == (CELLS_PER_BEAT'(chan_slot.doppler[2]) << chan_slot.doppler[1:0]));
  a_chan_read_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chan_read_en |-> int'(fetch_beat_r) < LANE_DEPTH);
`endif

endmodule
