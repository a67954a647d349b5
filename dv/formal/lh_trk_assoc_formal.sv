// Formal harness of the tracker association unit: control, predict and the measurement RAM around it
module lh_trk_assoc_formal
  import lh_trk_pkg::*;
#(
    parameter  int NUM_SLOTS = 2,
    parameter  int MEAS_MAX  = 2,
    localparam int LIMIT_W   = $clog2(MEAS_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control and predict
    input logic                 i_start,
    input logic                 i_abort,
    input logic [  LIMIT_W-1:0] i_entries,
    input logic [NUM_SLOTS-1:0] i_gated,
    input logic [NUM_SLOTS-1:0] i_confirmed,
    input logic [   GATE_W-1:0] i_gate,

    // Valid bits of the measurements
    input logic [MEAS_MAX-1:0] i_meas_valid
);

  lh_trk_cfg_t cfg;
  lh_trk_fetch_result_t fetch_result;

  always_comb begin
    cfg = '0;
    cfg.gate = i_gate;
    fetch_result = '0;
    fetch_result.entries = COUNT_W'(i_entries);
  end

  // Measurement RAM. Its words other than the valid bit feed only the gate
  // arithmetic, which the proof cuts.
  logic meas_rd_en;
  logic [ENTRY_W-1:0] meas_rd_addr;
  logic [ENTRY_W-1:0] meas_addr_r;
  lh_trk_meas_t meas;

  always @(posedge i_clk) meas_addr_r <= meas_rd_addr;

  always_comb begin
    meas = '0;
    if (32'(meas_addr_r) < MEAS_MAX) meas.valid = i_meas_valid[meas_addr_r];
  end

  // Design under test
  logic ws_rd_en;
  logic [SLOT_W-1:0] ws_rd_addr;
  lh_trk_assign_t [NUM_SLOTS-1:0] assign_out;
  logic gate_rd_data;
  logic done;

  lh_trk_assoc #(
      .NUM_SLOTS(NUM_SLOTS),
      .MEAS_MAX (MEAS_MAX)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_cfg         (cfg),
      .i_fetch_result(fetch_result),
      .i_abort       (i_abort),
      .i_gated       (i_gated),
      .i_confirmed   (i_confirmed),
      .o_meas_rd_en  (meas_rd_en),
      .o_meas_rd_addr(meas_rd_addr),
      .i_meas_rd_data(meas),
      .o_ws_rd_en    (ws_rd_en),
      .o_ws_rd_addr  (ws_rd_addr),
      .i_ws_rd_data  ('0),
      .o_assign      (assign_out),
      .i_gate_rd_en  (1'b0),
      .i_gate_rd_addr('0),
      .o_gate_rd_data(gate_rd_data),
      .o_done        (done)
  );

  lh_trk_assoc_props #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_props (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_abort (i_abort),
      .o_assign(assign_out),
      .o_done  (done)
  );

  // Inputs of the previous cycle
  logic [LIMIT_W-1:0] entries_r;
  logic [NUM_SLOTS-1:0] gated_r;
  logic [NUM_SLOTS-1:0] confirmed_r;
  logic [GATE_W-1:0] gate_r;
  logic [MEAS_MAX-1:0] meas_valid_r;

  always @(posedge i_clk) begin
    entries_r <= i_entries;
    gated_r <= i_gated;
    confirmed_r <= i_confirmed;
    gate_r <= i_gate;
    meas_valid_r <= i_meas_valid;
  end

`ifdef FORMAL
  logic init_r = 1'b1;

  always @(posedge i_clk) init_r <= 1'b0;

  always @(*) begin
    if (init_r) assume (!i_rst_n);
    assume (i_entries <= LIMIT_W'(MEAS_MAX));

    // Control starts a job only while none runs, and an abort may come in
    // the same cycle. Predict results, GATE and the measurements hold for
    // the job.
    if (i_rst_n) begin
      if (i_start) assume (!u_props.job_r);
      if (u_props.job_r) begin
        assume (i_entries == entries_r && i_gated == gated_r && i_confirmed == confirmed_r);
        assume (i_gate == gate_r && i_meas_valid == meas_valid_r);
      end
    end
  end
`endif

`ifdef CHECK_ASSIGN
  // Lemmas for the induction: a job ends within JOB_CYCLES, and every
  // pipeline is empty between jobs. An induction trace longer than a job then
  // holds a start from empty pipelines. The claim RAM has no reset, so its
  // free contents stand for the words that earlier jobs left behind.
  localparam int JOB_CYCLES = 54;
  localparam int AGE_W = $clog2(JOB_CYCLES + 1);
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_FINISH = 3'd4;

  logic [AGE_W-1:0] age_r;
  logic quiet;

  always @(posedge i_clk) begin
    if (!i_rst_n || u_dut.start) age_r <= '0;
    else if (u_dut.phase_r != PHASE_IDLE && age_r != '1) age_r <= age_r + 1'b1;
  end

  assign quiet = u_dut.load_r == '0 && !u_dut.next_full_r && !u_dut.ws_rd_en_r &&
      !u_dut.ws_data_en_r && !u_dut.pass_on_r && !u_dut.rd_en_r && !u_dut.data_en_r &&
      u_dut.g_lane[0].u_gate.valid_r == '0 && u_dut.g_lane[1].u_gate.valid_r == '0 &&
      u_dut.request_r == '0 && u_dut.claim_state_r == '0 && u_dut.mark_r == '0 && !u_dut.mark_en_r;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (u_dut.phase_r == PHASE_IDLE || age_r < AGE_W'(JOB_CYCLES));
      if (u_dut.phase_r == PHASE_IDLE || u_dut.phase_r == PHASE_FINISH) assert (quiet);
    end
  end
`endif

`ifdef CHECK_REACH
  // Reach: a job ends with one and with two assignments, and a second round
  // assigns a track that lost its first claim
  localparam logic [2:0] PHASE_RESOLVE = 3'd2;

  logic [NUM_SLOTS-1:0] assigned;
  logic second_round_r;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) assigned[slot] = assign_out[slot].assigned;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || i_start) second_round_r <= 1'b0;
    else if (u_dut.phase_r == PHASE_RESOLVE && u_dut.round_r == 2'd2 && u_dut.winners != '0)
      second_round_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (done && assigned != '0);
      cover (done && (assigned & (assigned - 1)) != '0);
      cover (done && second_round_r);
    end
  end
`endif

  logic unused;
  assign unused = ^{ws_rd_en, ws_rd_addr, gate_rd_data};

endmodule
