// Cycle model of the control unit, included in tb_ctrl

typedef enum {
  K_NONE,
  K_ID,
  K_CTRL,
  K_STATUS,
  K_IRQ_STATUS,
  K_IRQ_ENABLE,
  K_FRAME_CFG,
  K_RANGE_START,
  K_MARKER_OFFSET,
  K_CP_COUNT,
  K_CG_CTRL,
  K_BASE_LO,
  K_BASE_HI,
  K_CFAR_CFG,
  K_CFAR_ALPHA,
  K_CFAR_RANGE,
  K_DET_CAP,
  K_COEF_ADDR,
  K_COEF_DATA,
  K_WIN_ADDR,
  K_WIN_DATA,
  K_SCALE,
  K_COUNTER,
  K_FRAME_SEQ,
  K_LATENCY_LAST,
  K_LATENCY_MAX,
  K_CYCLES_LO,
  K_CYCLES_HI,
  K_CP_TABLE
} reg_kind_e;

typedef struct {
  reg_kind_e kind;
  int index;
} reg_t;

function automatic reg_t reg_lookup(logic [APB_ADDR_W-1:0] addr);
  reg_t r;
  int   a;
  a = int'(addr);
  r.index = 0;
  r.kind = K_NONE;
  if (a == 'h000) r.kind = K_ID;
  else if (a == 'h004) r.kind = K_CTRL;
  else if (a == 'h008) r.kind = K_STATUS;
  else if (a == 'h00C) r.kind = K_IRQ_STATUS;
  else if (a == 'h010) r.kind = K_IRQ_ENABLE;
  else if (a == 'h014) r.kind = K_FRAME_CFG;
  else if (a == 'h018) r.kind = K_RANGE_START;
  else if (a == 'h01C) r.kind = K_MARKER_OFFSET;
  else if (a == 'h020) r.kind = K_CP_COUNT;
  else if (a == 'h024) r.kind = K_CG_CTRL;
  else if (a >= 'h030 && a <= 'h04C && a % 8 == 0) r = '{K_BASE_LO, (a - 'h030) / 8};
  else if (a >= 'h034 && a <= 'h04C && a % 8 == 4) r = '{K_BASE_HI, (a - 'h034) / 8};
  else if (a == 'h050) r.kind = K_CFAR_CFG;
  else if (a == 'h054) r.kind = K_CFAR_ALPHA;
  else if (a == 'h058) r.kind = K_CFAR_RANGE;
  else if (a == 'h05C) r.kind = K_DET_CAP;
  else if (a == 'h060) r.kind = K_COEF_ADDR;
  else if (a == 'h064) r.kind = K_COEF_DATA;
  else if (a == 'h068) r.kind = K_WIN_ADDR;
  else if (a == 'h06C) r.kind = K_WIN_DATA;
  else if (a >= 'h080 && a < 'h0C0 && a % 4 == 0) r = '{K_SCALE, (a - 'h080) / 4};
  else if (a >= 'h0C0 && a <= 'h0D4 && a % 4 == 0) r = '{K_COUNTER, (a - 'h0C0) / 4};
  else if (a == 'h0D8) r.kind = K_FRAME_SEQ;
  else if (a == 'h0DC) r.kind = K_LATENCY_LAST;
  else if (a == 'h0E0) r.kind = K_LATENCY_MAX;
  else if (a == 'h0E8) r = '{K_CYCLES_LO, 0};
  else if (a == 'h0EC) r = '{K_CYCLES_HI, 0};
  else if (a >= 'h0F0 && a <= 'h0FC && a % 4 == 0) begin
    r.kind  = (a % 8 == 0) ? K_CYCLES_LO : K_CYCLES_HI;
    r.index = 1 + (a - 'h0F0) / 8;
  end else if (a >= 'h100 && a < 'h200 && a % 4 == 0) r = '{K_CP_TABLE, (a - 'h100) / 4};
  else if (a == 'h200) r = '{K_CYCLES_LO, 3};
  else if (a == 'h204) r = '{K_CYCLES_HI, 3};
  return r;
endfunction

function automatic bit reg_read_only(reg_kind_e kind);
  return kind inside {K_ID, K_STATUS, K_COUNTER, K_FRAME_SEQ, K_LATENCY_LAST, K_LATENCY_MAX,
                      K_CYCLES_LO, K_CYCLES_HI};
endfunction

function automatic lh_ctx_cfg_t cfg_at_reset();
  lh_ctx_cfg_t cfg;
  cfg = '0;
  cfg.flen = FLEN_512;
  cfg.scale[1] = 16'd1448;
  cfg.scale[2] = 16'd3238;
  cfg.scale[3] = 16'd6636;
  cfg.scale[4] = 16'd13351;
  cfg.scale[5] = 16'd26742;
  cfg.cfar.k = 5'd12;
  cfg.cfar.guard_r = 2'd2;
  cfg.cfar.train_r = 3'd4;
  cfg.cfar.guard_d = 3'd4;
  cfg.cfar.train_d = 4'd8;
  cfg.cfar.alpha_r = 16'h0200;
  cfg.cfar.alpha_d = 16'h0100;
  cfg.cfar.max_range = 8'd255;
  cfg.cfar.det_cap = 11'd256;
  return cfg;
endfunction

// CFAR_CFG fields: MODE [0], K [8:4], GUARD_R [13:12], TRAIN_R [18:16],
// GUARD_D [22:20], TRAIN_D [27:24]
function automatic bit cfar_cfg_refused(bit [31:0] d);
  int k = int'(d[8:4]);
  int guard_r = int'(d[13:12]);
  int train_r = int'(d[18:16]);
  int guard_d = int'(d[22:20]);
  int train_d = int'(d[27:24]);
  return guard_r > 2 || train_r == 0 || train_r > 4 || guard_d > 4 || train_d == 0 || train_d > 8
      || k == 0 || k > 2 * train_d;
endfunction

function automatic bit [31:0] cfar_cfg_word(bit mode, int k, int guard_r, int train_r, int guard_d,
                                            int train_d);
  bit [31:0] w = '0;
  w[0] = mode;
  w[8:4] = 5'(k);
  w[13:12] = 2'(guard_r);
  w[18:16] = 3'(train_r);
  w[22:20] = 3'(guard_d);
  w[27:24] = 4'(train_d);
  return w;
endfunction

// The framer's frame start follows the start seen at channel 0's port (cycle
// T) by two cycles or more, the time the first sample takes through the skew
// FIFO and the join
localparam int PORT_LEAD = 2;

// Model state
bit m_valid = 0;
bit m_ready;
lh_ctx_cfg_t m_shadow;
lh_ctx_cfg_t m_committed;
lh_ctx_cfg_t m_committed_before;
bit m_pending;
bit m_port_commit;
bit m_enable;
bit m_abort;
bit m_leftover;
bit m_run;
bit [NUM_IRQ-1:0] m_irq_status;
bit [NUM_IRQ-1:0] m_irq_enable;
bit m_irq;
bit [2:0] m_cg_force;
bit [15:0] m_marker;
bit [6:0] m_cp_count;
bit [7:0] m_cp_table[CP_TABLE_DEPTH];
bit [39:0] m_base[4];
bit [9:0] m_coef_index;
bit m_coef_bank;
bit [8:0] m_win_index;
bit m_win_bank;

bit m_live[NUM_CTX];
lh_ctx_cfg_t m_cfg[NUM_CTX];

// Start seen at the port in the last cycle, and its decision
bit m_port_pending;
longint unsigned m_start_cycle;
bit m_start_free;
int m_start_ctx;
bit [STAMP_W-1:0] m_start_stamp;

// Decision of the last taken start, which the framer waits for
bit m_held_free;
int m_held_ctx;
bit m_start_open;
bit [31:0] m_next_seq;
bit [31:0] m_seq;
bit m_map_wait[NUM_CTX];
bit m_list_wait[NUM_CTX];
bit m_aborted[NUM_CTX];
bit m_axi_err[NUM_CTX];
bit m_overflow[NUM_CTX];
bit [15:0] m_dropped[NUM_CTX];
bit m_framing;
int m_framing_ctx;
longint unsigned m_lat_start[NUM_CTX];
bit m_lat_run[NUM_CTX];
bit m_lat_stage_valid;
bit [31:0] m_lat_stage;
bit [31:0] m_lat_last;
bit [31:0] m_lat_max;
bit [31:0] m_event[6];
longint unsigned m_cycles[4];
longint unsigned m_cycles_captured[4];
bit m_captured[4];
bit [31:0] m_lo_read[4];

// APB tracking
bit m_first_access;
bit m_in_transfer;
reg_t m_reg;
bit m_err;
bit m_err_setup;
bit [31:0] m_exp_rdata;
longint unsigned m_exp_cycles;
bit m_abort_ahead;
bit m_tbl_expect;
bit m_tbl_win;
lh_tbl_req_t m_tbl_exp_req;
bit m_tbl_done;

// Table memories of the test bench
logic [15:0] coef_ram[2][1024];
logic [15:0] win_ram[2][512];

// Results seen by tests
int model_checks = 0;
int released_count = 0;
int take_count = 0;
int cancel_count = 0;
int skip_count = 0;

function automatic void fail(string msg);
  $error("tb_ctrl: cycle %0d: %s", cycle, msg);
  errors++;
endfunction

function automatic void check(bit ok, string msg);
  model_checks++;
  if (!ok) fail(msg);
endfunction

function automatic void model_reset();
  m_ready = 0;
  m_shadow = cfg_at_reset();
  m_committed = cfg_at_reset();
  m_pending = 0;
  m_port_commit = 0;
  m_port_pending = 0;
  m_start_cycle = 0;
  m_start_free = 1;
  m_start_ctx = 0;
  m_start_stamp = '0;
  m_held_free = 1;
  m_held_ctx = 0;
  m_start_open = 0;
  m_enable = 0;
  m_abort = 0;
  m_leftover = 0;
  m_run = 0;
  m_irq_status = '0;
  m_irq_enable = '0;
  m_irq = 0;
  m_cg_force = '0;
  m_marker = '0;
  m_cp_count = 7'd56;
  m_cp_table[0] = 8'd136;
  for (int i = 1; i < CP_TABLE_DEPTH; i++) m_cp_table[i] = 8'd72;
  for (int i = 0; i < 4; i++) m_base[i] = '0;
  m_coef_index = '0;
  m_coef_bank  = 0;
  m_win_index  = '0;
  m_win_bank   = 0;
  for (int c = 0; c < NUM_CTX; c++) begin
    m_live[c] = 0;
    m_map_wait[c] = 0;
    m_list_wait[c] = 0;
    m_lat_run[c] = 0;
  end
  m_seq = '0;
  m_next_seq = '0;
  m_framing = 0;
  m_lat_stage_valid = 0;
  m_lat_last = '0;
  m_lat_max = '0;
  for (int k = 0; k < 6; k++) m_event[k] = '0;
  for (int k = 0; k < 4; k++) begin
    m_cycles[k]   = 0;
    m_captured[k] = 0;
  end
  m_first_access = 0;
  m_in_transfer = 0;
  m_abort_ahead = 0;
  m_tbl_expect = 0;
  m_tbl_done = 0;
endfunction

function automatic bit m_any_live();
  return m_live[0] || m_live[1] || m_live[2];
endfunction

function automatic bit m_free();
  return !(m_live[0] && m_live[1] && m_live[2]);
endfunction

function automatic int m_lowest_free();
  for (int c = 0; c < NUM_CTX; c++) if (!m_live[c]) return c;
  return 0;
endfunction

// The frame start seen at the port stages a pending commit, and the next
// cycle takes the staged copy, so the committed copy is what a start uses
function automatic lh_ctx_cfg_t m_next_cfg();
  return m_committed;
endfunction

// COMMIT reads pending again in the cycle that cancels its start
function automatic bit m_commit_shown();
  return m_pending || (m_port_pending && port_cancel && m_port_commit);
endfunction

// A bank is in use by a live frame, by a pending commit or by the running framer
function automatic bit m_bank_busy(bit window, bit bank);
  bit busy_bank = 0;
  for (int c = 0; c < NUM_CTX; c++) begin
    if (m_live[c] && !window && m_cfg[c].coef_en && m_cfg[c].coef_bank == bank) busy_bank = 1;
    if (m_live[c] && window && m_cfg[c].win_en && m_cfg[c].win_bank == bank) busy_bank = 1;
  end
  if (m_commit_shown() && !window && m_shadow.coef_en && m_shadow.coef_bank == bank) busy_bank = 1;
  if (m_commit_shown() && window && m_shadow.win_en && m_shadow.win_bank == bank) busy_bank = 1;
  if (framer_running && !window && m_committed.coef_en && m_committed.coef_bank == bank)
    busy_bank = 1;
  if (framer_running && window && m_committed.win_en && m_committed.win_bank == bank) busy_bank = 1;
  return busy_bank;
endfunction

// Refusals are decided on the state of the setup cycle, except that a base
// register is refused when a context is live in the access cycle. A start
// seen at the port in the setup cycle holds its context from the access cycle.
function automatic bit m_access_error(bit write, reg_t r, logic [31:0] data, logic [3:0] strobe);
  if (r.kind == K_NONE) return 1;
  if (r.kind == K_COEF_DATA && m_bank_busy(0, m_coef_bank)) return 1;
  if (r.kind == K_WIN_DATA && m_bank_busy(1, m_win_bank)) return 1;
  if (!write) return 0;
  if (strobe != 4'b1111) return 1;
  if (reg_read_only(r.kind)) return 1;
  case (r.kind)
    K_FRAME_CFG: return data[1:0] == 2'd3 || (!MAP_EXPORT_EN && data[16]);
    K_RANGE_START: return data[9:0] > 768;
    K_DET_CAP: return data[10:0] == 0 || data[10:0] > 1024;
    K_CFAR_CFG: return cfar_cfg_refused(data);
    K_CP_COUNT: return framer_running || data[6:0] == 0 || data[6:0] > 64;
    K_MARKER_OFFSET, K_CP_TABLE: return framer_running;
    default: return 0;
  endcase
endfunction

function automatic bit [31:0] m_read(reg_t r);
  bit [31:0] v = '0;
  case (r.kind)
    K_ID: v = 32'h4C48_0110;
    K_CTRL: v = {30'd0, m_commit_shown(), m_enable};
    K_STATUS: begin
      v[0] = !framer_running && !m_any_live() && !busy && !axi_outstanding;
      v[1] = framer_running;
      v[2] = m_commit_shown();
      for (int c = 0; c < NUM_CTX; c++) v[4+c] = m_live[c];
    end
    K_IRQ_STATUS: v[5:0] = m_irq_status;
    K_IRQ_ENABLE: v[5:0] = m_irq_enable;
    K_FRAME_CFG: begin
      v[1:0] = m_shadow.flen;
      v[4]   = m_shadow.clutter_en;
      v[8]   = m_shadow.coef_en;
      v[9]   = m_shadow.coef_bank;
      v[12]  = m_shadow.win_en;
      v[13]  = m_shadow.win_bank;
      v[16]  = m_shadow.chan_en;
    end
    K_RANGE_START: v[9:0] = m_shadow.range_start;
    K_MARKER_OFFSET: v[15:0] = m_marker;
    K_CP_COUNT: v[6:0] = m_cp_count;
    K_CG_CTRL: v[2:0] = m_cg_force;
    K_BASE_LO: v[31:12] = m_base[r.index][31:12];
    K_BASE_HI: v[7:0] = m_base[r.index][39:32];
    K_CFAR_CFG:
    v = cfar_cfg_word(
        m_shadow.cfar.os_mode,
        m_shadow.cfar.k,
        m_shadow.cfar.guard_r,
        m_shadow.cfar.train_r,
        m_shadow.cfar.guard_d,
        m_shadow.cfar.train_d
    );
    K_CFAR_ALPHA: v = {m_shadow.cfar.alpha_d, m_shadow.cfar.alpha_r};
    K_CFAR_RANGE: v[15:0] = {m_shadow.cfar.max_range, m_shadow.cfar.min_range};
    K_DET_CAP: v[10:0] = m_shadow.cfar.det_cap;
    K_COEF_ADDR: v = {15'd0, m_coef_bank, 6'd0, m_coef_index};
    K_WIN_ADDR: v = {15'd0, m_win_bank, 7'd0, m_win_index};
    K_SCALE: v[15:0] = m_shadow.scale[r.index];
    K_COUNTER: v = m_event[r.index];
    K_FRAME_SEQ: v = m_seq;
    K_LATENCY_LAST: v = m_lat_last;
    K_LATENCY_MAX: v = m_lat_max;
    K_CP_TABLE: v[7:0] = m_cp_table[r.index];
    default: v = '0;
  endcase
  return v;
endfunction

function automatic void m_write(reg_t r, bit [31:0] d, ref bit commit, ref bit abort_now,
                                ref bit cycles_clear, ref bit [NUM_IRQ-1:0] irq_clear);
  case (r.kind)
    K_CTRL: begin
      m_enable = d[0] && !d[2];
      commit = d[1];
      abort_now = d[2];
      cycles_clear = d[3];
    end
    K_IRQ_STATUS: irq_clear = d[5:0];
    K_IRQ_ENABLE: m_irq_enable = d[5:0];
    K_FRAME_CFG: begin
      m_shadow.flen = lh_flen_e'(d[1:0]);
      m_shadow.clutter_en = d[4];
      m_shadow.coef_en = d[8];
      m_shadow.coef_bank = d[9];
      m_shadow.win_en = d[12];
      m_shadow.win_bank = d[13];
      m_shadow.chan_en = d[16];
    end
    K_RANGE_START: m_shadow.range_start = d[9:0];
    K_MARKER_OFFSET: m_marker = d[15:0];
    K_CP_COUNT: m_cp_count = d[6:0];
    K_CG_CTRL: m_cg_force = d[2:0];
    K_BASE_LO: m_base[r.index][31:12] = d[31:12];
    K_BASE_HI: m_base[r.index][39:32] = d[7:0];
    K_CFAR_CFG: begin
      m_shadow.cfar.os_mode = d[0];
      m_shadow.cfar.k = d[8:4];
      m_shadow.cfar.guard_r = d[13:12];
      m_shadow.cfar.train_r = d[18:16];
      m_shadow.cfar.guard_d = d[22:20];
      m_shadow.cfar.train_d = d[27:24];
    end
    K_CFAR_ALPHA: begin
      m_shadow.cfar.alpha_r = d[15:0];
      m_shadow.cfar.alpha_d = d[31:16];
    end
    K_CFAR_RANGE: begin
      m_shadow.cfar.min_range = d[7:0];
      m_shadow.cfar.max_range = d[15:8];
    end
    K_DET_CAP: m_shadow.cfar.det_cap = d[10:0];
    K_COEF_ADDR: begin
      m_coef_index = d[9:0];
      m_coef_bank  = d[16];
    end
    K_WIN_ADDR: begin
      m_win_index = d[8:0];
      m_win_bank  = d[16];
    end
    K_SCALE: m_shadow.scale[r.index] = d[15:0];
    K_CP_TABLE: m_cp_table[r.index] = d[7:0];
    default: ;
  endcase
endfunction

// Enable of the units. A run left over from before (the framer ran since the
// last abort and the block has not been idle since) holds a rising ENABLE back
// until control's own abort has dropped its symbols. The enable stays low in
// the cycle of any abort, also when the block went idle in the cycle that
// decided our own abort, and rises in the cycle after it.
function automatic bit m_units_enabled();
  return m_enable && (m_run || !m_leftover) && !m_abort;
endfunction

function automatic bit m_block_idle();
  return !framer_running && !m_any_live() && !busy && !axi_outstanding;
endfunction

// Output checks against the model state of the current cycle
function automatic void m_check_outputs();
  bit [2:0] gate_req;
  check(enable === m_units_enabled(), $sformatf(
        "o_enable %b expected %b", enable, m_units_enabled()));
  check(abort === m_abort, $sformatf("o_abort %b expected %b", abort, m_abort));
  check(irq === m_irq, $sformatf("o_irq %b expected %b", irq, m_irq));
  check(marker_offset === m_marker, "o_marker_offset");
  check(cp_count === m_cp_count, "o_cp_count");
  for (int i = 0; i < CP_TABLE_DEPTH; i++) begin
    if (cp_table[i] !== m_cp_table[i]) fail($sformatf("o_cp_table[%0d]", i));
  end
  check(ct_base === m_base[0] && map_base === m_base[1] && list_base === m_base[2]
        && chan_base === m_base[3], "base outputs");
  check(next_flen === m_next_cfg().flen, $sformatf(
        "o_next_flen %0d expected %0d", next_flen, m_next_cfg().flen));
  check(ctx_free === m_held_free, $sformatf("o_ctx_free %b expected %b", ctx_free, m_held_free));
  if (m_held_free) begin
    check(ctx_next === CTX_W'(m_held_ctx), $sformatf(
          "o_ctx_next %0d expected %0d", ctx_next, m_held_ctx));
  end

  // Our own driver keeps to the ingest's order of port and frame starts
  check(!port_start || (!m_port_pending && !m_start_open), "port start while one is open");
  check(!frame_start || (m_start_open && cycle >= m_start_cycle + PORT_LEAD),
        "frame start without a taken start");
  for (int c = 0; c < NUM_CTX; c++) begin
    check(ctx_flags[c].valid === m_live[c], $sformatf("context %0d valid flag", c));
    if (m_live[c]) begin
      check(ctx_cfg[c] === m_cfg[c], $sformatf(
            "context %0d snapshot %h expected %h", c, ctx_cfg[c], m_cfg[c]));
      check(ctx_flags[c].aborted === m_aborted[c], $sformatf("context %0d aborted flag", c));
      check(ctx_flags[c].axi_error === m_axi_err[c], $sformatf("context %0d axi_error flag", c));
      check(ctx_flags[c].overflow === m_overflow[c], $sformatf("context %0d overflow flag", c));
      check(ctx_dropped[c] === m_dropped[c], $sformatf(
            "context %0d dropped %0d expected %0d", c, ctx_dropped[c], m_dropped[c]));
    end
  end
  gate_req = {cfar_req, doppler_req, xform_req};
  check({cfar_en, doppler_en, xform_en} === (gate_req | m_cg_force), "gate enables");
endfunction

function automatic bit near(longint expected, longint actual);
  return expected - actual <= CYCLE_TOLERANCE && actual - expected <= CYCLE_TOLERANCE;
endfunction

// APB responses
function automatic void m_check_apb();
  bit setup;
  bit access;
  bit table_reg;
  // An access phase with no transfer open, as after a reset, is a setup phase
  setup  = psel && (!penable || !m_in_transfer);
  access = psel && penable && m_in_transfer;
  if (setup) begin
    m_reg = reg_lookup(paddr);
    m_exp_rdata = m_read(m_reg);
    m_err_setup = m_access_error(pwrite, m_reg, pwdata, pstrb);
    if (m_reg.kind == K_CYCLES_LO) m_exp_cycles = m_cycles[m_reg.index];
    if (m_reg.kind == K_CYCLES_HI)
      m_exp_cycles = m_captured[m_reg.index] ? m_cycles_captured[m_reg.index] : 0;
  end

  // An ABORT written in the next cycle, for the driver
  m_abort_ahead = setup && pwrite && m_reg.kind == K_CTRL && pwdata[CTRL_ABORT] && !m_err_setup;
  if (!m_ready) begin
    check(!pready, "PREADY high before the first cycle out of reset");
    m_first_access = setup;
    m_in_transfer  = setup;
    return;
  end
  if (!access) check(!pready, "PREADY outside an access phase");
  if (access) begin
    table_reg = m_reg.kind inside {K_COEF_DATA, K_WIN_DATA};
    if (m_first_access) begin
      m_err = m_err_setup || (pwrite && m_reg.kind inside {K_BASE_LO, K_BASE_HI}
                                && (m_any_live() || m_port_pending));
      if (table_reg && !m_err) begin
        m_tbl_expect = 1;
        m_tbl_done = 0;
        m_tbl_win = m_reg.kind == K_WIN_DATA;
        m_tbl_exp_req.write = pwrite;
        m_tbl_exp_req.wdata = pwdata[15:0];
        m_tbl_exp_req.bank = m_tbl_win ? m_win_bank : m_coef_bank;
        m_tbl_exp_req.index = m_tbl_win ? BIN_W'(m_win_index) : m_coef_index;
      end
      if (!table_reg || m_err) check(pready, "wait state on a register access");
    end
    if (pready) begin
      check(pslverr === m_err, $sformatf(
            "PSLVERR %b expected %b at %h (%s)", pslverr, m_err, paddr, pwrite ? "write" : "read"));
      if (table_reg && !m_err) check(m_tbl_done, "table access completed before its handshake");
      if (!pwrite && !m_err) begin
        if (m_reg.kind == K_CYCLES_LO) begin
          check(
              near(longint'(int'(32'(m_exp_cycles) - prdata)), 0), $sformatf(
              "cycle counter %0d low %0d expected about %0d", m_reg.index, prdata, 32'(m_exp_cycles)
              ));
          m_lo_read[m_reg.index] = prdata;
        end else if (m_reg.kind == K_CYCLES_HI) begin
          if (m_exp_cycles == 0) check(prdata == 0, "cycle counter high half not zero");
          else
            check(near(longint'(m_exp_cycles), longint'({prdata, m_lo_read[m_reg.index]})),
                  $sformatf(
                  "cycle counter %0d reads %h_%h expected about %h",
                  m_reg.index,
                  prdata,
                  m_lo_read[m_reg.index],
                  m_exp_cycles
                  ));
        end else begin
          check(prdata === m_exp_rdata, $sformatf(
                "read %h returned %h expected %h", paddr, prdata, m_exp_rdata));
        end
      end
    end
  end
  m_first_access = setup;
  if (setup) m_in_transfer = 1;
  else if (access && pready) m_in_transfer = 0;
endfunction

// Table port handshakes
function automatic void m_check_tables();
  if (coef_valid || win_valid) begin
    check(m_tbl_expect, "table request without an accepted access");
    check(win_valid == m_tbl_win && coef_valid == !m_tbl_win, "table request on the wrong port");
    check((m_tbl_win ? win_req : coef_req) === m_tbl_exp_req, $sformatf(
          "table request %p expected %p", m_tbl_win ? win_req : coef_req, m_tbl_exp_req));
  end
endfunction

// State update at the clock edge that ends the current cycle
function automatic void m_update();
  bit confirm;
  bit take;
  int take_ctx;
  bit commit = 0;
  bit abort_now = 0;
  bit cycles_clear = 0;
  bit [NUM_IRQ-1:0] irq_clear = '0;
  bit [NUM_IRQ-1:0] irq_events;
  bit release_vec[NUM_CTX];
  bit any_release = 0;
  bit [31:0] lat_sample = 0;
  bit lat_sample_valid = 0;
  lh_ctx_cfg_t next_cfg;
  bit [2:0] gate_en;
  bit access_done;
  bit table_reg;
  bit enable_now;
  bit units_enabled_now;
  bit idle_now;
  bit flush;

  enable_now = m_enable;
  units_enabled_now = m_units_enabled();
  idle_now = m_block_idle();
  m_irq = |(m_irq_status & m_irq_enable);
  gate_en = {cfar_req, doppler_req, xform_req} | m_cg_force;
  access_done = psel && penable && pready;
  table_reg = m_reg.kind inside {K_COEF_DATA, K_WIN_DATA};

  // Table handshake
  if ((coef_valid && coef_ready) || (win_valid && win_ready)) begin
    if (m_tbl_exp_req.write) begin
      if (m_tbl_win) win_ram[m_tbl_exp_req.bank][m_tbl_exp_req.index[8:0]] = m_tbl_exp_req.wdata;
      else coef_ram[m_tbl_exp_req.bank][m_tbl_exp_req.index] = m_tbl_exp_req.wdata;
      m_exp_rdata = '0;
    end else begin
      m_exp_rdata = {
        16'd0,
        m_tbl_win ? win_ram[m_tbl_exp_req.bank][m_tbl_exp_req.index[8:0]]
                                      : coef_ram[m_tbl_exp_req.bank][m_tbl_exp_req.index]
      };
    end
    if (m_tbl_win) m_win_index++;
    else m_coef_index++;
    m_tbl_expect = 0;
    m_tbl_done   = 1;
  end

  // A start seen at the port in the last cycle is taken now unless an abort
  // cancels it, with the decision made then and the configuration as it
  // stands now. A skipped start takes a sequence number too.
  next_cfg = m_next_cfg();
  confirm = m_port_pending && !port_cancel;
  take = confirm && m_start_free;
  take_ctx = m_start_ctx;
  if (frame_start) m_start_open = 0;
  if (confirm) begin
    m_seq = m_next_seq;
    m_next_seq++;
    m_held_free  = m_start_free;
    m_held_ctx   = m_start_ctx;
    m_start_open = 1;
  end

  // A commit acts at the frame start seen at the port, before a write of
  // the same cycle lands. A cancelled start never happened, so its commit is
  // pending again.
  if (port_start) begin
    m_start_cycle = cycle;
    m_port_commit = m_pending;
    m_committed_before = m_committed;
    if (m_pending) m_committed = m_shadow;
    m_pending = 0;
  end
  if (port_cancel) begin
    cancel_count++;
    if (m_port_commit) begin
      m_committed = m_committed_before;
      m_pending   = 1;
    end
  end

  // Register write
  if (access_done && pwrite && !m_err && !table_reg) begin
    m_write(m_reg, pwdata, commit, abort_now, cycles_clear, irq_clear);
  end
  if (commit) m_pending = 1;

  // Contexts. The latency ends at the final list header, or at the final map
  // header in a build without the detector.
  for (int c = 0; c < NUM_CTX; c++) begin
    bit map_done = map_hdr_done && map_hdr_done_ctx == c;
    bit list_done = list_hdr_done && list_hdr_done_ctx == c;
    if (map_done) m_map_wait[c] = 0;
    if (list_done) m_list_wait[c] = 0;
    if (CFAR_EN ? list_done : map_done) begin
      if (m_lat_run[c]) begin
        lat_sample = 32'(cycle - m_lat_start[c]);
        lat_sample_valid = 1;
      end
      m_lat_run[c] = 0;
    end
    release_vec[c] = m_live[c] && !m_map_wait[c] && !m_list_wait[c];
    if (release_vec[c]) begin
      any_release = 1;
      released_count++;
      m_live[c] = 0;
    end
  end

  for (int c = 0; c < NUM_CTX; c++) begin
    if (!m_live[c] && !(take && take_ctx == c)) continue;
    if (m_abort && m_framing && m_framing_ctx == c) m_aborted[c] = 1;
    if ((ct_axi_err && ct_axi_err_ctx == c) || (map_axi_err && map_axi_err_ctx == c)
        || (list_axi_err && list_axi_err_ctx == c))
      m_axi_err[c] = 1;
    if (list_overflow && list_overflow_ctx == c) m_overflow[c] = 1;
    if (sym_dropped && sym_dropped_ctx == c) m_dropped[c]++;
    if (frame_end && frame_end_ctx == c && !(take && take_ctx == c)) begin
      m_lat_run[c]   = 1;
      m_lat_start[c] = cycle;
    end
  end

  if (take) begin
    take_count++;
    m_live[take_ctx] = 1;
    m_cfg[take_ctx] = next_cfg;
    m_cfg[take_ctx].seq = m_seq;
    m_cfg[take_ctx].stamp = m_start_stamp;
    m_map_wait[take_ctx] = MAP_EXPORT_EN;
    m_list_wait[take_ctx] = CFAR_EN;
    m_aborted[take_ctx] = 0;
    m_axi_err[take_ctx] = 0;
    m_overflow[take_ctx] = 0;
    m_dropped[take_ctx] = 0;
    m_lat_run[take_ctx] = 0;
  end

  // Frame being framed, from its start at the port on
  if (confirm) begin
    m_framing = take;
    m_framing_ctx = take_ctx;
  end else if (m_abort || (frame_end && frame_end_ctx == m_framing_ctx)) begin
    m_framing = 0;
  end

  // Latency registers follow the final header by two cycles
  if (m_lat_stage_valid) begin
    m_lat_last = m_lat_stage;
    if (m_lat_stage > m_lat_max) m_lat_max = m_lat_stage;
  end
  m_lat_stage_valid = lat_sample_valid;
  m_lat_stage = lat_sample;

  // Interrupts
  irq_events = '0;
  irq_events[IRQ_FRAME_DONE] = any_release;
  irq_events[IRQ_MAP_DONE] = map_hdr_done;
  irq_events[IRQ_SYM_DROPPED] = sym_dropped || sym_skipped;
  irq_events[IRQ_AXI_ERROR] = axi_error_burst;
  irq_events[IRQ_LIST_OVERFLOW] = list_overflow;
  irq_events[IRQ_REF_ERROR] = ref_error;
  m_irq_status = (m_irq_status & ~irq_clear) | irq_events;

  // Own abort once the framer is idle, and the enable a cycle later
  flush = enable_now && !m_run && m_leftover && !framer_running && !m_abort;
  m_leftover = !m_abort && (framer_running || (m_leftover && !idle_now));
  m_run = units_enabled_now;
  m_abort = abort_now || flush;

  // Counters
  m_event[0] += 32'(sym_framed) + 32'(sym_skipped);
  m_event[1] += 32'(sym_done);
  m_event[2] += 32'(sym_dropped) + 32'(sym_skipped);
  m_event[3] += 32'(confirm && !m_start_free);
  skip_count += int'(confirm && !m_start_free);
  m_event[4] += 32'(ref_error);
  m_event[5] += 32'(axi_error_burst);

  if (access_done && !pwrite && m_reg.kind == K_CYCLES_LO && !pslverr) begin
    m_cycles_captured[m_reg.index] = m_exp_cycles;
    m_captured[m_reg.index] = 1;
  end
  if (cycles_clear) begin
    for (int k = 0; k < 4; k++) begin
      m_cycles[k]   = 0;
      m_captured[k] = 0;
    end
  end else begin
    m_cycles[0]++;
    for (int k = 1; k < 4; k++) if (gate_en[k-1]) m_cycles[k]++;
  end

  // Decision on the contexts left at the end of the start cycle
  m_port_pending = port_start;
  if (port_start) begin
    m_start_free  = m_free();
    m_start_ctx   = m_lowest_free();
    m_start_stamp = time_base;
  end

  m_ready = 1;
endfunction

// The model runs on the falling edge, when every input driven after the rising
// edge has settled.
always @(negedge clk) begin
  if (!rst_n) begin
    if (m_valid && !m_ready) check(!pready, "PREADY high in reset");
    model_reset();
    m_valid = 1;
  end else if (m_valid) begin
    m_check_outputs();
    m_check_apb();
    m_check_tables();
    m_update();
  end
end

// Table responder with random latency
int tbl_ready_percent = 40;

always @(posedge clk) begin
  #1;
  coef_ready <= 1'b0;
  win_ready  <= 1'b0;
  if (coef_valid && !coef_ready && $urandom_range(99) < tbl_ready_percent) begin
    coef_ready <= 1'b1;
    coef_rdata <= coef_req.write ? 16'($urandom) : coef_ram[coef_req.bank][coef_req.index];
  end
  if (win_valid && !win_ready && $urandom_range(99) < tbl_ready_percent) begin
    win_ready <= 1'b1;
    win_rdata <= win_req.write ? 16'($urandom) : win_ram[win_req.bank][win_req.index[8:0]];
  end
end

initial begin
  for (int b = 0; b < 2; b++) begin
    for (int i = 0; i < 1024; i++) coef_ram[b][i] = 16'($urandom);
    for (int i = 0; i < 512; i++) win_ram[b][i] = 16'($urandom);
  end
end
