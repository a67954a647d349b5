// Formal harness of the tracker update unit: control, predict, association and the writer around it
module lh_trk_update_formal
  import lh_trk_pkg::*;
#(
    localparam int WATCHES = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [WATCHES-1:0][SLOT_W-1:0] i_watch,

    // Control
    input logic                                  i_start,
    input logic                                  i_clear,
    input lh_trk_cfg_t                           i_cfg,
    input lh_trk_fetch_result_t                  i_fetch_result,
    input logic                 [ID_COUNT_W-1:0] i_id_next,

    // Predict reads of the table
    input logic              i_tbl_rd_en,
    input logic [SLOT_W-1:0] i_tbl_rd_addr,

    // Predict and association results
    input logic           [SLOTS-1:0] i_gated,
    input logic           [SLOTS-1:0] i_det_bad,
    input lh_trk_assign_t [SLOTS-1:0] i_assign,

    // Working set, measurement RAM and in-any-gate flags
    input lh_trk_ws_t   i_ws_rd_data,
    input lh_trk_meas_t i_meas_rd_data,
    input logic         i_gate_rd_data,

    // Writer
    input logic i_entry_ready
);

  // Design under test
  lh_trk_track_t tbl_rd_data;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] confirmed;
  logic clear_done;
  logic ws_rd_en;
  logic [SLOT_W-1:0] ws_rd_addr;
  logic meas_rd_en;
  logic [ENTRY_W-1:0] meas_rd_addr;
  logic entry_valid;
  lh_trk_entry_t entry;
  logic done;
  lh_trk_update_result_t result;

  lh_trk_update u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_cfg         (i_cfg),
      .i_fetch_result(i_fetch_result),
      .i_id_next     (i_id_next),
      .i_clear       (i_clear),
      .o_clear_done  (clear_done),
      .i_tbl_rd_en   (i_tbl_rd_en),
      .i_tbl_rd_addr (i_tbl_rd_addr),
      .o_tbl_rd_data (tbl_rd_data),
      .o_live        (live),
      .o_confirmed   (confirmed),
      .i_gated       (i_gated),
      .i_det_bad     (i_det_bad),
      .i_assign      (i_assign),
      .o_ws_rd_en    (ws_rd_en),
      .o_ws_rd_addr  (ws_rd_addr),
      .i_ws_rd_data  (i_ws_rd_data),
      .o_meas_rd_en  (meas_rd_en),
      .o_meas_rd_addr(meas_rd_addr),
      .i_meas_rd_data(i_meas_rd_data),
      .i_gate_rd_data(i_gate_rd_data),
      .o_entry_valid (entry_valid),
      .i_entry_ready (i_entry_ready),
      .o_entry       (entry),
      .o_done        (done),
      .o_result      (result)
  );

  lh_trk_update_props #(
      .WATCHES(WATCHES)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_watch    (i_watch),
      .i_start    (i_start),
      .i_clear    (i_clear),
      .o_done     (done),
      .i_tbl_ce   (u_dut.tbl_ce),
      .i_tbl_we   (u_dut.tbl_we),
      .i_tbl_addr (u_dut.tbl_addr),
      .i_tbl_wdata(u_dut.tbl_wdata),
      .o_live     (live),
      .o_confirmed(confirmed)
  );

  // Table reads of the previous cycle
  logic tbl_read_r;
  logic [SLOT_W-1:0] tbl_read_addr_r;
  logic [WATCHES-1:0][SLOT_W-1:0] watch_r;

  always @(posedge i_clk) begin
    tbl_read_r <= u_dut.tbl_ce && !u_dut.tbl_we;
    tbl_read_addr_r <= u_dut.tbl_addr;
    watch_r <= i_watch;
  end

