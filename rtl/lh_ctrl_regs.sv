// APB register file
//
// Configuration registers are written into a shadow copy. A frame start seen
// at channel 0's port with COMMIT pending copies the shadow aside, and the
// next cycle moves that copy into the committed copy unless an abort cancels
// the start there, which leaves the commit pending. The address is
// decoded, the read data registered and every refusal decided in the APB setup
// phase, so PREADY and PSLVERR leave flops and every access except the table
// ports completes in its first access cycle. Writes land at the end of that
// access cycle.
module lh_ctrl_regs
  import lh_pkg::*;
  import lh_ctrl_pkg::*;
#(
    parameter bit MAP_EXPORT_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // Run control and settings
    output logic                                     o_enable,
    output logic                                     o_abort,
    output logic [MARKER_OFFSET_W-1:0]               o_marker_offset,
    output logic [         CP_IDX_W:0]               o_cp_count,
    output logic [ CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] o_cp_table,
    output logic [         ADDR_W-1:0]               o_ct_base,
    output logic [         ADDR_W-1:0]               o_map_base,
    output logic [         ADDR_W-1:0]               o_list_base,
    output logic [         ADDR_W-1:0]               o_chan_base,
    output logic [      NUM_GATES-1:0]               o_cg_force,
    output logic                                     o_cycles_clear,
    output logic [  NUM_CYCLE_CNT-1:0]               o_cycles_capture,

    // Configuration for the next frame start
    output lh_ctx_cfg_t o_next_cfg,
    input  logic        i_port_start,
    input  logic        i_port_cancel,
    input  logic        i_start_taken,
    input  logic        i_framer_running,
    input  logic        i_busy,
    input  logic        i_axi_outstanding,

    // Context state and events
    input logic        [NUM_CTX-1:0] i_ctx_live,
    input logic        [NUM_CTX-1:0] i_ctx_live_next,
    input lh_ctx_cfg_t [NUM_CTX-1:0] i_ctx_cfg,
    input logic        [NUM_IRQ-1:0] i_irq_events,

    // Values read back
    input logic [NUM_EVENT_CNT-1:0][31:0] i_event_count,
    input logic [        SEQ_W-1:0]       i_frame_seq,
    input logic [             31:0]       i_latency_last,
    input logic [             31:0]       i_latency_max,
    input logic [NUM_CYCLE_CNT-1:0][31:0] i_cycles_lo,
    input logic [NUM_CYCLE_CNT-1:0][31:0] i_cycles_hi,

    // Table ports
    output logic               o_coef_tbl_valid,
    output lh_tbl_req_t        o_coef_tbl_req,
    input  logic               i_coef_tbl_ready,
    input  logic        [15:0] i_coef_tbl_rdata,
    output logic               o_win_tbl_valid,
    output lh_tbl_req_t        o_win_tbl_req,
    input  logic               i_win_tbl_ready,
    input  logic        [15:0] i_win_tbl_rdata
);

  localparam int BASE_LO_W = ADDR_W - 12;
  localparam int WIN_INDEX_W = 9;
  localparam int CFG_INDEX_W = 6;

  typedef enum logic [5:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_FRAME_CFG,
    SEL_RANGE_START,
    SEL_MARKER_OFFSET,
    SEL_CP_COUNT,
    SEL_CG_CTRL,
    SEL_CT_BASE_LO,
    SEL_CT_BASE_HI,
    SEL_MAP_BASE_LO,
    SEL_MAP_BASE_HI,
    SEL_LIST_BASE_LO,
    SEL_LIST_BASE_HI,
    SEL_CHAN_BASE_LO,
    SEL_CHAN_BASE_HI,
    SEL_CFAR_CFG,
    SEL_CFAR_ALPHA,
    SEL_CFAR_RANGE,
    SEL_DET_CAP,
    SEL_COEF_ADDR,
    SEL_COEF_DATA,
    SEL_WIN_ADDR,
    SEL_WIN_DATA,
    SEL_SCALE,
    SEL_EVENT_COUNT,
    SEL_FRAME_SEQ,
    SEL_LATENCY_LAST,
    SEL_LATENCY_MAX,
    SEL_CYCLES_LO,
    SEL_CYCLES_HI,
    SEL_CP_TABLE
  } sel_e;

  typedef struct packed {
    sel_e sel;
    logic [CFG_INDEX_W-1:0] index;
  } decode_t;

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_WAIT,
    TBL_DONE
  } tbl_state_e;

  // Register state
  decode_t decode_r;
  logic [APB_DATA_W-1:0] rdata_r;
  logic error_r;
  logic pready_r;
  logic pslverr_r;

  logic xfer_open_r;

  logic enable_r;
  logic abort_r;
  logic commit_pending_r;
  logic commit_staged_r;
  logic commit_shown;
  lh_ctx_cfg_t shadow_r;
  lh_ctx_cfg_t staged_r;
  lh_ctx_cfg_t committed_r;
  lh_ctx_cfg_t next_cfg;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic irq_r;
  logic [NUM_GATES-1:0] cg_force_r;
  logic [MARKER_OFFSET_W-1:0] marker_offset_r;
  logic [CP_IDX_W:0] cp_count_r;
  logic [CP_TABLE_DEPTH-1:0][CP_LEN_W-1:0] cp_table_r;
  logic [BASE_LO_W-1:0] ct_base_r;
  logic [BASE_LO_W-1:0] map_base_r;
  logic [BASE_LO_W-1:0] list_base_r;
  logic [BASE_LO_W-1:0] chan_base_r;

  logic [BIN_W-1:0] coef_index_r;
  logic coef_bank_r;
  logic [WIN_INDEX_W-1:0] win_index_r;
  logic win_bank_r;
  tbl_state_e tbl_state_r;
  logic tbl_win_r;
  logic coef_valid_r;
  logic win_valid_r;
  lh_tbl_req_t tbl_req_r;

  function automatic lh_ctx_cfg_t cfg_reset();
    lh_ctx_cfg_t cfg;
    cfg = '0;
    cfg.flen = FLEN_512;
    cfg.scale[1] = SCALE_QPSK;
    cfg.scale[2] = SCALE_QAM16;
    cfg.scale[3] = SCALE_QAM64;
    cfg.scale[4] = SCALE_QAM256;
    cfg.scale[5] = SCALE_QAM1024;
    cfg.cfar.k = CFAR_K_RESET;
    cfg.cfar.guard_r = CFAR_GUARD_R_RESET;
    cfg.cfar.train_r = CFAR_TRAIN_R_RESET;
    cfg.cfar.guard_d = CFAR_GUARD_D_RESET;
    cfg.cfar.train_d = CFAR_TRAIN_D_RESET;
    cfg.cfar.alpha_r = ALPHA_R_RESET;
    cfg.cfar.alpha_d = ALPHA_D_RESET;
    cfg.cfar.max_range = '1;
    cfg.cfar.det_cap = DET_CAP_RESET;
    return cfg;
  endfunction

  function automatic decode_t decode(logic [APB_ADDR_W-1:0] addr);
    decode_t d;
    d.index = '0;
    d.sel   = SEL_NONE;
    case (addr)
      REG_ID: d.sel = SEL_ID;
      REG_CTRL: d.sel = SEL_CTRL;
      REG_STATUS: d.sel = SEL_STATUS;
      REG_IRQ_STATUS: d.sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE: d.sel = SEL_IRQ_ENABLE;
      REG_FRAME_CFG: d.sel = SEL_FRAME_CFG;
      REG_RANGE_START: d.sel = SEL_RANGE_START;
      REG_MARKER_OFFSET: d.sel = SEL_MARKER_OFFSET;
      REG_CP_COUNT: d.sel = SEL_CP_COUNT;
      REG_CG_CTRL: d.sel = SEL_CG_CTRL;
      REG_CT_BASE_LO: d.sel = SEL_CT_BASE_LO;
      REG_CT_BASE_HI: d.sel = SEL_CT_BASE_HI;
      REG_MAP_BASE_LO: d.sel = SEL_MAP_BASE_LO;
      REG_MAP_BASE_HI: d.sel = SEL_MAP_BASE_HI;
      REG_LIST_BASE_LO: d.sel = SEL_LIST_BASE_LO;
      REG_LIST_BASE_HI: d.sel = SEL_LIST_BASE_HI;
      REG_CHAN_BASE_LO: d.sel = SEL_CHAN_BASE_LO;
      REG_CHAN_BASE_HI: d.sel = SEL_CHAN_BASE_HI;
      REG_CFAR_CFG: d.sel = SEL_CFAR_CFG;
      REG_CFAR_ALPHA: d.sel = SEL_CFAR_ALPHA;
      REG_CFAR_RANGE: d.sel = SEL_CFAR_RANGE;
      REG_DET_CAP: d.sel = SEL_DET_CAP;
      REG_COEF_ADDR: d.sel = SEL_COEF_ADDR;
      REG_COEF_DATA: d.sel = SEL_COEF_DATA;
      REG_WIN_ADDR: d.sel = SEL_WIN_ADDR;
      REG_WIN_DATA: d.sel = SEL_WIN_DATA;
      REG_SYM_FRAMED: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_SYM_FRAMED)};
      REG_SYM_DONE: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_SYM_DONE)};
      REG_SYM_DROPPED: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_SYM_DROPPED)};
      REG_FRAMES_SKIPPED: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_FRAMES_SKIPPED)};
      REG_REF_ERRORS: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_REF_ERRORS)};
      REG_AXI_ERRORS: {d.sel, d.index} = {SEL_EVENT_COUNT, 6'(EVT_AXI_ERRORS)};
      REG_FRAME_SEQ: d.sel = SEL_FRAME_SEQ;
      REG_LATENCY_LAST: d.sel = SEL_LATENCY_LAST;
      REG_LATENCY_MAX: d.sel = SEL_LATENCY_MAX;
      REG_CYCLES_LO: {d.sel, d.index} = {SEL_CYCLES_LO, 6'(CYC_TOTAL)};
      REG_CYCLES_HI: {d.sel, d.index} = {SEL_CYCLES_HI, 6'(CYC_TOTAL)};
      REG_XFORM_EN_LO: {d.sel, d.index} = {SEL_CYCLES_LO, 6'(CYC_XFORM)};
      REG_XFORM_EN_HI: {d.sel, d.index} = {SEL_CYCLES_HI, 6'(CYC_XFORM)};
      REG_DOPPLER_EN_LO: {d.sel, d.index} = {SEL_CYCLES_LO, 6'(CYC_DOPPLER)};
      REG_DOPPLER_EN_HI: {d.sel, d.index} = {SEL_CYCLES_HI, 6'(CYC_DOPPLER)};
      REG_CFAR_EN_LO: {d.sel, d.index} = {SEL_CYCLES_LO, 6'(CYC_CFAR)};
      REG_CFAR_EN_HI: {d.sel, d.index} = {SEL_CYCLES_HI, 6'(CYC_CFAR)};
      default: begin
        if (addr[1:0] == 2'b00 && addr >= REG_SCALE_BASE
            && addr < REG_SCALE_BASE + APB_ADDR_W'(4 * NUM_SCALES)) begin
          d.sel   = SEL_SCALE;
          d.index = 6'(addr[5:2]);
        end else if (addr[1:0] == 2'b00 && addr >= REG_CP_TABLE_BASE
            && addr < REG_CP_TABLE_BASE + APB_ADDR_W'(4 * CP_TABLE_DEPTH)) begin
          d.sel   = SEL_CP_TABLE;
          d.index = addr[7:2];
        end
      end
    endcase
    return d;
  endfunction

  // K is checked against TRAIN_D of the same write, whatever the mode
  function automatic logic cfar_cfg_bad(logic [CCFG_K_W-1:0] k, logic [CCFG_GUARD_R_W-1:0] guard_r,
                                        logic [CCFG_TRAIN_R_W-1:0] train_r,
                                        logic [CCFG_GUARD_D_W-1:0] guard_d,
                                        logic [CCFG_TRAIN_D_W-1:0] train_d);
    return guard_r > CCFG_GUARD_R_W'(GUARD_R_MAX) || train_r == '0
        || train_r > CCFG_TRAIN_R_W'(TRAIN_R_MAX) || guard_d > CCFG_GUARD_D_W'(GUARD_D_MAX)
        || train_d == '0 || train_d > CCFG_TRAIN_D_W'(TRAIN_D_MAX) || k == '0
        || k > {train_d, 1'b0};
  endfunction

  // APB phases
  // An access phase with no transfer open is taken as a setup phase. Its own
  // setup phase fell in reset, or a reset cut the transfer short, and the
  // master still holds it, so it starts again and completes as a new one.
  logic setup;
  logic access;
  decode_t decode_now;

  assign setup = i_apb_psel && (!i_apb_penable || !xfer_open_r);
  assign access = i_apb_psel && i_apb_penable && xfer_open_r && i_rst_n;
  assign decode_now = decode(i_apb_paddr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) xfer_open_r <= 1'b0;
    else if (o_apb_pready) xfer_open_r <= 1'b0;
    else if (setup) xfer_open_r <= 1'b1;
  end

  // Idle and banks in use
  logic any_live;
  logic live_in_access;
  logic idle;
  logic [1:0] coef_bank_busy;
  logic [1:0] win_bank_busy;

  // A base write is checked against the contexts as they will stand in its
  // access cycle, so a frame taking a context at the setup edge refuses it.
  assign any_live = |i_ctx_live;
  assign live_in_access = |i_ctx_live_next;
  assign idle = !i_framer_running && !any_live && !i_busy && !i_axi_outstanding;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      coef_bank_busy[b] = (commit_pending_r && shadow_r.coef_en && shadow_r.coef_bank == 1'(b))
          || (i_framer_running && next_cfg.coef_en && next_cfg.coef_bank == 1'(b));
      win_bank_busy[b] = (commit_pending_r && shadow_r.win_en && shadow_r.win_bank == 1'(b))
          || (i_framer_running && next_cfg.win_en && next_cfg.win_bank == 1'(b));
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_live[c] && i_ctx_cfg[c].coef_en && i_ctx_cfg[c].coef_bank == 1'(b)) begin
          coef_bank_busy[b] = 1'b1;
        end
        if (i_ctx_live[c] && i_ctx_cfg[c].win_en && i_ctx_cfg[c].win_bank == 1'(b)) begin
          win_bank_busy[b] = 1'b1;
        end
      end
    end
  end

  // Access checks, made in the setup phase
  logic read_only;
  logic bad_value;
  logic refused;
  logic table_setup;
  logic table_busy;
  logic error_setup;

  always_comb begin
    read_only = 1'b0;
    bad_value = 1'b0;
    refused   = 1'b0;
    case (decode_now.sel)
      SEL_ID, SEL_STATUS, SEL_EVENT_COUNT, SEL_FRAME_SEQ, SEL_LATENCY_LAST, SEL_LATENCY_MAX,
      SEL_CYCLES_LO, SEL_CYCLES_HI:
      read_only = 1'b1;
      SEL_FRAME_CFG:
      bad_value = i_apb_pwdata[FCFG_FLEN_LSB+:2] == 2'd3
          || (!MAP_EXPORT_EN && i_apb_pwdata[FCFG_CHAN_EN]);
      SEL_RANGE_START: bad_value = i_apb_pwdata[BIN_W-1:0] > BIN_W'(RANGE_START_MAX);
      SEL_DET_CAP: bad_value = i_apb_pwdata[10:0] == '0 || i_apb_pwdata[10:0] > 11'(DET_CAP_MAX);
      SEL_CFAR_CFG:
      bad_value = cfar_cfg_bad(
        i_apb_pwdata[CCFG_K_LSB+:CCFG_K_W],
        i_apb_pwdata[CCFG_GUARD_R_LSB+:CCFG_GUARD_R_W],
        i_apb_pwdata[CCFG_TRAIN_R_LSB+:CCFG_TRAIN_R_W],
        i_apb_pwdata[CCFG_GUARD_D_LSB+:CCFG_GUARD_D_W],
        i_apb_pwdata[CCFG_TRAIN_D_LSB+:CCFG_TRAIN_D_W]
      );
      SEL_CP_COUNT: begin
        bad_value = i_apb_pwdata[CP_IDX_W:0] == '0
            || i_apb_pwdata[CP_IDX_W:0] > (CP_IDX_W + 1)'(CP_TABLE_DEPTH);
        refused = i_framer_running;
      end
      SEL_MARKER_OFFSET, SEL_CP_TABLE: refused = i_framer_running;
      SEL_CT_BASE_LO, SEL_CT_BASE_HI, SEL_MAP_BASE_LO, SEL_MAP_BASE_HI, SEL_LIST_BASE_LO,
      SEL_LIST_BASE_HI, SEL_CHAN_BASE_LO, SEL_CHAN_BASE_HI:
      refused = live_in_access;
      default: ;
    endcase
  end

  assign table_setup = decode_now.sel == SEL_COEF_DATA || decode_now.sel == SEL_WIN_DATA;
  assign table_busy = decode_now.sel == SEL_COEF_DATA ? coef_bank_busy[coef_bank_r]
                                                      : win_bank_busy[win_bank_r];
  assign error_setup = decode_now.sel == SEL_NONE
      || (i_apb_pwrite && (i_apb_pstrb != 4'hF || read_only || bad_value || refused))
      || (table_setup && table_busy);

  // Access phase
  logic table_access;
  logic write;

  assign table_access = decode_r.sel == SEL_COEF_DATA || decode_r.sel == SEL_WIN_DATA;
  assign write = access && i_apb_pwrite && !error_r && !table_access;

  // The flop alone would leave PREADY high in the first cycle of a reset that
  // cuts a setup phase short, so the reset masks it. The reset is the only
  // input with a combinational path to PREADY.
  assign o_apb_pready = pready_r && i_rst_n;
  assign o_apb_pslverr = pslverr_r;
  assign o_apb_prdata = rdata_r;

  // Decode and read data, taken in the setup phase
  logic tbl_ready;
  logic [APB_DATA_W-1:0] read_value;
  logic [NUM_CYCLE_CNT-1:0] capture;

  always_comb begin
    read_value = '0;
    capture = '0;
    case (decode_now.sel)
      SEL_ID: read_value = ID_VALUE;
      SEL_CTRL: begin
        read_value[CTRL_ENABLE] = enable_r;
        read_value[CTRL_COMMIT] = commit_shown;
      end
      SEL_STATUS: begin
        read_value[STATUS_IDLE] = idle;
        read_value[STATUS_RUNNING] = i_framer_running;
        read_value[STATUS_COMMIT_PENDING] = commit_shown;
        read_value[STATUS_CTX_LIVE_LSB+:NUM_CTX] = i_ctx_live;
      end
      SEL_IRQ_STATUS: read_value[NUM_IRQ-1:0] = irq_status_r;
      SEL_IRQ_ENABLE: read_value[NUM_IRQ-1:0] = irq_enable_r;
      SEL_FRAME_CFG: begin
        read_value[FCFG_FLEN_LSB+:2] = shadow_r.flen;
        read_value[FCFG_CLUTTER_EN] = shadow_r.clutter_en;
        read_value[FCFG_COEF_EN] = shadow_r.coef_en;
        read_value[FCFG_COEF_BANK] = shadow_r.coef_bank;
        read_value[FCFG_WIN_EN] = shadow_r.win_en;
        read_value[FCFG_WIN_BANK] = shadow_r.win_bank;
        read_value[FCFG_CHAN_EN] = shadow_r.chan_en;
      end
      SEL_RANGE_START: read_value[BIN_W-1:0] = shadow_r.range_start;
      SEL_MARKER_OFFSET: read_value[MARKER_OFFSET_W-1:0] = marker_offset_r;
      SEL_CP_COUNT: read_value[CP_IDX_W:0] = cp_count_r;
      SEL_CG_CTRL: read_value[NUM_GATES-1:0] = cg_force_r;
      SEL_CT_BASE_LO: read_value[31:12] = ct_base_r[19:0];
      SEL_CT_BASE_HI: read_value[7:0] = ct_base_r[BASE_LO_W-1:20];
      SEL_MAP_BASE_LO: read_value[31:12] = map_base_r[19:0];
      SEL_MAP_BASE_HI: read_value[7:0] = map_base_r[BASE_LO_W-1:20];
      SEL_LIST_BASE_LO: read_value[31:12] = list_base_r[19:0];
      SEL_LIST_BASE_HI: read_value[7:0] = list_base_r[BASE_LO_W-1:20];
      SEL_CHAN_BASE_LO: read_value[31:12] = chan_base_r[19:0];
      SEL_CHAN_BASE_HI: read_value[7:0] = chan_base_r[BASE_LO_W-1:20];
      SEL_CFAR_CFG: begin
        read_value[CCFG_MODE] = shadow_r.cfar.os_mode;
        read_value[CCFG_K_LSB+:CCFG_K_W] = shadow_r.cfar.k;
        read_value[CCFG_GUARD_R_LSB+:CCFG_GUARD_R_W] = shadow_r.cfar.guard_r;
        read_value[CCFG_TRAIN_R_LSB+:CCFG_TRAIN_R_W] = shadow_r.cfar.train_r;
        read_value[CCFG_GUARD_D_LSB+:CCFG_GUARD_D_W] = shadow_r.cfar.guard_d;
        read_value[CCFG_TRAIN_D_LSB+:CCFG_TRAIN_D_W] = shadow_r.cfar.train_d;
      end
      SEL_CFAR_ALPHA: read_value = {shadow_r.cfar.alpha_d, shadow_r.cfar.alpha_r};
      SEL_CFAR_RANGE: read_value[15:0] = {shadow_r.cfar.max_range, shadow_r.cfar.min_range};
      SEL_DET_CAP: read_value[10:0] = shadow_r.cfar.det_cap;
      SEL_COEF_ADDR: begin
        read_value[BIN_W-1:0] = coef_index_r;
        read_value[16] = coef_bank_r;
      end
      SEL_WIN_ADDR: begin
        read_value[WIN_INDEX_W-1:0] = win_index_r;
        read_value[16] = win_bank_r;
      end
      SEL_SCALE: read_value[SCALE_W-1:0] = shadow_r.scale[decode_now.index[3:0]];
      SEL_EVENT_COUNT: read_value = i_event_count[decode_now.index[2:0]];
      SEL_FRAME_SEQ: read_value = i_frame_seq;
      SEL_LATENCY_LAST: read_value = i_latency_last;
      SEL_LATENCY_MAX: read_value = i_latency_max;
      SEL_CYCLES_LO: begin
        read_value = i_cycles_lo[decode_now.index[1:0]];
        capture[decode_now.index[1:0]] = !i_apb_pwrite;
      end
      SEL_CYCLES_HI: read_value = i_cycles_hi[decode_now.index[1:0]];
      SEL_CP_TABLE: read_value[CP_LEN_W-1:0] = cp_table_r[decode_now.index];
      default: ;
    endcase
  end

  assign tbl_ready = tbl_win_r ? i_win_tbl_ready : i_coef_tbl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_r <= '{sel: SEL_NONE, index: '0};
      rdata_r  <= '0;
      error_r  <= 1'b0;
    end else begin
      if (setup) begin
        decode_r <= decode_now;
        rdata_r  <= i_apb_pwrite ? '0 : read_value;
        error_r  <= error_setup;
      end else if (tbl_state_r == TBL_WAIT && tbl_ready) begin
        rdata_r <= tbl_req_r.write ? '0 : {16'd0, tbl_win_r ? i_win_tbl_rdata : i_coef_tbl_rdata};
      end
    end
  end

  // Response. A register access or a refusal completes in the cycle after its
  // setup phase, a table access in the cycle after the table answers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      if (setup) begin
        pready_r  <= error_setup || !table_setup;
        pslverr_r <= error_setup;
      end else if (tbl_state_r == TBL_WAIT && tbl_ready) begin
        pready_r <= 1'b1;
      end
    end
  end

  assign o_cycles_capture = setup ? capture : '0;

  // Control and commit
  // A commit is judged at the frame start seen at channel 0's port, as an
  // abort is. The shadow is staged there, so later writes belong to the next
  // commit, and it is applied in the next cycle. An abort in the port cycle
  // cancels the start in that next cycle, and the staged commit is pending
  // again. Reads in the cancel cycle already see it pending, so no read ever
  // shows a commit that a cancelled start took.
  logic commit_write;

  assign commit_write = write && decode_r.sel == SEL_CTRL && i_apb_pwdata[CTRL_COMMIT];
  assign commit_shown = commit_pending_r || (commit_staged_r && i_port_cancel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      abort_r <= 1'b0;
      commit_pending_r <= 1'b0;
      commit_staged_r <= 1'b0;
    end else begin
      abort_r <= 1'b0;
      if (write && decode_r.sel == SEL_CTRL) begin
        enable_r <= i_apb_pwdata[CTRL_ENABLE] && !i_apb_pwdata[CTRL_ABORT];
        abort_r  <= i_apb_pwdata[CTRL_ABORT];
      end

      if (commit_write || (i_port_cancel && commit_staged_r)) commit_pending_r <= 1'b1;
      else if (i_port_start) commit_pending_r <= 1'b0;

      if (i_port_start) commit_staged_r <= commit_pending_r;
      else if (i_start_taken || i_port_cancel) commit_staged_r <= 1'b0;
    end
  end

  // Shadow, staged and committed configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= cfg_reset();
      staged_r <= cfg_reset();
      committed_r <= cfg_reset();
    end else begin
      if (i_port_start && commit_pending_r) staged_r <= shadow_r;
      if (i_start_taken && commit_staged_r) committed_r <= staged_r;
      if (write) begin
        case (decode_r.sel)
          SEL_FRAME_CFG: begin
            shadow_r.flen <= lh_flen_e'(i_apb_pwdata[FCFG_FLEN_LSB+:2]);
            shadow_r.clutter_en <= i_apb_pwdata[FCFG_CLUTTER_EN];
            shadow_r.coef_en <= i_apb_pwdata[FCFG_COEF_EN];
            shadow_r.coef_bank <= i_apb_pwdata[FCFG_COEF_BANK];
            shadow_r.win_en <= i_apb_pwdata[FCFG_WIN_EN];
            shadow_r.win_bank <= i_apb_pwdata[FCFG_WIN_BANK];
            shadow_r.chan_en <= i_apb_pwdata[FCFG_CHAN_EN];
          end
          SEL_RANGE_START: shadow_r.range_start <= i_apb_pwdata[BIN_W-1:0];
          SEL_SCALE: shadow_r.scale[decode_r.index[3:0]] <= i_apb_pwdata[SCALE_W-1:0];
          SEL_CFAR_CFG: begin
            shadow_r.cfar.os_mode <= i_apb_pwdata[CCFG_MODE];
            shadow_r.cfar.k <= i_apb_pwdata[CCFG_K_LSB+:CCFG_K_W];
            shadow_r.cfar.guard_r <= i_apb_pwdata[CCFG_GUARD_R_LSB+:CCFG_GUARD_R_W];
            shadow_r.cfar.train_r <= i_apb_pwdata[CCFG_TRAIN_R_LSB+:CCFG_TRAIN_R_W];
            shadow_r.cfar.guard_d <= i_apb_pwdata[CCFG_GUARD_D_LSB+:CCFG_GUARD_D_W];
            shadow_r.cfar.train_d <= i_apb_pwdata[CCFG_TRAIN_D_LSB+:CCFG_TRAIN_D_W];
          end
          SEL_CFAR_ALPHA: begin
            shadow_r.cfar.alpha_r <= i_apb_pwdata[15:0];
            shadow_r.cfar.alpha_d <= i_apb_pwdata[31:16];
          end
          SEL_CFAR_RANGE: begin
            shadow_r.cfar.min_range <= i_apb_pwdata[7:0];
            shadow_r.cfar.max_range <= i_apb_pwdata[15:8];
          end
          SEL_DET_CAP: shadow_r.cfar.det_cap <= i_apb_pwdata[10:0];
          default: ;
        endcase
      end
    end
  end

  assign next_cfg   = commit_staged_r ? staged_r : committed_r;
  assign o_next_cfg = next_cfg;

  // Run settings, bases and clock-gate overrides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_offset_r <= '0;
      cp_count_r <= (CP_IDX_W + 1)'(CP_DEFAULT_COUNT);
      for (int i = 0; i < CP_TABLE_DEPTH; i++) cp_table_r[i] <= (i == 0) ? CP_LONG : CP_NORMAL;
      ct_base_r   <= '0;
      map_base_r  <= '0;
      list_base_r <= '0;
      chan_base_r <= '0;
      cg_force_r  <= '0;
    end else if (write) begin
      case (decode_r.sel)
        SEL_MARKER_OFFSET: marker_offset_r <= i_apb_pwdata[MARKER_OFFSET_W-1:0];
        SEL_CP_COUNT: cp_count_r <= i_apb_pwdata[CP_IDX_W:0];
        SEL_CP_TABLE: cp_table_r[decode_r.index] <= i_apb_pwdata[CP_LEN_W-1:0];
        SEL_CT_BASE_LO: ct_base_r[19:0] <= i_apb_pwdata[31:12];
        SEL_CT_BASE_HI: ct_base_r[BASE_LO_W-1:20] <= i_apb_pwdata[7:0];
        SEL_MAP_BASE_LO: map_base_r[19:0] <= i_apb_pwdata[31:12];
        SEL_MAP_BASE_HI: map_base_r[BASE_LO_W-1:20] <= i_apb_pwdata[7:0];
        SEL_LIST_BASE_LO: list_base_r[19:0] <= i_apb_pwdata[31:12];
        SEL_LIST_BASE_HI: list_base_r[BASE_LO_W-1:20] <= i_apb_pwdata[7:0];
        SEL_CHAN_BASE_LO: chan_base_r[19:0] <= i_apb_pwdata[31:12];
        SEL_CHAN_BASE_HI: chan_base_r[BASE_LO_W-1:20] <= i_apb_pwdata[7:0];
        SEL_CG_CTRL: cg_force_r <= i_apb_pwdata[NUM_GATES-1:0];
        default: ;
      endcase
    end
  end

  // Interrupts. A new event wins over a clear in the same cycle.
  logic [NUM_IRQ-1:0] irq_clear;

  assign irq_clear = (write && decode_r.sel == SEL_IRQ_STATUS) ? i_apb_pwdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | i_irq_events;
      if (write && decode_r.sel == SEL_IRQ_ENABLE) irq_enable_r <= i_apb_pwdata[NUM_IRQ-1:0];
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // Table ports
  logic tbl_start;

  assign tbl_start = access && table_access && !error_r && tbl_state_r == TBL_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_state_r <= TBL_IDLE;
      tbl_win_r <= 1'b0;
      coef_valid_r <= 1'b0;
      win_valid_r <= 1'b0;
      tbl_req_r <= '0;
      coef_index_r <= '0;
      coef_bank_r <= 1'b0;
      win_index_r <= '0;
      win_bank_r <= 1'b0;
    end else begin
      case (tbl_state_r)
        TBL_IDLE: begin
          if (tbl_start) begin
            tbl_state_r <= TBL_WAIT;
            tbl_win_r <= decode_r.sel == SEL_WIN_DATA;
            coef_valid_r <= decode_r.sel == SEL_COEF_DATA;
            win_valid_r <= decode_r.sel == SEL_WIN_DATA;
            tbl_req_r.write <= i_apb_pwrite;
            tbl_req_r.wdata <= i_apb_pwdata[15:0];
            if (decode_r.sel == SEL_WIN_DATA) begin
              tbl_req_r.bank  <= win_bank_r;
              tbl_req_r.index <= BIN_W'(win_index_r);
            end else begin
              tbl_req_r.bank  <= coef_bank_r;
              tbl_req_r.index <= coef_index_r;
            end
          end
        end
        TBL_WAIT: begin
          if (tbl_ready) begin
            tbl_state_r  <= TBL_DONE;
            coef_valid_r <= 1'b0;
            win_valid_r  <= 1'b0;
            if (tbl_win_r) win_index_r <= win_index_r + 1'b1;
            else coef_index_r <= coef_index_r + 1'b1;
          end
        end
        default: tbl_state_r <= TBL_IDLE;
      endcase

      if (write && decode_r.sel == SEL_COEF_ADDR) begin
        coef_index_r <= i_apb_pwdata[BIN_W-1:0];
        coef_bank_r  <= i_apb_pwdata[16];
      end
      if (write && decode_r.sel == SEL_WIN_ADDR) begin
        win_index_r <= i_apb_pwdata[WIN_INDEX_W-1:0];
        win_bank_r  <= i_apb_pwdata[16];
      end
    end
  end

  // Outputs
  assign o_irq = irq_r;
  assign o_enable = enable_r;
  assign o_abort = abort_r;
  // The clear acts at the write edge, so a read right after it sees zero
  assign o_cycles_clear = write && decode_r.sel == SEL_CTRL && i_apb_pwdata[CTRL_CYCLES_CLEAR];
  assign o_marker_offset = marker_offset_r;
  assign o_cp_count = cp_count_r;
  assign o_cp_table = cp_table_r;
  assign o_ct_base = {ct_base_r, 12'd0};
  assign o_map_base = {map_base_r, 12'd0};
  assign o_list_base = {list_base_r, 12'd0};
  assign o_chan_base = {chan_base_r, 12'd0};
  assign o_cg_force = cg_force_r;
  assign o_coef_tbl_valid = coef_valid_r;
  assign o_coef_tbl_req = tbl_req_r;
  assign o_win_tbl_valid = win_valid_r;
  assign o_win_tbl_req = tbl_req_r;

`ifndef SYNTHESIS
  // APB master behaviour we rely on. A transfer that we have set up is held
  // with its address, direction and data until PREADY, also when its setup
  // phase was an access phase taken again after a reset.
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup |=> i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ));

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready
      |=> i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ));

  // PREADY only in an access phase, and never in reset
  a_ready_in_access :
  assert property (@(posedge i_clk) o_apb_pready |-> i_apb_psel && i_apb_penable && i_rst_n);

  // An access phase never waits on nothing. Without a table request out,
  // PREADY or the request follows within two cycles, also when the access
  // phase met a reset and is taken as a setup phase.
  a_access_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready && !o_coef_tbl_valid && !o_win_tbl_valid
      |-> ##[1:2] o_apb_pready || o_coef_tbl_valid || o_win_tbl_valid);

  // Register accesses and refusals have no wait state
  a_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && (error_setup || !table_setup) |=> o_apb_pready);

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);

  // Writes act only in an access phase that completes
  a_write_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> o_apb_pready);

  // Table requests hold until accepted
  a_coef_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_coef_tbl_valid && !i_coef_tbl_ready |=> o_coef_tbl_valid && $stable(
      o_coef_tbl_req
  ));

  a_win_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_tbl_valid && !i_win_tbl_ready |=> o_win_tbl_valid && $stable(
      o_win_tbl_req
  ));

  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_coef_tbl_valid && o_win_tbl_valid));

  // Abort is a single pulse and leaves ENABLE clear
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> !o_enable);

  // A start seen at the port is taken or cancelled in the next cycle
  logic port_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_open_r <= 1'b0;
    else port_open_r <= i_port_start;
  end

  a_port_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_start |-> !port_open_r);

  a_taken_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_taken |-> port_open_r);

  a_cancel_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_port_cancel |-> port_open_r && !i_start_taken);

  a_start_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_open_r |-> i_start_taken || i_port_cancel);

  a_staged_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_staged_r |-> port_open_r);
`endif

endmodule
