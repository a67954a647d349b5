// Assignment checks of the tracker association unit, bound into every lh_trk_assoc of a simulation
module lh_trk_assoc_props
  import lh_trk_pkg::*;
#(
    parameter int NUM_SLOTS = SLOTS
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_start,
    input logic                           i_abort,
    input lh_trk_assign_t [NUM_SLOTS-1:0] o_assign,
    input logic                           o_done
);

  // Job as the ports show it
  logic job_r;
  logic start;

  assign start = i_start && !job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) job_r <= 1'b0;
    else if (start) job_r <= 1'b1;
    else if (o_done || i_abort) job_r <= 1'b0;
  end

  // Assignments made since the start, kept to check that none moves
  logic [NUM_SLOTS-1:0] held_r;
  logic [NUM_SLOTS-1:0][ENTRY_W-1:0] held_meas_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      held_r <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (o_assign[slot].assigned && !held_r[slot]) begin
          held_r[slot] <= 1'b1;
          held_meas_r[slot] <= o_assign[slot].meas;
        end
      end
    end
  end

  // No measurement goes to two tracks, and an assigned track keeps its one
  // measurement to the next start
  logic ok_unique;
  logic ok_kept;

  always_comb begin
    ok_unique = 1'b1;
    ok_kept   = 1'b1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int other = slot + 1; other < NUM_SLOTS; other++) begin
        if (o_assign[slot].assigned && o_assign[other].assigned &&
            o_assign[other].meas == o_assign[slot].meas)
          ok_unique = 1'b0;
      end
      if (held_r[slot] && (!o_assign[slot].assigned || o_assign[slot].meas != held_meas_r[slot]))
        ok_kept = 1'b0;
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef CHECK_ASSIGN
      assert (ok_unique);
      assert (ok_kept);
`endif
    end
  end
`else
  a_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_unique)
  else $error("lh_trk_assoc_props: one measurement assigned to two tracks");

  a_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_kept)
  else $error("lh_trk_assoc_props: assigned track lost or changed its measurement");
`endif

endmodule

`ifndef FORMAL
bind lh_trk_assoc lh_trk_assoc_props #(
    .NUM_SLOTS(NUM_SLOTS)
) u_assign_props (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_start (i_start),
    .i_abort (i_abort),
    .o_assign(o_assign),
    .o_done  (o_done)
);
`endif
