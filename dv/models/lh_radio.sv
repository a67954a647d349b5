// Radio model: four receive streams of a scene at 122.88 MS/s and the marker
module lh_radio
  import lh_pkg::*;
  import lh_dv_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic [NUM_CH-1:0]       o_tvalid,
    output logic [NUM_CH-1:0][63:0] o_tdata,
    input  logic [NUM_CH-1:0]       i_tready,
    output logic                    o_tx_marker
);
  localparam int CLOCKS_PER_BEAT = 5;

  typedef struct {
    logic [63:0] data;
    int index;
    longint release_cycle;
  } beat_t;

  // Settings
  int gap_percent = 0;
  int skew[NUM_CH] = '{default: 0};
  int pre_beats = 16;
  int tail_beats = 16;

  // A channel offers none of its beats from index hold_from[c] of the run on
  // while that is 0 or more. They stay queued, so the streams keep their beat
  // alignment once the hold is lifted.
  longint hold_from[NUM_CH] = '{default: -1};

  // Status
  longint cycle = 0;
  longint marker_cycle = -1;
  longint beats_sent[NUM_CH] = '{default: 0};
  longint beats_lost[NUM_CH] = '{default: 0};
  int peak_backlog = 0;
  int clipped = 0;
  bit busy = 1'b0;

  beat_t queue[NUM_CH][$];
  logic [NUM_CH-1:0] fire = '0;
  logic in_reset = 1'b1;

  initial begin
    o_tvalid = '0;
    o_tdata = '0;
    o_tx_marker = 1'b0;
  end

  // Handshakes are sampled mid-cycle, after the DUT has settled
  always @(negedge i_clk) begin
    fire = o_tvalid & i_tready;
    in_reset = !i_rst_n;
  end

  // Sample source: noise before the marker beat and the marker offset, then the
  // symbols with their cyclic prefix, then noise
  lh_radio_synth synth;
  int chunk;
  int position;
  int first_symbol;
  int last_symbol;

  function automatic void next_chunk();
    chunk++;
    position = 0;
    if (chunk == 1 && synth.scene.marker_offset > 0)
      synth.make_noise(-2, synth.scene.marker_offset);
    else if (chunk == 1) next_chunk();
    else if (chunk - 2 + first_symbol <= last_symbol) synth.make_symbol(chunk - 2 + first_symbol);
    else synth.make_noise(chunk, 2 * tail_beats + 1);
    clipped = synth.clipped;
  endfunction

  // One beat of every channel, which may straddle two chunks
  function automatic void make_beat(int index);
    logic [NUM_CH-1:0][31:0] low;
    beat_t beat;
    for (int half = 0; half < 2; half++) begin
      if (position >= synth.length) next_chunk();
      for (int c = 0; c < NUM_CH; c++) begin
        if (half == 0)
          low[c] = {synth.sample_q[c][position][15:0], synth.sample_i[c][position][15:0]};
        else begin
          beat.data = {
            synth.sample_q[c][position][15:0], synth.sample_i[c][position][15:0], low[c]
          };
          beat.index = index;
          beat.release_cycle = cycle + longint'(skew[c]);
          queue[c].push_back(beat);
        end
      end
      position++;
    end
  endfunction

  // Stream symbols first..last of a scene, counted from the marker
  task automatic run(lh_scene scene, int first, int last);
    int air_beats;
    int total_beats;
    int total_samples;
    bit marker_shown;
    bit marker_done;

    synth = new(scene);
    first_symbol = first;
    last_symbol = last;
    synth.make_noise(-1, 2 * pre_beats);
    chunk = 0;
    position = 0;
    total_samples = 2 * pre_beats + scene.marker_offset + 2 * tail_beats;
    for (int s = first; s <= last; s++) total_samples += scene.cp_length(s) + FFT_N;
    total_beats = (total_samples + 1) / 2;
    air_beats = 0;
    marker_shown = 1'b0;
    marker_done = 1'b0;
    busy = 1'b1;

    while (air_beats < total_beats || queue[0].size() + queue[1].size() + queue[2].size() +
           queue[3].size() > 0 || o_tvalid != '0) begin
      @(posedge i_clk);
      o_tx_marker <= 1'b0;

      // Beats taken at this edge
      for (int c = 0; c < NUM_CH; c++) begin
        if (fire[c]) begin
          void'(queue[c].pop_front());
          beats_sent[c]++;
        end
      end

      // Air timeline
      if (cycle % longint'(CLOCKS_PER_BEAT) == 0 && air_beats < total_beats) begin
        make_beat(air_beats);
        air_beats++;
      end

      // The front end cannot be held, so beats due in reset are lost
      for (int c = 0; c < NUM_CH; c++) begin
        if (queue[c].size() > peak_backlog) peak_backlog = queue[c].size();
        if (in_reset) begin
          while (queue[c].size() > 0 && queue[c][0].release_cycle <= cycle) begin
            void'(queue[c].pop_front());
            beats_lost[c]++;
          end
          o_tvalid[c] <= 1'b0;
        end else if (o_tvalid[c] && !fire[c]) begin
          o_tvalid[c] <= 1'b1;
        end else if (queue[c].size() > 0 && queue[c][0].release_cycle <= cycle &&
                     !(hold_from[c] >= 0 && longint'(queue[c][0].index) >= hold_from[c]) &&
                     $urandom_range(
                99
            ) >= gap_percent) begin
          o_tvalid[c] <= 1'b1;
          o_tdata[c]  <= queue[c][0].data;
          if (c == 0 && queue[c][0].index == pre_beats) marker_shown = 1'b1;
        end else begin
          o_tvalid[c] <= 1'b0;
        end
      end

      // Channel 0 shows the marker beat for the first time in this cycle, so it
      // is the first beat channel 0 accepts in or after the marker cycle
      if (!marker_done && marker_shown) begin
        o_tx_marker <= 1'b1;
        marker_cycle = cycle;
        marker_done  = 1'b1;
      end
      cycle++;
    end
    @(posedge i_clk);
    o_tx_marker <= 1'b0;
    busy = 1'b0;
  endtask
endmodule
