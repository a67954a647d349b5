// Clock gate wrapper
//
// The enable is latched while the clock is low and ANDed with it. Test enable
// and reset force the gate open, so the synchronous reset reaches gated flops.
module lh_clock_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic enable;

  assign enable = i_en || i_test_en || !i_rst_n;

`ifdef LH_ASAP7_CELLS
  OPENROAD_CLKGATE u_icg (
      .CK (i_clk),
      .E  (enable),
      .GCK(o_gclk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!i_clk) enable_latched = enable;
  end

  assign o_gclk = i_clk && enable_latched;
`endif

endmodule
