// Modulation mapper model: reference levels and scale codes of a scene
module lh_mapper
  import lh_pkg::*;
  import lh_dv_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_tx_marker,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [31:0] o_tdata,
    output logic        o_tlast,
    output logic        o_tuser
);
  localparam int BEATS = FFT_N / 2;

  // Settings
  int stall_percent = 0;
  bit paced = 1'b1;

  // Stall cycles allowed within one packet, or -1 for no limit
  int stall_cap = -1;

  // Symbols from hold_from on wait while hold is set, and stop ends a frame
  // after the packet in flight
  int hold_from = -1;
  bit hold = 1'b0;
  bit stop = 1'b0;

  // Symbol s starts late_cycles after its last useful sample reached the
  // receive ports, and a negative value runs ahead of the air
  longint late_cycles = -2740;

  // Faults, by symbol count since the marker. A short packet has TLAST on beat
  // 511, a long one on beat 513, and a bad level is an I level of 2.
  int short_symbols[$];
  int long_symbols[$];
  int bad_level_symbols[$];
  int bad_level_bin = 300;

  // Status
  longint cycle = 0;
  longint marker_cycle = -1;
  longint beats_sent = 0;
  int symbols_sent = 0;
  int faults_sent = 0;
  bit busy = 1'b0;

  logic fire = 1'b0;
  logic marker_seen = 1'b0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tlast  = 1'b0;
    o_tuser  = 1'b0;
  end

  always @(negedge i_clk) begin
    fire = o_tvalid && i_tready;
    marker_seen = i_tx_marker;
  end

  always @(posedge i_clk) begin
    if (marker_seen) marker_cycle = cycle;
    cycle <= cycle + 1;
  end

  // The subcarrier as sent, including an injected level fault
  function automatic lh_ref_sc_t sent(lh_scene scene, int symbol, int bin);
    lh_ref_sc_t sc;
    sc = scene.reference(symbol, bin);
    if (bin == bad_level_bin && symbol inside {bad_level_symbols}) begin
      sc.i = LEVEL_W'(2);
      if (sc.code == 0) sc.code = SCALE_CODE_W'(1);
    end
    return sc;
  endfunction

  function automatic int packet_beats(int symbol);
    if (symbol inside {short_symbols}) return BEATS - 1;
    if (symbol inside {long_symbols}) return BEATS + 1;
    return BEATS;
  endfunction

  // Every output is driven from this one process, so a beat that follows a
  // transfer at the same edge never meets a second assignment to TVALID
  typedef struct {
    logic [31:0] data;
    logic last;
    logic user;
    longint release_cycle;
  } beat_t;

  beat_t queue[$];
  int packet_stalls = 0;

  // One random draw per offered cycle, as without a cap
  function automatic bit stalled();
    bit stall;
    stall = $urandom_range(99) < stall_percent;
    if (stall && stall_cap >= 0 && packet_stalls >= stall_cap) stall = 1'b0;
    if (stall) packet_stalls++;
    return stall;
  endfunction

  always @(posedge i_clk) begin
    if (fire) begin
      if (o_tlast) packet_stalls = 0;
      void'(queue.pop_front());
      beats_sent++;
    end
    if (o_tvalid && !fire) o_tvalid <= 1'b1;
    else if (queue.size() > 0 && queue[0].release_cycle <= cycle && !stalled()) begin
      o_tvalid <= 1'b1;
      o_tdata  <= queue[0].data;
      o_tlast  <= queue[0].last;
      o_tuser  <= queue[0].user;
    end else o_tvalid <= 1'b0;
  end

  // One frame: symbols first..first+count-1, TUSER on the first beat
  task automatic send_frame(lh_scene scene, int first, int count);
    int beats;
    beat_t beat;
    longint target;

    busy = 1'b1;
    for (int symbol = first; symbol < first + count; symbol++) begin
      while (hold && hold_from >= 0 && symbol >= hold_from && !stop) @(posedge i_clk);
      if (stop) break;
      while (paced && marker_cycle < 0) @(posedge i_clk);
      target = paced ? marker_cycle + scene.air_end_cycle(symbol) + late_cycles : 0;

      beats  = packet_beats(symbol);
      if (beats == BEATS - 1 || symbol inside {bad_level_symbols}) faults_sent++;

      // A long packet misses TLAST on beat 512, and its extra beat then forms a
      // one-beat packet, which is a second error
      if (beats == BEATS + 1) faults_sent += 2;
      for (int b = 0; b < beats; b++) begin
        beat.data = b < BEATS ? {sent(scene, symbol, 2 * b + 1), sent(scene, symbol, 2 * b)} : '0;
        beat.last = b == beats - 1;
        beat.user = symbol == first && b == 0;
        beat.release_cycle = b == 0 ? target : 0;
        queue.push_back(beat);
      end

      // Keep about one symbol queued, so that lateness is measured from the air
      while (queue.size() > BEATS) @(posedge i_clk);
      symbols_sent++;
    end
    while (queue.size() > 0 || o_tvalid) @(posedge i_clk);
    busy = 1'b0;
  endtask
endmodule
