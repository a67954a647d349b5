// Simulation model of the ASAP7 fakeregfile_128x64 macro (128 words of 64 bits, 1R1W)
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  logic read_r;

  // Write mask bits that are set write their data bits
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // The Liberty model does not say what a read of the word being written
  // returns, so the model returns that word inverted. A real macro may also
  // change rdata_out on any edge after the read, so the first edge that does
  // not read inverts it. Users that rely on either case fail in simulation.
  always_ff @(posedge rclk) begin
    read_r <= ren_in;
    if (ren_in && wen_in && raddr_in == waddr_in) rdata_out <= ~mem[raddr_in];
    else if (ren_in) rdata_out <= mem[raddr_in];
    else if (read_r) rdata_out <= ~rdata_out;
  end

endmodule
