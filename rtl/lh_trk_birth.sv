// Strongest-first choice of the measurements that start tracks. A first pass
// over the measurements counts the candidates and keeps the 64 largest keys
// {power, ~index} in a sorted register, so the key at position births - 1 is
// the threshold whatever the number of free slots turns out to be. A second
// pass in entry order then hands every candidate at or above the threshold
// to the update unit through a small FIFO.
module lh_trk_birth
  import lh_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_scan,
    input  logic [COUNT_W-1:0] i_entries,
    output logic               o_scan_done,
    output logic [COUNT_W-1:0] o_candidates,

    input logic                     i_release,
    input logic [TRACK_COUNT_W-1:0] i_births,

    output logic                       o_meas_rd_en,
    output logic         [ENTRY_W-1:0] o_meas_rd_addr,
    input  lh_trk_meas_t               i_meas_rd_data,
    input  logic                       i_gate_rd_data,

    output logic                   o_start_valid,
    input  logic                   i_start_ready,
    output logic        [ZR_W-1:0] o_start_z_r,
    output logic signed [ZV_W-1:0] o_start_z_v
);

  localparam int KEY_W = POWER_W + ENTRY_W;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int START_W = ZR_W + ZV_W;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_SCAN,
    PASS_DRAW
  } pass_e;

  pass_e pass_r;
  logic [COUNT_W-1:0] addr_r;
  logic read;
  logic read_r;
  logic [ENTRY_W-1:0] read_index_r;
  logic stage_r;
  logic candidate_r;
  logic [KEY_W-1:0] key_r;
  logic [ZR_W-1:0] z_r_r;
  logic [ZV_W-1:0] z_v_r;
  logic [TRACK_COUNT_W-1:0] wanted_r;
  logic [KEY_W-1:0] threshold_r;
  logic push;
  logic drained;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_full;

  // Reads, one a clock, held back in the second pass while the FIFO could
  // not take every read in flight
  logic room;

  assign room = fifo_count + FIFO_COUNT_W'(read_r) + FIFO_COUNT_W'(stage_r) < FIFO_COUNT_W'(FIFO_DEPTH);

  always_comb begin
    read = 1'b0;
    if (addr_r < i_entries) begin
      if (pass_r == PASS_SCAN) read = 1'b1;
      if (pass_r == PASS_DRAW) read = room && wanted_r != '0;
    end
  end

  assign o_meas_rd_en = read;
  assign o_meas_rd_addr = addr_r[ENTRY_W-1:0];
  assign drained = (addr_r >= i_entries || (pass_r == PASS_DRAW && wanted_r == '0)) && !read_r &&
      !stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= 1'b0;
      stage_r <= 1'b0;
    end else begin
      read_r  <= read;
      stage_r <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_index_r <= addr_r[ENTRY_W-1:0];
    if (read_r) begin
      candidate_r <= i_meas_rd_data.valid && !i_gate_rd_data;
      key_r <= {i_meas_rd_data.power, ~read_index_r};
      z_r_r <= i_meas_rd_data.z_r;
      z_v_r <= i_meas_rd_data.z_v;
    end
  end

  // Passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r   <= PASS_IDLE;
      addr_r   <= '0;
      wanted_r <= '0;
    end else begin
      if (read) addr_r <= addr_r + 1'b1;
      if (push) wanted_r <= wanted_r - 1'b1;
      case (pass_r)
        PASS_SCAN: if (drained) pass_r <= PASS_IDLE;
        PASS_DRAW: if (drained) pass_r <= PASS_IDLE;
        default: begin
          if (i_scan) begin
            pass_r <= PASS_SCAN;
            addr_r <= '0;
          end else if (i_release && i_births != '0) begin
            pass_r   <= PASS_DRAW;
            addr_r   <= '0;
            wanted_r <= i_births;
          end
        end
      endcase
    end
  end

  assign o_scan_done = pass_r == PASS_SCAN && drained;

  // Sorted register, largest key first. A free position sorts below every
  // key, and the last key drops out when a larger one comes in.
  logic [KEY_W-1:0] keys_r[SLOTS];
  logic [SLOTS-1:0] filled_r;
  logic [SLOTS-1:0] below;
  logic insert;

  assign insert = pass_r == PASS_SCAN && stage_r && candidate_r;

  always_comb begin
    for (int position = 0; position < SLOTS; position++) begin
      below[position] = !filled_r[position] || keys_r[position] < key_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (i_scan) begin
      filled_r <= '0;
    end else if (insert) begin
      filled_r <= {filled_r[SLOTS-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      for (int position = 0; position < SLOTS; position++) begin
        if (below[position]) begin
          if (position == 0 || !below[position-1]) keys_r[position] <= key_r;
          else keys_r[position] <= keys_r[position-1];
        end
      end
    end
  end

  // Candidate count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_candidates <= '0;
    end else if (i_scan) begin
      o_candidates <= '0;
    end else if (insert) begin
      o_candidates <= o_candidates + 1'b1;
    end
  end

  // Threshold, the smallest key that starts
  always_ff @(posedge i_clk) begin
    if (pass_r == PASS_IDLE && i_release && i_births != '0) begin
      threshold_r <= keys_r[SLOT_W'(i_births-1'b1)];
    end
  end

  // Starts in entry order
  assign push = pass_r == PASS_DRAW && stage_r && candidate_r && key_r >= threshold_r &&
      wanted_r != '0;

  lh_fifo #(
      .WIDTH(START_W),
      .DEPTH(FIFO_DEPTH)
  ) u_starts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_wdata({z_r_r, z_v_r}),
      .i_pop  (o_start_valid && i_start_ready),
      .o_rdata({o_start_z_r, o_start_z_v}),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_start_valid = !fifo_empty;

`ifndef SYNTHESIS
  a_scan_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan |-> pass_r == PASS_IDLE);
  a_release_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> pass_r == PASS_IDLE);
  a_births_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> 32'(i_births) <= 32'(o_candidates) && 32'(i_births) <= SLOTS);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);
  // Exactly births keys reach the threshold, so the pass ends with none wanted
  a_draw_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_r == PASS_DRAW && drained |-> wanted_r == '0);
  logic sorted;

  always_comb begin
    sorted = 1'b1;
    for (int position = 1; position < SLOTS; position++) begin
      if (filled_r[position] && keys_r[position-1] <= keys_r[position]) sorted = 1'b0;
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted);
`endif

endmodule
