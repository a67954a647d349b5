// Radio, mapper and APB host against independent receivers and a register file
module tb_models;
  import lh_pkg::*;
  import lh_dv_pkg::*;

  localparam int NUM_SYMBOLS = 60;
  localparam int FRAME_SYMBOLS = 20;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int APB_REGS = 8;
  localparam int RESET_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   rx_ready_percent = 90;
  int   ref_ready_percent = 70;

  always #1.6276ns clk = !clk;

  // Radio and its receiver
  logic [NUM_CH-1:0] rx_tvalid;
  logic [NUM_CH-1:0][63:0] rx_tdata;
  logic [NUM_CH-1:0] rx_tready;
  logic tx_marker;

  lh_radio u_radio (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_tvalid   (rx_tvalid),
      .o_tdata    (rx_tdata),
      .i_tready   (rx_tready),
      .o_tx_marker(tx_marker)
  );

  // Mapper and its receiver
  logic ref_tvalid;
  logic ref_tready;
  logic [31:0] ref_tdata;
  logic ref_tlast;
  logic ref_tuser;

  lh_mapper u_mapper (
      .i_clk      (clk),
      .i_tx_marker(tx_marker),
      .o_tvalid   (ref_tvalid),
      .i_tready   (ref_tready),
      .o_tdata    (ref_tdata),
      .o_tlast    (ref_tlast),
      .o_tuser    (ref_tuser)
  );

  // APB host and a register file with wait states
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  lh_apb_host u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  logic [APB_DATA_W-1:0] regs[APB_REGS];
  int apb_completed = 0;

  always_ff @(posedge clk) begin
    pready  <= 1'b0;
    pslverr <= 1'b0;
    if (psel && penable && !pready && $urandom_range(2) == 0) begin
      pready <= 1'b1;
      if (paddr >= APB_ADDR_W'(4 * APB_REGS) || paddr[1:0] != 2'b00) pslverr <= 1'b1;
      else if (pwrite) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) regs[paddr[4:2]][8*b+:8] <= pwdata[8*b+:8];
      end else prdata <= regs[paddr[4:2]];
    end
  end

  always_ff @(posedge clk) if (psel && penable && pready) apb_completed <= apb_completed + 1;

  // Receivers with random backpressure
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) rx_tready[c] <= rst_n && $urandom_range(99) < rx_ready_percent;
    ref_tready <= rst_n && $urandom_range(99) < ref_ready_percent;
  end

  int rx_beats[NUM_CH][$];
  logic [63:0] rx_words[NUM_CH][$];
  longint marker_at = -1;
  longint cycle = 0;
  logic [31:0] ref_words[$];
  logic ref_lasts[$];
  logic ref_users[$];
  longint ref_cycles[$];

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (tx_marker) begin
      marker_at <= cycle;
      for (int c = 0; c < NUM_CH; c++) rx_beats[c].push_back(rx_words[c].size());
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (rx_tvalid[c] && rx_tready[c]) rx_words[c].push_back(rx_tdata[c]);
    end
    if (ref_tvalid && ref_tready) begin
      ref_words.push_back(ref_tdata);
      ref_lasts.push_back(ref_tlast);
      ref_users.push_back(ref_tuser);
      ref_cycles.push_back(cycle);
    end
  end

  // Stream rules at every port
  for (genvar c = 0; c < NUM_CH; c++) begin : g_rx_rules
    assert property (@(posedge clk) disable iff (!rst_n)
                     rx_tvalid[c] && !rx_tready[c] |=> rx_tvalid[c] && $stable(
        rx_tdata[c]
    ));
  end
  assert property (@(posedge clk) ref_tvalid && !ref_tready |=> ref_tvalid && $stable(
      {ref_tdata, ref_tlast, ref_tuser}
  ));
  assert property (@(posedge clk) $past(!rst_n) && !rst_n |-> rx_tvalid == '0);
  assert property (@(posedge clk) penable |-> psel);
  assert property (@(posedge clk) psel && !penable |=> psel && penable);
  assert property (@(posedge clk) psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // Radio: the marker beat, then marker_offset samples, then the symbols
  task automatic check_radio(lh_scene scene);
    lh_radio_synth synth;
    int sample_index;
    int beat;
    logic [31:0] word;
    int mismatches;

    synth = new(scene);
    for (int c = 0; c < NUM_CH; c++) begin
      if (rx_beats[c].size() != 1) begin
        $display("ERROR: channel %0d saw %0d markers", c, rx_beats[c].size());
        errors++;
      end
    end
    if (rx_beats[0].size() == 1 && rx_beats[0][0] != u_radio.pre_beats) begin
      $display("ERROR: channel 0 had taken %0d beats at the marker, expected %0d", rx_beats[0][0],
               u_radio.pre_beats);
      errors++;
    end

    mismatches   = 0;
    sample_index = 2 * u_radio.pre_beats + scene.marker_offset;
    for (int s = 0; s < NUM_SYMBOLS; s++) begin
      synth.make_symbol(s);
      for (int n = 0; n < synth.length; n++) begin
        beat = sample_index / 2;
        for (int c = 0; c < NUM_CH; c++) begin
          word = sample_index % 2 == 1 ? rx_words[c][beat][63:32] : rx_words[c][beat][31:0];
          if (word != {synth.sample_q[c][n][15:0], synth.sample_i[c][n][15:0]}) mismatches++;
        end
        sample_index++;
      end
      for (int n = 0; n < scene.cp_length(s); n++) begin
        if (synth.sample_i[0][n] != synth.sample_i[0][n+FFT_N]) mismatches++;
      end
    end
    if (mismatches != 0) begin
      $display("ERROR: %0d received samples differ from the scene", mismatches);
      errors++;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (longint'(rx_words[c].size()) != u_radio.beats_sent[c]) begin
        $display("ERROR: channel %0d received %0d beats, radio sent %0d", c, rx_words[c].size(),
                 u_radio.beats_sent[c]);
        errors++;
      end
    end
  endtask

  // Mapper: packet lengths, flags, content and pacing
  task automatic check_mapper(lh_scene scene);
    int beat;
    int length;
    int bad;
    int bin;
    lh_ref_sc_t actual;
    longint start_cycle;

    beat = 0;
    bad  = 0;
    for (int s = 0; s < NUM_SYMBOLS; s++) begin
      length = u_mapper.packet_beats(s);
      start_cycle = ref_cycles[beat];
      if (start_cycle < marker_at + scene.air_end_cycle(s) + u_mapper.late_cycles) begin
        $display("ERROR: symbol %0d reference started at cycle %0d, before its release", s,
                 start_cycle);
        errors++;
      end
      for (int b = 0; b < length; b++) begin
        for (int half = 0; half < 2; half++) begin
          bin = 2 * b + half;
          actual = lh_ref_sc_t'(ref_words[beat][16*half+:16]);
          if (b >= FFT_N / 2) begin
            if (actual != '0) bad++;
          end else if (s inside {u_mapper.bad_level_symbols} && bin == u_mapper.bad_level_bin) begin
            if (!lh_tlm::level_error(actual)) bad++;
          end else if (actual != scene.reference(s, bin)) bad++;
        end
        if (ref_lasts[beat] != (b == length - 1) || ref_users[beat] != (s % FRAME_SYMBOLS == 0 && b == 0))
          bad++;
        beat++;
      end
    end
    if (bad != 0 || beat != ref_words.size()) begin
      $display("ERROR: %0d reference beats wrong, %0d of %0d beats checked", bad, beat,
               ref_words.size());
      errors++;
    end
  endtask

  task automatic check_apb();
    logic [APB_DATA_W-1:0] model[APB_REGS];
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] value;
    logic slverr;
    logic [APB_ADDR_W-1:0] addr;
    int started;

    started = apb_completed;
    for (int i = 0; i < APB_REGS; i++) begin
      value = $urandom;
      u_apb.strobe = 4'hF;
      u_apb.write(APB_ADDR_W'(4 * i), value, slverr);
      model[i] = value;
      if (slverr) errors++;
    end
    for (int n = 0; n < 200; n++) begin
      addr = APB_ADDR_W'(4 * $urandom_range(APB_REGS + 1));
      if ($urandom_range(1) == 1) begin
        value = $urandom;
        u_apb.strobe = 4'($urandom);
        u_apb.write(addr, value, slverr);
        if (int'(addr) < 4 * APB_REGS)
          for (int b = 0; b < 4; b++) if (u_apb.strobe[b]) model[addr[4:2]][8*b+:8] = value[8*b+:8];
      end else begin
        u_apb.read(addr, data, slverr);
        if (int'(addr) < 4 * APB_REGS && data != model[addr[4:2]]) begin
          $display("ERROR: APB read %h gave %h, expected %h", addr, data, model[addr[4:2]]);
          errors++;
        end
      end
      if (slverr != (int'(addr) >= 4 * APB_REGS)) begin
        $display("ERROR: APB %h PSLVERR %0b", addr, slverr);
        errors++;
      end
    end
    @(posedge clk);
    if (apb_completed - started != APB_REGS + 200) begin
      $display("ERROR: %0d APB transfers completed, expected %0d", apb_completed - started,
               APB_REGS + 200);
      errors++;
    end
  endtask

  // A reset in mid-stream: beats due in reset are lost, the rest arrive
  task automatic check_radio_reset(lh_scene scene);
    longint sent_before[NUM_CH];
    longint lost_before[NUM_CH];
    longint received_before[NUM_CH];
    longint expected;

    for (int c = 0; c < NUM_CH; c++) begin
      sent_before[c] = u_radio.beats_sent[c];
      lost_before[c] = u_radio.beats_lost[c];
      received_before[c] = longint'(rx_words[c].size());
    end
    u_radio.pre_beats = 4;
    fork
      u_radio.run(scene, 0, 2);
      begin
        repeat (2000) @(posedge clk);
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        rst_n <= 1'b1;
      end
    join

    expected = longint'((2 * u_radio.pre_beats + scene.marker_offset + 2 * u_radio.tail_beats +
                         scene.cp_length(0) + scene.cp_length(1) + scene.cp_length(2) + 3 * FFT_N +
        1) / 2);
    for (int c = 0; c < NUM_CH; c++) begin
      if (u_radio.beats_lost[c] - lost_before[c] < longint'(RESET_CYCLES / 5 - 2) ||
          u_radio.beats_sent[c] - sent_before[c] + u_radio.beats_lost[c] - lost_before[c] != expected ||
          longint'(rx_words[c].size()) - received_before[c] != u_radio.beats_sent[c] - sent_before[c]) begin
        $display("ERROR: channel %0d after reset: %0d sent, %0d lost, %0d expected", c,
                 u_radio.beats_sent[c] - sent_before[c], u_radio.beats_lost[c] - lost_before[c],
                 expected);
        errors++;
      end
    end
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display(
            "radio busy %0b, %0d beats sent; mapper busy %0b, %0d symbols sent; %0d APB transfers",
            u_radio.busy, u_radio.beats_sent[0], u_mapper.busy, u_mapper.symbols_sent,
            u_apb.transfers);
        $display("ref beats %0d valid %b ready %b fire %b", ref_words.size(), ref_tvalid,
                 ref_tready, u_mapper.fire);
        $display("marker %0d %0d %0d, mapper cycle %0d", u_radio.marker_cycle,
                 u_mapper.marker_cycle, marker_at, u_mapper.cycle);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none
  end

  initial begin
    lh_scene scene;
    real rate;

    scene = new(7);
    scene.add_standard_targets();
    scene.data_code = 0;
    scene.marker_offset = 37;
    scene.finish();

    $display("air end %0d %0d, ref beats %0d", scene.air_end_cycle(0), scene.air_end_cycle(1),
             ref_words.size());
    u_radio.gap_percent = 30;
    u_radio.skew = '{0, 3, 7, 1};
    u_mapper.stall_percent = 20;
    u_mapper.late_cycles = -1500;
    u_mapper.short_symbols = '{5};
    u_mapper.long_symbols = '{9};
    u_mapper.bad_level_symbols = '{12, 13};

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      u_radio.run(scene, 0, NUM_SYMBOLS - 1);
      begin
        for (int f = 0; f < NUM_SYMBOLS / FRAME_SYMBOLS; f++) begin
          u_mapper.send_frame(scene, FRAME_SYMBOLS * f, FRAME_SYMBOLS);
        end
      end
      check_apb();
    join

    rate = real'(u_radio.beats_sent[0]) / real'(u_radio.cycle);
    $display("radio: %0d beats in %0d cycles (%.4f per cycle), marker at cycle %0d, backlog %0d",
             u_radio.beats_sent[0], u_radio.cycle, rate, marker_at, u_radio.peak_backlog);
    if (rate < 0.195 || rate > 0.2) begin
      $display("ERROR: radio beat rate %.4f, expected 0.2", rate);
      errors++;
    end
    check_radio(scene);
    check_mapper(scene);
    check_radio_reset(scene);

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
