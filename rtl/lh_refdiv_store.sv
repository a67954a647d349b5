// Reference store of the divider: takes the mapper stream, checks levels and
// packet length, and keeps up to four reference symbols in a ring of slots.
// Each slot remembers the run frame and symbol of its packet, and the oldest
// untaken slot is compared with the symbol the scheduler needs to answer
// ready, lost or drop. A taken slot stays busy until the datapath frees it.
// Packets of received frames that the framer skipped are checked and dropped
// without a slot, even while every slot is in use. Slots that a frame filled
// before it was skipped, and slots of symbols the scheduler passed as tokens,
// are freed when they reach the head.
module lh_refdiv_store
  import lh_pkg::*;
#(
    localparam int SLOTS  = 4,
    localparam int SLOT_W = 2,
    localparam int ROWS   = FFT_N / LANES,
    localparam int ROW_W  = $clog2(ROWS),
    localparam int WORD_W = LANES * 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_ref_tvalid,
    output logic        o_ref_tready,
    input  logic [31:0] i_ref_tdata,
    input  logic        i_ref_tlast,
    input  logic        i_ref_tuser,

    input logic i_enable,
    input logic i_abort,
    input logic i_framer_running,

    input logic                   i_skip_valid,
    input logic [RUN_FRAME_W-1:0] i_skip_frame,

    input logic                   i_tok_valid,
    input logic [RUN_FRAME_W-1:0] i_tok_frame,
    input logic [      SYM_W-1:0] i_tok_sym,

    input  logic                   i_need_valid,
    input  logic [RUN_FRAME_W-1:0] i_need_frame,
    input  logic [      SYM_W-1:0] i_need_sym,
    output logic                   o_ref_ready,
    output logic                   o_ref_lost,
    input  logic                   i_ref_take,
    output logic [     SLOT_W-1:0] o_take_slot,

    input logic              i_free,
    input logic [SLOT_W-1:0] i_free_slot,

    input  logic              i_rd_en,
    input  logic [SLOT_W-1:0] i_rd_slot,
    input  logic [ ROW_W-1:0] i_rd_row,
    output logic [WORD_W-1:0] o_rd_data,
    output logic [ SLOTS-1:0] o_slot_live,

    output logic o_ref_error
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_READY,
    SLOT_TAKEN
  } slot_state_e;

  typedef enum logic [1:0] {
    POS_BEFORE,
    POS_SAME,
    POS_AFTER
  } pos_order_e;

  localparam int BEAT_CNT_W = $clog2(FFT_N / 2);

  // Position of a over b, frames compared modulo 2**RUN_FRAME_W
  function automatic pos_order_e compare_pos(
      input logic [RUN_FRAME_W-1:0] frame_a, input logic [SYM_W-1:0] sym_a,
      input logic [RUN_FRAME_W-1:0] frame_b, input logic [SYM_W-1:0] sym_b);
    logic [RUN_FRAME_W-1:0] frame_diff;
    frame_diff = frame_a - frame_b;
    if (frame_diff[RUN_FRAME_W-1]) return POS_BEFORE;
    if (frame_diff != '0) return POS_AFTER;
    if (sym_a < sym_b) return POS_BEFORE;
    if (sym_a == sym_b) return POS_SAME;
    return POS_AFTER;
  endfunction

  // Zero-power and level-error subcarriers are stored as all zeros
  function automatic logic [15:0] clean_subcarrier(input lh_ref_sc_t sc);
    if (sc.code == '0 || (sc.i == '0 && sc.q == '0)) return '0;
    if (!sc.i[0] || !sc.q[0]) return '0;
    return sc;
  endfunction

  function automatic logic level_error(input lh_ref_sc_t sc);
    if (sc.code == '0 || (sc.i == '0 && sc.q == '0)) return 1'b0;
    return !sc.i[0] || !sc.q[0];
  endfunction

  slot_state_e [SLOTS-1:0] state_r, state_nxt;
  logic [SLOTS-1:0][RUN_FRAME_W-1:0] slot_frame_r, slot_frame_nxt;
  logic [SLOTS-1:0][SYM_W-1:0] slot_sym_r, slot_sym_nxt;
  logic [SLOTS-1:0] slot_live_r, slot_live_nxt;
  logic [SLOT_W-1:0] fill_ptr_r, fill_ptr_nxt;
  logic [SLOT_W-1:0] head_ptr_r, head_ptr_nxt;

  logic armed_r, armed_nxt;
  logic started_r, started_nxt;
  logic in_packet_r, in_packet_nxt;
  logic [BEAT_CNT_W-1:0] beat_r, beat_nxt;
  logic [RUN_FRAME_W-1:0] cur_frame_r, cur_frame_nxt;
  logic [SYM_W-1:0] cur_sym_r, cur_sym_nxt;
  logic level_err_r, level_err_nxt;
  logic live_r, live_nxt;
  logic error_r, error_nxt;
  logic discard_r, discard_nxt;
  logic enable_r;

  // Skipped received frames, one run of consecutive frame numbers
  logic skip_valid_r;
  logic [RUN_FRAME_W-1:0] skip_first_r;
  logic [RUN_FRAME_W-1:0] skip_last_r;
  logic [SLOTS-1:0] slot_dead_r, slot_dead_nxt;

  function automatic logic frame_skipped(input logic [RUN_FRAME_W-1:0] frame);
    return skip_valid_r && (RUN_FRAME_W'(frame - skip_first_r) <=
                            RUN_FRAME_W'(skip_last_r - skip_first_r));
  endfunction

  // Last symbol the scheduler passed as a token. Tokens count only after a
  // need of the current run, because tokens of an aborted run can still pass
  // after ENABLE rises again.
  logic tok_armed_r;
  logic passed_valid_r;
  logic [RUN_FRAME_W-1:0] passed_frame_r;
  logic [SYM_W-1:0] passed_sym_r;

  logic [31:0] low_half_r;
  logic wr_en_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [ROW_W-1:0] wr_row_r;
  logic [WORD_W-1:0] wr_data_r;

  // Stream acceptance
  logic enable_rise;
  logic any_taken;
  logic idle;
  logic storing;
  logic can_store;
  logic accept;
  logic flush;
  logic storing_beat;
  logic [BEAT_CNT_W-1:0] beat_index;
  lh_ref_sc_t sc_low, sc_high;
  logic [31:0] beat_clean;
  logic beat_level_err;
  logic beat_live;
  logic packet_start;
  logic [RUN_FRAME_W-1:0] new_frame;
  logic skip_same;
  logic skip_new;
  logic [RUN_FRAME_W-1:0] packet_frame;
  logic start_discard;
  logic beat_discard;

  assign enable_rise = i_enable && !enable_r;

  always_comb begin
    any_taken = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (state_r[slot] == SLOT_TAKEN) any_taken = 1'b1;
    end
  end

  // A taken slot also holds off idle, so a late reference at the end of a run
  // is not dropped in the gap between one take and the next need.
  assign idle = !i_enable && !i_framer_running && !i_need_valid && !any_taken;
  assign storing = started_r || armed_r;

  // A packet start is decided from registers, and TUSER only selects between
  // the current and the next frame, to keep the path from the port short.
  assign packet_start = !in_packet_r || i_ref_tuser;
  assign new_frame = started_r ? cur_frame_r + 1'b1 : '0;
  assign skip_same = frame_skipped(cur_frame_r);
  assign skip_new = frame_skipped(new_frame);
  assign packet_frame = i_ref_tuser ? new_frame : cur_frame_r;
  assign start_discard = i_ref_tuser ? skip_new : skip_same;
  assign beat_discard = packet_start ? start_discard : discard_r;

  // A discarded packet needs no slot. A TUSER that cuts a kept packet short
  // reuses that packet's slot.
  assign can_store = !packet_start || start_discard || (state_r[fill_ptr_r] == SLOT_FREE) ||
      (in_packet_r && !discard_r);

  always_comb begin
    o_ref_tready = 1'b0;
    if (i_rst_n && !enable_rise && !i_abort) begin
      o_ref_tready = idle || !storing || can_store;
    end
  end

  assign accept = i_ref_tvalid && o_ref_tready;
  assign flush = enable_rise || i_abort || idle;
  assign storing_beat = !flush && (started_r || (armed_r && i_ref_tuser));
  assign beat_index = (!in_packet_r || i_ref_tuser) ? '0 : beat_r + 1'b1;
  assign sc_low = i_ref_tdata[15:0];
  assign sc_high = i_ref_tdata[31:16];
  assign beat_clean = {clean_subcarrier(sc_high), clean_subcarrier(sc_low)};
  assign beat_level_err = level_error(sc_low) || level_error(sc_high);
  assign beat_live = (beat_clean[15:0] != '0) || (beat_clean[31:16] != '0);

  // Pairing with the scheduler
  logic head_ready;
  pos_order_e head_order;
  pos_order_e stream_order;
  logic head_passed;
  logic stream_passed;

  assign head_ready = (state_r[head_ptr_r] == SLOT_READY);
  assign head_order = compare_pos(
      slot_frame_r[head_ptr_r], slot_sym_r[head_ptr_r], i_need_frame, i_need_sym
  );
  assign stream_order = compare_pos(cur_frame_r, cur_sym_r, i_need_frame, i_need_sym);
  assign head_passed = passed_valid_r && (compare_pos(
      slot_frame_r[head_ptr_r], slot_sym_r[head_ptr_r], passed_frame_r, passed_sym_r
  ) != POS_AFTER);
  assign stream_passed = started_r && (compare_pos(
      cur_frame_r, cur_sym_r, passed_frame_r, passed_sym_r
  ) == POS_AFTER);

  always_comb begin
    o_ref_ready = 1'b0;
    o_ref_lost  = 1'b0;
    if (i_need_valid && !enable_rise && !i_abort) begin
      if (head_ready) begin
        o_ref_ready = (head_order == POS_SAME);
        o_ref_lost  = (head_order == POS_AFTER);
      end else if (!started_r) begin
        o_ref_lost = !armed_r;
      end else if (in_packet_r) begin
        o_ref_lost = (stream_order == POS_AFTER);
      end else begin
        o_ref_lost = (stream_order != POS_BEFORE);
      end
    end
  end

  assign o_take_slot = head_ptr_r;
  assign o_slot_live = slot_live_r;

  // Slot and packet state
  always_comb begin
    logic packet_end;
    logic packet_good;
    logic start_packet;

    state_nxt = state_r;
    slot_frame_nxt = slot_frame_r;
    slot_sym_nxt = slot_sym_r;
    slot_live_nxt = slot_live_r;
    fill_ptr_nxt = fill_ptr_r;
    head_ptr_nxt = head_ptr_r;
    armed_nxt = armed_r;
    started_nxt = started_r;
    in_packet_nxt = in_packet_r;
    beat_nxt = beat_r;
    cur_frame_nxt = cur_frame_r;
    cur_sym_nxt = cur_sym_r;
    level_err_nxt = level_err_r;
    live_nxt = live_r;
    discard_nxt = discard_r;
    slot_dead_nxt = slot_dead_r;
    error_nxt = 1'b0;

    // Slots of a frame that is skipped now
    if (i_skip_valid) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_frame_r[slot] == i_skip_frame) slot_dead_nxt[slot] = 1'b1;
      end
    end
    packet_end   = 1'b0;
    packet_good  = 1'b0;
    start_packet = 1'b0;

    // Datapath done with a slot
    if (i_free) state_nxt[i_free_slot] = SLOT_FREE;

    // Scheduler takes or passes the head
    if (i_ref_take) begin
      state_nxt[head_ptr_r] = SLOT_TAKEN;
      head_ptr_nxt = head_ptr_r + 1'b1;
    end else if (head_ready && ((i_need_valid && head_order == POS_BEFORE) ||
                                slot_dead_r[head_ptr_r] || head_passed)) begin
      state_nxt[head_ptr_r] = SLOT_FREE;
      head_ptr_nxt = head_ptr_r + 1'b1;
    end

    if (flush) begin
      // Untaken slots go, and so does a packet in progress
      if (enable_rise || i_abort) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (state_r[slot] == SLOT_READY || state_r[slot] == SLOT_FILLING) begin
            state_nxt[slot] = SLOT_FREE;
          end
        end
        head_ptr_nxt = fill_ptr_r;
      end else if (in_packet_r && !discard_r) begin
        state_nxt[fill_ptr_r] = SLOT_FREE;
      end
      armed_nxt = enable_rise;
      started_nxt = 1'b0;
      in_packet_nxt = 1'b0;
    end else if (accept && storing_beat) begin
      // A TUSER inside a packet cuts it short
      if (in_packet_r && i_ref_tuser) begin
        if (!discard_r) state_nxt[fill_ptr_r] = SLOT_FREE;
        error_nxt = 1'b1;
      end

      start_packet = packet_start;
      if (start_packet) begin
        if (i_ref_tuser) begin
          cur_frame_nxt = packet_frame;
          cur_sym_nxt   = '0;
        end else begin
          cur_sym_nxt = cur_sym_r + 1'b1;
        end
        if (!beat_discard) begin
          state_nxt[fill_ptr_r] = SLOT_FILLING;
          slot_frame_nxt[fill_ptr_r] = cur_frame_nxt;
          slot_sym_nxt[fill_ptr_r] = cur_sym_nxt;
          slot_dead_nxt[fill_ptr_r] = i_skip_valid && (cur_frame_nxt == i_skip_frame);
        end
        discard_nxt = beat_discard;
        armed_nxt = 1'b0;
        started_nxt = 1'b1;
        in_packet_nxt = 1'b1;
        level_err_nxt = beat_level_err;
        live_nxt = beat_live;
      end else begin
        level_err_nxt = level_err_r || beat_level_err;
        live_nxt = live_r || beat_live;
      end

      beat_nxt = beat_index;
      if (i_ref_tlast || beat_index == BEAT_CNT_W'(FFT_N / 2 - 1)) begin
        packet_end  = 1'b1;
        packet_good = i_ref_tlast && beat_index == BEAT_CNT_W'(FFT_N / 2 - 1);
      end

      // A dropped packet never took its slot, which stays free
      if (packet_end) begin
        in_packet_nxt = 1'b0;
        if (packet_good) begin
          if (!beat_discard) begin
            state_nxt[fill_ptr_r] = SLOT_READY;
            slot_live_nxt[fill_ptr_r] = live_nxt;
            fill_ptr_nxt = fill_ptr_r + 1'b1;
          end
          if (level_err_nxt) error_nxt = 1'b1;
        end else begin
          if (!beat_discard) state_nxt[fill_ptr_r] = SLOT_FREE;
          error_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {SLOTS{SLOT_FREE}};
      fill_ptr_r <= '0;
      head_ptr_r <= '0;
      armed_r <= 1'b0;
      started_r <= 1'b0;
      in_packet_r <= 1'b0;
      beat_r <= '0;
      cur_frame_r <= '0;
      cur_sym_r <= '0;
      level_err_r <= 1'b0;
      live_r <= 1'b0;
      error_r <= 1'b0;
      discard_r <= 1'b0;
      enable_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      fill_ptr_r <= fill_ptr_nxt;
      head_ptr_r <= head_ptr_nxt;
      armed_r <= armed_nxt;
      started_r <= started_nxt;
      in_packet_r <= in_packet_nxt;
      beat_r <= beat_nxt;
      cur_frame_r <= cur_frame_nxt;
      cur_sym_r <= cur_sym_nxt;
      level_err_r <= level_err_nxt;
      live_r <= live_nxt;
      error_r <= error_nxt;
      discard_r <= discard_nxt;
      enable_r <= i_enable;
    end
  end

  // Skipped frames are forgotten once the stream has passed them, because run
  // frame numbers wrap, and when a new run numbers its frames from 0 again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_valid_r <= 1'b0;
      skip_first_r <= '0;
      skip_last_r  <= '0;
    end else if (i_skip_valid) begin
      skip_valid_r <= 1'b1;
      skip_last_r  <= i_skip_frame;
      if (!skip_valid_r || i_skip_frame != skip_last_r + 1'b1) skip_first_r <= i_skip_frame;
    end else if (flush) begin
      if (enable_rise || i_abort) skip_valid_r <= 1'b0;
    end else if (accept && storing_beat && i_ref_tuser && packet_frame == skip_last_r + 1'b1) begin
      skip_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_dead_r <= '0;
    else slot_dead_r <= slot_dead_nxt;
  end

  // The passed position is forgotten once the stream is past it and no slot
  // at or before it is left, because run frame numbers wrap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_armed_r <= 1'b0;
      passed_valid_r <= 1'b0;
    end else if (enable_rise || i_abort) begin
      tok_armed_r <= 1'b0;
      passed_valid_r <= 1'b0;
    end else begin
      if (i_need_valid) tok_armed_r <= 1'b1;
      if (i_tok_valid && tok_armed_r) begin
        passed_valid_r <= 1'b1;
      end else if (stream_passed && !(head_ready && head_passed)) begin
        passed_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tok_valid && tok_armed_r) begin
      passed_frame_r <= i_tok_frame;
      passed_sym_r   <= i_tok_sym;
    end
  end

  // Slot tags are only read while the slot holds a packet
  always_ff @(posedge i_clk) begin
    slot_frame_r <= slot_frame_nxt;
    slot_sym_r   <= slot_sym_nxt;
    slot_live_r  <= slot_live_nxt;
  end

  assign o_ref_error = error_r;

  // Two beats make one RAM word of four bins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= accept && storing_beat && !beat_discard && beat_index[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && !beat_index[0]) low_half_r <= beat_clean;
    wr_slot_r <= fill_ptr_r;
    wr_row_r  <= ROW_W'(beat_index >> 1);
    wr_data_r <= {beat_clean, low_half_r};
  end

  // Slot RAMs
  logic [SLOTS-1:0][WORD_W-1:0] slot_rdata;
  logic [SLOT_W-1:0] rd_slot_r;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic write_here;
    logic read_here;
    assign write_here = wr_en_r && (wr_slot_r == SLOT_W'(slot));
    assign read_here  = i_rd_en && (i_rd_slot == SLOT_W'(slot));

    lh_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (write_here || read_here),
        .i_we   (write_here),
        .i_addr (write_here ? wr_row_r : i_rd_row),
        .i_wdata(wr_data_r),
        .o_rdata(slot_rdata[slot])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_slot_r <= i_rd_slot;
  end

  assign o_rd_data = slot_rdata[rd_slot_r];

`ifndef SYNTHESIS
  // Stream handshake
  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ref_tready);

  // Pairing
  a_take_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_take |-> o_ref_ready);
  a_ready_lost_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ref_ready && o_ref_lost));

  // A slot is read only while taken and written only while filling
  a_read_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> state_r[i_rd_slot] == SLOT_TAKEN);
  a_free_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> state_r[i_free_slot] == SLOT_TAKEN);
  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en_r && i_rd_en |-> wr_slot_r != i_rd_slot);
  a_start_on_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && storing_beat && packet_start && !beat_discard && !(in_packet_r && !discard_r)
      |-> state_r[fill_ptr_r] == SLOT_FREE);

  // Only a kept packet fills a slot, and only the one at the fill pointer
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_filling_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[slot] == SLOT_FILLING |->
        in_packet_r && !discard_r && fill_ptr_r == SLOT_W'(slot));
  end

  // A discarded packet leaves the slot at the fill pointer as it found it
  a_discard_keeps_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_packet_r && discard_r && !(accept && i_ref_tuser && !start_discard) &&
      !enable_rise && !i_abort && !(i_free && i_free_slot == fill_ptr_r) &&
      !(head_ptr_r == fill_ptr_r && head_ptr_nxt != head_ptr_r) |->
      state_nxt[fill_ptr_r] == state_r[fill_ptr_r]);

  // Packets of a skipped frame never wait for a slot
  a_discard_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ref_tvalid && storing && packet_start && start_discard && !enable_rise && !i_abort
      |-> o_ref_tready);

  // The scheduler needs only symbols after the last token, so a passed slot
  // never pairs and leaves the head in the next cycle
  pos_order_e need_order;
  assign need_order = compare_pos(i_need_frame, i_need_sym, passed_frame_r, passed_sym_r);

  a_need_after_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_need_valid && passed_valid_r |-> need_order == POS_AFTER);
  a_passed_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_ready |-> !head_passed);
  a_passed_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready && head_passed && !flush |-> head_ptr_nxt != head_ptr_r);
  a_ready_not_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_ready |-> !frame_skipped(
      i_need_frame
  ));
`endif

endmodule
