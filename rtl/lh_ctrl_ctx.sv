// Frame contexts
//
// A frame start seen at channel 0's port takes the lowest free context in the
// next cycle, once an abort can no longer cancel it, and stores the
// configuration that applies to it, together with the frame sequence number
// and time stamp. The framer picks the context up when the frame's first
// sample has passed the skew FIFOs. While the frame
// is in flight the context collects its flags and dropped-symbol count, and it
// is released once every header writer has its B response. We also time each
// frame from its last accepted sample to the response of its final list
// header, or of its final map header in a build without the detector.
module lh_ctrl_ctx
  import lh_pkg::*;
#(
    parameter bit CFAR_EN = 1'b1,
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input lh_ctx_cfg_t i_next_cfg,
    input logic        i_abort,

    // Frame and symbol events
    input logic               i_port_start,
    input logic               i_port_cancel,
    input logic               i_frame_start,
    input logic [STAMP_W-1:0] i_frame_stamp,
    input logic               i_frame_end,
    input logic [  CTX_W-1:0] i_frame_end_ctx,
    input logic               i_sym_dropped,
    input logic [  CTX_W-1:0] i_sym_dropped_ctx,
    input logic               i_ct_axi_err,
    input logic [  CTX_W-1:0] i_ct_axi_err_ctx,
    input logic               i_map_axi_err,
    input logic [  CTX_W-1:0] i_map_axi_err_ctx,
    input logic               i_list_axi_err,
    input logic [  CTX_W-1:0] i_list_axi_err_ctx,
    input logic               i_list_overflow,
    input logic [  CTX_W-1:0] i_list_overflow_ctx,
    input logic               i_map_hdr_done,
    input logic [  CTX_W-1:0] i_map_hdr_done_ctx,
    input logic               i_list_hdr_done,
    input logic [  CTX_W-1:0] i_list_hdr_done_ctx,

    // Context state
    output logic                                o_ctx_free,
    output logic            [  CTX_W-1:0]       o_ctx_next,
    output lh_ctx_cfg_t     [NUM_CTX-1:0]       o_ctx_cfg,
    output lh_frame_flags_t [NUM_CTX-1:0]       o_ctx_flags,
    output logic            [NUM_CTX-1:0][15:0] o_ctx_dropped,
    output logic            [NUM_CTX-1:0]       o_live,
    output logic            [NUM_CTX-1:0]       o_live_next,
    output logic                                o_released,
    output logic                                o_start_taken,
    output logic                                o_start_skipped,
    output logic            [  SEQ_W-1:0]       o_frame_seq,
    output logic            [       31:0]       o_latency_last,
    output logic            [       31:0]       o_latency_max
);

  localparam int LAT_W = 32;

  logic [NUM_CTX-1:0] live_r;
  logic [NUM_CTX-1:0] live_nxt;
  logic ctx_free_nxt;
  logic [CTX_W-1:0] ctx_next_nxt;
  logic ctx_free_r;
  logic [CTX_W-1:0] ctx_next_r;
  logic port_start_r;
  logic confirm;
  logic start_free_r;
  logic [CTX_W-1:0] start_ctx_r;
  logic start_open_r;
  lh_ctx_cfg_t [NUM_CTX-1:0] cfg_r;
  logic [SEQ_W-1:0] next_seq_r;
  logic [SEQ_W-1:0] last_seq_r;

  logic [NUM_CTX-1:0] map_wait_r;
  logic [NUM_CTX-1:0] map_wait_nxt;
  logic [NUM_CTX-1:0] list_wait_r;
  logic [NUM_CTX-1:0] list_wait_nxt;

  logic [NUM_CTX-1:0] aborted_r;
  logic [NUM_CTX-1:0] axi_error_r;
  logic [NUM_CTX-1:0] overflow_r;
  logic [NUM_CTX-1:0][15:0] dropped_r;

  logic framing_r;
  logic [CTX_W-1:0] framing_ctx_r;

  logic [NUM_CTX-1:0][LAT_W-1:0] lat_count_r;
  logic [NUM_CTX-1:0] lat_run_r;
  logic [NUM_CTX-1:0] lat_end_vec;
  logic lat_sample_valid_r;
  logic [LAT_W-1:0] lat_sample_r;
  logic [LAT_W-1:0] latency_last_r;
  logic [LAT_W-1:0] latency_max_r;

  logic take;
  logic [NUM_CTX-1:0] take_vec;
  logic [NUM_CTX-1:0] release_vec;
  logic [NUM_CTX-1:0] end_vec;
  logic [NUM_CTX-1:0] drop_vec;
  logic [NUM_CTX-1:0] axi_err_vec;
  logic [NUM_CTX-1:0] overflow_vec;
  logic [NUM_CTX-1:0] map_done_vec;
  logic [NUM_CTX-1:0] list_done_vec;
  logic [NUM_CTX-1:0] abort_vec;

  function automatic logic [NUM_CTX-1:0] ctx_onehot(logic valid, logic [CTX_W-1:0] ctx);
    logic [NUM_CTX-1:0] vec;
    for (int c = 0; c < NUM_CTX; c++) vec[c] = valid && (ctx == CTX_W'(c));
    return vec;
  endfunction

  // Events by context
  // A start is confirmed in the cycle after the port saw it, unless an abort
  // cancelled it there. The free context is judged on the state at the end of
  // the start cycle, which ctx_free_r and ctx_next_r hold now.
  assign confirm = port_start_r && !i_port_cancel;
  assign take = confirm && ctx_free_r;
  assign take_vec = ctx_onehot(take, ctx_next_r);
  assign end_vec = ctx_onehot(i_frame_end, i_frame_end_ctx);
  assign drop_vec = ctx_onehot(i_sym_dropped, i_sym_dropped_ctx);
  assign axi_err_vec = ctx_onehot(
      i_ct_axi_err, i_ct_axi_err_ctx
  ) | ctx_onehot(
      i_map_axi_err, i_map_axi_err_ctx
  ) | ctx_onehot(
      i_list_axi_err, i_list_axi_err_ctx
  );
  assign overflow_vec = ctx_onehot(i_list_overflow, i_list_overflow_ctx);
  assign map_done_vec = ctx_onehot(i_map_hdr_done, i_map_hdr_done_ctx);
  assign list_done_vec = ctx_onehot(i_list_hdr_done, i_list_hdr_done_ctx);

  // An abort hits the frame being framed, which may not have reached the
  // framer yet
  assign abort_vec = ctx_onehot(i_abort && framing_r, framing_ctx_r);

  // Release once every header writer is done
  always_comb begin
    map_wait_nxt  = map_wait_r & ~map_done_vec;
    list_wait_nxt = list_wait_r & ~list_done_vec;
    release_vec   = live_r & ~map_wait_nxt & ~list_wait_nxt;
    live_nxt      = (live_r & ~release_vec) | take_vec;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (take_vec[c]) begin
        map_wait_nxt[c]  = MAP_EXPORT_EN;
        list_wait_nxt[c] = CFAR_EN;
      end
    end
  end

  // Lowest free context
  always_comb begin
    ctx_free_nxt = !(&live_nxt);
    ctx_next_nxt = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (!live_nxt[c]) ctx_next_nxt = CTX_W'(c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      map_wait_r <= '0;
      list_wait_r <= '0;
      ctx_free_r <= 1'b1;
      ctx_next_r <= '0;
    end else begin
      live_r <= live_nxt;
      map_wait_r <= map_wait_nxt;
      list_wait_r <= list_wait_nxt;
      ctx_free_r <= ctx_free_nxt;
      ctx_next_r <= ctx_next_nxt;
    end
  end

  // Start decision, held for the framer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_start_r <= 1'b0;
      start_free_r <= 1'b1;
      start_ctx_r  <= '0;
      start_open_r <= 1'b0;
    end else begin
      port_start_r <= i_port_start;
      if (confirm) begin
        start_free_r <= ctx_free_r;
        start_ctx_r  <= ctx_next_r;
      end
      if (confirm) start_open_r <= 1'b1;
      else if (i_frame_start) start_open_r <= 1'b0;
    end
  end

  // Snapshot and sequence number. Skipped frames take a number too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
      last_seq_r <= '0;
      cfg_r <= '0;
    end else begin
      if (confirm) begin
        next_seq_r <= next_seq_r + 1'b1;
        last_seq_r <= next_seq_r;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (take_vec[c]) begin
          cfg_r[c] <= i_next_cfg;
          cfg_r[c].seq <= next_seq_r;
          cfg_r[c].stamp <= i_frame_stamp;
        end
      end
    end
  end

  // Frame being framed, for abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      framing_r <= 1'b0;
      framing_ctx_r <= '0;
    end else begin
      if (confirm) begin
        framing_r <= take;
        framing_ctx_r <= ctx_next_r;
      end else if (i_abort || (i_frame_end && i_frame_end_ctx == framing_ctx_r)) begin
        framing_r <= 1'b0;
      end
    end
  end

  // Flags and dropped count, cleared when the context is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r   <= '0;
      axi_error_r <= '0;
      overflow_r  <= '0;
      dropped_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (take_vec[c]) begin
          aborted_r[c]   <= 1'b0;
          axi_error_r[c] <= 1'b0;
          overflow_r[c]  <= 1'b0;
          dropped_r[c]   <= '0;
        end else begin
          if (abort_vec[c]) aborted_r[c] <= 1'b1;
          if (axi_err_vec[c]) axi_error_r[c] <= 1'b1;
          if (overflow_vec[c]) overflow_r[c] <= 1'b1;
          if (drop_vec[c]) dropped_r[c] <= dropped_r[c] + 1'b1;
        end
      end
    end
  end

  // Latency from frame end to the final header, saturating. Only one header
  // writer ends the count, so at most one context finishes in a cycle.
  assign lat_end_vec = CFAR_EN ? list_done_vec : map_done_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_run_r   <= '0;
      lat_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (lat_end_vec[c] || take_vec[c]) begin
          lat_run_r[c] <= 1'b0;
        end else if (end_vec[c] && live_r[c]) begin
          lat_run_r[c]   <= 1'b1;
          lat_count_r[c] <= LAT_W'(1);
        end else if (lat_run_r[c] && !(&lat_count_r[c])) begin
          lat_count_r[c] <= lat_count_r[c] + 1'b1;
        end
      end
    end
  end

  logic [LAT_W-1:0] lat_ending;

  always_comb begin
    lat_ending = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (lat_end_vec[c]) lat_ending = lat_count_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_sample_valid_r <= 1'b0;
      lat_sample_r <= '0;
      latency_last_r <= '0;
      latency_max_r <= '0;
    end else begin
      lat_sample_valid_r <= |(lat_end_vec & lat_run_r);
      lat_sample_r <= lat_ending;
      if (lat_sample_valid_r) begin
        latency_last_r <= lat_sample_r;
        if (lat_sample_r > latency_max_r) latency_max_r <= lat_sample_r;
      end
    end
  end

  // Outputs
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_flags[c] = '0;
      o_ctx_flags[c].valid = live_r[c];
      o_ctx_flags[c].aborted = aborted_r[c];
      o_ctx_flags[c].axi_error = axi_error_r[c];
      o_ctx_flags[c].overflow = overflow_r[c];
    end
  end

  assign o_ctx_free = start_free_r;
  assign o_ctx_next = start_ctx_r;
  assign o_ctx_cfg = cfg_r;
  assign o_ctx_dropped = dropped_r;
  assign o_live = live_r;

  // For base writes a start seen now holds its context from the next cycle
  assign o_live_next = live_nxt | ctx_onehot(i_port_start && ctx_free_nxt, ctx_next_nxt);
  assign o_released = |release_vec;
  assign o_start_taken = confirm;
  assign o_start_skipped = confirm && !ctx_free_r;
  assign o_frame_seq = last_seq_r;
  assign o_latency_last = latency_last_r;
  assign o_latency_max = latency_max_r;

`ifndef SYNTHESIS
  // Offered context is free
  a_next_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_free_r |-> !live_r[ctx_next_r]);

  a_free_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_free_r == !(&live_r));

  // Only the cycle after a port start can cancel it, and the framer starts
  // only a confirmed frame
  a_cancel_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_cancel |-> port_start_r);

  a_frame_start_confirmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |-> start_open_r);

  a_no_abort_at_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm |-> !i_abort);

  // Per-context events name a live context
  a_drop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym_dropped |-> (live_r & drop_vec) != '0);

  a_end_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_end |-> (live_r & end_vec) != '0);

  a_map_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_map_hdr_done |-> (live_r & map_wait_r & map_done_vec) != '0);

  a_list_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_hdr_done |-> (live_r & list_wait_r & list_done_vec) != '0);

  a_axi_err_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ct_axi_err || i_map_axi_err || i_list_axi_err |-> (live_r & axi_err_vec) != '0);

  a_overflow_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_list_overflow |-> (live_r & overflow_vec) != '0);

  // A live context always waits for at least one header
  a_live_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_r & ~(map_wait_r | list_wait_r)) == '0);
`endif

endmodule
