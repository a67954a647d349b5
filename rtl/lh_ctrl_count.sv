// Event and cycle counters
//
// The event counters add every pulse of their sources, two in one cycle where
// a counter has two sources. The 64-bit cycle counters count total cycles and
// the enabled cycles of each clock gate. Their upper half is carried one cycle
// late to keep the adder at 32 bits, and a read of the lower half captures the
// matching upper half for the following read.
module lh_ctrl_count
  import lh_pkg::*;
  import lh_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_sym_framed,
    input logic i_sym_skipped,
    input logic i_sym_done,
    input logic i_sym_dropped,
    input logic i_frame_skipped,
    input logic i_ref_error,
    input logic i_axi_error_burst,

    input logic [    NUM_GATES-1:0] i_gate_en,
    input logic                     i_cycles_clear,
    input logic [NUM_CYCLE_CNT-1:0] i_capture,

    output logic [NUM_EVENT_CNT-1:0][31:0] o_event_count,
    output logic [NUM_CYCLE_CNT-1:0][31:0] o_cycles_lo,
    output logic [NUM_CYCLE_CNT-1:0][31:0] o_cycles_hi
);

  logic [NUM_EVENT_CNT-1:0][31:0] event_count_r;
  logic [NUM_EVENT_CNT-1:0][1:0] event_inc;

  logic [NUM_CYCLE_CNT-1:0] cycle_en;
  logic [NUM_CYCLE_CNT-1:0] cycle_en_r;
  logic [NUM_CYCLE_CNT-1:0][31:0] cycles_lo_r;
  logic [NUM_CYCLE_CNT-1:0][31:0] cycles_hi_r;
  logic [NUM_CYCLE_CNT-1:0] carry_r;
  logic [NUM_CYCLE_CNT-1:0][31:0] hi_capture_r;

  // Event counters
  always_comb begin
    event_inc[EVT_SYM_FRAMED] = 2'(i_sym_framed) + 2'(i_sym_skipped);
    event_inc[EVT_SYM_DONE] = 2'(i_sym_done);
    event_inc[EVT_SYM_DROPPED] = 2'(i_sym_dropped) + 2'(i_sym_skipped);
    event_inc[EVT_FRAMES_SKIPPED] = 2'(i_frame_skipped);
    event_inc[EVT_REF_ERRORS] = 2'(i_ref_error);
    event_inc[EVT_AXI_ERRORS] = 2'(i_axi_error_burst);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_count_r <= '0;
    end else begin
      for (int k = 0; k < NUM_EVENT_CNT; k++) begin
        event_count_r[k] <= event_count_r[k] + 32'(event_inc[k]);
      end
    end
  end

  // Gate enables are registered before counting, because the request of a
  // remote unit arrives late in the cycle.
  assign cycle_en = {i_gate_en, 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_en_r <= '0;
    end else begin
      cycle_en_r <= cycle_en;
    end
  end

  // Cycle counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_lo_r <= '0;
      cycles_hi_r <= '0;
      carry_r <= '0;
    end else if (i_cycles_clear) begin
      cycles_lo_r <= '0;
      cycles_hi_r <= '0;
      carry_r <= '0;
    end else begin
      for (int k = 0; k < NUM_CYCLE_CNT; k++) begin
        if (cycle_en_r[k]) cycles_lo_r[k] <= cycles_lo_r[k] + 1'b1;
        carry_r[k] <= cycle_en_r[k] && (&cycles_lo_r[k]);
        cycles_hi_r[k] <= cycles_hi_r[k] + 32'(carry_r[k]);
      end
    end
  end

  // Upper half as of the lower-half read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_capture_r <= '0;
    end else begin
      for (int k = 0; k < NUM_CYCLE_CNT; k++) begin
        if (i_cycles_clear) hi_capture_r[k] <= '0;
        else if (i_capture[k]) hi_capture_r[k] <= cycles_hi_r[k] + 32'(carry_r[k]);
      end
    end
  end

  assign o_event_count = event_count_r;
  assign o_cycles_lo   = cycles_lo_r;
  assign o_cycles_hi   = hi_capture_r;

`ifndef SYNTHESIS
  // Total cycles never stall outside a clear
  a_total_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_cycles_clear
  ) && $past(
      cycle_en_r[CYC_TOTAL]
  ) |-> cycles_lo_r[CYC_TOTAL] == $past(
      cycles_lo_r[CYC_TOTAL]
  ) + 1'b1);

  // A carry is pending for one cycle at most
  a_carry_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    carry_r[CYC_TOTAL] |=> !carry_r[CYC_TOTAL]);
`endif

endmodule
