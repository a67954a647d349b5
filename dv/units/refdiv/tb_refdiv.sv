// Reference divider testbench
module tb_refdiv;
  import lh_pkg::*;

  localparam int BEATS = FFT_N / 2;
  localparam int ROWS = FFT_N / LANES;

  // R, G * W and the factor are 18-bit mantissas, each rounded once (2**-18
  // relative, 0.75 LSB together at a peak of 2**16), and the bin mantissa and
  // the alignment to the block exponent add at most 0.75 LSB.
  localparam real TOLERANCE_LSB = 1.5;

  // A bin below 2**15 in block units was stored with a smaller exponent than
  // the block and is rounded on read. The lane leaves it 0.75 LSB of relative
  // error at a mantissa of 2**16 and 0.5 LSB of rounding at its own scale, and
  // both shrink with the alignment shift. As the mantissa is at least 2**15, a
  // bin of larger component m carries at most 1.75 * m / 2**16 LSB in block
  // units before the read adds its 0.5 LSB. Bins within a few LSB of 2**15 are
  // left out because their shift can go either way.
  localparam real ALIGN_MAX_MAG = 32768.0 - 4.0;
  localparam real ALIGN_MIN_MAG = 1.0;
  localparam real LANE_RELATIVE = 1.75 / 65536.0;
  localparam real ALIGN_BIAS_LSB = 0.1;
  localparam int ALIGN_MIN_COUNT = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  logic ref_tvalid;
  logic ref_tready;
  logic [31:0] ref_tdata;
  logic ref_tlast;
  logic ref_tuser;
  logic enable;
  logic abort;
  logic framer_running;
  logic skip_valid;
  logic [RUN_FRAME_W-1:0] skip_frame;
  logic tok_valid;
  lh_sym_tag_t tok_tag;
  logic need_valid;
  logic [RUN_FRAME_W-1:0] need_frame;
  logic [SYM_W-1:0] need_sym;
  logic ref_ready;
  logic ref_lost;
  logic ref_take;
  logic eng_valid;
  logic eng_first;
  logic eng_last;
  logic [BEAT_W-1:0] eng_row;
  lh_blk_tag_t eng_tag;
  lh_cplx_t [LANES-1:0] eng_data;
  logic fb_rd_en;
  logic [CH_W-1:0] fb_rd_ch;
  logic [BEAT_W-1:0] fb_rd_beat;
  lh_cplx_t [LANES-1:0] fb_rd_data;
  logic [NUM_CH-1:0] fb_full;
  logic [NUM_CH-1:0][SHIFT_W-1:0] fb_shift;
  logic signed [NUM_CH-1:0][EXP_W-1:0] fb_exp;
  logic [NUM_CH-1:0] fb_blank;
  logic fb_release;
  logic [CH_W-1:0] fb_release_ch;
  lh_ctx_cfg_t [NUM_CTX-1:0] ctx_cfg;
  logic tbl_valid;
  lh_tbl_req_t tbl_req;
  logic tbl_ready;
  logic [15:0] tbl_rdata;
  logic ref_error;

  lh_refdiv dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ref_tvalid    (ref_tvalid),
      .o_ref_tready    (ref_tready),
      .i_ref_tdata     (ref_tdata),
      .i_ref_tlast     (ref_tlast),
      .i_ref_tuser     (ref_tuser),
      .i_enable        (enable),
      .i_abort         (abort),
      .i_framer_running(framer_running),
      .i_skip_valid    (skip_valid),
      .i_skip_frame    (skip_frame),
      .i_tok_valid     (tok_valid),
      .i_tok_tag       (tok_tag),
      .i_need_valid    (need_valid),
      .i_need_frame    (need_frame),
      .i_need_sym      (need_sym),
      .o_ref_ready     (ref_ready),
      .o_ref_lost      (ref_lost),
      .i_ref_take      (ref_take),
      .i_eng_valid     (eng_valid),
      .i_eng_first     (eng_first),
      .i_eng_last      (eng_last),
      .i_eng_row       (eng_row),
      .i_eng_tag       (eng_tag),
      .i_eng_data      (eng_data),
      .i_fb_rd_en      (fb_rd_en),
      .i_fb_rd_ch      (fb_rd_ch),
      .i_fb_rd_beat    (fb_rd_beat),
      .o_fb_rd_data    (fb_rd_data),
      .o_fb_full       (fb_full),
      .o_fb_shift      (fb_shift),
      .o_fb_exp        (fb_exp),
      .o_fb_blank      (fb_blank),
      .i_fb_release    (fb_release),
      .i_fb_release_ch (fb_release_ch),
      .i_ctx_cfg       (ctx_cfg),
      .i_tbl_valid     (tbl_valid),
      .i_tbl_req       (tbl_req),
      .o_tbl_ready     (tbl_ready),
      .o_tbl_rdata     (tbl_rdata),
      .o_ref_error     (ref_error)
  );

  int errors = 0;
  int checked_blocks = 0;
  int checked_bins = 0;
  real worst_error = 0.0;
  real error_sum_sq = 0.0;
  real align_error_sum = 0.0;
  real align_worst_excess = -1.0;
  int align_count = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    $error("%0t: %s", $time, msg);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Reference symbols as the mapper sends them
  class RefPacket;
    int frame;
    int sym;
    bit tuser;
    int beats;
    bit tlast_on_end;
    logic [15:0] sc[FFT_N];

    function new(int frame_no, int sym_no, bit first_of_frame);
      frame = frame_no;
      sym = sym_no;
      tuser = first_of_frame;
      beats = BEATS;
      tlast_on_end = 1'b1;
      foreach (sc[k]) sc[k] = '0;
    endfunction

    function bit good_length();
      return beats == BEATS && tlast_on_end;
    endfunction

    function bit has_level_error();
      foreach (sc[k]) if (sc_error(sc[k])) return 1'b1;
      return 1'b0;
    endfunction

    function bit live();
      foreach (sc[k]) if (!sc_masked(sc[k])) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Level rule
  function automatic int level_i(logic [15:0] sc);
    return int'($signed(sc[5:0]));
  endfunction

  function automatic int level_q(logic [15:0] sc);
    return int'($signed(sc[11:6]));
  endfunction

  function automatic bit sc_zero_power(logic [15:0] sc);
    return sc[15:12] == 0 || (sc[5:0] == 0 && sc[11:6] == 0);
  endfunction

  function automatic bit sc_error(logic [15:0] sc);
    if (sc_zero_power(sc)) return 1'b0;
    return (level_i(sc) % 2 == 0) || (level_q(sc) % 2 == 0);
  endfunction

  function automatic bit sc_masked(logic [15:0] sc);
    return sc_zero_power(sc) || sc_error(sc);
  endfunction

  function automatic logic [15:0] make_sc(int code, int li, int lq);
    return {4'(code), 6'(lq), 6'(li)};
  endfunction

  function automatic int odd_level(int max_abs);
    int value = 2 * $urandom_range(0, (max_abs - 1) / 2) + 1;
    return ($urandom_range(0, 1) == 1) ? -value : value;
  endfunction

  // A symbol as the mapper would send it: guard bands and DC at zero power,
  // QPSK DMRS on every fourth bin beside 256-QAM data, a few 1024-QAM and
  // other codes, and optional level errors.
  function automatic RefPacket mixed_packet(int frame_no, int sym_no, bit first_of_frame,
                                            int level_errors);
    RefPacket p = new(frame_no, sym_no, first_of_frame);
    for (int k = 0; k < FFT_N; k++) begin
      int pick = $urandom_range(0, 99);
      if (k == 0 || (k >= 412 && k < 612)) begin
        p.sc[k] = (pick < 50) ? make_sc(0, odd_level(31), odd_level(31)) :
            make_sc($urandom_range(1, 15), 0, 0);
      end else if (k % 4 == 1) begin
        p.sc[k] = make_sc(1, odd_level(1), odd_level(1));
      end else if (k % 32 == 3) begin
        p.sc[k] = make_sc(15, odd_level(1), odd_level(1));
      end else if (pick < 60) begin
        p.sc[k] = make_sc(4, odd_level(15), odd_level(15));
      end else if (pick < 75) begin
        p.sc[k] = make_sc(5, odd_level(31), odd_level(31));
      end else if (pick < 85) begin
        p.sc[k] = make_sc(2, odd_level(3), odd_level(3));
      end else begin
        p.sc[k] = make_sc($urandom_range(6, 15), odd_level(31), odd_level(31));
      end
    end
    for (int n = 0; n < level_errors; n++) begin
      int k = $urandom_range(1, 400);
      p.sc[k] = make_sc($urandom_range(1, 15), 2 * $urandom_range(0, 15) - 16, odd_level(31));
    end
    return p;
  endfunction

  function automatic RefPacket blank_packet(int frame_no, int sym_no, bit first_of_frame);
    RefPacket p = new(frame_no, sym_no, first_of_frame);
    for (int k = 0; k < FFT_N; k++) begin
      p.sc[k] = (k % 2 == 0) ? make_sc(0, odd_level(31), odd_level(31)) : make_sc(3, 0, 0);
    end
    return p;
  endfunction

  // Configuration and coefficient model
  logic [15:0] coef_model[2][FFT_N];
  logic coef_loaded[2];

  function automatic void default_scales(int ctx);
    for (int code = 0; code < NUM_SCALES; code++) begin
      ctx_cfg[ctx].scale[code] = 16'($urandom_range(256, 65535));
    end
    ctx_cfg[ctx].scale[1]  = SCALE_QPSK;
    ctx_cfg[ctx].scale[2]  = SCALE_QAM16;
    ctx_cfg[ctx].scale[3]  = SCALE_QAM64;
    ctx_cfg[ctx].scale[4]  = SCALE_QAM256;
    ctx_cfg[ctx].scale[5]  = SCALE_QAM1024;
    ctx_cfg[ctx].scale[15] = 16'hFFFF;
  endfunction

  // Mapper driver
  RefPacket mapper_q[$];
  bit mapper_busy = 1'b0;
  bit mapper_cut = 1'b0;
  bit mapper_hold = 1'b0;
  int stall_pct = 20;
  int sent_level_error_syms = 0;
  int sent_bad_packets = 0;
  int ref_error_count = 0;
  RefPacket mapper_packet;
  longint accepted_beats = 0;

  always @(posedge clk) if (rst_n && ref_error) ref_error_count++;
  always @(posedge clk) if (ref_tvalid && ref_tready) accepted_beats <= accepted_beats + 1;

  task automatic send_beat(input logic [31:0] data, input bit last, input bit user);
    while ($urandom_range(
        0, 99
    ) < stall_pct) begin
      @(negedge clk);
      ref_tvalid = 1'b0;
    end
    @(negedge clk);
    ref_tvalid = 1'b1;
    ref_tdata  = data;
    ref_tlast  = last;
    ref_tuser  = user;
    #1;
    while (!ref_tready && !mapper_cut) begin
      @(negedge clk);
      #1;
    end
    if (!mapper_cut) @(posedge clk);
  endtask

  initial begin : mapper_driver
    ref_tvalid = 1'b0;
    ref_tdata  = '0;
    ref_tlast  = 1'b0;
    ref_tuser  = 1'b0;
    forever begin
      if (mapper_q.size() == 0 || mapper_hold) begin
        @(negedge clk);
        if (!mapper_hold) ref_tvalid = 1'b0;
      end else begin
        RefPacket p;
        p = mapper_q.pop_front();
        mapper_packet = p;
        mapper_busy = 1'b1;
        for (int b = 0; b < p.beats && !mapper_cut; b++) begin
          logic [31:0] data;
          data = (b < BEATS) ? {p.sc[2*b+1], p.sc[2*b]} : 32'($urandom);
          send_beat(data, p.tlast_on_end && (b == p.beats - 1), p.tuser && b == 0);
        end
        @(negedge clk);
        ref_tvalid  = 1'b0;
        mapper_busy = 1'b0;
      end
    end
  end

  task automatic wait_mapper_idle();
    while (mapper_q.size() != 0 || mapper_busy) @(negedge clk);
  endtask

  // Frequency buffer checker: one expected block per FFT block sent
  class Block;
    int ctx;
    int ch;
    int exp;
    int yi[FFT_N];
    int yq[FFT_N];
    RefPacket ref_packet;
  endclass

  Block expect_q[$];
  int blocks_outstanding = 0;

  function automatic void expected_value(Block b, int k, output real re, output real im);
    logic [15:0] sc = b.ref_packet.sc[k];
    int li = level_i(sc);
    int lq = level_q(sc);
    real gain;
    real weight;
    re = 0.0;
    im = 0.0;
    if (sc_masked(sc)) return;
    gain   = real'(ctx_cfg[b.ctx].scale[sc[15:12]]) / 1024.0;
    weight = 1.0;
    if (ctx_cfg[b.ctx].coef_en) begin
      weight = real'(coef_model[ctx_cfg[b.ctx].coef_bank][k]) / 65536.0;
    end
    gain = gain * weight / real'(li * li + lq * lq);
    re   = (real'(b.yi[k]) * li + real'(b.yq[k]) * lq) * gain;
    im   = (real'(b.yq[k]) * li - real'(b.yi[k]) * lq) * gain;
  endfunction

  task automatic check_component(input Block b, input int k, input real stored, input real exact,
                                 input string part);
    real diff = stored - exact;
    if (diff < 0) diff = -diff;
    if (diff > worst_error) worst_error = diff;
    error_sum_sq += diff * diff;
    if (diff > TOLERANCE_LSB) begin
      fail($sformatf(
           "ch %0d bin %0d %s: stored %0.1f expected %0.3f (sc %04h y %0d,%0d)",
           b.ch,
           k,
           part,
           stored,
           exact,
           b.ref_packet.sc[k],
           b.yi[k],
           b.yq[k]
           ));
    end
  endtask

  // Read rounding of bins below the block exponent
  task automatic check_aligned(input Block b, input int k, input real stored_i, input real stored_q,
                               input real exact_i, input real exact_q);
    real mag_i = exact_i < 0 ? -exact_i : exact_i;
    real mag_q = exact_q < 0 ? -exact_q : exact_q;
    real larger = mag_i > mag_q ? mag_i : mag_q;
    real bound;
    real diff_i = stored_i - exact_i;
    real diff_q = stored_q - exact_q;
    real abs_i = diff_i < 0 ? -diff_i : diff_i;
    real abs_q = diff_q < 0 ? -diff_q : diff_q;
    if (larger < ALIGN_MIN_MAG || larger > ALIGN_MAX_MAG) return;
    bound = 0.5 + LANE_RELATIVE * larger;
    align_error_sum += diff_i + diff_q;
    align_count += 2;
    if (abs_i - bound > align_worst_excess) align_worst_excess = abs_i - bound;
    if (abs_q - bound > align_worst_excess) align_worst_excess = abs_q - bound;
    if (abs_i > bound || abs_q > bound) begin
      fail($sformatf(
           "ch %0d bin %0d aligned: stored %0.1f,%0.1f expected %0.3f,%0.3f bound %0.3f",
           b.ch,
           k,
           stored_i,
           stored_q,
           exact_i,
           exact_q,
           bound
           ));
    end
  endtask

  task automatic read_and_check(Block b);
    lh_cplx_t got[FFT_N];
    int peak = 0;
    int shift;
    int exp_got;
    real unit;
    bit blank_expected;
    int wait_cycles = 0;

    while (!fb_full[b.ch]) begin
      @(negedge clk);
      if (++wait_cycles > 20000) begin
        fail($sformatf("channel %0d never became full", b.ch));
        return;
      end
    end

    // Read in engine input order
    for (int t = 0; t < ROWS + 2; t++) begin
      @(negedge clk);
      fb_rd_en   = (t < ROWS);
      fb_rd_ch   = CH_W'(b.ch);
      fb_rd_beat = BEAT_W'(t);
      if (t >= 2) begin
        for (int lane = 0; lane < LANES; lane++) got[t-2+ROWS*lane] = fb_rd_data[lane];
      end
    end
    fb_rd_en = 1'b0;

    // Values against the double-precision model, in units of the stored LSB
    exp_got = int'($signed(fb_exp[b.ch]));
    unit = 2.0 ** (b.exp - exp_got);
    for (int k = 0; k < FFT_N; k++) begin
      real re, im;
      int mag_i = got[k].i < 0 ? -int'(got[k].i) : int'(got[k].i);
      int mag_q = got[k].q < 0 ? -int'(got[k].q) : int'(got[k].q);
      expected_value(b, k, re, im);
      check_component(b, k, real'(got[k].i), re * unit, "I");
      check_component(b, k, real'(got[k].q), im * unit, "Q");
      check_aligned(b, k, real'(got[k].i), real'(got[k].q), re * unit, im * unit);
      if (mag_i > peak) peak = mag_i;
      if (mag_q > peak) peak = mag_q;
      checked_bins++;
    end

    // Entry shift and blank flag
    shift = int'(fb_shift[b.ch]);
    if (peak == 0) begin
      if (shift != 0) fail($sformatf("ch %0d empty block shift %0d", b.ch, shift));
    end else if (!((peak << shift) > (1 << 15) && (peak << shift) <= (1 << 16))) begin
      fail($sformatf("ch %0d peak %0d shift %0d not at half scale", b.ch, peak, shift));
    end else if (shift > 1) begin
      fail($sformatf("ch %0d peak %0d read below half scale", b.ch, peak));
    end
    blank_expected = !b.ref_packet.live();
    if (fb_blank[b.ch] != blank_expected) begin
      fail($sformatf("ch %0d blank %0b expected %0b", b.ch, fb_blank[b.ch], blank_expected));
    end

    @(negedge clk);
    fb_release = 1'b1;
    fb_release_ch = CH_W'(b.ch);
    @(negedge clk);
    fb_release = 1'b0;
    checked_blocks++;
  endtask

  initial begin : fb_reader
    fb_rd_en = 1'b0;
    fb_rd_ch = '0;
    fb_rd_beat = '0;
    fb_release = 1'b0;
    fb_release_ch = '0;
    forever begin
      @(negedge clk);
      if (expect_q.size() != 0) begin
        Block b;
        b = expect_q.pop_front();
        read_and_check(b);
        blocks_outstanding--;
      end
    end
  end

  // Engine output driver
  int gap_pct = 30;
  int inverse_pct = 20;

  task automatic engine_idle();
    eng_valid = 1'b0;
    eng_first = 1'b0;
    eng_last  = 1'b0;
  endtask

  // An IFFT block on the shared output, which the divider must ignore
  task automatic emit_inverse_block();
    int rows = $urandom_range(8, ROWS);
    for (int r = 0; r < rows; r++) begin
      @(negedge clk);
      eng_valid = 1'b1;
      eng_first = (r == 0);
      eng_last = (r == rows - 1);
      eng_row = BEAT_W'($urandom);
      eng_tag = '0;
      eng_tag.inverse = 1'b1;
      eng_tag.ch = CH_W'($urandom);
      for (int lane = 0; lane < LANES; lane++) begin
        eng_data[lane].i = DATA_W'($urandom);
        eng_data[lane].q = DATA_W'($urandom);
      end
    end
    @(negedge clk);
    engine_idle();
  endtask

  task automatic emit_block(Block b);
    int order[ROWS];
    foreach (order[r]) order[r] = r;
    order.shuffle();
    for (int n = 0; n < ROWS; n++) begin
      int r = order[n];
      @(negedge clk);
      eng_valid = 1'b1;
      eng_first = (n == 0);
      eng_last = (n == ROWS - 1);
      eng_row = BEAT_W'(r);
      eng_tag = '0;
      eng_tag.ctx = CTX_W'(b.ctx);
      eng_tag.ch = CH_W'(b.ch);
      eng_tag.sym = SYM_W'($urandom);
      eng_tag.exp = EXP_W'(b.exp);
      for (int lane = 0; lane < LANES; lane++) begin
        eng_data[lane].i = DATA_W'(b.yi[4*r+lane]);
        eng_data[lane].q = DATA_W'(b.yq[4*r+lane]);
      end
    end
    @(negedge clk);
    engine_idle();
  endtask

  // Bin values of a forward block in one of several ranges
  function automatic Block make_block(int ctx, int ch, RefPacket p, int style);
    Block b = new();
    int   span;
    b.ctx = ctx;
    b.ch = ch;
    b.exp = $urandom_range(0, 30) - 15;
    b.ref_packet = p;
    case (style)
      0: span = 1 << 17;
      1: span = 1 << 12;
      2: span = 1 << 8;
      4: span = 2;
      default: span = 1 << 17;
    endcase
    for (int k = 0; k < FFT_N; k++) begin
      b.yi[k] = $urandom_range(0, 2 * span - 1) - span;
      b.yq[k] = $urandom_range(0, 2 * span - 1) - span;
      if (style == 3 && $urandom_range(0, 7) == 0) begin
        b.yi[k] = -(1 << 17);
        b.yq[k] = -(1 << 17);
      end
    end
    return b;
  endfunction

  // One symbol through the engine: four forward blocks after the buffer is free
  task automatic run_blocks(int ctx, RefPacket p);
    while (blocks_outstanding != 0) @(negedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      Block b = make_block(ctx, ch, p, $urandom_range(0, 4));
      if ($urandom_range(0, 99) < inverse_pct) emit_inverse_block();
      while ($urandom_range(0, 99) < gap_pct) @(negedge clk);
      blocks_outstanding++;
      expect_q.push_back(b);
      emit_block(b);
    end
  endtask

  // Scheduler side: ask for a reference and take it if it is there
  task automatic need(input int frame, input int sym, output bit ready);
    int wait_cycles = 0;
    @(negedge clk);
    need_valid = 1'b1;
    need_frame = RUN_FRAME_W'(frame);
    need_sym   = SYM_W'(sym);
    forever begin
      #1;
      if (ref_ready && ref_lost) fail("ready and lost together");
      if (ref_ready) begin
        ref_take = 1'b1;
        ready = 1'b1;
        @(negedge clk);
        ref_take   = 1'b0;
        need_valid = 1'b0;
        return;
      end
      if (ref_lost) begin
        ready = 1'b0;
        @(negedge clk);
        need_valid = 1'b0;
        return;
      end
      @(negedge clk);
      if (++wait_cycles > 200000) begin
        fail($sformatf("no answer for frame %0d symbol %0d", frame, sym));
        need_valid = 1'b0;
        ready = 1'b0;
        return;
      end
    end
  endtask

  task automatic expect_symbol(input int frame, input int sym, input int ctx, input RefPacket p,
                               input bit want_ready);
    bit ready;
    need(frame, sym, ready);
    if (ready != want_ready) begin
      fail($sformatf(
           "frame %0d symbol %0d: %s, expected %s",
           frame,
           sym,
           ready ? "ready" : "lost",
           want_ready ? "ready" : "lost"
           ));
    end
    if (ready) run_blocks(ctx, p);
  endtask

  task automatic drain();
    while (blocks_outstanding != 0 || expect_q.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  // Coefficient table port
  task automatic tbl_access(input bit write, input bit bank, input int index,
                            input logic [15:0] wdata, output logic [15:0] rdata);
    int wait_cycles = 0;
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_req.write = write;
    tbl_req.bank = bank;
    tbl_req.index = BIN_W'(index);
    tbl_req.wdata = wdata;
    #1;
    while (!tbl_ready) begin
      @(negedge clk);
      #1;
      if (++wait_cycles > 5000) begin
        fail("table access never answered");
        break;
      end
    end
    rdata = tbl_rdata;
    @(negedge clk);
    tbl_valid = 1'b0;
    if (write) coef_model[bank][index] = wdata;
  endtask

  task automatic load_bank(input bit bank, input int zero_pct);
    logic [15:0] unused_rdata;
    for (int k = 0; k < FFT_N; k++) begin
      logic [15:0] value;
      int pick = $urandom_range(0, 99);
      if (pick < zero_pct) value = '0;
      else if (pick < zero_pct + 5) value = 16'hFFFF;
      else value = 16'($urandom);
      tbl_access(1'b1, bank, k, value, unused_rdata);
    end
    coef_loaded[bank] = 1'b1;
  endtask

  task automatic check_bank_reads(input bit bank, input int count);
    for (int n = 0; n < count; n++) begin
      int k = $urandom_range(0, FFT_N - 1);
      logic [15:0] value;
      tbl_access(1'b0, bank, k, '0, value);
      if (value !== coef_model[bank][k]) begin
        fail($sformatf(
             "table bank %0d index %0d read %04h expected %04h", bank, k, value, coef_model[bank][k]
             ));
      end
    end
  endtask

  // Run control
  task automatic start_run();
    @(negedge clk);
    enable = 1'b1;
    @(negedge clk);
  endtask

  task automatic init_inputs();
    enable = 1'b0;
    abort = 1'b0;
    framer_running = 1'b0;
    skip_valid = 1'b0;
    skip_frame = '0;
    tok_valid = 1'b0;
    tok_tag = '0;
    need_valid = 1'b0;
    need_frame = '0;
    need_sym = '0;
    ref_take = 1'b0;
    engine_idle();
    eng_row   = '0;
    eng_tag   = '0;
    eng_data  = '0;
    tbl_valid = 1'b0;
    tbl_req   = '0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every reference symbol sent is counted for the error check
  function automatic void note_sent(RefPacket p);
    if (!p.good_length()) sent_bad_packets++;
    else if (p.has_level_error()) sent_level_error_syms++;
  endfunction

  task automatic push_packet(RefPacket p);
    note_sent(p);
    mapper_q.push_back(p);
  endtask

  // A whole frame sent ahead and processed symbol by symbol
  task automatic run_frame(int frame, int syms, int ctx, int errors_every);
    RefPacket packets[$];
    for (int s = 0; s < syms; s++) begin
      RefPacket p;
      if (s == 2 && frame % 2 == 1) p = blank_packet(frame, s, s == 0);
      else p = mixed_packet(frame, s, s == 0, (errors_every != 0 && s % errors_every == 1) ? 3 : 0);
      packets.push_back(p);
      push_packet(p);
    end
    for (int s = 0; s < syms; s++) expect_symbol(frame, s, ctx, packets[s], 1'b1);
  endtask

  task automatic check_error_count(string where);
    int expected = sent_level_error_syms + sent_bad_packets;
    if (ref_error_count != expected) begin
      fail($sformatf(
           "%s: %0d reference errors counted, %0d expected", where, ref_error_count, expected));
    end
  endtask

  // Tests
  task automatic test_main();
    ctx_cfg[1].coef_en   = 1'b1;
    ctx_cfg[1].coef_bank = 1'b1;
    ctx_cfg[2].coef_en   = 1'b1;
    ctx_cfg[2].coef_bank = 1'b0;
    load_bank(1'b0, 10);
    load_bank(1'b1, 10);
    start_run();
    framer_running = 1'b1;
    for (int frame = 0; frame < 4; frame++) run_frame(frame, 5, frame % NUM_CTX, 2);
    drain();
    wait_mapper_idle();
    repeat (10) @(negedge clk);
    check_error_count("main");
    check_alignment_bias();
  endtask

  // Truncation instead of rounding on read shows as a mean near -0.5 LSB
  task automatic check_alignment_bias();
    real mean;
    if (align_count < ALIGN_MIN_COUNT) begin
      fail($sformatf("only %0d aligned components checked", align_count));
      return;
    end
    mean = align_error_sum / real'(align_count);
    $display("aligned components %0d, mean error %0.4f LSB, worst excess over bound %0.3f LSB",
             align_count, mean, align_worst_excess);
    if (mean > ALIGN_BIAS_LSB || mean < -ALIGN_BIAS_LSB) begin
      fail($sformatf("aligned components biased by %0.4f LSB", mean));
    end
  endtask

  task automatic test_table();
    // Traffic on bank 1 while bank 0 is rewritten and read back
    ctx_cfg[0].coef_en   = 1'b1;
    ctx_cfg[0].coef_bank = 1'b1;
    load_bank(1'b1, 5);
    start_run();
    framer_running = 1'b1;
    gap_pct = 2;
    fork
      run_frame(0, 6, 0, 0);
      begin
        load_bank(1'b0, 20);
        check_bank_reads(1'b0, 400);
        check_bank_reads(1'b1, 400);
      end
    join
    drain();

    // Then a frame on the rewritten bank
    ctx_cfg[1].coef_en   = 1'b1;
    ctx_cfg[1].coef_bank = 1'b0;
    run_frame(1, 4, 1, 0);
    drain();
    check_bank_reads(1'b0, 200);
    check_error_count("table");
  endtask

  task automatic test_pairing();
    RefPacket p[$];
    RefPacket stale;
    bit ready;

    // Reference before the marker: stored while the framer waits
    start_run();
    for (int s = 0; s < 3; s++) begin
      p.push_back(mixed_packet(0, s, s == 0, 0));
      push_packet(p[s]);
    end
    wait_mapper_idle();
    repeat (50) @(negedge clk);
    framer_running = 1'b1;
    for (int s = 0; s < 3; s++) expect_symbol(0, s, 0, p[s], 1'b1);

    // Buffer full: four symbols stored, the fifth waits for a slot
    p.delete();
    for (int s = 3; s < 8; s++) begin
      p.push_back(mixed_packet(0, s, 1'b0, 0));
      push_packet(p[s-3]);
    end
    repeat (4 * BEATS * 2) @(negedge clk);
    if (!mapper_busy) fail("mapper not held while the store is full");
    for (int s = 3; s < 8; s++) expect_symbol(0, s, 0, p[s-3], 1'b1);
    wait_mapper_idle();

    // Lost after a short packet, then after a packet without TLAST
    p.delete();
    p.push_back(mixed_packet(0, 8, 1'b0, 0));
    p[0].beats = 300;
    p.push_back(mixed_packet(0, 9, 1'b0, 0));
    p.push_back(mixed_packet(0, 10, 1'b0, 0));
    p[2].tlast_on_end = 1'b0;
    p.push_back(mixed_packet(0, 11, 1'b0, 0));
    foreach (p[n]) push_packet(p[n]);
    wait_mapper_idle();
    expect_symbol(0, 8, 0, p[0], 1'b0);
    expect_symbol(0, 9, 0, p[1], 1'b1);
    expect_symbol(0, 10, 0, p[2], 1'b0);
    expect_symbol(0, 11, 0, p[3], 1'b1);

    // The framer skipped symbol 12: its reference is dropped for symbol 13
    p.delete();
    for (int s = 12; s < 15; s++) p.push_back(mixed_packet(0, s, 1'b0, 0));
    foreach (p[n]) push_packet(p[n]);
    expect_symbol(0, 13, 0, p[1], 1'b1);
    expect_symbol(0, 14, 0, p[2], 1'b1);

    // Symbol 15 is cut short by the TUSER of the next frame, so it is lost
    p.delete();
    p.push_back(mixed_packet(0, 15, 1'b0, 0));
    p[0].beats = 200;
    p[0].tlast_on_end = 1'b0;
    p.push_back(mixed_packet(1, 0, 1'b1, 0));
    foreach (p[n]) push_packet(p[n]);
    expect_symbol(0, 15, 1, p[0], 1'b0);
    expect_symbol(1, 0, 1, p[1], 1'b1);

    // Late reference at the end of a run: ENABLE clear and the framer idle,
    // but a framed symbol still waits, so the reference is stored
    fork
      begin
        bit got;
        need(1, 1, got);
        if (!got) fail("late reference at the end of a run was not paired");
      end
      begin
        repeat (30) @(negedge clk);
        enable = 1'b0;
        framer_running = 1'b0;
        repeat (200) @(negedge clk);
        p.delete();
        p.push_back(mixed_packet(1, 1, 1'b0, 0));
        push_packet(p[0]);
      end
    join
    run_blocks(1, p[0]);
    drain();
    wait_mapper_idle();

    // References stored at the end of a run are emptied when ENABLE rises again
    start_run();
    framer_running = 1'b1;
    for (int s = 0; s < 2; s++) push_packet(mixed_packet(0, s, s == 0, 0));
    wait_mapper_idle();
    @(negedge clk);
    enable = 1'b0;
    framer_running = 1'b0;

    // Idle: beats are taken and dropped, however many arrive
    for (int n = 0; n < 6; n++) push_packet(mixed_packet(7 + n, 0, 1'b1, 0));
    fork
      wait_mapper_idle();
      begin
        repeat (6 * BEATS * 4) @(negedge clk);
        fail("mapper held while the block is idle");
      end
    join_any
    disable fork;
    mapper_q.delete();

    // Abort with the mapper still sending frames of the old run
    start_run();
    framer_running = 1'b1;
    p.delete();
    for (int s = 0; s < 3; s++) p.push_back(mixed_packet(0, s, s == 0, 0));
    foreach (p[n]) push_packet(p[n]);
    expect_symbol(0, 0, 2, p[0], 1'b1);
    wait_mapper_idle();
    @(negedge clk);
    abort  = 1'b1;
    enable = 1'b0;
    @(negedge clk);
    abort = 1'b0;
    framer_running = 1'b0;
    // A symbol of the aborted run asks once more and must not pair
    need(0, 1, ready);
    if (ready) fail("reference paired after an abort");
    for (int s = 0; s < 6; s++) push_packet(mixed_packet(1 + s / 3, s % 3, s % 3 == 0, 0));
    wait_mapper_idle();

    // Restart: the stale tail of a frame arrives first and is dropped
    start_run();
    stale = mixed_packet(3, 1, 1'b0, 0);
    push_packet(stale);
    p.delete();
    for (int s = 0; s < 2; s++) p.push_back(mixed_packet(0, s, s == 0, 0));
    foreach (p[n]) push_packet(p[n]);
    wait_mapper_idle();
    framer_running = 1'b1;
    expect_symbol(0, 0, 0, p[0], 1'b1);
    expect_symbol(0, 1, 0, p[1], 1'b1);

    // The reference frame ends after two symbols, so symbol 2 can no longer arrive
    p.delete();
    p.push_back(mixed_packet(1, 0, 1'b1, 0));
    push_packet(p[0]);
    expect_symbol(0, 2, 0, p[0], 1'b0);
    expect_symbol(1, 0, 1, p[0], 1'b1);
    drain();
    check_error_count("pairing");
  endtask

  // The framer skips a received frame, as it does when no context is free
  task automatic skip(int frame);
    @(negedge clk);
    skip_valid = 1'b1;
    skip_frame = RUN_FRAME_W'(frame);
    @(negedge clk);
    skip_valid = 1'b0;
  endtask

  // Nothing is needed while the mapper sends, so a wait means the store holds it
  task automatic expect_mapper_free(string where);
    fork
      wait_mapper_idle();
      begin
        repeat (12 * BEATS * 4) @(negedge clk);
        fail($sformatf("%s: mapper held by the references of a skipped frame", where));
      end
    join_any
    disable fork;
  endtask

  task automatic test_skip();
    RefPacket p[$];
    RefPacket q[$];
    start_run();
    framer_running = 1'b1;
    run_frame(0, 2, 0, 0);

    // Frame 1 is skipped after its first reference is stored. Its other
    // seven pass without a slot, and frame 2 pairs behind them.
    push_packet(mixed_packet(1, 0, 1'b1, 0));
    wait_mapper_idle();
    skip(1);
    for (int s = 1; s < 8; s++) push_packet(mixed_packet(1, s, 1'b0, 0));
    for (int s = 0; s < 3; s++) begin
      p.push_back(mixed_packet(2, s, s == 0, 0));
      push_packet(p[s]);
    end
    expect_mapper_free("skip after the first reference");
    for (int s = 0; s < 3; s++) expect_symbol(2, s, 1, p[s], 1'b1);

    // Frames 4 and 5 are skipped while their first references wait behind
    // two of frame 3 in a full store. The mapper waits for a slot until frame
    // 3 is taken, and frame 6 then pairs.
    p.delete();
    for (int s = 0; s < 2; s++) begin
      p.push_back(mixed_packet(3, s, s == 0, 0));
      push_packet(p[s]);
    end
    for (int s = 0; s < 2; s++) push_packet(mixed_packet(4, s, s == 0, 0));
    wait_mapper_idle();
    skip(4);
    skip(5);
    for (int s = 2; s < 6; s++) push_packet(mixed_packet(4, s, 1'b0, 0));
    for (int s = 0; s < 5; s++) push_packet(mixed_packet(5, s, s == 0, 0));
    for (int s = 0; s < 2; s++) begin
      q.push_back(mixed_packet(6, s, s == 0, 0));
      push_packet(q[s]);
    end
    repeat (4 * BEATS * 2) @(negedge clk);
    if (!mapper_busy) fail("mapper not held while frame 3 fills the store");
    for (int s = 0; s < 2; s++) expect_symbol(3, s, 2, p[s], 1'b1);
    expect_mapper_free("skip behind a stored frame");
    for (int s = 0; s < 2; s++) expect_symbol(6, s, 0, q[s], 1'b1);

    // The skip is forgotten once the stream has passed it, so frames 4 and 5
    // of the next lap of frame numbers pair again
    stall_pct = 0;
    gap_pct   = 0;
    for (int frame = 7; frame < (1 << RUN_FRAME_W) + 6; frame++) begin
      RefPacket r = mixed_packet(frame, 0, 1'b1, 0);
      push_packet(r);
      expect_symbol(frame, 0, 0, r, 1'b1);
    end
    drain();
    wait_mapper_idle();
    check_error_count("skip");
  endtask

  // The scheduler passes a dropped symbol as a token
  task automatic pass_token(int frame, int sym, bit abort_entry = 1'b0);
    @(negedge clk);
    tok_valid = 1'b1;
    tok_tag = '0;
    tok_tag.frame = RUN_FRAME_W'(frame);
    tok_tag.sym = SYM_W'(sym);
    tok_tag.token = !abort_entry;
    tok_tag.abort = abort_entry;
    @(negedge clk);
    tok_valid = 1'b0;
  endtask

  // No beat is taken for a while although the mapper offers one
  task automatic expect_mapper_held(string where);
    longint taken;
    @(negedge clk);
    taken = accepted_beats;
    repeat (3 * BEATS) @(negedge clk);
    if (!mapper_busy || accepted_beats != taken) begin
      fail($sformatf("%s: mapper not held", where));
    end
  endtask

  task automatic wait_mapper_on(RefPacket p, int beats_in, string where);
    longint start;
    int wait_cycles = 0;
    while (mapper_packet != p || !mapper_busy) begin
      @(negedge clk);
      if (++wait_cycles > 12 * BEATS * 4) begin
        fail($sformatf("%s: mapper never reached frame %0d symbol %0d", where, p.frame, p.sym));
        return;
      end
    end
    start = accepted_beats;
    while (accepted_beats < start + beats_in) begin
      @(negedge clk);
      if (++wait_cycles > 12 * BEATS * 4) begin
        fail($sformatf("%s: frame %0d symbol %0d not taken", where, p.frame, p.sym));
        return;
      end
    end
  endtask

  task automatic test_skip_drops();
    RefPacket p[$];
    RefPacket q[$];
    RefPacket mid;
    start_run();
    framer_running = 1'b1;
    run_frame(0, 2, 0, 0);

    // Symbols 2 to 5 of frame 0 are dropped as tokens after their references
    // filled the store, and frame 1 is skipped. Frame 1 passes through a full
    // store, frame 2 waits until the tokens free the slots.
    for (int s = 2; s < 6; s++) push_packet(mixed_packet(0, s, 1'b0, 0));
    wait_mapper_idle();
    skip(1);
    for (int s = 0; s < 8; s++) push_packet(mixed_packet(1, s, s == 0, 0));
    expect_mapper_free("skipped frame behind four dropped symbols");
    for (int s = 0; s < 3; s++) begin
      p.push_back(mixed_packet(2, s, s == 0, 0));
      push_packet(p[s]);
    end
    expect_mapper_held("store full before the tokens");
    for (int s = 2; s < 6; s++) begin
      pass_token(0, s);
      repeat ($urandom_range(0, 40)) @(negedge clk);
    end
    expect_mapper_free("tokens of the dropped symbols");
    for (int s = 0; s < 3; s++) expect_symbol(2, s, 1, p[s], 1'b1);

    // A token that passes while its packet is stored frees the slot once the
    // packet is complete
    p.delete();
    for (int s = 0; s < 2; s++) p.push_back(mixed_packet(3, s, s == 0, 0));
    push_packet(p[0]);
    expect_symbol(3, 0, 2, p[0], 1'b1);
    push_packet(p[1]);
    wait_mapper_on(p[1], 100, "token during its packet");
    pass_token(3, 1);
    p.delete();
    for (int s = 2; s < 6; s++) begin
      p.push_back(mixed_packet(3, s, 1'b0, 0));
      push_packet(p[s-2]);
    end
    expect_mapper_free("token during its packet");
    for (int s = 2; s < 6; s++) expect_symbol(3, s, 2, p[s-2], 1'b1);

    // A reference that arrives after its token is dropped from the head
    pass_token(3, 6);
    push_packet(mixed_packet(3, 6, 1'b0, 0));
    p.delete();
    for (int s = 7; s < 11; s++) begin
      p.push_back(mixed_packet(3, s, 1'b0, 0));
      push_packet(p[s-7]);
    end
    expect_mapper_free("reference after its token");
    for (int s = 7; s < 11; s++) expect_symbol(3, s, 2, p[s-7], 1'b1);

    // Frame 5 is skipped while the tokens of frame 4 pass and while its first
    // packet is stored, which that slot then frees from the head
    p.delete();
    p.push_back(mixed_packet(4, 0, 1'b1, 0));
    push_packet(p[0]);
    expect_symbol(4, 0, 0, p[0], 1'b1);
    p.delete();
    for (int s = 1; s < 5; s++) push_packet(mixed_packet(4, s, 1'b0, 0));
    wait_mapper_idle();
    pass_token(4, 1);
    mid = mixed_packet(5, 0, 1'b1, 0);
    push_packet(mid);
    for (int s = 1; s < 8; s++) push_packet(mixed_packet(5, s, 1'b0, 0));
    wait_mapper_on(mid, 200, "skip during the drops");
    @(negedge clk);
    skip_valid = 1'b1;
    skip_frame = RUN_FRAME_W'(5);
    tok_valid = 1'b1;
    tok_tag = '0;
    tok_tag.frame = RUN_FRAME_W'(4);
    tok_tag.sym = SYM_W'(2);
    tok_tag.token = 1'b1;
    @(negedge clk);
    skip_valid = 1'b0;
    tok_valid  = 1'b0;
    repeat (100) @(negedge clk);
    pass_token(4, 3);
    pass_token(4, 4);
    expect_mapper_free("skip during the drops");
    for (int s = 0; s < 4; s++) begin
      p.push_back(mixed_packet(6, s, s == 0, 0));
      push_packet(p[s]);
    end
    expect_mapper_free("frame after the skip during the drops");
    for (int s = 0; s < 4; s++) expect_symbol(6, s, 0, p[s], 1'b1);

    // Malformed packets of a skipped frame, one cut short by the next frame,
    // leave a full store of needed references alone. The next frame waits
    // for a slot.
    p.delete();
    q.delete();
    for (int s = 0; s < 4; s++) begin
      p.push_back(mixed_packet(7, s, s == 0, 0));
      push_packet(p[s]);
    end
    wait_mapper_idle();
    skip(8);
    for (int s = 0; s < 4; s++) q.push_back(mixed_packet(8, s, s == 0, 0));
    q[1].beats = 300;
    q[3].beats = 200;
    q[3].tlast_on_end = 1'b0;
    foreach (q[n]) push_packet(q[n]);
    mid = mixed_packet(9, 0, 1'b1, 0);
    push_packet(mid);
    push_packet(mixed_packet(9, 1, 1'b0, 0));
    wait_mapper_on(mid, 0, "malformed packets of a skipped frame");
    expect_mapper_held("frame 9 behind a full store");
    for (int s = 0; s < 4; s++) expect_symbol(7, s, 1, p[s], 1'b1);
    expect_symbol(9, 0, 1, mid, 1'b1);

    // The token position is forgotten once the stream has passed it, so it
    // does not discard references of the next lap of frame numbers
    pass_token(9, 1);
    stall_pct = 0;
    gap_pct   = 0;
    for (int frame = 10; frame < (1 << (RUN_FRAME_W - 1)) + 13; frame++) begin
      RefPacket r = mixed_packet(frame, 0, 1'b1, 0);
      push_packet(r);
      expect_symbol(frame, 0, 0, r, 1'b1);
    end
    drain();
    wait_mapper_idle();
    check_error_count("skip_drops");
  endtask

  task automatic test_skip_drops_abort();
    RefPacket p[$];
    RefPacket mid;
    start_run();
    framer_running = 1'b1;
    run_frame(0, 2, 0, 0);

    // Abort while a packet of the skipped frame passes a store full of the
    // references of dropped symbols
    for (int s = 2; s < 6; s++) push_packet(mixed_packet(0, s, 1'b0, 0));
    wait_mapper_idle();
    skip(1);
    for (int s = 0; s < 2; s++) push_packet(mixed_packet(1, s, s == 0, 0));
    mid = mixed_packet(1, 2, 1'b0, 0);
    push_packet(mid);
    for (int s = 3; s < 8; s++) push_packet(mixed_packet(1, s, 1'b0, 0));
    wait_mapper_on(mid, 150, "abort during a skipped frame");
    @(negedge clk);
    abort  = 1'b1;
    enable = 1'b0;
    @(negedge clk);
    abort = 1'b0;
    framer_running = 1'b0;
    expect_mapper_free("after the abort");

    // Tokens of the aborted run pass after ENABLE rises and free nothing
    start_run();
    for (int s = 0; s < 4; s++) begin
      p.push_back(mixed_packet(0, s, s == 0, 0));
      push_packet(p[s]);
    end
    wait_mapper_idle();
    for (int s = 2; s < 6; s++) pass_token(0, s);
    pass_token(0, 6, 1'b1);
    framer_running = 1'b1;
    for (int s = 0; s < 4; s++) expect_symbol(0, s, 0, p[s], 1'b1);

    // Reset while a skipped frame passes and the store holds a passed slot
    p.delete();
    for (int s = 4; s < 8; s++) push_packet(mixed_packet(0, s, 1'b0, 0));
    wait_mapper_idle();
    pass_token(0, 4);
    skip(1);
    mid = mixed_packet(1, 0, 1'b1, 0);
    push_packet(mid);
    for (int s = 1; s < 6; s++) push_packet(mixed_packet(1, s, 1'b0, 0));
    wait_mapper_on(mid, 100, "reset during a skipped frame");
    mapper_hold = 1'b1;
    mapper_cut  = 1'b1;
    mapper_q.delete();
    init_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    while (mapper_busy) @(negedge clk);
    mapper_cut = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    mapper_hold = 1'b0;
    sent_level_error_syms = 0;
    sent_bad_packets = 0;
    ref_error_count = 0;

    // A token before the first need of the new run is not trusted
    start_run();
    framer_running = 1'b1;
    p.delete();
    for (int s = 0; s < 4; s++) begin
      p.push_back(mixed_packet(0, s, s == 0, 0));
      push_packet(p[s]);
    end
    wait_mapper_idle();
    pass_token(0, 2);
    for (int s = 0; s < 4; s++) expect_symbol(0, s, 0, p[s], 1'b1);
    drain();
    wait_mapper_idle();
    check_error_count("skip_drops_abort");
  endtask

  task automatic test_wrap();
    // Run frame numbers wrap at 2**RUN_FRAME_W
    stall_pct = 0;
    gap_pct   = 0;
    start_run();
    framer_running = 1'b1;
    for (int frame = 0; frame < (1 << RUN_FRAME_W) + 3; frame++) begin
      RefPacket p = mixed_packet(frame, 0, 1'b1, 0);
      push_packet(p);
      expect_symbol(frame, 0, 0, p, 1'b1);
    end
    drain();
    check_error_count("wrap");
  endtask

  task automatic test_reset();
    RefPacket p[$];
    ctx_cfg[0].coef_en = 1'b0;
    start_run();
    framer_running = 1'b1;
    for (int s = 0; s < 3; s++) begin
      p.push_back(mixed_packet(0, s, s == 0, 0));
      push_packet(p[s]);
    end
    expect_symbol(0, 0, 0, p[0], 1'b1);

    drain();

    // Reset with a packet half sent and a block half out of the engine
    p.push_back(mixed_packet(0, 3, 1'b0, 0));
    push_packet(p[3]);
    fork
      begin
        Block b = make_block(0, 0, p[1], 0);
        bit   ready;
        need(0, 1, ready);
        if (ready) emit_block(b);
      end
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    if (!mapper_busy) fail("mapper idle when the reset was applied");
    mapper_hold = 1'b1;
    mapper_cut  = 1'b1;
    mapper_q.delete();
    init_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    while (mapper_busy) @(negedge clk);
    mapper_cut = 1'b0;
    ref_tvalid = 1'b1;
    ref_tdata  = 32'($urandom);
    ref_tuser  = 1'b1;
    ref_tlast  = 1'b0;
    repeat (5) begin
      @(negedge clk);
      #1;
      if (ref_tready) fail("TREADY high in reset");
    end

    // A reference beat in the first cycle after reset is taken and dropped
    rst_n = 1'b1;
    #1;
    if (!ref_tready) fail("TREADY low in the first cycle after reset");
    if (fb_full != '0 || ref_ready || ref_lost || ref_error) fail("outputs not clear after reset");
    @(negedge clk);
    ref_tvalid = 1'b0;
    ref_tuser = 1'b0;
    mapper_hold = 1'b0;
    sent_level_error_syms = 0;
    sent_bad_packets = 0;
    ref_error_count = 0;

    // The next run starts clean
    start_run();
    framer_running = 1'b1;
    run_frame(0, 4, 0, 2);
    drain();
    check_error_count("reset");
  endtask

  task automatic test_random();
    int frame = 0;
    RefPacket sent[$];
    ctx_cfg[1].coef_en   = 1'b1;
    ctx_cfg[1].coef_bank = 1'b0;
    load_bank(1'b0, 15);
    start_run();
    framer_running = 1'b1;
    for (int n = 0; n < 6; n++) begin
      int syms = $urandom_range(2, 6);
      stall_pct = $urandom_range(0, 60);
      gap_pct   = $urandom_range(0, 60);
      sent.delete();
      for (int s = 0; s < syms; s++) begin
        RefPacket p = mixed_packet(frame, s, s == 0, $urandom_range(0, 3) == 0 ? 2 : 0);
        if ($urandom_range(0, 7) == 0) p.beats = $urandom_range(1, BEATS - 1);
        else if ($urandom_range(0, 15) == 0) p.tlast_on_end = 1'b0;
        sent.push_back(p);
        push_packet(p);
      end
      for (int s = 0; s < syms; s++) begin
        if ($urandom_range(0, 5) != 0) begin
          expect_symbol(frame, s, frame % NUM_CTX, sent[s], sent[s].good_length());
        end
      end
      frame++;
    end
    drain();
    wait_mapper_idle();
    repeat (10) @(negedge clk);
    check_error_count("random");
  endtask

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 3_000_000;
    wait (cycle > longint'(limit));
    $fatal(1, "tb_refdiv: cycle watchdog after %0d cycles", limit);
  end

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "main";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    init_inputs();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg[ctx] = '0;
      default_scales(ctx);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      "main": test_main();
      "table": test_table();
      "pairing": test_pairing();
      "wrap": test_wrap();
      "skip": test_skip();
      "reset": test_reset();
      "skip_drops": test_skip_drops();
      "skip_drops_abort": test_skip_drops_abort();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (checked_blocks == 0) fail("no block was checked");
    $display("blocks %0d, bins %0d, worst error %0.3f LSB, rms error %0.3f LSB", checked_blocks,
             checked_bins, worst_error, $sqrt(error_sum_sq / real'(2 * checked_bins + 1)));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_refdiv %s: %0d errors", test, errors);
    $finish;
  end

endmodule
