// Track table checks of the tracker update unit, bound into every lh_trk_update of a simulation
module lh_trk_update_props
  import lh_trk_pkg::*;
#(
    parameter int WATCHES = SLOTS
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic          [WATCHES-1:0][SLOT_W-1:0] i_watch,
    input logic                                    i_start,
    input logic                                    i_clear,
    input logic                                    o_done,
    input logic                                    i_tbl_ce,
    input logic                                    i_tbl_we,
    input logic          [ SLOT_W-1:0]             i_tbl_addr,
    input lh_trk_track_t                           i_tbl_wdata,
    input logic          [  SLOTS-1:0]             o_live,
    input logic          [  SLOTS-1:0]             o_confirmed
);

  // Commit as the ports show it, from the cycle after the start to the done
  // pulse
  logic commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_r <= 1'b0;
    else if (i_start && !commit_r) commit_r <= 1'b1;
    else if (o_done) commit_r <= 1'b0;
  end

  // Table writes and flag changes
  logic table_write;
  logic in_commit_r;
  logic clear_r;
  logic [SLOTS-1:0] live_r;
  logic [SLOTS-1:0] confirmed_r;
  logic flags_changed;

  assign table_write   = i_tbl_ce && i_tbl_we;
  assign flags_changed = o_live != live_r || o_confirmed != confirmed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_commit_r <= 1'b0;
      clear_r <= 1'b0;
      live_r <= '0;
      confirmed_r <= '0;
    end else begin
      in_commit_r <= commit_r;
      clear_r <= i_clear;
      live_r <= o_live;
      confirmed_r <= o_confirmed;
    end
  end

  // Watched slots. A proof watches two free slots for the whole run, a
  // simulation watches every slot.
  logic [WATCHES-1:0][SLOT_W-1:0] watch;

`ifdef FORMAL
  assign watch = i_watch;
`else
  always_comb begin
    for (int index = 0; index < WATCHES; index++) watch[index] = SLOT_W'(index);
  end

  logic unused_watch;
  assign unused_watch = ^i_watch;
`endif

  // ID held by each watched slot, as last written. It has no reset because
  // the table itself has none.
  logic [WATCHES-1:0][ID_W-1:0] id_r;
  logic [WATCHES-1:0] watch_live;

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < WATCHES; index++) begin
      if (table_write && i_tbl_addr == watch[index]) id_r[index] <= i_tbl_wdata.id;
    end
  end

  always_comb begin
    for (int index = 0; index < WATCHES; index++) watch_live[index] = o_live[watch[index]];
  end

  // The table is written only in a commit, the flags change only in a commit
  // or when a clear empties them, and two live tracks never share an ID
  logic ok_write_commit;
  logic ok_flags_commit;
  logic ok_ids;

  assign ok_write_commit = !table_write || commit_r;
  assign ok_flags_commit = !flags_changed || in_commit_r ||
      (clear_r && o_live == '0 && o_confirmed == '0);

  always_comb begin
    ok_ids = 1'b1;
    for (int index = 0; index < WATCHES; index++) begin
      for (int other = index + 1; other < WATCHES; other++) begin
        if (watch_live[index] && watch_live[other] && id_r[index] == id_r[other]) ok_ids = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_COMMIT
      assert (ok_write_commit);
      assert (ok_flags_commit);
`endif
`ifdef CHECK_IDS
      assert (ok_ids);
`endif
    end
  end
`else
  a_write_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_write |-> commit_r)
  else $error("lh_trk_update_props: table slot %0d written outside a commit", i_tbl_addr);

  a_flags_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flags_changed |-> in_commit_r || (clear_r && o_live == '0 && o_confirmed == '0))
  else $error("lh_trk_update_props: live or confirmed flags changed outside a commit");

  a_ids_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_ids)
  else $error("lh_trk_update_props: two live tracks share an ID");
`endif

endmodule

`ifndef FORMAL
bind lh_trk_update lh_trk_update_props u_table_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_watch    ('0),
    .i_start    (i_start),
    .i_clear    (i_clear),
    .o_done     (o_done),
    .i_tbl_ce   (tbl_ce),
    .i_tbl_we   (tbl_we),
    .i_tbl_addr (tbl_addr),
    .i_tbl_wdata(tbl_wdata),
    .o_live     (o_live),
    .o_confirmed(o_confirmed)
);
`endif
