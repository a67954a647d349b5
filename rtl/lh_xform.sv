// Shared transform engine. The scheduler on the main clock feeds the FFT/IFFT
// pipeline, which runs on its own gated clock and only sees an edge in cycles
// where a beat is fed or the pipeline is flushed. The output registers hold
// between edges, so the output valid is qualified with the gate of the last edge.
module lh_xform
  import lh_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_test_en,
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
    output logic                                        o_eng_valid,
    output logic                                        o_eng_first,
    output logic                                        o_eng_last,
    output logic         [     BEAT_W-1:0]              o_eng_row,
    output lh_blk_tag_t                                 o_eng_tag,
    output lh_cplx_t     [      LANES-1:0]              o_eng_data,
    output logic                                        o_tok_valid,
    output lh_sym_tag_t                                 o_tok_tag,
    input  logic                                        i_stage_credit,
    output logic                                        o_gate_req,
    input  logic                                        i_gate_en,
    output logic                                        o_busy
);

  logic gclk;
  logic feed_valid;
  logic feed_first;
  lh_blk_tag_t feed_tag;
  lh_cplx_t [LANES-1:0] feed_data;
  logic holding;
  logic holding_forward;
  logic core_valid;
  logic edge_seen_r;

  lh_xform_sched u_sched (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_abort              (i_abort),
      .i_abort_ack          (i_abort_ack),
      .i_sym_valid          (i_sym_valid),
      .o_sym_ready          (o_sym_ready),
      .i_sym_info           (i_sym_info),
      .o_sb_rd_en           (o_sb_rd_en),
      .o_sb_rd_bank         (o_sb_rd_bank),
      .o_sb_rd_ch           (o_sb_rd_ch),
      .o_sb_rd_beat         (o_sb_rd_beat),
      .i_sb_rd_data         (i_sb_rd_data),
      .o_bank_release       (o_bank_release),
      .o_bank_release_id    (o_bank_release_id),
      .o_need_valid         (o_need_valid),
      .o_need_frame         (o_need_frame),
      .o_need_sym           (o_need_sym),
      .i_ref_ready          (i_ref_ready),
      .i_ref_lost           (i_ref_lost),
      .o_ref_take           (o_ref_take),
      .o_fb_rd_en           (o_fb_rd_en),
      .o_fb_rd_ch           (o_fb_rd_ch),
      .o_fb_rd_beat         (o_fb_rd_beat),
      .i_fb_rd_data         (i_fb_rd_data),
      .i_fb_full            (i_fb_full),
      .i_fb_shift           (i_fb_shift),
      .i_fb_exp             (i_fb_exp),
      .i_fb_blank           (i_fb_blank),
      .o_fb_release         (o_fb_release),
      .o_fb_release_ch      (o_fb_release_ch),
      .o_tok_valid          (o_tok_valid),
      .o_tok_tag            (o_tok_tag),
      .i_stage_credit       (i_stage_credit),
      .o_eng_valid          (feed_valid),
      .o_eng_first          (feed_first),
      .o_eng_tag            (feed_tag),
      .o_eng_data           (feed_data),
      .i_eng_holding        (holding),
      .i_eng_holding_forward(holding_forward),
      .o_gate_req           (o_gate_req),
      .o_busy               (o_busy)
  );

  lh_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_gate_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  lh_fft_core u_core (
      .i_clk            (gclk),
      .i_rst_n          (i_rst_n),
      .i_valid          (feed_valid),
      .i_first          (feed_first),
      .i_tag            (feed_tag),
      .i_data           (feed_data),
      .o_valid          (core_valid),
      .o_first          (o_eng_first),
      .o_last           (o_eng_last),
      .o_row            (o_eng_row),
      .o_tag            (o_eng_tag),
      .o_data           (o_eng_data),
      .o_holding        (holding),
      .o_holding_forward(holding_forward)
  );

  // A beat is new only in the cycle after an edge of the gated clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) edge_seen_r <= 1'b0;
    else edge_seen_r <= i_gate_en || i_test_en;
  end

  assign o_eng_valid = core_valid && edge_seen_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_valid |-> i_gate_en)
  else $error("xform: beat fed while the engine clock is off");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_req |-> i_gate_en)
  else $error("xform: gate request not granted");
`endif

endmodule
