// Clutter-mean reciprocal table against round(2^25 / n) for every count
module tb_ctdma_recip;
  import lh_pkg::*;
  import lh_ctdma_pkg::*;

  localparam int COUNT_MAX = M_MAX;

  logic clk = 1'b0;
  logic [COUNT_W-1:0] count;
  logic [RECIP_W-1:0] recip;
  int errors = 0;

  always #1 clk = !clk;

  lh_ctdma_recip u_dut (
      .i_clk  (clk),
      .i_count(count),
      .o_recip(recip)
  );

  function automatic longint expected(int n);
    if (n == 0) return 0;
    return ((longint'(1) << 25) + n / 2) / n;
  endfunction

  initial begin
    for (int n = 0; n <= COUNT_MAX; n++) begin
      count = COUNT_W'(n);
      @(posedge clk);
      #0.5;
      if (longint'(recip) != expected(n)) begin
        errors++;
        $display("count %0d: table %0d, expected %0d", n, recip, expected(n));
      end
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d wrong entries", errors);
    $display("TEST PASSED: %0d entries", COUNT_MAX + 1);
    $finish;
  end

endmodule
