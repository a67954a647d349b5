// Flop and clock-gate cells of the ASAP7 netlist for Verilator

// The platform's UDP tables are accepted by the 5.052 release of Verilator,
// but a flop on the main clock then samples the new value of a flop behind the
// ICG cell. We use nonblocking models instead, checked against the platform's
// under Icarus by gate-models.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  // Transparent while the clock is low
  always_latch begin
    if (!CLK) enable_latched = ENA | SE;
  end

  assign GCLK = CLK & enable_latched;

endmodule
