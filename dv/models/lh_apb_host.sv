// APB4 requester for register access from the testbenches, with a direct
// mode for the transfers that a test places cycle by cycle
module lh_apb_host
  import lh_pkg::*;
(
    input  logic                  i_clk,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);
  logic [3:0] strobe = 4'hF;
  int timeout_cycles = 10000;
  int transfers = 0;

  logic ready_seen = 1'b0;
  logic slverr_seen = 1'b0;
  logic [APB_DATA_W-1:0] rdata_seen = '0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  always @(negedge i_clk) begin
    ready_seen  = i_pready;
    slverr_seen = i_pslverr;
    rdata_seen  = i_prdata;
  end

  // The port's values from the next rising edge: a setup phase, its access
  // phase, and an idle port, the last two with the other signals held.
  // transfer() drives the port with these. In direct mode a test calls them
  // itself, for the transfers that transfer() cannot place: an access phase
  // in a given cycle, back-to-back transfers, one that meets a reset. It
  // holds the lock meanwhile, so that no transfer() runs, calls them after a
  // rising edge, and samples PREADY, PRDATA and PSLVERR itself.
  task automatic drive_setup(logic write, logic [APB_ADDR_W-1:0] addr,
                             logic [APB_DATA_W-1:0] wdata);
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= addr;
    o_pwdata <= write ? wdata : '0;
    o_pstrb <= write ? strobe : 4'h0;
    o_pprot <= 3'b000;
  endtask

  task automatic drive_access();
    o_penable <= 1'b1;
  endtask

  task automatic drive_idle();
    o_psel <= 1'b0;
    o_penable <= 1'b0;
  endtask

  // Setup phase, then access phase until PREADY. Only one transfer runs at a
  // time, so concurrent callers are serialised by the semaphore.
  semaphore lock = new(1);

  task automatic transfer(logic write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                          output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int waited;
    lock.get(1);
    @(posedge i_clk);
    drive_setup(write, addr, wdata);

    @(posedge i_clk);
    drive_access();
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "lh_apb_host: no PREADY at %h", addr);
    end while (!ready_seen);

    rdata  = rdata_seen;
    slverr = slverr_seen;
    drive_idle();
    transfers++;
    lock.put(1);
  endtask

  task automatic write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask
endmodule
