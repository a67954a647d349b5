// Feedback delay line of one delay-feedback stage. Every clock edge is a beat,
// and a beat leaves exactly DELAY edges after it went in. Lines of 32 beats and
// more keep two beats per row of a single-port RAM, written on even beats and
// read on odd ones, and shorter lines are flop arrays written in place.
module lh_fft_delay #(
    parameter int DELAY = 128,
    parameter int WIDTH = 144
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  localparam int RAM_MIN_DELAY = 32;
  localparam int SLOT_W = (DELAY > 1) ? $clog2(DELAY) : 1;

  if (DELAY == 1) begin : g_one
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) o_valid <= 1'b0;
      else o_valid <= i_valid;
    end

    always_ff @(posedge i_clk) o_data <= i_data;
  end else begin : g_line
    logic [SLOT_W-1:0] slot_r;
    logic [ DELAY-1:0] valid_line_r;

    // Slot of the beat going in, which also holds the beat going out
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) slot_r <= '0;
      else slot_r <= slot_r + 1'b1;
    end

    // Valid bits stay in reset flops, so no stale beat leaves after a reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) valid_line_r <= '0;
      else valid_line_r[slot_r] <= i_valid;
    end

    assign o_valid = valid_line_r[slot_r];

    if (DELAY >= RAM_MIN_DELAY) begin : g_ram
      // Row r holds slots 2r and 2r + 1. An even beat waits in low_r and an
      // odd one in high_r, and the next even beat writes the pair to their
      // row, so the RAM access has a stage of its own. An odd beat reads the
      // next row, whose two old beats go out in the following two cycles.
      // Read data is only valid in the cycle after the read, and the write in
      // that cycle may change it, so the odd old beat is kept in hold_r and
      // leaves from there.
      localparam int ROWS = DELAY / 2;
      localparam int ROW_W = SLOT_W - 1;

      logic [  WIDTH-1:0] low_r;
      logic [  WIDTH-1:0] high_r;
      logic [  WIDTH-1:0] hold_r;
      logic               write;
      logic [  ROW_W-1:0] row;
      logic [2*WIDTH-1:0] row_rdata;

      assign write = !slot_r[0];
      assign row   = write ? (slot_r[SLOT_W-1:1] - 1'b1) : (slot_r[SLOT_W-1:1] + 1'b1);

      always_ff @(posedge i_clk) begin
        if (slot_r[0]) high_r <= i_data;
        else low_r <= i_data;
      end

      lh_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(2 * WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ce   (1'b1),
          .i_we   (write),
          .i_addr (row),
          .i_wdata({high_r, low_r}),
          .o_rdata(row_rdata)
      );

      always_ff @(posedge i_clk) begin
        if (!slot_r[0]) hold_r <= row_rdata[WIDTH+:WIDTH];
      end

      assign o_data = slot_r[0] ? hold_r : row_rdata[WIDTH-1:0];
    end else begin : g_flops
      logic [WIDTH-1:0] data_line_r[DELAY];

      always_ff @(posedge i_clk) data_line_r[slot_r] <= i_data;

      assign o_data = data_line_r[slot_r];
    end
  end

  if (DELAY < 1 || (DELAY & (DELAY - 1)) != 0) begin : g_bad_delay
    $error("lh_fft_delay: DELAY %0d is not a power of two", DELAY);
  end

`ifndef SYNTHESIS
  // Reference line, a queue of the last DELAY beats
  logic [WIDTH:0] history[$];
  logic history_full;
  logic history_match;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      history.delete();
    end else begin
      history.push_back({i_valid, i_data});
      if (history.size() > DELAY) void'(history.pop_front());
    end
  end

  always_comb begin
    history_full  = (history.size() == DELAY);
    history_match = history_full && ({o_valid, o_data} == history[0]);
  end

  // A beat comes out unchanged exactly DELAY beats after it went in
  assert property (@(posedge i_clk) disable iff (!i_rst_n) history_full |-> history_match)
  else $error("fft delay %0d: beat out of step", DELAY);
`endif

endmodule
