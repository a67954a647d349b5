// Shared cells: FIFO order and flags, RAM read-after-write, and a flop on a
// gated clock sampling the value a main-clock flop held held the edge
module tb_common;
  import lh_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #5 clk = !clk;

  // FIFO under random push and pop
  logic push, pop, empty, full;
  logic [7:0] wdata, rdata;
  logic [2:0] count;
  byte unsigned model[$];

  lh_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_wdata(wdata),
      .i_pop  (pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // RAM
  logic ram_ce, ram_we;
  logic [7:0] ram_addr;
  logic [31:0] ram_wdata, ram_rdata;

  lh_ram_sp #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_ram (
      .i_clk  (clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Gated clock: a counter on the main clock and a copy on the gated clock
  logic gate_en;
  logic gclk;
  logic [7:0] main_count_r;
  logic [7:0] gated_copy_r;

  lh_clock_gate u_gate (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_en     (gate_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) main_count_r <= '0;
    else main_count_r <= main_count_r + 1'b1;
  end

  always_ff @(posedge gclk) begin
    if (!rst_n) gated_copy_r <= '0;
    else gated_copy_r <= main_count_r;
  end

  initial begin
    logic [31:0] shadow[256];
    logic [7:0] held;
    push = 0;
    pop = 0;
    wdata = 0;
    ram_ce = 0;
    ram_we = 0;
    ram_addr = 0;
    ram_wdata = 0;
    gate_en = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // FIFO
    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      push = !full && ($urandom_range(0, 1) == 1);
      pop = !empty && ($urandom_range(0, 1) == 1);
      wdata = 8'($urandom);
      if (pop) begin
        if (model.size() == 0 || rdata != model[0]) begin
          $error("fifo: read %0h expected %0h", rdata, model.size() ? model[0] : 0);
          errors++;
        end
      end
      if (int'(count) != model.size()) begin
        $error("fifo: count %0d expected %0d", count, model.size());
        errors++;
      end
      @(posedge clk);
      if (pop) void'(model.pop_front());
      if (push) model.push_back(wdata);
    end
    @(negedge clk);
    push = 0;
    pop = 0;

    // RAM: fill, then random reads and writes
    for (int a = 0; a < 256; a++) begin
      @(negedge clk);
      ram_ce = 1;
      ram_we = 1;
      ram_addr = 8'(a);
      ram_wdata = $urandom;
      shadow[a] = ram_wdata;
    end
    for (int n = 0; n < 1000; n++) begin
      @(negedge clk);
      ram_ce = 1;
      ram_we = ($urandom_range(0, 3) == 0);
      ram_addr = 8'($urandom);
      ram_wdata = $urandom;
      @(posedge clk);
      if (ram_we) shadow[ram_addr] = ram_wdata;
      else begin
        @(negedge clk);
        if (ram_rdata != shadow[ram_addr]) begin
          $error("ram: addr %0d read %0h expected %0h", ram_addr, ram_rdata, shadow[ram_addr]);
          errors++;
        end
        ram_ce = 0;
      end
    end
    @(negedge clk);
    ram_ce = 0;

    // Gated flop takes the pre-edge value, and holds while the gate is closed
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      gate_en = ($urandom_range(0, 1) == 1);
      held = gated_copy_r;
      begin
        logic [7:0] main_before;
        logic enabled;
        main_before = main_count_r;
        enabled = gate_en;
        @(posedge clk);
        #1;
        if (enabled && gated_copy_r != main_before) begin
          $error("gate: copy %0d expected pre-edge %0d", gated_copy_r, main_before);
          errors++;
        end
        if (!enabled && gated_copy_r != held) begin
          $error("gate: copy changed while gated");
          errors++;
        end
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "tb_common: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "tb_common: cycle watchdog");
  end

endmodule
