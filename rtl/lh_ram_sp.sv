// Single-port RAM wrapper
//
// One access per clock. Read data is valid only in the cycle after the read,
// and the next edge of i_clk may change it, whether that edge writes, reads or
// finds i_ce low, so a user that needs the word longer keeps it in its own
// register. With LH_ASAP7_MACROS defined, an array over 4,096 bits is tiled in
// width and depth from the ASAP7 macro shape that gives the least total macro
// area. The behavioural array is used everywhere else, so simulation starts
// from whatever the simulator puts in it.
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

  localparam int MAX_FLOP_BITS = 4096;

  // Single-port platform macros, as depth, width and Liberty cell area in
  // 0.001 um2. The 64x256 macro is left out because it costs twice the area a
  // bit of the 64-deep ones, so it never wins.
  localparam int NUM_SHAPES = 14;
  localparam int SHAPE_W = $clog2(NUM_SHAPES);
  localparam logic [1:0] FIELD_DEPTH = 2'd0;
  localparam logic [1:0] FIELD_WIDTH = 2'd1;
  localparam logic [1:0] FIELD_AREA = 2'd2;
  localparam longint SHAPES[NUM_SHAPES][3] = '{
      '{256, 32, 343985},  // fakeram7_256x32
      '{256, 34, 365484},  // fakeram7_256x34
      '{256, 64, 687971},  // fakeram_256x64
      '{256, 128, 1375941},  // fakeram_256x128
      '{256, 256, 2751883},  // fakeram7_256x256
      '{128, 64, 343985},  // fakeram7_128x64
      '{2048, 39, 3353857},  // fakeram7_2048x39
      '{512, 8, 171993},  // fakeram_512x8
      '{64, 20, 53748},  // fakeram_64x20
      '{64, 21, 56435},  // fakeram7_64x21
      '{64, 22, 59122},  // fakeram_64x22
      '{64, 25, 67185},  // fakeram7_64x25
      '{64, 28, 75247},  // fakeram7_64x28
      '{32, 46, 61810}  // fakeram_32x46
  };

  function automatic int shape_field(logic [SHAPE_W-1:0] shape, logic [1:0] field);
    return int'(SHAPES[shape][field]);
  endfunction

  // Every macro costs 0.042 um2 a bit to within the rounding of its area, so
  // tilings within 0.1 % of each other count as equal and the one with fewer
  // macros is taken.
  function automatic int best_shape();
    int best;
    int best_count;
    longint best_area;
    best = 0;
    best_count = 0;
    best_area = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      longint rows;
      longint cols;
      int count;
      longint area;
      bit smaller;
      bit level;
      rows = (longint'(DEPTH) + SHAPES[shape][FIELD_DEPTH] - 1) / SHAPES[shape][FIELD_DEPTH];
      cols = (longint'(WIDTH) + SHAPES[shape][FIELD_WIDTH] - 1) / SHAPES[shape][FIELD_WIDTH];
      count = int'(rows * cols);
      area = SHAPES[shape][FIELD_AREA] * count;
      smaller = (area * 1000 < best_area * 999);
      level = (area * 1000 <= best_area * 1001);
      if (shape == 0 || smaller || (level && count < best_count)) begin
        best = shape;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef LH_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH > MAX_FLOP_BITS);

  if (USE_MACRO) begin : g_macro
    localparam logic [SHAPE_W-1:0] SHAPE = SHAPE_W'(best_shape());
    localparam int MACRO_DEPTH = shape_field(SHAPE, FIELD_DEPTH);
    localparam int MACRO_WIDTH = shape_field(SHAPE, FIELD_WIDTH);
    localparam int MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int LOW_W = (AW < MACRO_AW) ? AW : MACRO_AW;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [MACRO_AW-1:0] macro_addr;

    // Shallow arrays use the low rows of the macro
    assign macro_addr   = MACRO_AW'(i_addr[LOW_W-1:0]);

    assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[AW-1:MACRO_AW];
    end else begin : g_row_one
      assign row_sel = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) row_sel_r <= row_sel;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic macro_ce;
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_ce = i_ce && (row_sel == ROW_W'(row));
        assign macro_wdata = wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          8: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          9: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          10: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          11: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          12: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (macro_ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end

    assign o_rdata = row_rdata[row_sel_r][WIDTH-1:0];
  end else begin : g_behav
    logic [WIDTH-1:0] mem[DEPTH];

`ifndef SYNTHESIS
    logic read_r;

    always_ff @(posedge i_clk) read_r <= i_ce && !i_we;
`endif

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) mem[i_addr] <= i_wdata;
      if (i_ce && !i_we) o_rdata <= mem[i_addr];
`ifndef SYNTHESIS
      // Checker only, never synthesized. The first edge after a read that
      // does not read again inverts the read data, so a user that relies on
      // the word beyond the cycle after its read fails in simulation.
      else if (read_r) o_rdata <= ~o_rdata;
`endif
    end
  end

endmodule
