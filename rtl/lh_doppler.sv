// Doppler engine: slow-time window, Doppler FFT, power, channel sum, binary32
//
// Each frame record is passed on first, then every range bin arrives as four
// channels of M slow-time samples. Samples are windowed, transformed at one
// sample per advance and squared, the four channels are summed per Doppler
// bin, and each finished row leaves as binary32 cells in natural Doppler
// order. With the channel map on, every FFT output also leaves unchanged, in
// the FFT's order, through a short queue whose room is part of the advance
// decision. The FFT, window and accumulator pipeline sits on the gated clock and
// advances only when a sample (or, after the last one, a flush slot) is there
// and the accumulator bank it heads for is free. Samples wait one cycle in an
// input slot, so the advance is decided a cycle ahead and the gate request
// leaves a flop.
module lh_doppler
  import lh_pkg::*;
#(
    parameter bit CHAN_MAP_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input  logic         i_frame_valid,
    output logic         o_frame_ready,
    input  lh_be_frame_t i_frame,

    input  logic           i_in_valid,
    output logic           o_in_ready,
    input  lh_dop_sample_t i_in_data,
    input  lh_dop_tag_t    i_in_tag,

    input lh_ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,

    input  logic               i_tbl_valid,
    input  lh_tbl_req_t        i_tbl_req,
    output logic               o_tbl_ready,
    output logic        [15:0] o_tbl_rdata,

    output logic         o_frame_valid,
    input  logic         i_frame_ready,
    output lh_be_frame_t o_frame,

    output logic                      o_cell_valid,
    input  logic                      i_cell_ready,
    output logic         [CELL_W-1:0] o_cell_data,
    output lh_cell_tag_t              o_cell_tag,

    output logic           o_chan_valid,
    input  logic           i_chan_ready,
    output lh_chan_value_t o_chan_data,
    output lh_chan_tag_t   o_chan_tag,

    output logic o_gate_req,
    input  logic i_gate_en,
    output logic o_busy
);

  localparam int COUNT_W = 20;
  localparam int ENTRY_W = DOP_DATA_W;
  localparam int FFT_IN_W = ENTRY_W + 1;
  localparam int FFT_OUT_W = FFT_IN_W + 9;
  localparam int ACC_W = 2 * FFT_OUT_W + 2;
  localparam int EXP2_W = EXP_W + 2;
  localparam int WIN_DEPTH = 2 * M_MAX;
  localparam int WIN_AW = $clog2(WIN_DEPTH);
  localparam int SLOW_W = $clog2(M_MAX);
  localparam int WIN_FRAC_W = 16;
  localparam int WPROD_W = DOP_DATA_W + WIN_W + 1;
  localparam int CELL_TAG_W = $bits(lh_cell_tag_t);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int CHAN_DEPTH = 8;
  localparam int CHAN_CW = $clog2(CHAN_DEPTH + 1);
  localparam int CHAN_TAG_W = $bits(lh_chan_tag_t);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RECORD,
    ST_RUN
  } state_e;

  // Frame state
  state_e state_r;
  lh_be_frame_t frame_r;
  logic win_en_r;
  logic win_bank_r;
  logic chan_en_r;
  logic chan_block_next;
  logic gen_r;
  logic [COUNT_W-1:0] count_r;
  logic acc_done_r;
  logic [COUNT_W-1:0] total;
  logic in_full;
  logic stall;
  logic stall_next;
  logic acc_done;
  logic in_take;
  logic take;
  logic adv_r;
  logic adv;
  logic last_cell_out;
  logic cfg_win_en;
  logic cfg_win_bank;
  logic cfg_chan_en;

  always_comb begin
    case (frame_r.flen)
      FLEN_128: total = COUNT_W'(1 << 17);
      FLEN_256: total = COUNT_W'(1 << 18);
      default:  total = COUNT_W'(1 << 19);
    endcase
  end

  always_comb begin
    cfg_win_en   = 1'b0;
    cfg_win_bank = 1'b0;
    cfg_chan_en  = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_frame.ctx == CTX_W'(c)) begin
        cfg_win_en   = i_ctx_cfg[c].win_en;
        cfg_win_bank = i_ctx_cfg[c].win_bank;
        cfg_chan_en  = i_ctx_cfg[c].chan_en && CHAN_MAP_EN;
      end
    end
  end

  assign o_frame_ready = i_rst_n && (state_r == ST_IDLE);
  assign o_frame_valid = (state_r == ST_RECORD);
  assign o_frame = frame_r;
  assign o_busy = (state_r != ST_IDLE);

  // Input slot
  logic hold_valid_r;
  logic hold_valid_nxt;
  lh_dop_sample_t hold_data_r;

  // The slot counts as accepted, so the frame closes its input once the
  // sample in the slot is the last one
  assign in_full = (count_r >= total) || (hold_valid_r && count_r == total - 1'b1);
  assign o_in_ready = i_rst_n && (state_r == ST_RUN) && !in_full && (!hold_valid_r || adv);
  assign in_take = i_in_valid && o_in_ready;
  assign hold_valid_nxt = in_take || (hold_valid_r && !adv);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_valid_r <= 1'b0;
    else hold_valid_r <= hold_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (in_take) hold_data_r <= i_in_data;
  end

  // Advance, decided a cycle ahead. It moves the slot into the pipeline, or
  // after the last sample pushes a flush slot until the accumulator is done.
  // Leaving RUN needs the last cell out, which comes after the last advance,
  // so the next state does not enter here.
  logic count_end_next;
  logic acc_done_next;
  logic adv_nxt;

  assign count_end_next = (count_r >= total) || (adv && count_r == total - 1'b1);
  assign acc_done_next = acc_done_r || acc_done;
  assign adv_nxt = (state_r == ST_RUN) && !stall_next && !chan_block_next
      && (hold_valid_nxt || (count_end_next && !acc_done_next));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) adv_r <= 1'b0;
    else adv_r <= adv_nxt;
  end

  assign adv = adv_r;
  assign take = adv && hold_valid_r;
  assign o_gate_req = adv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      gen_r <= 1'b0;
      count_r <= '0;
      acc_done_r <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_frame_valid) state_r <= ST_RECORD;
        end
        ST_RECORD: begin
          if (i_frame_ready) begin
            state_r <= frame_r.headers_only ? ST_IDLE : ST_RUN;
            gen_r <= gen_r ^ !frame_r.headers_only;
            count_r <= '0;
            acc_done_r <= 1'b0;
          end
        end
        default: begin
          if (adv) count_r <= count_r + 1'b1;
          if (acc_done) acc_done_r <= 1'b1;
          if (last_cell_out) state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_frame_ready && i_frame_valid) begin
      frame_r <= i_frame;
      win_en_r <= cfg_win_en;
      win_bank_r <= cfg_win_bank;
      chan_en_r <= cfg_chan_en;
    end
  end

  // Clock gate
  logic gclk;

  lh_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_gate_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  // Window RAM and table port
  logic win_read;
  logic tbl_issue;
  logic tbl_done_r;
  logic tbl_read_r;
  logic [15:0] tbl_hold_r;
  logic win_fresh_r;
  logic [WIN_W-1:0] win_hold_r;
  logic [WIN_W-1:0] win_value;
  logic [WIN_W-1:0] win_rdata;
  logic [WIN_AW-1:0] win_addr;
  logic [SLOW_W-1:0] slow_mask;

  assign win_read  = take && win_en_r;
  assign tbl_issue = i_rst_n && i_tbl_valid && !win_read && !tbl_done_r;

  always_comb begin
    case (frame_r.flen)
      FLEN_128: slow_mask = SLOW_W'(127);
      FLEN_256: slow_mask = SLOW_W'(255);
      default:  slow_mask = SLOW_W'(511);
    endcase
  end

  assign win_addr = win_read ? {win_bank_r, count_r[SLOW_W-1:0] & slow_mask}
                             : {i_tbl_req.bank, i_tbl_req.index[SLOW_W-1:0]};

  lh_ram_sp #(
      .DEPTH(WIN_DEPTH),
      .WIDTH(WIN_W)
  ) u_window (
      .i_clk  (i_clk),
      .i_ce   (win_read || tbl_issue),
      .i_we   (tbl_issue && i_tbl_req.write),
      .i_addr (win_addr),
      .i_wdata(i_tbl_req.wdata),
      .o_rdata(win_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_done_r  <= 1'b0;
      tbl_read_r  <= 1'b0;
      win_fresh_r <= 1'b0;
    end else begin
      tbl_done_r  <= tbl_issue;
      tbl_read_r  <= tbl_issue && !i_tbl_req.write;
      win_fresh_r <= win_read;
    end
  end

  // A table read may replace the RAM output between two advances, so the
  // window word is kept here until the pipeline takes it.
  always_ff @(posedge i_clk) begin
    if (win_fresh_r) win_hold_r <= win_rdata;
    if (tbl_read_r) tbl_hold_r <= win_rdata;
  end

  assign win_value   = win_fresh_r ? win_rdata : win_hold_r;
  assign o_tbl_ready = i_rst_n && tbl_done_r;
  assign o_tbl_rdata = tbl_read_r ? win_rdata : tbl_hold_r;

  // Input slot
  logic signed [DOP_DATA_W-1:0] s0_re_r;
  logic signed [DOP_DATA_W-1:0] s0_im_r;
  logic s0_windowed_r;
  logic [COUNT_W-1:0] s0_count_r;
  logic s0_gen_r;

  always_ff @(posedge gclk) begin
    if (adv) begin
      s0_re_r <= hold_valid_r ? hold_data_r.i : '0;
      s0_im_r <= hold_valid_r ? hold_data_r.q : '0;
      s0_windowed_r <= win_en_r;
      s0_count_r <= count_r;
    end
  end

  // Window products
  logic signed [WPROD_W-1:0] s1_re_r;
  logic signed [WPROD_W-1:0] s1_im_r;
  logic signed [DOP_DATA_W-1:0] s1_raw_re_r;
  logic signed [DOP_DATA_W-1:0] s1_raw_im_r;
  logic s1_windowed_r;
  logic [COUNT_W-1:0] s1_count_r;
  logic s1_gen_r;
  logic signed [WIN_W:0] weight;

  assign weight = {1'b0, win_value};

  always_ff @(posedge gclk) begin
    if (adv) begin
      s1_re_r <= s0_re_r * weight;
      s1_im_r <= s0_im_r * weight;
      s1_raw_re_r <= s0_re_r;
      s1_raw_im_r <= s0_im_r;
      s1_windowed_r <= s0_windowed_r;
      s1_count_r <= s0_count_r;
    end
  end

  // Window rounding to a quarter LSB, ties to even, and a disabled window
  // passes the sample exactly
  function automatic logic signed [ENTRY_W-1:0] round_even(input logic signed [WPROD_W-1:0] value);
    logic signed [WPROD_W-WIN_FRAC_W-1:0] whole;
    whole = value[WPROD_W-1:WIN_FRAC_W];
    if (lh_round_pkg::round_up_even(whole[0], value[WIN_FRAC_W-1], |value[WIN_FRAC_W-2:0]))
      whole = whole + 1'b1;
    return ENTRY_W'(whole);
  endfunction

  logic signed [ENTRY_W-1:0] entry_re;
  logic signed [ENTRY_W-1:0] entry_im;
  logic signed [FFT_IN_W-1:0] s2_re_r;
  logic signed [FFT_IN_W-1:0] s2_im_r;
  logic [COUNT_W-1:0] s2_count_r;
  logic s2_gen_r;

  always_comb begin
    if (s1_windowed_r) begin
      entry_re = round_even(s1_re_r);
      entry_im = round_even(s1_im_r);
    end else begin
      entry_re = s1_raw_re_r;
      entry_im = s1_raw_im_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (adv) begin
      s2_re_r <= FFT_IN_W'(entry_re);
      s2_im_r <= FFT_IN_W'(entry_im);
      s2_count_r <= s1_count_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      s0_gen_r <= 1'b0;
      s1_gen_r <= 1'b0;
      s2_gen_r <= 1'b0;
    end else if (adv) begin
      s0_gen_r <= gen_r;
      s1_gen_r <= s0_gen_r;
      s2_gen_r <= s1_gen_r;
    end
  end

  // Transform
  logic signed [FFT_OUT_W-1:0] fft_re;
  logic signed [FFT_OUT_W-1:0] fft_im;
  logic [COUNT_W-1:0] fft_count;
  logic fft_gen;

  lh_doppler_fft #(
      .IN_W   (FFT_IN_W),
      .COUNT_W(COUNT_W)
  ) u_fft (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_adv  (adv),
      .i_flen (frame_r.flen),
      .i_re   (s2_re_r),
      .i_im   (s2_im_r),
      .i_count(s2_count_r),
      .i_gen  (s2_gen_r),
      .o_re   (fft_re),
      .o_im   (fft_im),
      .o_count(fft_count),
      .o_gen  (fft_gen)
  );

  // Channel map values. A value is pushed on each advance that carries an
  // output of the frame, so the advance a cycle ahead is allowed only while
  // the queue has room for it and for the one of the current advance.
  logic [COUNT_W-1:0] fft_last_slot;
  logic [COUNT_W-1:0] fft_pos;
  logic fft_in_frame;
  lh_chan_tag_t fft_tag;

  always_comb begin
    fft_tag.ctx = frame_r.ctx;
    case (frame_r.flen)
      FLEN_128: begin
        fft_last_slot = COUNT_W'(127);
        fft_tag.doppler = SYM_W'(fft_pos[6:0]);
        fft_tag.ch = fft_pos[8:7];
        fft_tag.bin = fft_pos[16:9];
        fft_tag.row_last = (fft_pos[6:0] == '1);
      end
      FLEN_256: begin
        fft_last_slot = COUNT_W'(255);
        fft_tag.doppler = SYM_W'(fft_pos[7:0]);
        fft_tag.ch = fft_pos[9:8];
        fft_tag.bin = fft_pos[17:10];
        fft_tag.row_last = (fft_pos[7:0] == '1);
      end
      default: begin
        fft_last_slot = COUNT_W'(511);
        fft_tag.doppler = fft_pos[8:0];
        fft_tag.ch = fft_pos[10:9];
        fft_tag.bin = fft_pos[18:11];
        fft_tag.row_last = (fft_pos[8:0] == '1);
      end
    endcase
    fft_tag.frame_last = fft_tag.row_last && (fft_tag.ch == '1) && (fft_tag.bin == '1);
  end

  assign fft_pos = fft_count - fft_last_slot;
  assign fft_in_frame = (fft_gen == gen_r) && (fft_pos < total);

  if (CHAN_MAP_EN) begin : g_chan
    logic chan_push;
    logic chan_pop;
    logic chan_empty;
    logic chan_full;
    logic [CHAN_CW-1:0] chan_count;

    assign chan_push = adv && chan_en_r && fft_in_frame;
    assign chan_pop = o_chan_valid && i_chan_ready;
    assign chan_block_next = chan_en_r && (int'(chan_count) + int'(adv) >= CHAN_DEPTH);

    lh_fifo #(
        .WIDTH(2 * CHAN_VALUE_W + CHAN_TAG_W),
        .DEPTH(CHAN_DEPTH)
    ) u_chan (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (chan_push),
        .i_wdata({fft_tag, CHAN_VALUE_W'(fft_im), CHAN_VALUE_W'(fft_re)}),
        .i_pop  (chan_pop),
        .o_rdata({o_chan_tag, o_chan_data}),
        .o_empty(chan_empty),
        .o_full (chan_full),
        .o_count(chan_count)
    );

    assign o_chan_valid = !chan_empty;

`ifndef SYNTHESIS
    a_chan_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_push |-> !chan_full)
    else $error("lh_doppler: channel map queue overflow");
`endif
  end else begin : g_no_chan
    logic unused_chan;

    assign unused_chan = ^{i_chan_ready, fft_tag, fft_in_frame, chan_en_r};
    assign chan_block_next = 1'b0;
    assign o_chan_valid = 1'b0;
    assign o_chan_data = '0;
    assign o_chan_tag = '0;
  end

  // Power and channel sum
  logic rd_credit;
  logic rd_issue;
  logic rd_valid;
  logic [ACC_W-1:0] rd_value;
  lh_cell_tag_t rd_tag;

  assign rd_tag.ctx = frame_r.ctx;

  lh_doppler_acc #(
      .IN_W   (FFT_OUT_W),
      .COUNT_W(COUNT_W),
      .ACC_W  (ACC_W)
  ) u_acc (
      .i_clk          (i_clk),
      .i_gclk         (gclk),
      .i_rst_n        (i_rst_n),
      .i_adv          (adv),
      .i_flen         (frame_r.flen),
      .i_gen          (gen_r),
      .i_re           (fft_re),
      .i_im           (fft_im),
      .i_count        (fft_count),
      .i_slot_gen     (fft_gen),
      .o_stall        (stall),
      .o_stall_next   (stall_next),
      .o_done         (acc_done),
      .i_rd_credit    (rd_credit),
      .o_rd_issue     (rd_issue),
      .o_rd_valid     (rd_valid),
      .o_rd_value     (rd_value),
      .o_rd_bin       (rd_tag.bin),
      .o_rd_doppler   (rd_tag.doppler),
      .o_rd_row_last  (rd_tag.row_last),
      .o_rd_frame_last(rd_tag.frame_last)
  );

  // Binary32 conversion
  logic cell_valid;
  logic [CELL_W-1:0] cell_data;
  logic [CELL_TAG_W-1:0] cell_tag;
  logic signed [EXP2_W-1:0] scale;

  // The power carries the two kept fraction bits of I and Q, so it is worth
  // 2^(2 * frame_exp - 4) per unit
  assign scale = (EXP2_W'(frame_r.frame_exp) <<< 1) - EXP2_W'(2 * DOP_FRAC_W);

  lh_float #(
      .VALUE_W(ACC_W),
      .EXP2_W (EXP2_W),
      .TAG_W  (CELL_TAG_W)
  ) u_float (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid),
      .i_value(rd_value),
      .i_scale(scale),
      .i_tag  (rd_tag),
      .o_valid(cell_valid),
      .o_data (cell_data),
      .o_tag  (cell_tag)
  );

  // Cell queue. Reads are issued only while the queue and the conversion
  // pipeline together hold fewer cells than the queue has room for.
  logic [OUT_CW-1:0] pending_r;
  logic out_empty;
  logic out_full;
  logic out_pop;
  logic [OUT_CW-1:0] out_count;
  logic [CELL_W+CELL_TAG_W-1:0] out_word;

  assign rd_credit = (pending_r < OUT_CW'(OUT_DEPTH));
  assign out_pop = o_cell_valid && i_cell_ready;
  assign last_cell_out = out_pop && o_cell_tag.frame_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_r + OUT_CW'(rd_issue) - OUT_CW'(out_pop);
  end

  lh_fifo #(
      .WIDTH(CELL_W + CELL_TAG_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cell_valid),
      .i_wdata({cell_tag, cell_data}),
      .i_pop  (out_pop),
      .o_rdata(out_word),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign o_cell_valid = !out_empty;
  assign o_cell_data  = out_word[CELL_W-1:0];
  assign o_cell_tag   = out_word[CELL_W+:CELL_TAG_W];

`ifndef SYNTHESIS
  logic [COUNT_W-2:0] in_index;
  logic [SLOW_W-1:0] slow_index;
  logic [RANGE_W-1:0] expected_bin;
  logic [CH_W-1:0] expected_ch;
  logic [SLOW_W-1:0] slow_last;

  // A sample taken now follows the one waiting in the slot
  assign in_index = (COUNT_W - 1)'(count_r + COUNT_W'(hold_valid_r));

  always_comb begin
    case (frame_r.flen)
      FLEN_128: begin
        slow_index = SLOW_W'(in_index[6:0]);
        expected_ch = in_index[8:7];
        expected_bin = in_index[16:9];
        slow_last = SLOW_W'(127);
      end
      FLEN_256: begin
        slow_index = SLOW_W'(in_index[7:0]);
        expected_ch = in_index[9:8];
        expected_bin = in_index[17:10];
        slow_last = SLOW_W'(255);
      end
      default: begin
        slow_index = in_index[8:0];
        expected_ch = in_index[10:9];
        expected_bin = in_index[18:11];
        slow_last = SLOW_W'(511);
      end
    endcase
  end

  a_sample_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take |-> i_in_tag.ctx == frame_r.ctx && i_in_tag.bin == expected_bin
               && i_in_tag.ch == expected_ch && i_in_tag.first == (slow_index == '0)
               && i_in_tag.last == (slow_index == slow_last))
  else $error("lh_doppler: sample tag out of order");

  a_record_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_valid && o_frame_ready |-> i_frame.flen != 2'd3 && i_frame.ctx < CTX_W'(NUM_CTX))
  else $error("lh_doppler: frame record with a reserved length or context");

  a_frame_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_valid && !i_frame_ready |=> o_frame_valid && $stable(
      o_frame
  ))
  else $error("lh_doppler: frame record dropped before it was taken");

  a_cell_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
      o_cell_data
  ) && $stable(
      o_cell_tag
  ))
  else $error("lh_doppler: cell dropped before it was taken");

  a_gate_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adv |-> i_gate_en || i_test_en)
  else $error("lh_doppler: advance with the gated clock stopped");

  a_advance_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adv |-> state_r == ST_RUN && !stall)
  else $error("lh_doppler: advance outside a frame or into a stall");

  a_flush_after_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adv && !hold_valid_r |-> count_r >= total)
  else $error("lh_doppler: flush slot before the last sample");

  a_cells_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid |-> state_r == ST_RUN)
  else $error("lh_doppler: cell outside a frame");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_valid |-> !out_full && out_count <= pending_r)
  else $error("lh_doppler: cell queue overflow");

  a_table_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tbl_issue |=> i_tbl_valid && o_tbl_ready)
  else $error("lh_doppler: table request withdrawn before it completed");
`endif

endmodule
