// Two-port RAM wrapper: shape choice, packing and tiling on the macro models,
// and read data against a model of the array with and without the macros
module tb_ram_tp;

  localparam int NUM_CASES = 6;
  localparam int OPS = 20000;

  logic clk = 1'b0;
  int   errors = 0;
  int   finished = 0;

  always #5 clk = !clk;

  // Array size and the build we expect: macro depth and width, words per
  // macro word, rows and columns. The candidates are the three register
  // files at 275.2, 229.3 and 82.4 um2, and the least total area wins.
  function automatic int case_field(int index, int field);
    int table_row[7];
    case (index)
      0: table_row = '{256, 32, 128, 64, 2, 1, 1};
      1: table_row = '{512, 16, 128, 64, 4, 1, 1};
      2: table_row = '{32, 140, 32, 46, 1, 1, 4};
      3: table_row = '{64, 100, 64, 64, 1, 1, 2};
      4: table_row = '{1024, 40, 128, 64, 1, 8, 1};
      default: table_row = '{300, 24, 128, 64, 2, 2, 1};
    endcase
    return table_row[field];
  endfunction

  for (genvar index = 0; index < NUM_CASES; index++) begin : g_case
    localparam int DEPTH = case_field(index, 0);
    localparam int WIDTH = case_field(index, 1);
    localparam int PACK = case_field(index, 4);
    localparam int AW = $clog2(DEPTH);

    logic we;
    logic [AW-1:0] waddr;
    logic [WIDTH-1:0] wdata;
    logic re;
    logic [AW-1:0] raddr;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    int reads_checked;
    int stale_checked;
    int clashes_checked;

    lh_ram_tp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    function automatic logic [AW-1:0] random_addr();
      case ($urandom_range(
          0, 3
      ))
        0: return AW'($urandom_range(0, 3));
        1: return AW'(DEPTH - 1 - $urandom_range(0, 3));
        default: return AW'($urandom_range(0, DEPTH - 1));
      endcase
    endfunction

`ifdef LH_ASAP7_MACROS
    // Shape, packing and tiling
    initial begin
      if (u_ram.MACRO_DEPTH != case_field(
              index, 2
          ) || u_ram.MACRO_WIDTH != case_field(
              index, 3
          ) || u_ram.PACK != PACK || u_ram.g_macro.ROWS != case_field(
              index, 5
          ) || u_ram.g_macro.COLS != case_field(
              index, 6
          )) begin
        $error(
            "%0d x %0d: %0d x %0d of %0d x %0d macros, %0d words each, expected %0d x %0d of %0d x %0d, %0d",
            DEPTH, WIDTH, u_ram.g_macro.ROWS, u_ram.g_macro.COLS, u_ram.MACRO_DEPTH,
            u_ram.MACRO_WIDTH, u_ram.PACK, case_field(index, 5), case_field(index, 6), case_field(
            index, 2), case_field(index, 3), PACK);
        errors++;
      end
    end
`endif

    // Random writes and reads in the same cycles, biased to the ends of the
    // array where the tiles meet. A read must show the word in the cycle
    // after it, and the next edge that does not read must invert it. One
    // read in 50 is aimed at the macro word being written, which the wrapper
    // forbids, and must come back inverted so that such a user fails.
    initial begin
      bit last_read;
      bit last_clash;
      bit last_known;
      bit stale;
      logic [AW-1:0] last_addr;
      logic [WIDTH-1:0] expected;
      logic [WIDTH-1:0] fresh;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      last_read = 1'b0;
      last_clash = 1'b0;
      last_known = 1'b0;
      stale = 1'b0;
      last_addr = '0;
      expected = '0;
      fresh = '0;
      reads_checked = 0;
      stale_checked = 0;
      clashes_checked = 0;
      foreach (written[word]) written[word] = 1'b0;
      for (int op = 0; op < OPS; op++) begin
        @(negedge clk);
        if (last_read) begin
          fresh = rdata;
          if (last_known) begin
            if (last_clash) clashes_checked++;
            else reads_checked++;
            if (rdata != expected) begin
              $error("%0d x %0d: read data %h, expected %h from word %0d%s", DEPTH, WIDTH, rdata,
                     expected, last_addr, last_clash ? " under a write" : "");
              errors++;
            end
          end
        end else if (stale) begin
          stale_checked++;
          if (rdata != ~fresh) begin
            $error("%0d x %0d: read data %h after a non-read edge, expected %h", DEPTH, WIDTH,
                   rdata, ~fresh);
            errors++;
          end
        end

        stale = last_read;
        we = (op < DEPTH) || ($urandom_range(0, 1) == 1);
        re = (op >= DEPTH / 2) && ($urandom_range(0, 3) != 0);
        waddr = (op < DEPTH) ? AW'(op) : random_addr();
        wdata = random_word();
        last_clash = 1'b0;
        if (re && we && $urandom_range(0, 49) == 0) begin
          raddr = AW'((waddr / PACK) * PACK + $urandom_range(0, PACK - 1));
          if (int'(raddr) >= DEPTH) raddr = waddr;
          last_clash = 1'b1;
        end else begin
          raddr = random_addr();
          while (we && raddr / PACK == waddr / PACK) raddr = random_addr();
        end
        if (re) begin
          last_addr  = raddr;
          last_known = written[raddr];
          expected   = last_clash ? ~model[raddr] : model[raddr];
        end
        if (we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
        end
        last_read = re;
      end

      @(negedge clk);
      we = 1'b0;
      re = 1'b0;
      if (reads_checked < OPS / 4 || stale_checked < OPS / 32 || clashes_checked < OPS / 400) begin
        $error("%0d x %0d: only %0d reads, %0d stale cycles and %0d clashes checked", DEPTH, WIDTH,
               reads_checked, stale_checked, clashes_checked);
        errors++;
      end
      $display("%0d x %0d: %0d reads, %0d stale cycles and %0d clashes checked", DEPTH, WIDTH,
               reads_checked, stale_checked, clashes_checked);
      finished++;
    end
  end

  initial begin
    wait (finished == NUM_CASES);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
