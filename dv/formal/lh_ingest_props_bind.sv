// Symbol bank ownership checks, bound into every lh_ingest of a simulation
module lh_ingest_props
  import lh_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_sym_valid,
    input logic         i_sym_ready,
    input lh_sym_info_t i_sym_info,
    input logic         i_release,
    input logic         i_release_id,
    input logic         i_write,
    input logic         i_write_bank
);

  localparam int NUM_BANKS = 2;

  // Owned by the reader from the announcement of its data symbol until release
  logic [NUM_BANKS-1:0] announced_r;
  logic announce;

  assign announce = i_sym_valid && i_sym_ready && !i_sym_info.tag.token && !i_sym_info.tag.abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announced_r <= '0;
    end else begin
      if (i_release) announced_r[i_release_id] <= 1'b0;
      if (announce) announced_r[i_sym_info.bank] <= 1'b1;
    end
  end

  a_bank_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !announced_r[i_write_bank])
  else $error("lh_ingest_props: write to a bank owned by the reader");

  a_bank_announce_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announce |-> !announced_r[i_sym_info.bank])
  else $error("lh_ingest_props: bank announced while the reader owns it");

endmodule

// The RAM write is taken from the bank module's write stage
bind lh_ingest lh_ingest_props u_ingest_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sym_valid (o_sym_valid),
    .i_sym_ready (i_sym_ready),
    .i_sym_info  (o_sym_info),
    .i_release   (i_bank_release),
    .i_release_id(i_bank_release_id),
    .i_write     (u_bank.wr_en_r),
    .i_write_bank(u_bank.wr_bank_r)
);
