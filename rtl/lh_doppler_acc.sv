// Doppler power and channel accumulator
//
// The FFT output is squared and summed into one of two banks, selected by the
// parity of the range bin. A bank word holds the bins of two consecutive
// output slots (k and k + M/2), read on the even slot and written back three
// slots later on an odd slot, so the single-port bank sees one access per
// advance and the add still gets a stage of its own. A bank is full after the
// last word of channel 3 and is read out in natural Doppler order on the main
// clock, and the FFT stalls only when its next sample heads for a full bank.
module lh_doppler_acc
  import lh_pkg::*;
#(
    parameter  int IN_W    = 30,
    parameter  int COUNT_W = 20,
    parameter  int ACC_W   = 62,
    localparam int WORD_W  = 2 * ACC_W
) (
    input  logic                      i_clk,
    input  logic                      i_gclk,
    input  logic                      i_rst_n,
    input  logic                      i_adv,
    input  lh_flen_e                  i_flen,
    input  logic                      i_gen,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [COUNT_W-1:0] i_count,
    input  logic                      i_slot_gen,
    output logic                      o_stall,
    output logic                      o_stall_next,
    output logic                      o_done,
    input  logic                      i_rd_credit,
    output logic                      o_rd_issue,
    output logic                      o_rd_valid,
    output logic        [  ACC_W-1:0] o_rd_value,
    output logic        [RANGE_W-1:0] o_rd_bin,
    output logic        [  SYM_W-1:0] o_rd_doppler,
    output logic                      o_rd_row_last,
    output logic                      o_rd_frame_last
);

  localparam int SQ_W = 2 * IN_W - 1;
  localparam int POW_W = SQ_W + 1;
  localparam int WORD_AW = 8;
  localparam int NUM_BANKS = 2;

  // Frame geometry
  logic [COUNT_W-1:0] last_slot;
  logic [COUNT_W-1:0] total;

  always_comb begin
    case (i_flen)
      FLEN_128: begin
        last_slot = COUNT_W'(127);
        total = COUNT_W'(1 << 17);
      end
      FLEN_256: begin
        last_slot = COUNT_W'(255);
        total = COUNT_W'(1 << 18);
      end
      default: begin
        last_slot = COUNT_W'(511);
        total = COUNT_W'(1 << 19);
      end
    endcase
  end

  // Squares and output position
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic [COUNT_W-2:0] pos_r;
  logic p1_valid_r;
  logic [COUNT_W-1:0] pos;

  assign pos = i_count - last_slot;

  always_ff @(posedge i_gclk) begin
    if (i_adv) begin
      sq_re_r <= SQ_W'(i_re * i_re);
      sq_im_r <= SQ_W'(i_im * i_im);
      pos_r   <= pos[COUNT_W-2:0];
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else if (i_adv) p1_valid_r <= (i_slot_gen == i_gen) && (pos < total);
  end

  // Power and word decode
  logic [POW_W-1:0] pow_r;
  logic p2_valid_r;
  logic p2_odd_r;
  logic p2_bank_r;
  logic p2_first_ch_r;
  logic p2_row_end_r;
  logic p2_frame_end_r;
  logic [WORD_AW-1:0] p2_word_r;
  logic [WORD_AW-1:0] word;
  logic [CH_W-1:0] ch;
  logic [RANGE_W-1:0] bin;
  logic word_last;

  always_comb begin
    case (i_flen)
      FLEN_128: begin
        word = WORD_AW'(pos_r[6:1]);
        ch = pos_r[8:7];
        bin = pos_r[16:9];
        word_last = (pos_r[6:1] == '1);
      end
      FLEN_256: begin
        word = WORD_AW'(pos_r[7:1]);
        ch = pos_r[9:8];
        bin = pos_r[17:10];
        word_last = (pos_r[7:1] == '1);
      end
      default: begin
        word = pos_r[8:1];
        ch = pos_r[10:9];
        bin = pos_r[18:11];
        word_last = (pos_r[8:1] == '1);
      end
    endcase
  end

  always_ff @(posedge i_gclk) begin
    if (i_adv) begin
      pow_r <= POW_W'(sq_re_r) + POW_W'(sq_im_r);
      p2_odd_r <= pos_r[0];
      p2_bank_r <= bin[0];
      p2_first_ch_r <= (ch == '0);
      p2_row_end_r <= (ch == CH_W'(NUM_CH - 1)) && word_last;
      p2_frame_end_r <= (ch == CH_W'(NUM_CH - 1)) && word_last && (bin == '1);
      p2_word_r <= word;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) p2_valid_r <= 1'b0;
    else if (i_adv) p2_valid_r <= p1_valid_r;
  end

  // Bank state
  logic [NUM_BANKS-1:0] full_r;
  logic [WORD_W-1:0] bank_rdata[NUM_BANKS];

  assign o_stall = p2_valid_r && full_r[p2_bank_r];

  // Accumulator read data. The word read on the even slot is taken on the
  // next advance, which may come many free clocks later, and a bank may change
  // its read data on any edge after the read, so the word is kept in
  // acc_hold_r once its cycle has passed.
  logic acc_read;
  logic acc_fresh_r;
  logic [WORD_W-1:0] acc_hold_r;
  logic [WORD_W-1:0] acc_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_fresh_r <= 1'b0;
    else acc_fresh_r <= acc_read;
  end

  always_ff @(posedge i_clk) begin
    if (acc_fresh_r) acc_hold_r <= bank_rdata[p2_bank_r];
  end

  assign acc_rdata = acc_fresh_r ? bank_rdata[p2_bank_r] : acc_hold_r;

  // Pair assembly
  logic [POW_W-1:0] a1_pow_r;
  logic [WORD_W-1:0] b_old_r;
  logic [POW_W-1:0] b_lo_r;
  logic [POW_W-1:0] b_hi_r;
  logic [WORD_AW-1:0] b_word_r;
  logic b_bank_r;
  logic b_row_end_r;
  logic b_frame_end_r;
  logic b_valid_r;

  always_ff @(posedge i_gclk) begin
    if (i_adv) begin
      a1_pow_r <= pow_r;
      if (p2_odd_r) begin
        b_old_r <= p2_first_ch_r ? '0 : acc_rdata;
        b_lo_r <= a1_pow_r;
        b_hi_r <= pow_r;
        b_word_r <= p2_word_r;
        b_bank_r <= p2_bank_r;
        b_row_end_r <= p2_row_end_r;
        b_frame_end_r <= p2_frame_end_r;
      end
    end
  end

  // Channel sum
  logic [WORD_W-1:0] c_sum_r;
  logic [WORD_AW-1:0] c_word_r;
  logic c_bank_r;
  logic c_row_end_r;
  logic c_frame_end_r;
  logic c_valid_r;

  always_ff @(posedge i_gclk) begin
    if (i_adv) begin
      c_sum_r[ACC_W-1:0] <= b_old_r[ACC_W-1:0] + ACC_W'(b_lo_r);
      c_sum_r[WORD_W-1:ACC_W] <= b_old_r[WORD_W-1:ACC_W] + ACC_W'(b_hi_r);
      c_word_r <= b_word_r;
      c_bank_r <= b_bank_r;
      c_row_end_r <= b_row_end_r;
      c_frame_end_r <= b_frame_end_r;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else if (i_adv) begin
      b_valid_r <= p2_valid_r && p2_odd_r;
      c_valid_r <= b_valid_r;
    end
  end

  // Accumulator accesses
  logic acc_write;
  logic row_done;

  assign acc_read = i_adv && p2_valid_r && !p2_odd_r && !p2_first_ch_r;
  assign acc_write = i_adv && c_valid_r;
  assign row_done = acc_write && c_row_end_r;
  assign o_done = acc_write && c_frame_end_r;

  // Readout in natural Doppler order
  logic rd_bank_r;
  logic [SYM_W-1:0] rd_doppler_r;
  logic [RANGE_W-1:0] rd_bin_r;
  logic rd_issue;
  logic rd_row_last;
  logic [WORD_AW-1:0] rd_reversed;
  logic [WORD_AW-1:0] rd_word;
  logic rd_upper;

  always_comb begin
    for (int b = 0; b < WORD_AW; b++) rd_reversed[b] = rd_doppler_r[WORD_AW-1-b];
    case (i_flen)
      FLEN_128: begin
        rd_word = WORD_AW'(rd_reversed[WORD_AW-1:2] & 6'h3f);
        rd_upper = rd_doppler_r[6];
        rd_row_last = (rd_doppler_r == SYM_W'(127));
      end
      FLEN_256: begin
        rd_word = WORD_AW'(rd_reversed[WORD_AW-1:1] & 7'h7f);
        rd_upper = rd_doppler_r[7];
        rd_row_last = (rd_doppler_r == SYM_W'(255));
      end
      default: begin
        rd_word = rd_reversed;
        rd_upper = rd_doppler_r[8];
        rd_row_last = (rd_doppler_r == SYM_W'(511));
      end
    endcase
  end

  assign rd_issue   = full_r[rd_bank_r] && i_rd_credit;
  assign o_rd_issue = rd_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= 1'b0;
      rd_doppler_r <= '0;
      rd_bin_r <= '0;
    end else if (rd_issue) begin
      if (rd_row_last) begin
        rd_doppler_r <= '0;
        rd_bank_r <= !rd_bank_r;
        rd_bin_r <= rd_bin_r + 1'b1;
      end else begin
        rd_doppler_r <= rd_doppler_r + 1'b1;
      end
    end
  end

  logic [NUM_BANKS-1:0] full_nxt;

  always_comb begin
    full_nxt = full_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (row_done && c_bank_r == b[0]) full_nxt[b] = 1'b1;
      else if (rd_issue && rd_row_last && rd_bank_r == b[0]) full_nxt[b] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) full_r <= '0;
    else full_r <= full_nxt;
  end

  // Stall of the next cycle, so that the engine can decide its advance, and
  // its clock-gate request, one cycle ahead
  logic p2_valid_nxt;
  logic p2_bank_nxt;

  assign p2_valid_nxt = i_adv ? p1_valid_r : p2_valid_r;
  assign p2_bank_nxt  = i_adv ? bin[0] : p2_bank_r;
  assign o_stall_next = p2_valid_nxt && full_nxt[p2_bank_nxt];

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic read_here;
    logic write_here;
    logic drain_here;
    logic [WORD_AW-1:0] addr;

    assign read_here  = acc_read && (p2_bank_r == b[0]);
    assign write_here = acc_write && (c_bank_r == b[0]);
    assign drain_here = rd_issue && (rd_bank_r == b[0]);

    always_comb begin
      if (write_here) addr = c_word_r;
      else if (read_here) addr = p2_word_r;
      else addr = rd_word;
    end

    lh_ram_sp #(
        .DEPTH(1 << WORD_AW),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_ce   (read_here || write_here || drain_here),
        .i_we   (write_here),
        .i_addr (addr),
        .i_wdata(c_sum_r),
        .o_rdata(bank_rdata[b])
    );

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {read_here, write_here, drain_here}
    ))
    else $error("lh_doppler_acc: two accesses to bank %0d in one cycle", b);
`endif
  end

  // Readout data, one cycle after the read
  logic rd_valid_r;
  logic rd_upper_r;
  logic rd_data_bank_r;
  logic [RANGE_W-1:0] rd_bin_out_r;
  logic [SYM_W-1:0] rd_doppler_out_r;
  logic rd_row_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else rd_valid_r <= rd_issue;
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_upper_r <= rd_upper;
      rd_data_bank_r <= rd_bank_r;
      rd_bin_out_r <= rd_bin_r;
      rd_doppler_out_r <= rd_doppler_r;
      rd_row_last_r <= rd_row_last;
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_value = rd_upper_r ? bank_rdata[rd_data_bank_r][WORD_W-1:ACC_W]
                                 : bank_rdata[rd_data_bank_r][ACC_W-1:0];
  assign o_rd_bin = rd_bin_out_r;
  assign o_rd_doppler = rd_doppler_out_r;
  assign o_rd_row_last = rd_row_last_r;
  assign o_rd_frame_last = rd_row_last_r && (rd_bin_out_r == '1);

`ifndef SYNTHESIS
  a_no_write_to_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_write |-> !full_r[c_bank_r])
  else $error("lh_doppler_acc: write into a bank waiting for readout");

  a_no_read_of_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_read |-> !full_r[p2_bank_r])
  else $error("lh_doppler_acc: read of a bank waiting for readout");

  a_no_advance_on_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |-> !i_adv)
  else $error("lh_doppler_acc: advance while stalled");

  a_stall_foreseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_stall == $past(
      o_stall_next
  ))
  else $error("lh_doppler_acc: stall differs from the one foreseen a cycle earlier");
`endif

endmodule
