// Feedback delay line of one Doppler FFT stage, addressed by slot
module lh_doppler_delay #(
    parameter  int DEPTH = 16,
    parameter  int WIDTH = 32,
    localparam int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_adv,
    input  logic [   AW-1:0] i_slot,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  if (DEPTH >= 128) begin : g_ram
    // Even and odd slots live in separate single-port banks. Each advance
    // writes the current slot into one bank and prefetches the next slot from
    // the other. The gated clock can tick between two advances (gate forced
    // open, test mode or reset), and the bank may change its read data on
    // such an edge, so the prefetched word is kept in hold_r after the cycle
    // it arrives in.
    localparam int BANK_DEPTH = DEPTH / 2;
    localparam int BANK_AW = AW - 1;

    logic [BANK_AW-1:0] here_addr;
    logic [BANK_AW-1:0] next_addr;
    logic [  WIDTH-1:0] even_rdata;
    logic [  WIDTH-1:0] odd_rdata;
    logic [  WIDTH-1:0] bank_rdata;
    logic [  WIDTH-1:0] hold_r;
    logic               fresh_r;

    assign here_addr = i_slot[AW-1:1];
    assign next_addr = here_addr + BANK_AW'(i_slot[0]);

    lh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_even (
        .i_clk  (i_clk),
        .i_ce   (i_adv),
        .i_we   (!i_slot[0]),
        .i_addr (i_slot[0] ? next_addr : here_addr),
        .i_wdata(i_wdata),
        .o_rdata(even_rdata)
    );

    lh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_odd (
        .i_clk  (i_clk),
        .i_ce   (i_adv),
        .i_we   (i_slot[0]),
        .i_addr (i_slot[0] ? here_addr : next_addr),
        .i_wdata(i_wdata),
        .o_rdata(odd_rdata)
    );

    assign bank_rdata = i_slot[0] ? odd_rdata : even_rdata;

    // Prefetch on the bank outputs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) fresh_r <= 1'b0;
      else fresh_r <= i_adv;
    end

    always_ff @(posedge i_clk) begin
      if (fresh_r) hold_r <= bank_rdata;
    end

    assign o_rdata = fresh_r ? bank_rdata : hold_r;
  end else begin : g_flops
    logic [WIDTH-1:0] line_r[DEPTH];
    logic unused_rst_n;

    assign unused_rst_n = i_rst_n;

    always_ff @(posedge i_clk) begin
      if (i_adv) line_r[i_slot] <= i_wdata;
    end

    assign o_rdata = line_r[i_slot];
  end

endmodule
