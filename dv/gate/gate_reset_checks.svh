// Reset, known-output checks and APB reads shared by the gate-level reset
// testbenches. The including module declares clk, rst_n, the request regs
// apb_psel, apb_penable and apb_paddr, the response wires apb_prdata,
// apb_pready and apb_pslverr, the vector control of CONTROL_BITS outputs, the
// parameters RESET_CHECKED and APB_WAIT_LIMIT, and a task show_control.

integer reset_cycles;
integer errors = 0;
integer output_checks = 0;
integer read_checks = 0;
integer cycle = 0;

// Every bit 0 or 1, and the masked bits at their expected value
task check_control(input [8*8-1:0] phase, input [CONTROL_BITS-1:0] value,
                   input [CONTROL_BITS-1:0] mask);
  integer bit_index;
  reg bad;
  begin
    bad = 1'b0;
    for (bit_index = 0; bit_index < CONTROL_BITS; bit_index = bit_index + 1) begin
      if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) bad = 1'b1;
      else if (mask[bit_index] && control[bit_index] !== value[bit_index]) bad = 1'b1;
    end
    if (bad) begin
      errors = errors + 1;
      $display("ERROR: cycle %0d (%0s): control outputs %b, expected %b under mask %b", cycle,
               phase, control, value, mask);
      show_control;
    end
    output_checks = output_checks + 1;
  end
endtask

// Reset from the start of the run, with the outputs checked in its last
// RESET_CHECKED cycles. The caller has set the APB request idle.
task hold_reset(input [CONTROL_BITS-1:0] value, input [CONTROL_BITS-1:0] mask);
  begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (reset_cycles < RESET_CHECKED) begin
      errors = errors + 1;
      $display("ERROR: reset must last at least %0d cycles", RESET_CHECKED);
    end
    rst_n = 1'b0;
    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= reset_cycles - RESET_CHECKED) check_control("reset", value, mask);
    end
    $display("reset held for %0d cycles", reset_cycles);
    rst_n = 1'b1;
  end
endtask

// Setup phase, then access phases until PREADY, with at most APB_WAIT_LIMIT
// wait states. An error response must read 0.
task apb_access(input [11:0] address, input [31:0] expected, input expected_error);
  integer wait_cycles;
  begin
    apb_paddr = address;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    @(negedge clk);
    apb_penable = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (apb_pready !== 1'b1 && wait_cycles < APB_WAIT_LIMIT) begin
      wait_cycles = wait_cycles + 1;
      @(posedge clk);
    end
    if (apb_pready !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR: read of 0x%03h: PREADY %b after %0d wait states", address, apb_pready,
               APB_WAIT_LIMIT);
    end else if (apb_prdata !== expected || apb_pslverr !== expected_error) begin
      errors = errors + 1;
      $display("ERROR: read of 0x%03h: PRDATA %h PSLVERR %b, expected %h and %b", address,
               apb_prdata, apb_pslverr, expected, expected_error);
    end else begin
      $display("read 0x%03h = %h%0s", address, apb_prdata, expected_error ? ", PSLVERR" : "");
    end
    read_checks = read_checks + 1;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  end
endtask

task apb_read(input [11:0] address, input [31:0] expected);
  apb_access(address, expected, 1'b0);
endtask

// Passes only with no error and every planned check run
task finish_checks(input integer planned_outputs, input integer planned_reads);
  begin
    $display("%0d output checks of %0d control bits, %0d register reads, %0d errors",
             output_checks, CONTROL_BITS, read_checks, errors);
    if (errors == 0 && output_checks == planned_outputs && read_checks == planned_reads)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endtask
