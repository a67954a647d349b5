// Synchronous FIFO, first word visible at the output while not empty
module lh_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_rdata,
    output logic             o_empty,
    output logic             o_full,
    output logic [   CW-1:0] o_count
);

  logic [WIDTH-1:0] store_r[DEPTH];
  logic [AW-1:0] wr_ptr_r, wr_ptr_nxt;
  logic [AW-1:0] rd_ptr_r, rd_ptr_nxt;
  logic [CW-1:0] count_r, count_nxt;
  logic push_ok;
  logic pop_ok;

  assign push_ok = i_push && !o_full;
  assign pop_ok  = i_pop && !o_empty;

  function automatic logic [AW-1:0] advance(logic [AW-1:0] ptr);
    if (ptr == AW'(DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_nxt = push_ok ? advance(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop_ok ? advance(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r + CW'(push_ok) - CW'(pop_ok);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage needs no reset
  always_ff @(posedge i_clk) begin
    if (push_ok) store_r[wr_ptr_r] <= i_wdata;
  end

  assign o_rdata = store_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CW'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("lh_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("lh_fifo: pop while empty");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CW'(DEPTH));
`endif

endmodule
