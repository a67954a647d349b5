// Corner-turn stream side. Plays one bin pair out of the bin buffer in
// Doppler order (bin, then channel, then symbol), subtracts the clutter mean
// from processed samples and keeps dropped ones at zero. Reads are issued
// only when the output FIFO has room for them, so backpressure stalls the
// RAM and never drops a sample.
module lh_ctdma_stream
  import lh_pkg::*;
  import lh_ctdma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_pair_valid,
    output logic           o_pair_ready,
    input  lh_ctdma_pair_t i_pair,

    output logic                        o_bb_read,
    output logic                        o_bb_bank,
    output logic [  CH_W-1:0]           o_bb_ch,
    output logic [ BB_AW-1:0]           o_bb_addr,
    input  logic [NUM_CH-1:0][BB_W-1:0] i_bb_rdata,

    output logic           o_dop_valid,
    input  logic           i_dop_ready,
    output lh_dop_sample_t o_dop_data,
    output lh_dop_tag_t    o_dop_tag,

    output logic o_idle
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    lh_dop_tag_t tag;
    lh_dop_sample_t data;
  } out_t;

  logic active_r;
  lh_ctdma_pair_t pair_r;
  logic bin_r;
  logic [CH_W-1:0] ch_r;
  logic [SYM_W-1:0] sym_r;
  logic [SYM_W-1:0] last_sym;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_empty;
  logic issue;
  logic s1_valid_r;
  logic s2_valid_r;
  logic accept;

  assign last_sym = SYM_W'(flen_symbols(pair_r.flen) - 1);
  assign issue = active_r && (32'(out_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < OUT_DEPTH);
  assign o_pair_ready = !active_r && !s1_valid_r && !s2_valid_r;
  assign accept = i_pair_valid && o_pair_ready;

  // Read order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      bin_r    <= 1'b0;
      ch_r     <= '0;
      sym_r    <= '0;
    end else if (accept) begin
      active_r <= 1'b1;
      bin_r    <= 1'b0;
      ch_r     <= '0;
      sym_r    <= '0;
    end else if (issue) begin
      sym_r <= (sym_r == last_sym) ? '0 : sym_r + 1'b1;
      if (sym_r == last_sym) begin
        ch_r <= ch_r + 1'b1;
        if (ch_r == CH_W'(NUM_CH - 1)) begin
          bin_r <= 1'b1;
          if (bin_r) active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) pair_r <= i_pair;
  end

  assign o_bb_read = issue;
  assign o_bb_bank = pair_r.bank;
  assign o_bb_ch   = ch_r;
  assign o_bb_addr = {bin_r, sym_r};

  // Mean removal
  logic s1_bin_r;
  logic [CH_W-1:0] s1_ch_r;
  logic s1_first_r;
  logic s1_last_r;
  out_t s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_bin_r   <= bin_r;
    s1_ch_r    <= ch_r;
    s1_first_r <= (sym_r == '0);
    s1_last_r  <= (sym_r == last_sym);
  end

  always_ff @(posedge i_clk) begin
    logic [BB_W-1:0] word;
    lh_sample_t sample;
    lh_ctdma_mean_t mean;
    word   = i_bb_rdata[s1_ch_r];
    sample = word[2*SAMPLE_W-1:0];
    mean   = pair_r.mean[s1_bin_r][s1_ch_r];
    s2_r.tag.ctx <= pair_r.ctx;
    s2_r.tag.bin <= {pair_r.pair, s1_bin_r};
    s2_r.tag.ch <= s1_ch_r;
    s2_r.tag.first <= s1_first_r;
    s2_r.tag.last <= s1_last_r;
    if (word[BB_W-1]) begin
      s2_r.data.i <= (DOP_DATA_W'(sample.i) <<< DOP_FRAC_W) - DOP_DATA_W'(mean.i);
      s2_r.data.q <= (DOP_DATA_W'(sample.q) <<< DOP_FRAC_W) - DOP_DATA_W'(mean.q);
    end else begin
      s2_r.data <= '0;
    end
  end

  // Output FIFO
  out_t out_head;
  logic out_full;

  lh_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s2_valid_r),
      .i_wdata(s2_r),
      .i_pop  (o_dop_valid && i_dop_ready),
      .o_rdata(out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign o_dop_valid = !out_empty;
  assign o_dop_data = out_head.data;
  assign o_dop_tag = out_head.tag;
  assign o_idle = o_pair_ready && out_empty;

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> !out_full);

  a_dop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dop_valid && !i_dop_ready |=> o_dop_valid && $stable(
      o_dop_data
  ) && $stable(
      o_dop_tag
  ));
`endif

endmodule
