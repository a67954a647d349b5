// Behavioural models of the ASAP7 sequential cells in our netlist
//
// The UDP tables of the platform's SEQ model file are read by the 5.052
// release of Verilator, but a flop on the main clock then samples the new value
// of a flop behind the ICG cell. These models update with nonblocking assignments instead, like the
// DFFHQN models of the flow's own dff.v. They follow the cell functions of the
// platform models and are compared with them under Icarus by tb_seq_models.sv.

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
