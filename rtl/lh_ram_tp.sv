// Two-port RAM wrapper, one write port and one read port
//
// A write and a read can both happen in every clock, and read data is valid
// only in the cycle after the read, as with lh_ram_sp. With LH_ASAP7_MACROS
// defined, an array over 4,096 bits is built from the ASAP7 register file
// macros with the least total area, and narrow words are packed several to a
// macro word through the write mask. A read and a write in one clock must not
// fall in the same macro word (the same address for a small array), because
// we do not rely on the macro's read-during-write behaviour. The slot bits at
// the bottom of i_waddr drive the mask pins of every macro directly, so each
// instance should get them from a register of its own.
module lh_ram_tp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    input logic             i_we,
    input logic [   AW-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,

    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int MAX_FLOP_BITS = 4096;

  // Register file macros, as depth, width and Liberty cell area in 0.001 um2
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_W = $clog2(NUM_SHAPES);
  localparam logic [1:0] FIELD_DEPTH = 2'd0;
  localparam logic [1:0] FIELD_WIDTH = 2'd1;
  localparam logic [1:0] FIELD_AREA = 2'd2;
  localparam longint SHAPES[NUM_SHAPES][3] = '{
      '{128, 64, 275188},  // fakeregfile_128x64
      '{64, 64, 229324},  // fakeregfile_64x64
      '{32, 46, 82413}  // fakeregfile_32x46
  };

  function automatic int shape_field(logic [SHAPE_W-1:0] shape, logic [1:0] field);
    return int'(SHAPES[shape][field]);
  endfunction

  // Words per macro word: a power of two that fits the macro width and is
  // no more than the depth needs
  function automatic int pack_of(logic [SHAPE_W-1:0] shape);
    int pack;
    int macro_depth;
    int macro_width;
    macro_depth = shape_field(shape, FIELD_DEPTH);
    macro_width = shape_field(shape, FIELD_WIDTH);
    pack = 1;
    while (2 * pack * WIDTH <= macro_width && pack * macro_depth < DEPTH) pack = 2 * pack;
    return pack;
  endfunction

  function automatic int rows_of(logic [SHAPE_W-1:0] shape);
    int words;
    words = shape_field(shape, FIELD_DEPTH) * pack_of(shape);
    return (DEPTH + words - 1) / words;
  endfunction

  function automatic int cols_of(logic [SHAPE_W-1:0] shape);
    int macro_width;
    macro_width = shape_field(shape, FIELD_WIDTH);
    return (WIDTH + macro_width - 1) / macro_width;
  endfunction

  // Least area, and on a tie within 0.1 % the fewer macros
  function automatic int best_shape();
    int best;
    int best_count;
    longint best_area;
    best = 0;
    best_count = 0;
    best_area = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      int count;
      longint area;
      bit smaller;
      bit level;
      count = rows_of(SHAPE_W'(shape)) * cols_of(SHAPE_W'(shape));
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
  localparam bit LARGE = (DEPTH * WIDTH > MAX_FLOP_BITS);
  localparam bit USE_MACRO = MACROS && LARGE;

  localparam logic [SHAPE_W-1:0] SHAPE = SHAPE_W'(best_shape());
  localparam int MACRO_DEPTH = shape_field(SHAPE, FIELD_DEPTH);
  localparam int MACRO_WIDTH = shape_field(SHAPE, FIELD_WIDTH);
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int PACK = LARGE ? pack_of(SHAPE) : 1;
  localparam int PACK_W = $clog2(PACK);
  localparam int SLOT_W = (PACK > 1) ? PACK_W : 1;
  localparam int WORD_AW = AW - PACK_W;

  // Macro word of an address, the unit of the read-during-write rule
  function automatic logic [WORD_AW-1:0] word_of(logic [AW-1:0] addr);
    return WORD_AW'(addr >> PACK_W);
  endfunction

  if (USE_MACRO) begin : g_macro
    localparam int ROWS = rows_of(SHAPE);
    localparam int COLS = cols_of(SHAPE);
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int LOW_W = (WORD_AW < MACRO_AW) ? WORD_AW : MACRO_AW;
    localparam int WIDE_W = COLS * MACRO_WIDTH;

    logic [WORD_AW-1:0] write_word;
    logic [WORD_AW-1:0] read_word;
    logic [MACRO_AW-1:0] macro_waddr;
    logic [MACRO_AW-1:0] macro_raddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic [SLOT_W-1:0] write_slot;
    logic [SLOT_W-1:0] read_slot;
    logic [SLOT_W-1:0] read_slot_r;
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] wmask_wide;
    logic [ROWS-1:0][WIDE_W-1:0] row_rdata;
    logic [WIDE_W-1:0] rdata_wide;

    assign write_word  = word_of(i_waddr);
    assign read_word   = word_of(i_raddr);

    // Shallow arrays use the low rows of the macro
    assign macro_waddr = MACRO_AW'(write_word[LOW_W-1:0]);
    assign macro_raddr = MACRO_AW'(read_word[LOW_W-1:0]);

    if (ROWS > 1) begin : g_row_sel
      assign write_row = write_word[WORD_AW-1:MACRO_AW];
      assign read_row  = read_word[WORD_AW-1:MACRO_AW];
    end else begin : g_row_one
      assign write_row = '0;
      assign read_row  = '0;
    end

    if (PACK > 1) begin : g_slot
      assign write_slot = i_waddr[PACK_W-1:0];
      assign read_slot  = i_raddr[PACK_W-1:0];
    end else begin : g_slot_one
      assign write_slot = '0;
      assign read_slot  = '0;
    end

    // Data in every slot, mask on the addressed one
    always_comb begin
      wdata_wide = '0;
      wmask_wide = '0;
      for (int slot = 0; slot < PACK; slot++) begin
        wdata_wide[slot*WIDTH+:WIDTH] = i_wdata;
        if (write_slot == SLOT_W'(slot)) wmask_wide[slot*WIDTH+:WIDTH] = '1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r  <= read_row;
        read_slot_r <= read_slot;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic macro_we;
        logic macro_re;
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_wmask;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_we = i_we && (write_row == ROW_W'(row));
        assign macro_re = i_re && (read_row == ROW_W'(row));
        assign macro_wdata = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign macro_wmask = wmask_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .wen_in   (macro_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rdata_out(macro_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .wen_in   (macro_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rdata_out(macro_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (macro_re),
                .wen_in   (macro_we),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rdata_out(macro_rdata)
            );
          end
        endcase
      end
    end

    assign rdata_wide = row_rdata[read_row_r];
    assign o_rdata = rdata_wide[read_slot_r*WIDTH+:WIDTH];
  end else begin : g_behav
    logic [WIDTH-1:0] mem[DEPTH];

`ifndef SYNTHESIS
    logic read_r;

    always_ff @(posedge i_clk) read_r <= i_re;
`endif

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) o_rdata <= mem[i_raddr];
`ifndef SYNTHESIS
      // Checker only, never synthesized. A read that meets a write to its
      // macro word returns the word inverted, and so does the first edge
      // after a read that does not read again, so a user that breaks either
      // rule fails in simulation without the macros.
      if (i_re && i_we && word_of(i_raddr) == word_of(i_waddr)) o_rdata <= ~mem[i_raddr];
      else if (!i_re && read_r) o_rdata <= ~o_rdata;
`endif
    end
  end

endmodule
