// Scheduler of the shared engine. Symbols are taken in framer order. A data
// symbol waits for its reference, runs FFT channel 0 to 3 from its symbol bank
// and then IFFT channel 0 to 3 from the frequency buffer, and a token passes to
// the corner turn once every earlier block has left the engine. Block reads
// are contiguous, so each block enters the engine as 256 back-to-back beats.
// After an abort every data symbol taken before the framer acknowledges the
// abort is dropped as a token.
module lh_xform_sched
  import lh_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_abort,
    input  logic                                        i_abort_ack,
    input  logic                                        i_sym_valid,
    output logic                                        o_sym_ready,
    input  lh_sym_info_t                                i_sym_info,
    output logic                                        o_sb_rd_en,
    output logic                                        o_sb_rd_bank,
    output logic         [       CH_W-1:0]              o_sb_rd_ch,
    output logic         [     BEAT_W-1:0]              o_sb_rd_beat,
    input  lh_sample_t   [      LANES-1:0]              i_sb_rd_data,
    output logic                                        o_bank_release,
    output logic                                        o_bank_release_id,
    output logic                                        o_need_valid,
    output logic         [RUN_FRAME_W-1:0]              o_need_frame,
    output logic         [      SYM_W-1:0]              o_need_sym,
    input  logic                                        i_ref_ready,
    input  logic                                        i_ref_lost,
    output logic                                        o_ref_take,
    output logic                                        o_fb_rd_en,
    output logic         [       CH_W-1:0]              o_fb_rd_ch,
    output logic         [     BEAT_W-1:0]              o_fb_rd_beat,
    input  lh_cplx_t     [      LANES-1:0]              i_fb_rd_data,
    input  logic         [     NUM_CH-1:0]              i_fb_full,
    input  logic         [     NUM_CH-1:0][SHIFT_W-1:0] i_fb_shift,
    input  logic signed  [     NUM_CH-1:0][  EXP_W-1:0] i_fb_exp,
    input  logic         [     NUM_CH-1:0]              i_fb_blank,
    output logic                                        o_fb_release,
    output logic         [       CH_W-1:0]              o_fb_release_ch,
    output logic                                        o_tok_valid,
    output lh_sym_tag_t                                 o_tok_tag,
    input  logic                                        i_stage_credit,
    output logic                                        o_eng_valid,
    output logic                                        o_eng_first,
    output lh_blk_tag_t                                 o_eng_tag,
    output lh_cplx_t     [      LANES-1:0]              o_eng_data,
    input  logic                                        i_eng_holding,
    input  logic                                        i_eng_holding_forward,
    output logic                                        o_gate_req,
    output logic                                        o_busy
);

  localparam int RD_LAT = SB_RD_LAT;
  localparam int CREDIT_W = $clog2(STAGE_GROUPS + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_BLOCK - 1);
  localparam logic [CH_W-1:0] LAST_CH = CH_W'(NUM_CH - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_NEED,
    ST_FFT,
    ST_IFFT_WAIT,
    ST_IFFT,
    ST_TOKEN,
    ST_FLUSH
  } state_e;

  // One read beat on its way from the buffers to the engine
  typedef struct packed {
    logic first;
    logic last;
    logic inverse;
    logic bank;
    logic [SHIFT_W-1:0] shift;
    lh_blk_tag_t tag;
  } read_t;

  state_e state_r, state_nxt;
  logic entry_valid_r;
  lh_sym_info_t entry_r;
  lh_sym_info_t cur_r, cur_nxt;
  logic abort_r;
  logic [CREDIT_W-1:0] credits_r;
  logic [CH_W-1:0] ch_r, ch_nxt;
  logic [BEAT_W-1:0] beat_r, beat_nxt;
  logic [SHIFT_W-1:0] ifft_shift_r;
  logic signed [EXP_W-1:0] ifft_exp_r;
  logic ifft_blank_r;

  logic take_entry;
  logic convert;
  logic start_fft;
  logic start_ifft;
  logic ifft_ready;
  logic group_first;
  logic credit_ok;
  logic take_credit;
  logic pipe_busy;
  logic drained;
  logic token_pass;
  logic flush_wanted;
  logic gate_req_r;
  logic fb_free;

  logic request_valid;
  read_t request;
  logic [RD_LAT-1:0] pipe_valid_r;
  read_t [RD_LAT-1:0] pipe_r;
  logic arrive_valid;
  read_t arrive;

  // One read pipeline serves both buffers
  if (SB_RD_LAT != FB_RD_LAT || SB_RD_LAT < 2) begin : g_latency_check
    $error("lh_xform_sched: buffer read latencies must match and be at least 2");
  end

  // Symbol announcements, one held at a time
  assign o_sym_ready = !entry_valid_r;
  assign take_entry  = (state_r == ST_IDLE) && entry_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) entry_valid_r <= 1'b0;
    else if (i_sym_valid && o_sym_ready) entry_valid_r <= 1'b1;
    else if (take_entry) entry_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_valid && o_sym_ready) entry_r <= i_sym_info;
  end

  // Conditions
  assign group_first = (cur_r.tag.sym[$clog2(GROUP_SYMS)-1:0] == '0) && !cur_r.tag.abort;
  assign credit_ok = !group_first || (credits_r != '0);
  assign fb_free = (i_fb_full == '0);
  assign ifft_ready = i_fb_full[ch_r] && ((ch_r != '0) || credit_ok);
  assign pipe_busy = o_eng_valid || (pipe_valid_r != '0);
  assign drained = !pipe_busy && !i_eng_holding;
  assign token_pass = (state_r == ST_TOKEN) && drained && credit_ok;
  assign start_ifft = (state_r == ST_IFFT_WAIT) && ifft_ready;
  assign take_credit = (token_pass || (start_ifft && (ch_r == '0))) && group_first;

  // Sequence of one symbol
  always_comb begin
    state_nxt = state_r;
    cur_nxt = cur_r;
    ch_nxt = ch_r;
    beat_nxt = beat_r;
    convert = 1'b0;
    start_fft = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (entry_valid_r) begin
          cur_nxt = entry_r;
          if (entry_r.tag.token || entry_r.tag.abort) begin
            state_nxt = ST_TOKEN;
          end else if (abort_r || i_abort) begin
            convert = 1'b1;
            cur_nxt.tag.token = 1'b1;
            state_nxt = ST_TOKEN;
          end else begin
            state_nxt = ST_NEED;
          end
        end
      end

      ST_NEED: begin
        if (abort_r || i_abort || i_ref_lost) begin
          convert = 1'b1;
          cur_nxt.tag.token = 1'b1;
          state_nxt = ST_TOKEN;
        end else if (i_ref_ready && fb_free) begin
          start_fft = 1'b1;
          ch_nxt = '0;
          beat_nxt = '0;
          state_nxt = ST_FFT;
        end
      end

      ST_FFT: begin
        beat_nxt = beat_r + 1'b1;
        if (beat_r == LAST_BEAT) begin
          ch_nxt = ch_r + 1'b1;
          if (ch_r == LAST_CH) state_nxt = ST_IFFT_WAIT;
        end
      end

      ST_IFFT_WAIT: begin
        if (ifft_ready) begin
          beat_nxt  = '0;
          state_nxt = ST_IFFT;
        end
      end

      ST_IFFT: begin
        beat_nxt = beat_r + 1'b1;
        if (beat_r == LAST_BEAT) begin
          ch_nxt = ch_r + 1'b1;
          if (ch_r != LAST_CH) state_nxt = ST_IFFT_WAIT;
          else if (cur_r.tag.last) state_nxt = ST_FLUSH;
          else state_nxt = ST_IDLE;
        end
      end

      ST_TOKEN: begin
        if (token_pass) state_nxt = ST_IDLE;
      end

      ST_FLUSH: begin
        if (drained) state_nxt = ST_IDLE;
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      ch_r <= '0;
      beat_r <= '0;
      abort_r <= 1'b0;
      credits_r <= CREDIT_W'(STAGE_GROUPS);
      o_tok_valid <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ch_r <= ch_nxt;
      beat_r <= beat_nxt;
      // The acknowledgement comes after every entry announced before the
      // abort, so an abort in its cycle still waits for its own.
      abort_r <= i_abort || (abort_r && !i_abort_ack);
      credits_r <= credits_r - CREDIT_W'(take_credit) + CREDIT_W'(i_stage_credit);
      o_tok_valid <= token_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_r <= cur_nxt;
    if (token_pass) o_tok_tag <= cur_r.tag;
    if (start_ifft) begin
      ifft_shift_r <= i_fb_shift[ch_r];
      ifft_exp_r   <= i_fb_exp[ch_r] - EXP_W'(i_fb_shift[ch_r]);
      ifft_blank_r <= i_fb_blank[ch_r];
    end
  end

  // Reference request, taken in the cycle the divider shows it ready
  assign o_need_valid = (state_r == ST_NEED) && !abort_r;
  assign o_ref_take   = start_fft;
  assign o_need_frame = cur_r.tag.frame;
  assign o_need_sym   = cur_r.tag.sym;

  // Buffer reads
  assign o_sb_rd_en   = (state_r == ST_FFT);
  assign o_sb_rd_bank = cur_r.bank;
  assign o_sb_rd_ch   = ch_r;
  assign o_sb_rd_beat = beat_r;
  assign o_fb_rd_en   = (state_r == ST_IFFT);
  assign o_fb_rd_ch   = ch_r;
  assign o_fb_rd_beat = beat_r;

  always_comb begin
    request_valid = o_sb_rd_en || o_fb_rd_en;
    request.bank = cur_r.bank;
    request.first = (beat_r == '0);
    request.last = (beat_r == LAST_BEAT);
    request.inverse = o_fb_rd_en;
    request.tag.ctx = cur_r.tag.ctx;
    request.tag.sym = cur_r.tag.sym;
    request.tag.ch = ch_r;
    request.tag.inverse = o_fb_rd_en;
    request.tag.last = cur_r.tag.last;
    if (o_fb_rd_en) begin
      request.shift = ifft_shift_r;
      request.tag.blank = ifft_blank_r;
      request.tag.exp = ifft_exp_r;
    end else begin
      request.shift = cur_r.shift[ch_r];
      request.tag.blank = 1'b0;
      request.tag.exp = -EXP_W'(cur_r.shift[ch_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pipe_valid_r <= '0;
    else pipe_valid_r <= {pipe_valid_r[RD_LAT-2:0], request_valid};
  end

  always_ff @(posedge i_clk) pipe_r <= {pipe_r[RD_LAT-2:0], request};

  assign arrive_valid = pipe_valid_r[RD_LAT-1];
  assign arrive = pipe_r[RD_LAT-1];

  // Entry shift into the engine input register
  lh_cplx_t [LANES-1:0] shifted;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lh_cplx_t value;
      if (arrive.inverse) begin
        value = i_fb_rd_data[lane];
      end else begin
        value.i = DATA_W'(i_sb_rd_data[lane].i);
        value.q = DATA_W'(i_sb_rd_data[lane].q);
      end
      shifted[lane].i = value.i <<< arrive.shift;
      shifted[lane].q = value.q <<< arrive.shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eng_valid <= 1'b0;
      o_eng_first <= 1'b0;
      o_bank_release <= 1'b0;
      o_fb_release <= 1'b0;
    end else begin
      o_eng_valid <= arrive_valid;
      o_eng_first <= arrive_valid && arrive.first;
      o_bank_release <= convert
          || (arrive_valid && arrive.last && !arrive.inverse && (arrive.tag.ch == LAST_CH));
      o_fb_release <= arrive_valid && arrive.last && arrive.inverse;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eng_tag <= arrive.tag;
    o_eng_data <= shifted;
    o_fb_release_ch <= arrive.tag.ch;
    o_bank_release_id <= convert ? cur_nxt.bank : arrive.bank;
  end

  // Engine clock. We flush only while something waits on the engine output (a
  // token, the end of a frame, an IFFT stalled on a staging credit or on an FFT
  // block still inside), never because a symbol or the divider is late. The
  // request is decided a cycle ahead from the beat arriving from the buffers
  // and registered, so the gate enable comes straight from a flop. A flush
  // costs one idle edge after the last block has left, because the holding
  // flag is seen a cycle late.
  assign flush_wanted = (state_r == ST_TOKEN) || (state_r == ST_FLUSH)
      || ((state_r == ST_IFFT_WAIT) && (((ch_r == '0) && !credit_ok)
      || (!i_fb_full[ch_r] && i_eng_holding_forward)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_req_r <= 1'b0;
    else gate_req_r <= arrive_valid || (flush_wanted && i_eng_holding);
  end

  assign o_gate_req = gate_req_r;

  assign o_busy = entry_valid_r || (state_r != ST_IDLE) || pipe_busy || i_eng_holding || o_tok_valid
      || abort_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_sym_valid && !o_sym_ready) |=> i_sym_valid)
  else $error("xform sched: symbol offer withdrawn");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ref_ready && i_ref_lost))
  else $error("xform sched: reference both ready and lost");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(STAGE_GROUPS))
  else $error("xform sched: more staging credits than groups");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_credit && credits_r == '0))
  else $error("xform sched: staging credit taken with none left");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(convert && arrive_valid && arrive.last && !arrive.inverse && (arrive.tag.ch == LAST_CH)))
  else $error("xform sched: two bank releases in one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tok_valid |-> !o_eng_valid && !i_eng_holding)
  else $error("xform sched: token passed with blocks in the engine");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eng_valid |-> o_gate_req)
  else $error("xform sched: beat fed without a gate request");

  // Abort handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_ack |-> abort_r)
  else $error("xform sched: abort acknowledged with no abort outstanding");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_ack |-> (o_sym_ready && !i_sym_valid))
  else $error("xform sched: abort acknowledged beside a symbol offer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_entry && entry_r.tag.abort) |-> abort_r)
  else $error("xform sched: abort entry after the abort was acknowledged");

  // Entry shift never wraps and leaves every component within half scale
  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry
    logic signed [63:0] wide_i;
    logic signed [63:0] wide_q;
    assign wide_i = 64'(arrive.inverse ? i_fb_rd_data[lane].i : i_sb_rd_data[lane].i) <<< arrive.shift;
    assign wide_q = 64'(arrive.inverse ? i_fb_rd_data[lane].q : i_sb_rd_data[lane].q) <<< arrive.shift;
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arrive_valid |-> ((wide_i <= 2 ** 16) && (wide_i >= -(2 ** 16)) && (wide_q <= 2 ** 16)
        && (wide_q >= -(2 ** 16))))
    else $error("xform sched: lane %0d above half scale after the entry shift", lane);
  end
`endif

endmodule
