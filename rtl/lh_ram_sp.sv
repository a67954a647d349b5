// Single-port RAM wrapper
//
// One access per clock, read data registered and held until the next read.
// Arrays over 4,096 bits map to 256x32 ASAP7 macros when LH_ASAP7_MACROS is
// defined, tiled in width and depth. The behavioural array is used everywhere
// else, so simulation starts from whatever the simulator puts in it.
module lh_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef LH_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_WIDTH = 32;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int LOW_W = (AW < 8) ? AW : 8;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [7:0] macro_addr;

    // Shallow arrays use the low rows of the macro
    assign macro_addr   = 8'(i_addr[LOW_W-1:0]);

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[AW-1:8];
    end else begin : g_row_one
      assign row_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) row_sel_r <= row_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk   (i_clk),
            .ce_in (i_ce && (row_sel == ROW_W'(row))),
            .we_in (i_we),
            .addr_in(macro_addr),
            .wd_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = row_rdata[row_sel_r][WIDTH-1:0];
  end else begin : g_behav
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else o_rdata <= mem[i_addr];
      end
    end
  end

endmodule
