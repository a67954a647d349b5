// RAM wrapper on the ASAP7 macro models: shape choice, tiling and read data in
// the cycle after each read, for the array sizes of the design and a few odd
// ones
module tb_ram_macros;

  localparam int NUM_CASES = 14;
  localparam int OPS = 20000;

  logic clk = 1'b0;
  int   errors = 0;
  int   finished = 0;

  always #5 clk = !clk;

  // Array size and the tiling we expect: macro depth, width, rows and columns.
  // Every macro costs 0.042 um2 a bit, so the least area is the least macro
  // capacity, with ties going to the fewer macros.
  function automatic int case_field(int index, int field);
    int table_row[6];
    case (index)
      0: table_row = '{256, 32, 256, 32, 1, 1};
      1: table_row = '{256, 64, 256, 64, 1, 1};
      2: table_row = '{512, 16, 512, 8, 1, 2};
      3: table_row = '{256, 44, 64, 22, 4, 2};
      4: table_row = '{2048, 32, 256, 32, 8, 1};
      5: table_row = '{512, 36, 512, 8, 1, 5};
      6: table_row = '{1024, 33, 256, 34, 4, 1};
      7: table_row = '{1024, 16, 512, 8, 2, 2};
      8: table_row = '{128, 44, 64, 22, 2, 2};
      9: table_row = '{256, 124, 64, 25, 4, 5};
      10: table_row = '{128, 128, 128, 64, 1, 2};
      11: table_row = '{64, 288, 64, 21, 1, 14};
      12: table_row = '{16, 288, 32, 46, 1, 7};
      default: table_row = '{100, 50, 64, 25, 2, 2};
    endcase
    return table_row[field];
  endfunction

  for (genvar index = 0; index < NUM_CASES; index++) begin : g_case
    localparam int DEPTH = case_field(index, 0);
    localparam int WIDTH = case_field(index, 1);
    localparam int AW = $clog2(DEPTH);

    logic ce;
    logic we;
    logic [AW-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] held;
    bit held_known;
    int reads_checked;
    int stale_checked;

    lh_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    // Tiling
    initial begin
      if (u_ram.g_macro.MACRO_DEPTH != case_field(
              index, 2
          ) || u_ram.g_macro.MACRO_WIDTH != case_field(
              index, 3
          ) || u_ram.g_macro.ROWS != case_field(
              index, 4
          ) || u_ram.g_macro.COLS != case_field(
              index, 5
          )) begin
        $error("%0d x %0d: %0d x %0d of %0d x %0d macros, expected %0d x %0d of %0d x %0d", DEPTH,
               WIDTH, u_ram.g_macro.ROWS, u_ram.g_macro.COLS, u_ram.g_macro.MACRO_DEPTH,
               u_ram.g_macro.MACRO_WIDTH, case_field(index, 4), case_field(index, 5), case_field(
               index, 2), case_field(index, 3));
        errors++;
      end
    end

    // Random accesses, one a cycle at most, biased to the ends of the array
    // where the tiles meet. The read data must show the word read in the cycle
    // after the read. The models invert it on the next edge that does not
    // read, which must reach the wrapper output, or the designs checked on the
    // models would not show a user that keeps read data too long.
    initial begin
      bit last_read;
      bit stale;
      logic [AW-1:0] last_addr;
      logic [WIDTH-1:0] fresh;
      ce = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      last_read = 1'b0;
      stale = 1'b0;
      last_addr = '0;
      fresh = '0;
      held = '0;
      held_known = 1'b0;
      reads_checked = 0;
      stale_checked = 0;
      foreach (written[word]) written[word] = 1'b0;
      for (int op = 0; op < OPS; op++) begin
        @(negedge clk);
        if (last_read) begin
          held = model[last_addr];
          held_known = written[last_addr];
          fresh = rdata;
          if (held_known) reads_checked++;
          if (held_known && rdata != held) begin
            $error("%0d x %0d: read data %h, expected %h from word %0d", DEPTH, WIDTH, rdata, held,
                   last_addr);
            errors++;
          end
        end else if (stale) begin
          stale_checked++;
          if (rdata != ~fresh) begin
            $error("%0d x %0d: read data %h after a non-read edge, expected the model's %h", DEPTH,
                   WIDTH, rdata, ~fresh);
            errors++;
          end
        end

        stale = last_read;
        ce = ($urandom_range(0, 3) != 0);
        we = (op < DEPTH / 2) || ($urandom_range(0, 1) == 1);
        case ($urandom_range(
            0, 3
        ))
          0: addr = AW'($urandom_range(0, 3));
          1: addr = AW'(DEPTH - 1 - $urandom_range(0, 3));
          default: addr = AW'($urandom_range(0, DEPTH - 1));
        endcase
        wdata = random_word();
        if (ce && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
        if (ce && !we) last_addr = addr;
        last_read = ce && !we;
      end

      @(negedge clk);
      ce = 1'b0;
      if (reads_checked < OPS / 8 || stale_checked < OPS / 8) begin
        $error("%0d x %0d: only %0d reads and %0d stale cycles checked", DEPTH, WIDTH,
               reads_checked, stale_checked);
        errors++;
      end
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