`ifdef FORMAL
  // Sequencer states, numbered as in the unit's state_e
  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_LOAD = 4'd3;
  localparam logic [3:0] STATE_FILTER = 4'd4;
  localparam logic [3:0] STATE_JUDGE = 4'd5;
  localparam logic [3:0] STATE_STORE = 4'd6;
  localparam logic [3:0] STATE_BIRTH = 4'd12;

  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  // The proof cuts the table RAM, the birth unit and the Kalman filter, so
  // their outputs are free. A read of a watched slot returns the ID last
  // written there, which is all of the table that the ID check needs.
  always @(*) begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) assume (i_watch == watch_r);
    assume (i_watch[0] != i_watch[1]);

    // Control starts a commit only while none runs and clears only while
    // idle, as the unit's own checks require
    if (i_rst_n) begin
      if (i_start) assume (!u_props.commit_r && !i_clear);
      if (i_clear) assume (!u_props.commit_r);
    end

    for (int index = 0; index < WATCHES; index++) begin
      if (tbl_read_r && tbl_read_addr_r == i_watch[index])
        assume (tbl_rd_data.id == u_props.id_r[index]);
    end
  end
`endif

`ifdef CHECK_COMMIT
  // Lemmas: the commit of the ports is the unit's sequence away from idle,
  // up to its done pulse
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (u_props.commit_r == (u_dut.state_r != STATE_IDLE || done));
      if (done) assert (u_dut.state_r == STATE_IDLE);
    end
  end
`endif

`ifdef CHECK_IDS
  // Lemmas: a live watched slot holds its own slot number in its ID, and a
  // track on its way through the filter is live and carries the ID read from
  // its slot
  logic [3:0] state;
  logic in_filter;

  assign state = u_dut.state_r;
  assign in_filter = state inside {STATE_FILTER, STATE_JUDGE, STATE_STORE};

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (state == STATE_LOAD) assert (tbl_read_r && tbl_read_addr_r == u_dut.slot_r);
      if (state == STATE_LOAD || in_filter) assert (live[u_dut.slot_r]);
      for (int index = 0; index < WATCHES; index++) begin
        if (live[i_watch[index]]) assert (u_props.id_r[index][SLOT_W-1:0] == i_watch[index]);
        if (in_filter && u_dut.slot_r == i_watch[index])
          assert (u_dut.track_r.id == u_props.id_r[index]);
        if (state == STATE_STORE && u_dut.slot_r == i_watch[index])
          assert (u_dut.judged_r.id == u_props.id_r[index]);
      end
    end
  end
`endif

`ifdef CHECK_REACH
  // The reach runs hold the inputs that none of their targets needs, which
  // keeps the 64-slot walks within reach of the solver
  always @(*) begin
    assume (!i_tbl_rd_en && i_entry_ready);
    assume (i_cfg == '0 && i_fetch_result == '0);
    assume (i_gated == '0 && i_det_bad == '0 && i_assign == '0);
    assume (i_ws_rd_data == '0 && i_meas_rd_data == '0 && !i_gate_rd_data);
  end
`endif

`ifdef CHECK_REACH_COMMIT
  // Reach: a birth writes the table and sets a live flag in a commit
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (u_props.table_write && u_props.commit_r && u_dut.state_r == STATE_BIRTH);
      cover (u_props.flags_changed && u_props.in_commit_r);
    end
  end
`endif

`ifdef CHECK_REACH_IDS
  // Reach: both watched slots hold tracks born in this run
  logic [WATCHES-1:0] born_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      born_r <= '0;
    end else begin
      for (int index = 0; index < WATCHES; index++) begin
        if (u_props.table_write && u_dut.tbl_addr == i_watch[index] && u_dut.state_r == STATE_BIRTH)
          born_r[index] <= 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (born_r == '1 && u_props.watch_live == '1);
    end
  end
`endif

  logic unused;
  assign unused = ^{tbl_rd_data, clear_done, ws_rd_en, ws_rd_addr, meas_rd_en, meas_rd_addr,
                    entry_valid, entry, result, confirmed};

endmodule
