// Formal harness of the frequency buffer: divider writer and engine reader
module lh_refdiv_fbuf_formal
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Writer choices: start a symbol, send a beat, end the block
    input logic              i_wr_go,
    input logic              i_wr_beat,
    input logic              i_wr_end,
    input logic [BEAT_W-1:0] i_wr_row,

    // Reader choices
    input logic              i_rd_go,
    input logic [  CH_W-1:0] i_rd_ch,
    input logic [BEAT_W-1:0] i_rd_beat,
    input logic              i_release,
    input logic [  CH_W-1:0] i_release_ch
);

  // Writer: the four channels of a symbol in order, blocks of any length.
  // Like the scheduler, it starts a symbol only once every channel of the
  // previous one has been released.
  logic wr_active_r;
  logic [CH_W-1:0] wr_ch_r;
  logic wr_in_block_r;
  logic [NUM_CH-1:0] released_r;
  logic wr_en;
  logic wr_first;
  logic wr_last;
  logic fb_rd_en;
  logic fb_release;

  assign wr_en    = wr_active_r && i_wr_beat;
  assign wr_first = !wr_in_block_r;
  assign wr_last  = i_wr_end;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_ch_r <= '0;
      wr_in_block_r <= 1'b0;
      released_r <= '1;
    end else begin
      if (!wr_active_r && i_wr_go && released_r == '1) begin
        wr_active_r <= 1'b1;
        wr_ch_r <= '0;
        released_r <= '0;
      end else if (wr_en) begin
        wr_in_block_r <= !wr_last;
        if (wr_last) begin
          wr_ch_r <= wr_ch_r + 1'b1;
          if (wr_ch_r == CH_W'(NUM_CH - 1)) wr_active_r <= 1'b0;
        end
      end
      if (fb_release) released_r[i_release_ch] <= 1'b1;
    end
  end

  // Design under test
  lh_cplx_t [LANES-1:0] rd_data;
  logic [NUM_CH-1:0] full;
  logic [NUM_CH-1:0][SHIFT_W-1:0] shift;
  logic signed [NUM_CH-1:0][EXP_W-1:0] exp;
  logic [NUM_CH-1:0] blank;

  // The reader reads and releases only full channels, as the scheduler does
  assign fb_rd_en   = i_rd_go && full[i_rd_ch];
  assign fb_release = i_release && full[i_release_ch] && !(fb_rd_en && i_rd_ch == i_release_ch);

  lh_refdiv_fbuf u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_en        (wr_en),
      .i_wr_first     (wr_first),
      .i_wr_last      (wr_last),
      .i_wr_ch        (wr_ch_r),
      .i_wr_row       (i_wr_row),
      .i_wr_mant      ('0),
      .i_wr_bin_exp   ('0),
      .i_wr_exp       ('0),
      .i_wr_blank     (1'b0),
      .i_fb_rd_en     (fb_rd_en),
      .i_fb_rd_ch     (i_rd_ch),
      .i_fb_rd_beat   (i_rd_beat),
      .o_fb_rd_data   (rd_data),
      .o_fb_full      (full),
      .o_fb_shift     (shift),
      .o_fb_exp       (exp),
      .o_fb_blank     (blank),
      .i_fb_release   (fb_release),
      .i_fb_release_ch(i_release_ch)
  );

  // Blocks written and not yet released, per channel
  logic [NUM_CH-1:0] written_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (wr_en && wr_last && wr_ch_r == CH_W'(ch)) written_r[ch] <= 1'b1;
        else if (fb_release && i_release_ch == CH_W'(ch)) written_r[ch] <= 1'b0;
      end
    end
  end

  // Cycles a written block has waited to become full
  localparam int FULL_BOUND = 3;

  logic [NUM_CH-1:0][2:0] wait_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (written_r[ch] && !full[ch] && wait_r[ch] != '1) wait_r[ch] <= wait_r[ch] + 1'b1;
        else wait_r[ch] <= '0;
      end
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // A channel owned by the engine (full) is never written
      if (wr_en) assert (!full[wr_ch_r]);

      // Full only for a channel whose block is written completely, and
      // never while a block of that channel is still coming in
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (full[ch]) assert (written_r[ch]);
        if (full[ch] && wr_active_r && wr_ch_r == CH_W'(ch)) assert (!wr_in_block_r);
      end

      // A written block is offered to the engine within FULL_BOUND cycles
      // of its last beat
      for (int ch = 0; ch < NUM_CH; ch++) begin
        assert (wait_r[ch] <= 3'(FULL_BOUND));
      end
    end
  end
`endif

endmodule
