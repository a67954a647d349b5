// Frequency buffer: four channels of divided bins, each bin stored with its
// own exponent. The largest bin of a block sets the block exponent, and every
// bin is rounded to it on the way out, so the scheduler reads 18-bit values
// with the block peak at half scale. Bin k of a channel sits in bank
// (k + k / 256) mod 4 at word k / 4, so the four bins of a divider row and the
// four bins t + 256 j of an engine read beat each hit four different banks.
module lh_refdiv_fbuf
  import lh_pkg::*;
#(
    localparam int ROWS  = FFT_N / LANES,
    localparam int ROW_W = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_wr_en,
    input logic                               i_wr_first,
    input logic                               i_wr_last,
    input logic        [ CH_W-1:0]            i_wr_ch,
    input logic        [ROW_W-1:0]            i_wr_row,
    input lh_cplx_t    [LANES-1:0]            i_wr_mant,
    input logic        [LANES-1:0][EXP_W-1:0] i_wr_bin_exp,
    input logic signed [EXP_W-1:0]            i_wr_exp,
    input logic                               i_wr_blank,

    input  logic                                  i_fb_rd_en,
    input  logic        [  CH_W-1:0]              i_fb_rd_ch,
    input  logic        [BEAT_W-1:0]              i_fb_rd_beat,
    output lh_cplx_t    [ LANES-1:0]              o_fb_rd_data,
    output logic        [NUM_CH-1:0]              o_fb_full,
    output logic        [NUM_CH-1:0][SHIFT_W-1:0] o_fb_shift,
    output logic signed [NUM_CH-1:0][  EXP_W-1:0] o_fb_exp,
    output logic        [NUM_CH-1:0]              o_fb_blank,
    input  logic                                  i_fb_release,
    input  logic        [  CH_W-1:0]              i_fb_release_ch
);

  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = 2 * DATA_W + EXP_W;
  localparam int MAG_W = DATA_W - 1;
  localparam int KEY_W = EXP_W + MAG_W;
  localparam int HALF_SCALE_LOG2 = DATA_W - 2;
  localparam int DIFF_W = EXP_W + 1;
  localparam logic [EXP_W-1:0] ZERO_EXP = 8'h80;

  typedef struct packed {
    logic [EXP_W-1:0] exp;
    lh_cplx_t mant;
  } bin_word_t;

  // Round to nearest, ties to even, of value / 2**shift (shift >= 1)
  function automatic logic signed [DATA_W-1:0] round_shift(input logic signed [DATA_W-1:0] value,
                                                           input logic [4:0] shift);
    logic signed [DATA_W-1:0] floor_part;
    logic [DATA_W-1:0] rest;
    logic [DATA_W-1:0] half;
    floor_part = value >>> shift;
    rest = DATA_W'(value) & ((DATA_W'(1) << shift) - DATA_W'(1));
    half = DATA_W'(1) << (shift - 5'd1);
    if (rest > half || (rest == half && floor_part[0])) return floor_part + DATA_W'(1);
    return floor_part;
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [DATA_W-1:0] value);
    return value[DATA_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // Bank addressing
  logic [LANE_W-1:0] wr_quarter;
  logic [LANE_W-1:0] rd_phase;

  assign wr_quarter = i_wr_row[ROW_W-1-:LANE_W];
  assign rd_phase   = i_fb_rd_beat[LANE_W-1:0];

  bin_word_t [NUM_CH-1:0][LANES-1:0] bank_rdata;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      logic write_here;
      logic read_here;
      logic [LANE_W-1:0] wr_lane;
      logic [LANE_W-1:0] rd_lane;
      logic [ROW_W-1:0] rd_addr;
      bin_word_t wr_word;

      assign write_here = i_wr_en && (i_wr_ch == CH_W'(ch));
      assign read_here = i_fb_rd_en && (i_fb_rd_ch == CH_W'(ch));
      assign wr_lane = LANE_W'(bank) - wr_quarter;
      assign rd_lane = LANE_W'(bank) - rd_phase;
      assign rd_addr = {rd_lane, i_fb_rd_beat[BEAT_W-1:LANE_W]};
      assign wr_word = '{exp: i_wr_bin_exp[wr_lane], mant: i_wr_mant[wr_lane]};

      lh_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ce   (write_here || read_here),
          .i_we   (write_here),
          .i_addr (write_here ? i_wr_row : rd_addr),
          .i_wdata(wr_word),
          .o_rdata(bank_rdata[ch][bank])
      );
    end
  end

  // Channel status
  logic [NUM_CH-1:0] full_r;
  logic [NUM_CH-1:0][SHIFT_W-1:0] shift_r;
  logic signed [NUM_CH-1:0][EXP_W-1:0] exp_r;
  logic [NUM_CH-1:0][EXP_W-1:0] block_exp_r;
  logic [NUM_CH-1:0] blank_r;

  // Read return: lane j from bank (t + j) mod 4, rounded to the block exponent
  logic [CH_W-1:0] rd_ch_r;
  logic [LANE_W-1:0] rd_phase_r;

  always_ff @(posedge i_clk) begin
    if (i_fb_rd_en) begin
      rd_ch_r <= i_fb_rd_ch;
      rd_phase_r <= rd_phase;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bin_word_t word;
      logic signed [DIFF_W-1:0] diff;
      word = bank_rdata[rd_ch_r][LANE_W'(lane)+rd_phase_r];
      diff = DIFF_W'($signed(block_exp_r[rd_ch_r])) - DIFF_W'($signed(word.exp));
      if (diff == '0) begin
        o_fb_rd_data[lane] <= word.mant;
      end else if (diff > DIFF_W'(HALF_SCALE_LOG2)) begin
        o_fb_rd_data[lane] <= '0;
      end else begin
        o_fb_rd_data[lane].i <= round_shift(word.mant.i, 5'(diff));
        o_fb_rd_data[lane].q <= round_shift(word.mant.q, 5'(diff));
      end
    end
  end

  // Bin keys, ordered by exponent and then by the larger mantissa
  logic [LANES-1:0][KEY_W-1:0] lane_key;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] larger;
      larger = magnitude(i_wr_mant[lane].i);
      if (magnitude(i_wr_mant[lane].q) > larger) larger = magnitude(i_wr_mant[lane].q);
      lane_key[lane] = {i_wr_bin_exp[lane] ^ ZERO_EXP, larger};
    end
  end

  logic key_valid_r;
  logic key_first_r;
  logic key_last_r;
  logic [CH_W-1:0] key_ch_r;
  logic signed [EXP_W-1:0] key_exp_r;
  logic key_blank_r;
  logic [LANES-1:0][KEY_W-1:0] lane_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) key_valid_r <= 1'b0;
    else key_valid_r <= i_wr_en;
  end

  always_ff @(posedge i_clk) begin
    key_first_r <= i_wr_first;
    key_last_r <= i_wr_last;
    key_ch_r <= i_wr_ch;
    key_exp_r <= i_wr_exp;
    key_blank_r <= i_wr_blank;
    lane_key_r <= lane_key;
  end

  // Beat peak as a two-level tree
  logic [KEY_W-1:0] pair_key_low;
  logic [KEY_W-1:0] pair_key_high;
  logic [KEY_W-1:0] beat_key;

  assign pair_key_low = (lane_key_r[1] > lane_key_r[0]) ? lane_key_r[1] : lane_key_r[0];
  assign pair_key_high = (lane_key_r[3] > lane_key_r[2]) ? lane_key_r[3] : lane_key_r[2];
  assign beat_key = (pair_key_high > pair_key_low) ? pair_key_high : pair_key_low;

  logic peak_valid_r;
  logic peak_first_r;
  logic peak_last_r;
  logic [CH_W-1:0] peak_ch_r;
  logic signed [EXP_W-1:0] peak_exp_r;
  logic peak_blank_r;
  logic [KEY_W-1:0] beat_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) peak_valid_r <= 1'b0;
    else peak_valid_r <= key_valid_r;
  end

  always_ff @(posedge i_clk) begin
    peak_first_r <= key_first_r;
    peak_last_r <= key_last_r;
    peak_ch_r <= key_ch_r;
    peak_exp_r <= key_exp_r;
    peak_blank_r <= key_blank_r;
    beat_key_r <= beat_key;
  end

  // Block peak
  logic [KEY_W-1:0] block_key_r;
  logic [KEY_W-1:0] block_key;
  logic done_r;
  logic [CH_W-1:0] done_ch_r;
  logic signed [EXP_W-1:0] done_exp_r;
  logic done_blank_r;

  always_comb begin
    block_key = beat_key_r;
    if (!peak_first_r && block_key_r > beat_key_r) block_key = block_key_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= 1'b0;
    else done_r <= peak_valid_r && peak_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (peak_valid_r) block_key_r <= block_key;
    done_ch_r <= peak_ch_r;
    done_exp_r <= peak_exp_r;
    done_blank_r <= peak_blank_r;
  end

  // Block exponent and entry shift: 2**15 < peak << shift <= 2**16
  logic [  MAG_W-1:0] block_peak;
  logic [  EXP_W-1:0] block_exp;
  logic [SHIFT_W-1:0] entry_shift;

  assign block_peak = block_key_r[MAG_W-1:0];
  assign block_exp  = (block_peak == '0) ? '0 : block_key_r[KEY_W-1-:EXP_W] ^ ZERO_EXP;

  always_comb begin
    logic [MAG_W-1:0] below;
    int length;
    below  = block_peak - 1'b1;
    length = 0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (below[bit_index]) length = bit_index + 1;
    end
    if (block_peak == '0 || length > HALF_SCALE_LOG2) entry_shift = '0;
    else entry_shift = SHIFT_W'(HALF_SCALE_LOG2 - length);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (done_r && done_ch_r == CH_W'(ch)) full_r[ch] <= 1'b1;
        else if (i_fb_release && i_fb_release_ch == CH_W'(ch)) full_r[ch] <= 1'b0;
      end
    end
  end

  // A block with nothing left after masking (zero power, level errors, zero
  // scales or coefficients) is blank, so it cannot raise the frame exponent
  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (done_r && done_ch_r == CH_W'(ch)) begin
        shift_r[ch] <= entry_shift;
        exp_r[ch] <= done_exp_r + block_exp;
        block_exp_r[ch] <= block_exp;
        blank_r[ch] <= done_blank_r || (block_peak == '0);
      end
    end
  end

  assign o_fb_full  = full_r;
  assign o_fb_shift = shift_r;
  assign o_fb_exp   = exp_r;
  assign o_fb_blank = blank_r;

`ifndef SYNTHESIS
  a_write_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !full_r[i_wr_ch]);
  a_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_rd_en |-> full_r[i_fb_rd_ch]);
  a_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en && i_fb_rd_en |-> i_wr_ch != i_fb_rd_ch);
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fb_release |-> full_r[i_fb_release_ch]);

  // A bin never needs more than its own mantissa at the block exponent
  a_peak_normalised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r && block_peak != '0
      |-> block_peak >= MAG_W'(1 << (HALF_SCALE_LOG2 - 1)) && block_peak <= MAG_W'(1 << HALF_SCALE_LOG2));
  a_exp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> (EXP_W + 1)'(done_exp_r) + (EXP_W + 1)'($signed(
      block_exp
  )) == (EXP_W + 1)'($signed(
      done_exp_r + block_exp
  )));
`endif

`ifndef SYNTHESIS
  // Ownership: a channel is the writer's until its block is complete and
  // the engine's from full to release, and a written block is full within
  // FULL_BOUND cycles
  localparam int FULL_BOUND = 3;

  logic [NUM_CH-1:0] written_r;
  logic [NUM_CH-1:0] in_block_r;
  logic [NUM_CH-1:0][2:0] full_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r   <= '0;
      in_block_r  <= '0;
      full_wait_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (i_wr_en && i_wr_ch == CH_W'(ch)) begin
          in_block_r[ch] <= !i_wr_last;
          if (i_wr_last) written_r[ch] <= 1'b1;
        end else if (i_fb_release && i_fb_release_ch == CH_W'(ch)) begin
          written_r[ch] <= 1'b0;
        end
        if (written_r[ch] && !full_r[ch] && full_wait_r[ch] != '1)
          full_wait_r[ch] <= full_wait_r[ch] + 1'b1;
        else full_wait_r[ch] <= '0;
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_owner_checks
    a_full_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r[ch] |-> written_r[ch]);
    a_full_not_in_block :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r[ch] |-> !in_block_r[ch]);
    a_full_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) full_wait_r[ch] <= 3'(FULL_BOUND));
  end
`endif

endmodule
