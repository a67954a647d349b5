// Symbol banks of the framer: two banks per channel, each four 256-word
// quarters so that one read returns samples t, t+256, t+512 and t+768. The
// framer writes one sample per channel per cycle through a register stage,
// and the same stage feeds a block-peak tracker that turns the largest I or Q
// magnitude of a symbol into its normalisation shift five cycles after the
// last sample.
module lh_ingest_bank
  import lh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_wr_en,
    input logic                    i_wr_bank,
    input logic       [ BIN_W-1:0] i_wr_addr,
    input lh_sample_t [NUM_CH-1:0] i_wr_data,
    input logic                    i_wr_first,
    input logic                    i_wr_last,

    output logic                           o_shift_valid,
    output logic [NUM_CH-1:0][SHIFT_W-1:0] o_shift,

    input  logic                    i_rd_en,
    input  logic                    i_rd_bank,
    input  logic       [  CH_W-1:0] i_rd_ch,
    input  logic       [BEAT_W-1:0] i_rd_beat,
    output lh_sample_t [ LANES-1:0] o_rd_data
);

  localparam int NUM_BANKS = 2;
  localparam int QUARTER_W = BIN_W - BEAT_W;
  localparam int MAG_W = SAMPLE_W;
  localparam int BITLEN_W = $clog2(MAG_W + 1);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(MAG_W);

  // Write stage
  logic wr_en_r;
  logic wr_bank_r;
  logic [BIN_W-1:0] wr_addr_r;
  lh_sample_t [NUM_CH-1:0] wr_data_r;
  logic wr_first_r;
  logic wr_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r    <= 1'b0;
      wr_first_r <= 1'b0;
      wr_last_r  <= 1'b0;
    end else begin
      wr_en_r    <= i_wr_en;
      wr_first_r <= i_wr_en && i_wr_first;
      wr_last_r  <= i_wr_en && i_wr_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      wr_bank_r <= i_wr_bank;
      wr_addr_r <= i_wr_addr;
      wr_data_r <= i_wr_data;
    end
  end

  // RAM array
  logic [NUM_CH-1:0][NUM_BANKS-1:0][LANES-1:0][SAMPLE_W*2-1:0] ram_rdata;
  logic [NUM_CH-1:0][NUM_BANKS-1:0] rd_sel;
  logic [NUM_BANKS-1:0][LANES-1:0] wr_sel;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign rd_sel[ch][bank] = i_rd_en && (i_rd_ch == CH_W'(ch)) && (i_rd_bank == 1'(bank));

      for (genvar quarter = 0; quarter < LANES; quarter++) begin : g_quarter
        logic ram_ce;
        logic [BEAT_W-1:0] ram_addr;

        if (ch == 0) begin : g_wr_sel
          assign wr_sel[bank][quarter] = wr_en_r && (wr_bank_r == 1'(bank)) &&
              (wr_addr_r[BIN_W-1-:QUARTER_W] == QUARTER_W'(quarter));
        end

        assign ram_ce   = rd_sel[ch][bank] || wr_sel[bank][quarter];
        assign ram_addr = wr_sel[bank][quarter] ? wr_addr_r[BEAT_W-1:0] : i_rd_beat;

        lh_ram_sp #(
            .DEPTH(BEATS_PER_BLOCK),
            .WIDTH(SAMPLE_W * 2)
        ) u_ram (
            .i_clk  (i_clk),
            .i_ce   (ram_ce),
            .i_we   (wr_sel[bank][quarter]),
            .i_addr (ram_addr),
            .i_wdata(wr_data_r[ch]),
            .o_rdata(ram_rdata[ch][bank][quarter])
        );
      end
    end
  end

  // Read select and output register
  logic rd_en_r;
  logic rd_bank_r;
  logic [CH_W-1:0] rd_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_en_r <= 1'b0;
    else rd_en_r <= i_rd_en;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_bank_r <= i_rd_bank;
      rd_ch_r   <= i_rd_ch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_rd_data[lane] <= ram_rdata[rd_ch_r][rd_bank_r][lane];
      end
    end
  end

  // Magnitudes
  logic [NUM_CH-1:0][MAG_W-1:0] mag_nxt;
  logic [NUM_CH-1:0][MAG_W-1:0] mag_r;
  logic mag_valid_r;
  logic mag_first_r;
  logic mag_last_r;

  function automatic logic [MAG_W-1:0] magnitude(logic signed [SAMPLE_W-1:0] value);
    // -32768 maps to 32768, which still fits the unsigned 16-bit result
    return value[SAMPLE_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [MAG_W-1:0] mag_i;
      logic [MAG_W-1:0] mag_q;
      mag_i = magnitude(wr_data_r[ch].i);
      mag_q = magnitude(wr_data_r[ch].q);
      mag_nxt[ch] = (mag_i > mag_q) ? mag_i : mag_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= 1'b0;
      mag_first_r <= 1'b0;
      mag_last_r  <= 1'b0;
    end else begin
      mag_valid_r <= wr_en_r;
      mag_first_r <= wr_first_r;
      mag_last_r  <= wr_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_en_r) mag_r <= mag_nxt;
  end

  // Running block peak
  logic [NUM_CH-1:0][MAG_W-1:0] peak_r;
  logic peak_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) peak_done_r <= 1'b0;
    else peak_done_r <= mag_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (mag_valid_r) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (mag_first_r || (mag_r[ch] > peak_r[ch])) peak_r[ch] <= mag_r[ch];
      end
    end
  end

  // Shift from peak
  // The largest s with peak << s <= 2**16 is 16 minus the bit length of
  // peak - 1, so we register the decrement before the priority encoder.
  logic [NUM_CH-1:0][MAG_W-1:0] peak_less_r;
  logic [NUM_CH-1:0] peak_zero_r;
  logic encode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) encode_r <= 1'b0;
    else encode_r <= peak_done_r;
  end

  always_ff @(posedge i_clk) begin
    if (peak_done_r) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        peak_less_r[ch] <= peak_r[ch] - 1'b1;
        peak_zero_r[ch] <= (peak_r[ch] == '0);
      end
    end
  end

  function automatic logic [BITLEN_W-1:0] bit_length(logic [MAG_W-1:0] value);
    logic [BITLEN_W-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) length = BITLEN_W'(bit_index + 1);
    end
    return length;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_shift_valid <= 1'b0;
    else o_shift_valid <= encode_r;
  end

  always_ff @(posedge i_clk) begin
    if (encode_r) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        o_shift[ch] <= peak_zero_r[ch] ? '0 : SHIFT_MAX - SHIFT_W'(bit_length(peak_less_r[ch]));
      end
    end
  end

`ifndef SYNTHESIS
  a_no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en && wr_en_r) |-> (i_rd_bank != wr_bank_r))
  else $error("lh_ingest_bank: read and write of one bank in one cycle");

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_shift_check
    a_shift_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shift_valid |-> o_shift[ch] <= SHIFT_MAX)
    else $error("lh_ingest_bank: shift out of range");
  end
`endif

endmodule
