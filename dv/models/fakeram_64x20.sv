// Simulation model of the ASAP7 fakeram_64x20 macro (64 words of 20 bits)
module fakeram_64x20 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [19:0] wd_in,
    output logic [19:0] rd_out
);

  logic [19:0] mem[64];

  logic read_r;

  // A real macro may change rd_out on any edge after the read, so the first
  // edge that does not read inverts it and users that keep the word too long
  // fail in simulation
  always_ff @(posedge clk) begin
    read_r <= ce_in && !we_in;
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else if (read_r) rd_out <= ~rd_out;
  end

endmodule
