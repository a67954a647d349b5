// CFAR decision pipeline
//
// Cells are written into fourteen row RAMs in rotation. Once row n + 6 is in,
// a pass reads row n from 12 cells before Doppler 0 to 12 cells after M - 1
// into a 25-cell window, while the rows around it are read by column, and
// every cell of row n goes through the range, Doppler, peak and row tests.
// Detections wait in a short FIFO, and a pass only issues a step while that
// FIFO has room for every step in flight, so backpressure never stalls the
// pipeline itself.
module lh_cfar_core
  import lh_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  lh_flen_e                  i_flen,
    input  logic signed  [ EXP_W-1:0] i_frame_exp,
    input  lh_cfar_cfg_t              i_cfg,
    input  logic                      i_cell_valid,
    output logic                      o_cell_ready,
    input  logic         [CELL_W-1:0] i_cell_data,
    input  lh_cell_tag_t              i_cell_tag,
    output logic                      o_det_valid,
    input  logic                      i_det_ready,
    output lh_det_t                   o_det,
    output logic                      o_done,
    output logic                      o_pending
);

  localparam int NUM_RAMS = CFAR_ROWS + 1;
  localparam int RAM_IDX_W = $clog2(NUM_RAMS);
  localparam int HALF_ROWS = GUARD_R_MAX + TRAIN_R_MAX;
  localparam int HALF_WIN = GUARD_D_MAX + TRAIN_D_MAX;
  localparam int WIN_TAPS = 2 * HALF_WIN + 1;
  localparam int CENTRE_TAP = HALF_WIN;
  localparam int TAP_W = $clog2(WIN_TAPS);
  localparam int SLOTS = 2 * TRAIN_D_MAX;
  localparam int RANK_W = $clog2(SLOTS);
  localparam int COL_W = $clog2(M_MAX);
  localparam int M_W = COL_W + 1;
  localparam int STEP_W = $clog2(M_MAX + 2 * WIN_TAPS);
  localparam int LEAD = 2 * HALF_WIN;
  localparam int NEAR_LEAD = LEAD - 1;
  localparam int ROW_CNT_W = RANGE_W + 1;
  localparam int LAST_ROW = RANGE_BINS - 1;
  localparam int BIAS_W = 11;
  localparam int BIAS_BASE = 185;
  localparam int KEY_W = CELL_W;
  localparam int PAIR_SUM_W = CFAR_X_W + 1;
  localparam int QUAD_SUM_W = CFAR_X_W + 2;
  localparam int OCT_SUM_W = CFAR_X_W + 3;
  localparam int SIDE_W = CFAR_X_W + 3;

  // Pipeline stages: RAM output, window, four sum stages, four threshold stages
  localparam int ST_RAM = 1;
  localparam int ST_WIN = 2;
  localparam int ST_SUM1 = 3;
  localparam int ST_SUM3 = 5;
  localparam int ST_STAT = 6;
  localparam int ST_LAST = 10;
  localparam int FIFO_DEPTH = ST_LAST + 2;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FLIGHT_W = $clog2(ST_LAST + 1);

  typedef enum logic [1:0] {
    ADDR_CENTRE = 2'd0,
    ADDR_NEAR   = 2'd1,
    ADDR_FAR    = 2'd2
  } addr_sel_e;

  typedef struct packed {
    logic decide;
    logic [RANGE_W-1:0] row;
    logic [SYM_W-1:0] doppler;
    logic [RAM_IDX_W-1:0] base;
    logic first;
    logic last;
    logic row_ok;
    logic lower_ok;
    logic upper_ok;
    logic above;
    logic below;
  } step_t;

  // Frame settings, held from i_start to o_done
  lh_cfar_cfg_t cfg_r;
  logic [M_W-1:0] m_r;
  logic [COL_W-1:0] m_last_r;
  logic signed [BIAS_W-1:0] bias_r;
  logic [RANK_W-1:0] rank_r;
  logic [3:0] reach_r;
  logic [HALF_ROWS:1] train_row_r;

  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
    case (i_flen)
      FLEN_128: m_r <= M_W'(128);
      FLEN_256: m_r <= M_W'(256);
      default:  m_r <= M_W'(512);
    endcase
    m_last_r <= COL_W'(flen_symbols(i_flen) - 1);
    bias_r   <= BIAS_W'(BIAS_BASE) + (BIAS_W'(i_frame_exp) <<< 1);
    rank_r   <= RANK_W'(cfg_r.k - 5'd1);
    reach_r  <= 4'(cfg_r.guard_r) + 4'(cfg_r.train_r);
    for (int k = 1; k <= HALF_ROWS; k++) begin
      train_row_r[k] <= (k > int'(cfg_r.guard_r)) && (k <= int'(cfg_r.guard_r) + int'(cfg_r.train_r));
    end
  end

  logic unused_fields;
  assign unused_fields = ^{cfg_r.det_cap, i_cell_tag.ctx};

  // Frame and input rows
  logic frame_active_r;
  logic in_done_r;
  logic [ROW_CNT_W-1:0] rows_in_r;
  logic [RAM_IDX_W-1:0] wr_ram_r;
  logic [ROW_CNT_W-1:0] dec_row_r;
  logic accept;
  logic done_now;

  assign o_cell_ready = frame_active_r && !in_done_r && (rows_in_r <= dec_row_r + ROW_CNT_W'(7));
  assign accept = i_cell_valid && o_cell_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
      in_done_r <= 1'b0;
      rows_in_r <= '0;
      wr_ram_r <= '0;
    end else if (i_start) begin
      frame_active_r <= 1'b1;
      in_done_r <= 1'b0;
      rows_in_r <= '0;
      wr_ram_r <= '0;
    end else begin
      if (done_now) frame_active_r <= 1'b0;
      if (accept && i_cell_tag.frame_last) in_done_r <= 1'b1;
      if (accept && i_cell_tag.row_last) begin
        rows_in_r <= rows_in_r + 1'b1;
        wr_ram_r  <= (wr_ram_r == RAM_IDX_W'(NUM_RAMS - 1)) ? '0 : wr_ram_r + 1'b1;
      end
    end
  end

  // Pass sequencing
  logic pass_active_r;
  logic [RAM_IDX_W-1:0] base_r;
  logic [STEP_W-1:0] step_r;
  logic [COL_W-1:0] addr_centre_r;
  logic [COL_W-1:0] addr_near_r;
  logic [COL_W-1:0] addr_far_r;
  logic [NUM_RAMS-1:0] ram_read_r;
  addr_sel_e [NUM_RAMS-1:0] ram_addr_sel_r;
  logic [FLIGHT_W-1:0] in_flight_r;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic fifo_empty;
  logic fifo_full;
  logic start_pass;
  logic issue;
  logic last_step;
  logic lower_ok;
  logic upper_ok;
  logic above;
  logic below;
  logic row_ok;
  logic [NUM_RAMS-1:0] ram_read;
  addr_sel_e [NUM_RAMS-1:0] ram_addr_sel;

  assign start_pass = frame_active_r && !pass_active_r && (dec_row_r < rows_in_r)
      && (in_done_r || (rows_in_r >= dec_row_r + ROW_CNT_W'(HALF_ROWS + 1)));
  assign issue = pass_active_r && (ROW_CNT_W'(in_flight_r) + ROW_CNT_W'(fifo_count) < ROW_CNT_W'(FIFO_DEPTH));
  assign last_step = (step_r == STEP_W'(m_r) + STEP_W'(LEAD - 1));

  // Row flags of the pass
  always_comb begin
    lower_ok = (dec_row_r >= ROW_CNT_W'(reach_r));
    upper_ok = (dec_row_r + ROW_CNT_W'(reach_r) <= ROW_CNT_W'(LAST_ROW));
    above = (dec_row_r != '0);
    below = (dec_row_r != ROW_CNT_W'(LAST_ROW));
    row_ok = (dec_row_r >= ROW_CNT_W'(cfg_r.min_range)) && (dec_row_r <= ROW_CNT_W'(cfg_r.max_range));
  end

  // Role of each RAM in the pass, by its row offset from n. The fourteenth RAM
  // (offset 7) takes row n + 7 and is not read.
  always_comb begin
    for (int j = 0; j < NUM_RAMS; j++) begin
      int offset;
      offset = j - int'(base_r);
      if (offset < 0) offset = offset + NUM_RAMS;
      if (offset > HALF_ROWS) offset = offset - NUM_RAMS;
      ram_read[j] = 1'b0;
      ram_addr_sel[j] = ADDR_FAR;
      if (offset == 0) begin
        ram_read[j] = 1'b1;
        ram_addr_sel[j] = ADDR_CENTRE;
      end else if (offset == 1 || offset == -1) begin
        ram_read[j] = (offset < 0) ? (above || (train_row_r[1] && lower_ok))
            : (below || (train_row_r[1] && upper_ok));
        ram_addr_sel[j] = ADDR_NEAR;
      end else if (offset >= -HALF_ROWS && offset < 0) begin
        ram_read[j] = train_row_r[-offset] && lower_ok;
      end else if (offset > 0 && offset <= HALF_ROWS) begin
        ram_read[j] = train_row_r[offset] && upper_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r <= 1'b0;
      dec_row_r <= '0;
      base_r <= '0;
    end else if (i_start) begin
      pass_active_r <= 1'b0;
      dec_row_r <= '0;
      base_r <= '0;
    end else if (start_pass) begin
      pass_active_r <= 1'b1;
    end else if (issue && last_step) begin
      pass_active_r <= 1'b0;
      dec_row_r <= dec_row_r + 1'b1;
      base_r <= (base_r == RAM_IDX_W'(NUM_RAMS - 1)) ? '0 : base_r + 1'b1;
    end
  end

  function automatic logic [COL_W-1:0] next_col(logic [COL_W-1:0] col, logic [COL_W-1:0] last);
    return (col == last) ? '0 : col + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (start_pass) begin
      step_r <= '0;
      addr_centre_r <= COL_W'(m_r - M_W'(HALF_WIN));
      addr_near_r <= COL_W'(m_r - M_W'(NEAR_LEAD));
      addr_far_r <= COL_W'(m_r - M_W'(LEAD));
      ram_read_r <= ram_read;
      ram_addr_sel_r <= ram_addr_sel;
    end else if (issue) begin
      step_r <= step_r + 1'b1;
      addr_centre_r <= next_col(addr_centre_r, m_last_r);
      addr_near_r <= next_col(addr_near_r, m_last_r);
      addr_far_r <= next_col(addr_far_r, m_last_r);
    end
  end

  // Row RAMs
  logic [NUM_RAMS-1:0] ram_write;
  logic [NUM_RAMS-1:0] ram_fetch;
  logic [NUM_RAMS-1:0][COL_W-1:0] ram_addr;
  logic [NUM_RAMS-1:0][CELL_W-1:0] ram_rdata;

  for (genvar j = 0; j < NUM_RAMS; j++) begin : g_ram
    assign ram_write[j] = accept && (wr_ram_r == RAM_IDX_W'(j));
    assign ram_fetch[j] = issue && ram_read_r[j];

    always_comb begin
      if (ram_write[j]) ram_addr[j] = i_cell_tag.doppler;
      else if (ram_addr_sel_r[j] == ADDR_CENTRE) ram_addr[j] = addr_centre_r;
      else if (ram_addr_sel_r[j] == ADDR_NEAR) ram_addr[j] = addr_near_r;
      else ram_addr[j] = addr_far_r;
    end

    lh_ram_sp #(
        .DEPTH(M_MAX),
        .WIDTH(CELL_W)
    ) u_row (
        .i_clk  (i_clk),
        .i_ce   (ram_write[j] || ram_fetch[j]),
        .i_we   (ram_write[j]),
        .i_addr (ram_addr[j]),
        .i_wdata(i_cell_data),
        .o_rdata(ram_rdata[j])
    );
  end

  // Step tags
  logic [ST_LAST:ST_RAM] valid_r;
  step_t tag_r[ST_RAM:ST_LAST];
  step_t issue_tag;
  logic out_valid;

  always_comb begin
    issue_tag.decide = (step_r >= STEP_W'(LEAD));
    issue_tag.row = dec_row_r[RANGE_W-1:0];
    issue_tag.doppler = SYM_W'(step_r - STEP_W'(LEAD));
    issue_tag.base = base_r;
    issue_tag.first = (step_r == STEP_W'(LEAD));
    issue_tag.last = last_step;
    issue_tag.row_ok = row_ok;
    issue_tag.lower_ok = lower_ok;
    issue_tag.upper_ok = upper_ok;
    issue_tag.above = above;
    issue_tag.below = below;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[ST_LAST-1:ST_RAM], issue};
  end

  always_ff @(posedge i_clk) begin
    tag_r[ST_RAM] <= issue_tag;
    for (int s = ST_RAM + 1; s <= ST_LAST; s++) tag_r[s] <= tag_r[s-1];
  end

  assign out_valid = valid_r[ST_LAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight_r <= '0;
    else in_flight_r <= in_flight_r + FLIGHT_W'(issue) - FLIGHT_W'(out_valid);
  end

  // Rows around n, in fixed-point form
  logic [CFAR_ROWS-1:0][  CELL_W-1:0] row_cell;
  logic [CFAR_ROWS-1:0][CFAR_X_W-1:0] row_x;

  for (genvar r = 0; r < CFAR_ROWS; r++) begin : g_fix
    always_comb begin
      int index;
      index = int'(tag_r[ST_RAM].base) + r - HALF_ROWS;
      if (index < 0) index = index + NUM_RAMS;
      if (index >= NUM_RAMS) index = index - NUM_RAMS;
      row_cell[r] = ram_rdata[index];
    end

    lh_cfar_fix u_fix (
        .i_cell(row_cell[r]),
        .i_bias(bias_r),
        .o_x   (row_x[r])
    );
  end

  // Window along row n and columns of the other rows. Tap 12 holds Doppler d,
  // the near rows hold d + 1, d and d - 1, the far rows hold d.
  logic [CFAR_X_W-1:0] win_x_r[WIN_TAPS];
  logic [CELL_W-1:0] win_cell_r[WIN_TAPS];
  logic [CFAR_X_W-1:0] above_x_r[3];
  logic [CFAR_X_W-1:0] below_x_r[3];
  logic [CFAR_X_W-1:0] lower_x_r[2:HALF_ROWS];
  logic [CFAR_X_W-1:0] upper_x_r[2:HALF_ROWS];

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_RAM]) begin
      win_x_r[0] <= row_x[HALF_ROWS];
      win_cell_r[0] <= row_cell[HALF_ROWS];
      for (int t = 1; t < WIN_TAPS; t++) begin
        win_x_r[t] <= win_x_r[t-1];
        win_cell_r[t] <= win_cell_r[t-1];
      end

      above_x_r[0] <= row_x[HALF_ROWS-1];
      below_x_r[0] <= row_x[HALF_ROWS+1];
      for (int t = 1; t < 3; t++) begin
        above_x_r[t] <= above_x_r[t-1];
        below_x_r[t] <= below_x_r[t-1];
      end

      for (int k = 2; k <= HALF_ROWS; k++) begin
        lower_x_r[k] <= row_x[HALF_ROWS-k];
        upper_x_r[k] <= row_x[HALF_ROWS+k];
      end
    end
  end

  // Doppler training slots: 0-7 below d, 8-15 above d
  logic [SLOTS-1:0][CFAR_X_W-1:0] slot_x;
  logic [SLOTS-1:0][KEY_W-1:0] slot_key;

  always_comb begin
    for (int i = 0; i < TRAIN_D_MAX; i++) begin
      logic [TAP_W-1:0] lower_tap;
      logic [TAP_W-1:0] upper_tap;
      logic used;
      lower_tap = TAP_W'(CENTRE_TAP + 1 + i) + TAP_W'(cfg_r.guard_d);
      upper_tap = TAP_W'(CENTRE_TAP - 1 - i) - TAP_W'(cfg_r.guard_d);
      used = (i < int'(cfg_r.train_d));
      slot_x[i] = used ? win_x_r[lower_tap] : '0;
      slot_x[TRAIN_D_MAX+i] = used ? win_x_r[upper_tap] : '0;
      slot_key[i] = {!used, win_cell_r[lower_tap][CELL_W-2:0]};
      slot_key[TRAIN_D_MAX+i] = {!used, win_cell_r[upper_tap][CELL_W-2:0]};
    end
  end

  // Range training rows of column d
  logic [HALF_ROWS:1][CFAR_X_W-1:0] lower_x;
  logic [HALF_ROWS:1][CFAR_X_W-1:0] upper_x;

  always_comb begin
    lower_x[1] = train_row_r[1] ? above_x_r[1] : '0;
    upper_x[1] = train_row_r[1] ? below_x_r[1] : '0;
    for (int k = 2; k <= HALF_ROWS; k++) begin
      lower_x[k] = train_row_r[k] ? lower_x_r[k] : '0;
      upper_x[k] = train_row_r[k] ? upper_x_r[k] : '0;
    end
  end

  // Peak test: earlier neighbours must be strictly smaller
  logic [CFAR_X_W-1:0] centre_x;
  logic peak;

  assign centre_x = win_x_r[CENTRE_TAP];

  always_comb begin
    logic above_ok;
    logic below_ok;
    logic left_ok;
    logic right_ok;
    above_ok = 1'b1;
    below_ok = 1'b1;
    for (int t = 0; t < 3; t++) begin
      if (centre_x <= above_x_r[t]) above_ok = 1'b0;
      if (centre_x < below_x_r[t]) below_ok = 1'b0;
    end
    left_ok = tag_r[ST_WIN].first ? (centre_x >= win_x_r[CENTRE_TAP+1])
        : (centre_x > win_x_r[CENTRE_TAP+1]);
    right_ok = tag_r[ST_WIN].last ? (centre_x > win_x_r[CENTRE_TAP-1])
        : (centre_x >= win_x_r[CENTRE_TAP-1]);
    peak = (above_ok || !tag_r[ST_WIN].above) && (below_ok || !tag_r[ST_WIN].below)
        && left_ok && right_ok;
  end

  // Sum stage 1
  logic [7:0][PAIR_SUM_W-1:0] dop_pair_r;
  logic [2:0][PAIR_SUM_W-1:0] lower_pair_r;
  logic [2:0][PAIR_SUM_W-1:0] upper_pair_r;
  logic [CFAR_X_W-1:0] x_r[ST_SUM1:ST_STAT];
  logic [CELL_W-1:0] power_r[ST_SUM1:ST_LAST];
  logic peak_r[ST_SUM1:ST_LAST];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 8; p++) begin
      dop_pair_r[p] <= PAIR_SUM_W'(slot_x[2*p]) + PAIR_SUM_W'(slot_x[2*p+1]);
    end
    for (int p = 0; p < 3; p++) begin
      lower_pair_r[p] <= PAIR_SUM_W'(lower_x[2*p+1]) + PAIR_SUM_W'(lower_x[2*p+2]);
      upper_pair_r[p] <= PAIR_SUM_W'(upper_x[2*p+1]) + PAIR_SUM_W'(upper_x[2*p+2]);
    end
    x_r[ST_SUM1] <= centre_x;
    power_r[ST_SUM1] <= win_cell_r[CENTRE_TAP];
    peak_r[ST_SUM1] <= peak;
  end

  always_ff @(posedge i_clk) begin
    for (int s = ST_SUM1 + 1; s <= ST_STAT; s++) x_r[s] <= x_r[s-1];
    for (int s = ST_SUM1 + 1; s <= ST_LAST; s++) begin
      power_r[s] <= power_r[s-1];
      peak_r[s]  <= peak_r[s-1];
    end
  end

  // Ordered statistic, two stages
  logic [CELL_W-2:0] os_value;

  lh_cfar_rank #(
      .SLOTS(SLOTS),
      .KEY_W(KEY_W)
  ) u_rank (
      .i_clk  (i_clk),
      .i_key  (slot_key),
      .i_rank (rank_r),
      .o_value(os_value)
  );

  // Sum stage 2
  logic [3:0][QUAD_SUM_W-1:0] dop_quad_r;
  logic [1:0][QUAD_SUM_W-1:0] lower_quad_r;
  logic [1:0][QUAD_SUM_W-1:0] upper_quad_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < 4; q++) begin
      dop_quad_r[q] <= QUAD_SUM_W'(dop_pair_r[2*q]) + QUAD_SUM_W'(dop_pair_r[2*q+1]);
    end
    lower_quad_r[0] <= QUAD_SUM_W'(lower_pair_r[0]) + QUAD_SUM_W'(lower_pair_r[1]);
    lower_quad_r[1] <= QUAD_SUM_W'(lower_pair_r[2]);
    upper_quad_r[0] <= QUAD_SUM_W'(upper_pair_r[0]) + QUAD_SUM_W'(upper_pair_r[1]);
    upper_quad_r[1] <= QUAD_SUM_W'(upper_pair_r[2]);
  end

  // Sum stage 3
  logic [1:0][OCT_SUM_W-1:0] dop_oct_r;
  logic [SIDE_W-1:0] lower_sum_r;
  logic [SIDE_W-1:0] upper_sum_r;
  logic [CFAR_X_W-1:0] os_x;
  logic [CFAR_X_W-1:0] os_x_r;

  lh_cfar_fix u_os_fix (
      .i_cell({1'b0, os_value}),
      .i_bias(bias_r),
      .o_x   (os_x)
  );

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < 2; o++) begin
      dop_oct_r[o] <= OCT_SUM_W'(dop_quad_r[2*o]) + OCT_SUM_W'(dop_quad_r[2*o+1]);
    end
    lower_sum_r <= SIDE_W'(lower_quad_r[0]) + SIDE_W'(lower_quad_r[1]);
    upper_sum_r <= SIDE_W'(upper_quad_r[0]) + SIDE_W'(upper_quad_r[1]);
    os_x_r <= os_x;
  end

  // Statistics: a side that leaves rows 0 to 255 is replaced by the other
  logic [CFAR_SUM_W-1:0] range_sum_r[ST_STAT:ST_LAST];
  logic [CFAR_SUM_W-1:0] dop_stat_r [ST_STAT:ST_LAST];

  always_ff @(posedge i_clk) begin
    if (cfg_r.os_mode) dop_stat_r[ST_STAT] <= CFAR_SUM_W'(os_x_r);
    else dop_stat_r[ST_STAT] <= CFAR_SUM_W'(dop_oct_r[0]) + CFAR_SUM_W'(dop_oct_r[1]);

    if (tag_r[ST_SUM3].lower_ok && tag_r[ST_SUM3].upper_ok) begin
      range_sum_r[ST_STAT] <= CFAR_SUM_W'(lower_sum_r) + CFAR_SUM_W'(upper_sum_r);
    end else if (tag_r[ST_SUM3].lower_ok) begin
      range_sum_r[ST_STAT] <= CFAR_SUM_W'(lower_sum_r) << 1;
    end else begin
      range_sum_r[ST_STAT] <= CFAR_SUM_W'(upper_sum_r) << 1;
    end

    for (int s = ST_STAT + 1; s <= ST_LAST; s++) begin
      range_sum_r[s] <= range_sum_r[s-1];
      dop_stat_r[s]  <= dop_stat_r[s-1];
    end
  end

  // Thresholds, four stages
  logic range_pass;
  logic dop_pass;

  lh_cfar_thresh u_range_thresh (
      .i_clk  (i_clk),
      .i_x    (x_r[ST_STAT]),
      .i_sum  (range_sum_r[ST_STAT]),
      .i_alpha(cfg_r.alpha_r),
      .o_pass (range_pass)
  );

  lh_cfar_thresh u_dop_thresh (
      .i_clk  (i_clk),
      .i_x    (x_r[ST_STAT]),
      .i_sum  (dop_stat_r[ST_STAT]),
      .i_alpha(cfg_r.alpha_d),
      .o_pass (dop_pass)
  );

  // Detections
  logic det_push;
  lh_det_t det;

  assign det_push = out_valid && tag_r[ST_LAST].decide && tag_r[ST_LAST].row_ok
      && peak_r[ST_LAST] && range_pass && dop_pass;

  always_comb begin
    det.row = tag_r[ST_LAST].row;
    det.doppler = tag_r[ST_LAST].doppler;
    det.power = power_r[ST_LAST];
    det.range_sum = range_sum_r[ST_LAST];
    det.doppler_stat = dop_stat_r[ST_LAST];
  end

  lh_fifo #(
      .WIDTH($bits(lh_det_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_det_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (det_push),
      .i_wdata(det),
      .i_pop  (o_det_valid && i_det_ready),
      .o_rdata(o_det),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_det_valid = !fifo_empty;

  // Frame end
  assign done_now = frame_active_r && in_done_r && !pass_active_r && (dec_row_r == rows_in_r)
      && (in_flight_r == '0) && fifo_empty;
  assign o_done = done_now;
  assign o_pending = start_pass || pass_active_r || (in_flight_r != '0) || !fifo_empty || done_now;

`ifndef SYNTHESIS
  // Raster order of cells and detections
  logic [SYM_W-1:0] expect_doppler_r;
  logic det_seen_r;
  logic [RANGE_W+SYM_W-1:0] det_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expect_doppler_r <= '0;
      det_seen_r <= 1'b0;
    end else begin
      if (accept) expect_doppler_r <= i_cell_tag.row_last ? '0 : expect_doppler_r + 1'b1;
      if (det_push) det_seen_r <= 1'b1;
    end
    if (det_push) det_last_r <= {det.row, det.doppler};
  end

  a_cell_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> frame_active_r)
  else $error("lh_cfar_core: cell accepted outside a frame");

  a_cell_raster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_cell_tag.bin == rows_in_r[RANGE_W-1:0]) && (i_cell_tag.doppler == expect_doppler_r)
      && (i_cell_tag.row_last == (i_cell_tag.doppler == SYM_W'(m_last_r)))
      && (!i_cell_tag.frame_last || i_cell_tag.row_last))
  else $error("lh_cfar_core: cell out of raster order");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !frame_active_r)
  else $error("lh_cfar_core: frame started while another runs");

  a_det_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_det_valid && !i_det_ready |=> o_det_valid && $stable(
      o_det
  ))
  else $error("lh_cfar_core: detection changed while waiting");

  a_det_raster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_push && det_seen_r |-> {det.row, det.doppler} > det_last_r)
  else $error("lh_cfar_core: detections out of raster order");

  a_det_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) det_push |-> !fifo_full)
  else $error("lh_cfar_core: detection FIFO overrun");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done && !frame_active_r)
  else $error("lh_cfar_core: more than one done for a frame");

  a_done_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> frame_active_r && !i_start)
  else $error("lh_cfar_core: done outside a frame");

  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_write & ram_fetch) == '0)
  else $error("lh_cfar_core: row RAM written and read in one cycle");

  a_write_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && pass_active_r |-> rows_in_r == dec_row_r + ROW_CNT_W'(HALF_ROWS + 1))
  else $error("lh_cfar_core: row written into a RAM that the pass reads");
`endif

endmodule
