// Flops around a clock gate, traced to compare two sets of cell models
`timescale 1ns / 1ps

module tb_seq_models;

  localparam integer WARMUP = 8;
  localparam integer CYCLES = 400;

  reg clk;
  reg d;
  reg enable;
  reg scan;
  reg [31:0] state;
  wire gclk;
  wire [5:0] q;
  integer cycle;

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (scan),
      .GCLK(gclk)
  );

  // Main, gated, main, gated, then a second gated pair fed from the main clock
  DFFHQx4_ASAP7_75t_R u_flop0 (
      .CLK(clk),
      .D  (d),
      .Q  (q[0])
  );
  DFFHQx4_ASAP7_75t_R u_flop1 (
      .CLK(gclk),
      .D  (q[0]),
      .Q  (q[1])
  );
  DFFHQx4_ASAP7_75t_R u_flop2 (
      .CLK(clk),
      .D  (q[1]),
      .Q  (q[2])
  );
  DFFHQx4_ASAP7_75t_R u_flop3 (
      .CLK(gclk),
      .D  (q[2]),
      .Q  (q[3])
  );
  DFFHQx4_ASAP7_75t_R u_flop4 (
      .CLK(gclk),
      .D  (q[3] ^ q[0]),
      .Q  (q[4])
  );
  DFFHQx4_ASAP7_75t_R u_flop5 (
      .CLK(clk),
      .D  (q[4]),
      .Q  (q[5])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Inputs change on the falling edge. The gate is held open at first so that
  // every flop is loaded before the trace starts.
  initial begin
    state = 32'd1;
    d = 1'b0;
    enable = 1'b1;
    scan = 1'b0;
    for (cycle = 0; cycle < WARMUP + CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= WARMUP) $display("%0d d %b enable %b scan %b q %b", cycle, d, enable, scan, q);
      state = state * 32'd1103515245 + 32'd12345;
      d = state[16];
      enable = (cycle < WARMUP) || state[20];
      scan = (cycle >= WARMUP) && (state[27:25] == 3'd0);
    end
    $finish;
  end

endmodule
