// Corner-turn read side. Frames are taken in order once their tiles are
// acknowledged: we offer the frame record, then read each bin pair into one
// bank of the bin buffer while the stream side drains the other. Samples are
// aligned to the frame exponent on the way in and summed per bin and channel,
// and the clutter mean of each pair is formed before the pair is handed over.
module lh_ctdma_rd
  import lh_pkg::*;
  import lh_ctdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_done_valid,
    input lh_ctdma_frame_t i_done,

    input lh_ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input logic        [ ADDR_W-1:0] i_ct_base,

    output logic         o_frame_valid,
    input  logic         i_frame_ready,
    output lh_be_frame_t o_frame,

    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output lh_axi_req_t                  o_rd_req,
    input  logic                         i_r_valid,
    input  logic        [AXI_DATA_W-1:0] i_r_data,
    input  logic        [           1:0] i_r_resp,
    input  logic                         i_r_last,

    output logic                       o_exp_read,
    output logic          [ CTX_W-1:0] o_exp_ctx,
    output logic          [ SYM_W-1:0] o_exp_addr,
    input  lh_ctdma_exp_t [NUM_CH-1:0] i_exp_rdata,

    output logic                        o_bb_we,
    output logic                        o_bb_bank,
    output logic [ BB_AW-1:0]           o_bb_addr,
    output logic [NUM_CH-1:0][BB_W-1:0] o_bb_data,

    output logic           o_pair_valid,
    input  logic           i_pair_ready,
    output lh_ctdma_pair_t o_pair,
    input  logic           i_stream_idle,

    output logic             o_axi_err,
    output logic [CTX_W-1:0] o_axi_err_ctx,
    output logic             o_busy
);

  localparam int FRAME_FIFO_DEPTH = 4;
  localparam int BEAT_INDEX_W = SYM_W + 1;
  localparam int SHIFT_MAX = SAMPLE_W + 1;
  localparam int ALIGN_SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int MEAN_STEPS = 2 * NUM_CH * 2;
  localparam int RECIP_SPLIT = RECIP_W / 2;
  localparam int PART_W = SUM_W + RECIP_SPLIT + 1;
  localparam int PRODUCT_W = SUM_W + RECIP_W + 1;
  localparam int MEAN_SHIFT = RECIP_FRAC - DOP_FRAC_W;
  localparam int PAIRS = RANGE_BINS / 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_OFFER,
    ST_FILL,
    ST_MEAN,
    ST_HANDOFF
  } state_e;

  function automatic logic [BEAT_INDEX_W-1:0] last_beat(lh_flen_e flen);
    return BEAT_INDEX_W'(2 * flen_symbols(flen) - 1);
  endfunction

  // Frames waiting for the read side
  lh_ctdma_frame_t queue_head;
  logic queue_empty;
  logic queue_full;
  logic queue_pop;
  logic [$clog2(FRAME_FIFO_DEPTH+1)-1:0] queue_count;

  lh_fifo #(
      .WIDTH($bits(lh_ctdma_frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frame_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_done_valid),
      .i_wdata(i_done),
      .i_pop  (queue_pop),
      .o_rdata(queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queue_count)
  );

  // Frame sequencing
  state_e state_r;
  lh_ctdma_frame_t frame_r;
  logic clutter_r;
  logic [RANGE_W-2:0] pair_r;
  logic [ADDR_W-1:0] pair_addr_r;
  logic [ADDR_W-1:0] req_addr_r;
  logic [2:0] req_left_r;
  logic fill_done;
  logic mean_done;
  logic req_fire;
  logic pair_fire;
  logic [ADDR_W-1:0] pair_bytes;
  logic [2:0] pair_bursts;

  assign queue_pop = (state_r == ST_IDLE) && !queue_empty && i_stream_idle;
  assign req_fire  = o_rd_req_valid && i_rd_req_ready;
  assign pair_fire = o_pair_valid && i_pair_ready;

  always_comb begin
    case (frame_r.flen)
      FLEN_128: pair_bursts = 3'd1;
      FLEN_256: pair_bursts = 3'd2;
      default:  pair_bursts = 3'd4;
    endcase
    pair_bytes = ADDR_W'(pair_bursts) << 12;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      req_left_r <= '0;
    end else begin
      if (req_fire) req_left_r <= req_left_r - 1'b1;
      case (state_r)
        ST_IDLE: if (queue_pop) state_r <= ST_OFFER;
        ST_OFFER: begin
          if (i_frame_ready) begin
            state_r    <= frame_r.headers_only ? ST_IDLE : ST_FILL;
            req_left_r <= frame_r.headers_only ? '0 : pair_bursts;
          end
        end
        ST_FILL: if (fill_done) state_r <= ST_MEAN;
        ST_MEAN: if (mean_done) state_r <= ST_HANDOFF;
        ST_HANDOFF: begin
          if (pair_fire) begin
            state_r    <= (pair_r == (RANGE_W - 1)'(PAIRS - 1)) ? ST_IDLE : ST_FILL;
            req_left_r <= (pair_r == (RANGE_W - 1)'(PAIRS - 1)) ? '0 : pair_bursts;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      frame_r     <= queue_head;
      clutter_r   <= i_ctx_cfg[queue_head.ctx].clutter_en;
      pair_r      <= '0;
      pair_addr_r <= i_ct_base + (ADDR_W'(queue_head.ctx) << CTX_REGION_SHIFT);
    end
    if (state_r == ST_OFFER) req_addr_r <= pair_addr_r;
    else if (req_fire) req_addr_r <= req_addr_r + ADDR_W'(READ_BURST_BEATS * AXI_STRB_W);
    if (pair_fire) begin
      pair_r      <= pair_r + 1'b1;
      pair_addr_r <= pair_addr_r + pair_bytes;
      req_addr_r  <= pair_addr_r + pair_bytes;
    end
  end

  assign o_frame_valid = (state_r == ST_OFFER);
  assign o_frame.ctx = frame_r.ctx;
  assign o_frame.flen = frame_r.flen;
  assign o_frame.frame_exp = frame_r.stats.max_exp;
  assign o_frame.headers_only = frame_r.headers_only;

  assign o_rd_req_valid = (state_r == ST_FILL) && (req_left_r != '0);
  assign o_rd_req.addr = req_addr_r;
  assign o_rd_req.len = AXI_LEN_W'(READ_BURST_BEATS - 1);

  // Read beats and exponent lookup
  logic f0_valid_r;
  logic f0_error_r;
  logic [AXI_DATA_W-1:0] f0_data_r;
  logic [BEAT_INDEX_W-1:0] f0_index_r;
  logic [BEAT_INDEX_W-1:0] rx_index_r;
  logic burst_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f0_valid_r    <= 1'b0;
      rx_index_r    <= '0;
      burst_error_r <= 1'b0;
      o_axi_err     <= 1'b0;
    end else begin
      f0_valid_r <= i_r_valid;
      if (i_r_valid) begin
        rx_index_r    <= (rx_index_r == last_beat(frame_r.flen)) ? '0 : rx_index_r + 1'b1;
        burst_error_r <= !i_r_last && (burst_error_r || i_r_resp[1]);
      end
      o_axi_err <= i_r_valid && i_r_last && (burst_error_r || i_r_resp[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    f0_error_r    <= i_r_resp[1];
    f0_data_r     <= i_r_data;
    f0_index_r    <= rx_index_r;
    o_axi_err_ctx <= frame_r.ctx;
  end

  assign o_exp_read = f0_valid_r;
  assign o_exp_ctx  = frame_r.ctx;
  assign o_exp_addr = f0_index_r[BEAT_INDEX_W-1:1];

  // Shift amounts
  logic f1_valid_r;
  logic f1_error_r;
  logic [AXI_DATA_W-1:0] f1_data_r;
  logic [BEAT_INDEX_W-1:0] f1_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) f1_valid_r <= 1'b0;
    else f1_valid_r <= f0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    f1_error_r <= f0_error_r;
    f1_data_r  <= f0_data_r;
    f1_index_r <= f0_index_r;
  end

  logic f2_valid_r;
  logic f2_error_r;
  logic [AXI_DATA_W-1:0] f2_data_r;
  logic [BEAT_INDEX_W-1:0] f2_index_r;
  logic [NUM_CH-1:0] f2_entry_valid_r;
  logic [NUM_CH-1:0][ALIGN_SHIFT_W-1:0] f2_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) f2_valid_r <= 1'b0;
    else f2_valid_r <= f1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    f2_error_r <= f1_error_r;
    f2_data_r  <= f1_data_r;
    f2_index_r <= f1_index_r;
    for (int c = 0; c < NUM_CH; c++) begin
      logic signed [EXP_W:0] difference;
      difference = (EXP_W + 1)'(frame_r.stats.max_exp) - (EXP_W + 1)'(i_exp_rdata[c].exp);
      f2_entry_valid_r[c] <= i_exp_rdata[c].valid;
      f2_shift_r[c] <= (difference > (EXP_W + 1)'(SHIFT_MAX)) ? ALIGN_SHIFT_W'(SHIFT_MAX) :
          ALIGN_SHIFT_W'(difference);
    end
  end

  // Arithmetic shift, keeping guard and sticky bits
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] floor_value;
    logic guard;
    logic sticky;
  } shifted_t;

  function automatic shifted_t shift_right(logic signed [SAMPLE_W-1:0] value,
                                           logic [ALIGN_SHIFT_W-1:0] amount);
    shifted_t result;
    logic signed [2*SAMPLE_W+1:0] wide;
    logic [SAMPLE_W+1:0] below;
    wide = signed'({value, 2'b00, SAMPLE_W'(0)}) >>> amount;
    result.floor_value = wide[2*SAMPLE_W+1-:SAMPLE_W];
    below = wide[SAMPLE_W+1:0];
    result.guard = below[SAMPLE_W+1];
    result.sticky = |below[SAMPLE_W:0];
    return result;
  endfunction

  logic f3_valid_r;
  logic f3_error_r;
  logic [BEAT_INDEX_W-1:0] f3_index_r;
  logic [NUM_CH-1:0] f3_entry_valid_r;
  shifted_t [NUM_CH-1:0] f3_i_r;
  shifted_t [NUM_CH-1:0] f3_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) f3_valid_r <= 1'b0;
    else f3_valid_r <= f2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    f3_error_r       <= f2_error_r;
    f3_index_r       <= f2_index_r;
    f3_entry_valid_r <= f2_entry_valid_r;
    for (int c = 0; c < NUM_CH; c++) begin
      lh_sample_t sample;
      sample = f2_data_r[32*c+:32];
      f3_i_r[c] <= shift_right(sample.i, f2_shift_r[c]);
      f3_q_r[c] <= shift_right(sample.q, f2_shift_r[c]);
    end
  end

  // Rounding, bin buffer write
  function automatic logic signed [SAMPLE_W-1:0] round_shifted(shifted_t value);
    logic up;
    up = lh_round_pkg::round_up_even(value.floor_value[0], value.guard, value.sticky);
    return value.floor_value + SAMPLE_W'(up);
  endfunction

  logic f4_valid_r;
  logic [BEAT_INDEX_W-1:0] f4_index_r;
  lh_sample_t [NUM_CH-1:0] f4_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f4_valid_r <= 1'b0;
      o_bb_we    <= 1'b0;
    end else begin
      f4_valid_r <= f3_valid_r;
      o_bb_we    <= f3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f4_index_r <= f3_index_r;
    o_bb_bank  <= pair_r[0];
    o_bb_addr  <= {f3_index_r[0], f3_index_r[BEAT_INDEX_W-1:1]};
    for (int c = 0; c < NUM_CH; c++) begin
      lh_sample_t aligned;
      aligned.i = round_shifted(f3_i_r[c]);
      aligned.q = round_shifted(f3_q_r[c]);
      if (!f3_entry_valid_r[c] || f3_error_r) aligned = '0;
      f4_sample_r[c] <= aligned;
      o_bb_data[c]   <= {f3_entry_valid_r[c], aligned};
    end
  end

  // Sums per bin and channel
  logic signed [1:0][NUM_CH-1:0][SUM_W-1:0] sum_i_r;
  logic signed [1:0][NUM_CH-1:0][SUM_W-1:0] sum_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pair_fire) begin
      sum_i_r <= '0;
      sum_q_r <= '0;
    end else if (f4_valid_r) begin
      for (int c = 0; c < NUM_CH; c++) begin
        sum_i_r[f4_index_r[0]][c] <= sum_i_r[f4_index_r[0]][c] + SUM_W'(signed'(f4_sample_r[c].i));
        sum_q_r[f4_index_r[0]][c] <= sum_q_r[f4_index_r[0]][c] + SUM_W'(signed'(f4_sample_r[c].q));
      end
    end
  end

  assign fill_done = (state_r == ST_FILL) && f4_valid_r && (f4_index_r == last_beat(frame_r.flen));

  // Clutter mean: sum times round(2^25 / N), in four stages per value, kept
  // to a quarter LSB. A mean rounded to whole LSBs leaves up to N / 2 LSB at
  // Doppler 0, which is above the channel map's error bound in clutter scenes.
  // Step index is {bin, channel, component}.
  logic [$clog2(MEAN_STEPS)-1:0] step_r;
  logic step_valid_r;
  logic m1_valid_r;
  logic m2_valid_r;
  logic m3_valid_r;
  logic [$clog2(MEAN_STEPS)-1:0] m1_step_r;
  logic [$clog2(MEAN_STEPS)-1:0] m2_step_r;
  logic [$clog2(MEAN_STEPS)-1:0] m3_step_r;
  logic signed [SUM_W-1:0] m1_sum_r;
  logic signed [PART_W-1:0] m2_high_r;
  logic signed [PART_W-1:0] m2_low_r;
  logic signed [PRODUCT_W-1:0] m3_product_r;
  logic [RECIP_W-1:0] recip;
  logic [CH_W-1:0] step_ch;
  lh_ctdma_mean_t [1:0][NUM_CH-1:0] mean_r;

  assign step_ch = step_r[CH_W:1];

  lh_ctdma_recip u_recip (
      .i_clk  (i_clk),
      .i_count(frame_r.stats.count[step_ch]),
      .o_recip(recip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= '0;
      step_valid_r <= 1'b0;
      m1_valid_r   <= 1'b0;
      m2_valid_r   <= 1'b0;
      m3_valid_r   <= 1'b0;
    end else begin
      if (fill_done) step_valid_r <= 1'b1;
      else if (step_r == $bits(step_r)'(MEAN_STEPS - 1)) step_valid_r <= 1'b0;
      if (step_valid_r) step_r <= step_r + 1'b1;
      m1_valid_r <= step_valid_r;
      m2_valid_r <= m1_valid_r;
      m3_valid_r <= m2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic bin;
    logic [CH_W-1:0] ch;
    bin = step_r[CH_W+1];
    ch  = step_r[CH_W:1];
    m1_step_r    <= step_r;
    m1_sum_r     <= step_r[0] ? sum_q_r[bin][ch] : sum_i_r[bin][ch];
    m2_step_r    <= m1_step_r;
    m2_high_r    <= m1_sum_r * signed'({1'b0, recip[RECIP_W-1:RECIP_SPLIT]});
    m2_low_r     <= m1_sum_r * signed'({1'b0, recip[RECIP_SPLIT-1:0]});
    m3_step_r    <= m2_step_r;
    m3_product_r <= (PRODUCT_W'(m2_high_r) <<< RECIP_SPLIT) + PRODUCT_W'(m2_low_r);
  end

  always_ff @(posedge i_clk) begin
    if (m3_valid_r) begin
      logic signed [MEAN_W-1:0] mean;
      logic signed [PRODUCT_W-MEAN_SHIFT-1:0] floor_value;
      logic [MEAN_SHIFT-1:0] fraction;
      logic up;
      floor_value = m3_product_r[PRODUCT_W-1:MEAN_SHIFT];
      fraction = m3_product_r[MEAN_SHIFT-1:0];
      up = lh_round_pkg::round_up_even(floor_value[0], fraction[MEAN_SHIFT-1],
                                       |fraction[MEAN_SHIFT-2:0]);
      mean = MEAN_W'(floor_value + $bits(floor_value)'(up));
      if (!clutter_r) mean = '0;
      if (m3_step_r[0]) mean_r[m3_step_r[CH_W+1]][m3_step_r[CH_W:1]].q <= mean;
      else mean_r[m3_step_r[CH_W+1]][m3_step_r[CH_W:1]].i <= mean;
    end
  end

  assign mean_done = m3_valid_r && (m3_step_r == $bits(m3_step_r)'(MEAN_STEPS - 1));

  // Hand the pair to the stream side
  assign o_pair_valid = (state_r == ST_HANDOFF);
  assign o_pair.bank = pair_r[0];
  assign o_pair.pair = pair_r;
  assign o_pair.ctx = frame_r.ctx;
  assign o_pair.flen = frame_r.flen;
  assign o_pair.mean = mean_r;

  assign o_busy = (state_r != ST_IDLE) || !queue_empty || f0_valid_r || f1_valid_r ||
      f2_valid_r || f3_valid_r || f4_valid_r || o_bb_we;

  logic unused_resp_bit;
  assign unused_resp_bit = i_r_resp[0];

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count <= 3'(FRAME_FIFO_DEPTH));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> !queue_full);

  a_beats_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> state_r == ST_FILL);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_req_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> o_rd_req.addr[11:0] == '0);

  a_frame_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_valid && !i_frame_ready |=> o_frame_valid && $stable(
      o_frame
  ));

  a_pair_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pair_valid && !i_pair_ready |=> o_pair_valid && $stable(
      o_pair
  ));
`endif

endmodule
