// Master port progress checks, bound into every lh_axi_mst of a simulation and proved as they stand
module lh_axi_mst_props
  import lh_pkg::*;
#(
    parameter int WR_OUTSTANDING = 8,
    parameter int RD_OUTSTANDING = 4,
    parameter int ORDER_DEPTH = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [NUM_WR_CLIENTS-1:0] i_wr_req_valid,
    input logic [NUM_WR_CLIENTS-1:0] o_wr_req_ready,
    input logic [NUM_WR_CLIENTS-1:0] i_w_valid,
    input logic [NUM_WR_CLIENTS-1:0] o_w_ready,
    input logic [NUM_WR_CLIENTS-1:0] i_w_last,
    input logic [NUM_WR_CLIENTS-1:0] o_b_valid,
    input logic                      i_rd_req_valid,
    input logic                      o_rd_req_ready,
    input logic                      o_r_valid,
    input logic                      o_r_last,
    input logic                      o_axi_awvalid,
    input logic                      i_axi_awready,
    input logic                      o_axi_wvalid,
    input logic                      i_axi_wready,
    input logic                      o_axi_arvalid,
    input logic                      i_axi_arready
);

  localparam int CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int COUNT_W = $clog2(WR_OUTSTANDING + RD_OUTSTANDING + ORDER_DEPTH + 1) + 1;

  // Each AXI output leaves a two-entry register slice
  localparam int SLICE_DEPTH = 2;

  // Round robin passes a waiting client over at most once per other client
  localparam int GRANT_BOUND = NUM_WR_CLIENTS;

  // Handshakes seen at the ports
  logic [NUM_WR_CLIENTS-1:0] grant;
  logic [NUM_WR_CLIENTS-1:0] take;
  logic [CLIENT_W-1:0] grant_client;
  logic any_grant;
  logic burst_taken;
  logic b_routed;
  logic rd_grant;
  logic r_routed;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  assign grant = i_wr_req_valid & o_wr_req_ready;
  assign take = i_w_valid & o_w_ready;
  assign any_grant = grant != '0;
  assign burst_taken = (take & i_w_last) != '0;
  assign b_routed = o_b_valid != '0;
  assign rd_grant = i_rd_req_valid && o_rd_req_ready;
  assign r_routed = o_r_valid && o_r_last;
  assign aw_fire = o_axi_awvalid && i_axi_awready;
  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign ar_fire = o_axi_arvalid && i_axi_arready;

  always_comb begin
    grant_client = '0;
    for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
      if (grant[client]) grant_client = CLIENT_W'(client);
    end
  end

  // Port occupancy: addresses and beats in the slices, bursts whose beats
  // are still owed, bursts without a response
  logic [COUNT_W-1:0] aw_held_r;
  logic [COUNT_W-1:0] w_held_r;
  logic [COUNT_W-1:0] ar_held_r;
  logic [COUNT_W-1:0] wr_open_r;
  logic [COUNT_W-1:0] rd_open_r;
  logic [COUNT_W-1:0] owed_count_r;
  logic [ORDER_DEPTH-1:0][CLIENT_W-1:0] owed_client_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= '0;
      w_held_r <= '0;
      ar_held_r <= '0;
      wr_open_r <= '0;
      rd_open_r <= '0;
      owed_count_r <= '0;
    end else begin
      aw_held_r <= aw_held_r + COUNT_W'(any_grant) - COUNT_W'(aw_fire);
      w_held_r <= w_held_r + COUNT_W'(take != '0) - COUNT_W'(w_fire);
      ar_held_r <= ar_held_r + COUNT_W'(rd_grant) - COUNT_W'(ar_fire);
      wr_open_r <= wr_open_r + COUNT_W'(any_grant) - COUNT_W'(b_routed);
      rd_open_r <= rd_open_r + COUNT_W'(rd_grant) - COUNT_W'(r_routed);
      owed_count_r <= owed_count_r + COUNT_W'(any_grant) - COUNT_W'(burst_taken);
    end
  end

  // Clients in grant order, oldest first
  logic [COUNT_W-1:0] owed_slot;

  assign owed_slot = owed_count_r - COUNT_W'(burst_taken);

  always_ff @(posedge i_clk) begin
    if (burst_taken) begin
      for (int slot = 0; slot < ORDER_DEPTH - 1; slot++) begin
        owed_client_r[slot] <= owed_client_r[slot+1];
      end
    end
    if (any_grant && owed_slot < COUNT_W'(ORDER_DEPTH)) owed_client_r[owed_slot] <= grant_client;
  end

  // Conditions the master cannot change: room in a slice, in the grant order
  // and under the outstanding limits, and a beat offered by the client whose
  // burst is the oldest one owed
  logic wr_room;
  logic rd_room;
  logic [CLIENT_W-1:0] owed_head;
  logic beat_offered;

  assign wr_room = aw_held_r < COUNT_W'(SLICE_DEPTH) && owed_count_r < COUNT_W'(ORDER_DEPTH) &&
      wr_open_r < COUNT_W'(WR_OUTSTANDING);
  assign rd_room = ar_held_r < COUNT_W'(SLICE_DEPTH) && rd_open_r < COUNT_W'(RD_OUTSTANDING);
  assign owed_head = owed_client_r[0];
  assign beat_offered = owed_count_r != '0 && i_w_valid[owed_head] &&
      w_held_r < COUNT_W'(SLICE_DEPTH);

  // Cycles with room that a waiting write request was passed over
  logic [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] grant_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_wait_r <= '0;
    end else begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        if (!i_wr_req_valid[client] || grant[client]) grant_wait_r[client] <= '0;
        else if (wr_room && grant_wait_r[client] != '1)
          grant_wait_r[client] <= grant_wait_r[client] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int client = 0; client < NUM_WR_CLIENTS; client++) begin
        assert (grant_wait_r[client] < COUNT_W'(GRANT_BOUND));
      end
      assert (!any_grant || wr_room);
      assert (!(i_rd_req_valid && rd_room) || o_rd_req_ready);
      assert (!o_rd_req_ready || rd_room);
      assert (!beat_offered || o_w_ready[owed_head]);
      assert (aw_held_r == '0 || o_axi_awvalid);
      assert (w_held_r == '0 || o_axi_wvalid);
      assert (ar_held_r == '0 || o_axi_arvalid);
    end
  end
`else
  // A write request is granted by the GRANT_BOUND-th cycle with room, and
  // never without room
  for (genvar client = 0; client < NUM_WR_CLIENTS; client++) begin : g_grant_checks
    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_wait_r[client] < COUNT_W'(GRANT_BOUND))
    else $error("lh_axi_mst_props: client %0d passed over with room", client);
  end

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_grant |-> wr_room)
  else $error("lh_axi_mst_props: write grant without room");

  // A read request is taken in the first cycle with room
  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req_valid && rd_room |-> o_rd_req_ready)
  else $error("lh_axi_mst_props: read request waits with room");

  a_read_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req_ready |-> rd_room)
  else $error("lh_axi_mst_props: read ready without room");

  // A beat offered for the oldest owed burst is taken in the same cycle
  a_beat_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_offered |-> o_w_ready[owed_head])
  else $error("lh_axi_mst_props: offered beat of the oldest burst not taken");

  // What a slice holds is on the bus
  a_aw_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_held_r != '0 |-> o_axi_awvalid)
  else $error("lh_axi_mst_props: granted address not on AW");

  a_w_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_held_r != '0 |-> o_axi_wvalid)
  else $error("lh_axi_mst_props: taken beat not on W");

  a_ar_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held_r != '0 |-> o_axi_arvalid)
  else $error("lh_axi_mst_props: read address not on AR");
`endif

endmodule

bind lh_axi_mst lh_axi_mst_props #(
    .WR_OUTSTANDING(WR_OUTSTANDING),
    .RD_OUTSTANDING(RD_OUTSTANDING),
    .ORDER_DEPTH   (ORDER_DEPTH)
) u_progress_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wr_req_valid(i_wr_req_valid),
    .o_wr_req_ready(o_wr_req_ready),
    .i_w_valid     (i_w_valid),
    .o_w_ready     (o_w_ready),
    .i_w_last      (i_w_last),
    .o_b_valid     (o_b_valid),
    .i_rd_req_valid(i_rd_req_valid),
    .o_rd_req_ready(o_rd_req_ready),
    .o_r_valid     (o_r_valid),
    .o_r_last      (o_r_last),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .o_axi_wvalid  (o_axi_wvalid),
    .i_axi_wready  (i_axi_wready),
    .o_axi_arvalid (o_axi_arvalid),
    .i_axi_arready (i_axi_arready)
);
