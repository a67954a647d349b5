// Kalman tracker types, formats and register map
package lh_trk_pkg;

  // Table, lists and jobs
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int ENTRY_MAX = 1024;
  localparam int ENTRY_W = 10;
  localparam int COUNT_W = 11;
  localparam int TRACK_COUNT_W = 7;
  localparam int LIST_ENTRIES_MAX = 2 * SLOTS;
  localparam int QUEUE_DEPTH = 2;
  localparam int ROUNDS_MAX = 3;
  localparam int RANGE_START_MAX = 768;
  localparam int ROWS = 256;
  localparam int TIME_W = 64;
  localparam int SEQ_W = 32;
  localparam int FIELD10_W = 10;

  // Memory and bus
  localparam int ADDR_W = 40;
  localparam int ADDR_LO = 6;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 2;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int MAX_READS = 8;
  localparam int MAX_BURST = 16;
  localparam int HDR_BEATS = 4;
  localparam int HDR_BYTES = 64;
  localparam int LIST_ENTRY_BYTES = 16;
  localparam int TRACK_ENTRY_BEATS = 3;
  localparam int TRACK_ENTRY_BYTES = 48;
  localparam logic [AXI_ID_W-1:0] AXI_ID_READ = '0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = '0;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Header magics
  localparam logic [31:0] LIST_MAGIC = 32'h5444_484C;
  localparam logic [31:0] TRACK_MAGIC = 32'h4B54_484C;

  // Detection list header words and flags
  localparam int LW_MAGIC = 0;
  localparam int LW_SEQ = 1;
  localparam int LW_COUNT = 2;
  localparam int LW_FLAGS = 3;
  localparam int LW_M = 5;
  localparam int LW_RANGE_START = 6;
  localparam int LW_TIME_LO = 12;
  localparam int LW_TIME_HI = 13;
  localparam int LIST_FLAG_VALID = 0;
  localparam int LIST_FLAG_ABORTED = 1;
  localparam int LIST_FLAG_AXI_ERROR = 2;
  localparam int LIST_FLAG_HEADERS_ONLY = 3;
  localparam int LIST_FLAG_OVERFLOW = 4;

  // Track list header words
  localparam int TW_MAGIC = 0;
  localparam int TW_SEQ = 1;
  localparam int TW_ENTRIES = 2;
  localparam int TW_FLAGS = 3;
  localparam int TW_READ = 4;
  localparam int TW_ASSIGNED = 5;
  localparam int TW_BIRTHS = 6;
  localparam int TW_DELETIONS = 7;
  localparam int TW_REFUSED = 8;
  localparam int TW_SKIPPED = 9;
  localparam int TW_M = 10;
  localparam int TW_RANGE_START = 11;
  localparam int TW_TIME_LO = 12;
  localparam int TW_TIME_HI = 13;
  localparam int TW_LIVE = 14;

  // Fixed-point formats
  localparam int STATE_W = 40;
  localparam int STATE_FRAC = 24;
  localparam int COV_W = 44;
  localparam int COV_U_W = 43;
  localparam int COV_FRAC = 32;
  localparam int TAU_W = 32;
  localparam int TAU_FRAC = 28;
  localparam int INV_W = 46;
  localparam int INV_FRAC = 32;
  localparam int GATE_INV_W = 32;
  localparam int GATE_INV_FRAC = 18;
  localparam int GAIN_W = 32;
  localparam int GAIN_FRAC = 24;
  localparam int D2_W = 16;
  localparam int D2_FRAC = 8;
  localparam logic [D2_W-1:0] D2_OUTSIDE = '1;
  localparam int INNOV_W = 20;
  localparam int INNOV_FRAC = 16;
  localparam int WHITE_W = 24;
  localparam int WRAP_W = 33;
  localparam int THIRD = 21845;
  localparam int ZR_W = 10;
  localparam int ZV_W = 9;
  localparam int POWER_W = 32;
  localparam int DT_W = 28;

  // Reciprocal of the determinant
  localparam int RECIP_INDEX_W = 10;
  localparam int RECIP_W = 28;

  // Track bookkeeping
  localparam int ID_W = 32;
  localparam int ID_COUNT_W = 26;
  localparam int AGE_W = 16;
  localparam int HIST_W = 8;
  localparam int MISS_W = 8;
  localparam int CONFIRM_W = 4;

  // Configuration fields
  localparam int TAU_SCALE_W = 24;
  localparam int QNOISE_W = 32;
  localparam int VAR_W = 24;
  localparam int GATE_W = 16;
  localparam int P_LIMIT_W = 31;
  localparam int GAP_LIMIT_W = 28;
  localparam logic [VAR_W-1:0] VAR_R_MIN = 24'h00_0100;

  // Variance registers and P_LIMIT have 20 fraction bits and meet the
  // covariance shifted up by VAR_SHIFT. Track list words 6 to 8 carry the
  // covariance at 20 fraction bits, and words 9 to 11 its low VAR_SHIFT bits.
  // Words 4 and 5 carry r and v at 16 fraction bits, and words 9 and 10 their
  // low STATE_LOW_W bits at ENTRY_STATE_LOW.
  localparam int VAR_FRAC = 20;
  localparam int VAR_SHIFT = COV_FRAC - VAR_FRAC;
  localparam int STATE_LOW_W = STATE_FRAC - 16;
  localparam int ENTRY_STATE_LOW = 16;

  // Pipelined multiplier. Each operand is cut into parts of at most
  // MUL_LO_W + 1 bits, and two or three parts of the first operand take one or
  // two stages to sum behind the partial products and their rows.
  function automatic int mul_parts(int width, int lo_w);
    return (width - 2) / lo_w + 1;
  endfunction

  function automatic int mul_latency(int a_w, int lo_w);
    return (mul_parts(a_w, lo_w) > 2) ? 4 : 3;
  endfunction

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CG_CTRL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_FLAGS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ID_NEXT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_TAU_SCALE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_QV = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_QR = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_R_RANGE = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_R_VEL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_P0_RANGE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_P0_VEL = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_GATE = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_P_LIMIT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_GAP_LIMIT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_TRACK_CFG = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_JOBS_DONE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_BIRTHS = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_DELETIONS = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_REFUSED = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_CYCLES = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERRORS = 12'h114;
  localparam logic [31:0] ID_VALUE = 32'h4C54_0100;

  // Register reset values
  localparam logic [TAU_SCALE_W-1:0] TAU_SCALE_RESET = 24'h04_1EB0;
  localparam logic [QNOISE_W-1:0] QV_RESET = 32'h0000_0800;
  localparam logic [QNOISE_W-1:0] QR_RESET = 32'h0040_0000;
  localparam logic [VAR_W-1:0] R_RANGE_RESET = 24'h01_5555;
  localparam logic [VAR_W-1:0] R_VEL_RESET = 24'h01_5555;
  localparam logic [VAR_W-1:0] P0_RANGE_RESET = 24'h01_5555;
  localparam logic [VAR_W-1:0] P0_VEL_RESET = 24'h40_0000;
  localparam logic [GATE_W-1:0] GATE_RESET = 16'h0936;
  localparam logic [P_LIMIT_W-1:0] P_LIMIT_RESET = 31'h0400_0000;
  localparam logic [GAP_LIMIT_W-1:0] GAP_LIMIT_RESET = 28'h400_0000;
  localparam logic [CONFIRM_W-1:0] CONFIRM_M_RESET = 4'd3;
  localparam logic [CONFIRM_W-1:0] CONFIRM_N_RESET = 4'd5;
  localparam logic [MISS_W-1:0] DELETE_MISSES_RESET = 8'd5;

  // Track status and deletion cause, as in track list entry word 0
  typedef enum logic [1:0] {
    STATUS_TENTATIVE = 2'd0,
    STATUS_CONFIRMED = 2'd1,
    STATUS_DELETED   = 2'd2
  } lh_trk_status_e;

  typedef enum logic [2:0] {
    CAUSE_NONE        = 3'd0,
    CAUSE_GAP         = 3'd1,
    CAUSE_DETERMINANT = 3'd2,
    CAUSE_COVARIANCE  = 3'd3,
    CAUSE_UNCONFIRMED = 3'd4,
    CAUSE_MISSES      = 3'd5
  } lh_trk_cause_e;

  // Job from the queue, addresses of 64-byte granules
  typedef struct packed {
    logic [ADDR_W-1:ADDR_LO] list_addr;
    logic [ADDR_W-1:ADDR_LO] track_addr;
  } lh_trk_job_t;

  // Configuration copy taken at job start
  typedef struct packed {
    logic signed [TAU_SCALE_W-1:0] tau_scale;
    logic [QNOISE_W-1:0]           qv;
    logic [QNOISE_W-1:0]           qr;
    logic [VAR_W-1:0]              r_range;
    logic [VAR_W-1:0]              r_vel;
    logic [VAR_W-1:0]              p0_range;
    logic [VAR_W-1:0]              p0_vel;
    logic [GATE_W-1:0]             gate;
    logic [P_LIMIT_W-1:0]          p_limit;
    logic [GAP_LIMIT_W-1:0]        gap_limit;
    logic [CONFIRM_W-1:0]          confirm_m;
    logic [CONFIRM_W-1:0]          confirm_n;
    logic [MISS_W-1:0]             delete_misses;
  } lh_trk_cfg_t;

  // Track list header flags (word 3)
  typedef struct packed {
    logic [18:0] reserved;
    logic gap;
    logic updated;
    logic births_refused;
    logic saturated;
    logic order;
    logic format;
    logic stale;
    logic input_bad;
    logic overflow;
    logic headers_only;
    logic axi_error;
    logic aborted;
    logic valid;
  } lh_trk_hdr_flags_t;

  // List header words that the track list header repeats. open is clear when
  // the job was aborted before its header read returned, and then only the
  // final header is written.
  typedef struct packed {
    logic                 open;
    logic [SEQ_W-1:0]     seq;
    logic [TIME_W-1:0]    time_stamp;
    logic [FIELD10_W-1:0] m;
    logic [FIELD10_W-1:0] range_start;
  } lh_trk_list_info_t;

  // Outcome of the fetch phase. usable is set when the job goes on to the
  // commit. fresh is set when nothing is predicted (first list after reset
  // or clear, or a gap), and gap when the gap deletes every track.
  typedef struct packed {
    logic               usable;
    logic               input_bad;
    logic               order;
    logic               stale;
    logic               axi_error;
    logic               format;
    logic               overflow;
    logic               aborted;
    logic               fresh;
    logic               gap;
    logic [DT_W-1:0]    dt;
    logic [1:0]         m_shift;
    logic [COUNT_W-1:0] entries;
    logic [COUNT_W-1:0] skipped;
  } lh_trk_fetch_result_t;

  // Measurement RAM word, one per list entry
  typedef struct packed {
    logic                   valid;
    logic [ZR_W-1:0]        z_r;
    logic signed [ZV_W-1:0] z_v;
    logic [POWER_W-1:0]     power;
  } lh_trk_meas_t;

  // Track table word
  typedef struct packed {
    logic signed [STATE_W-1:0] r;
    logic signed [STATE_W-1:0] v;
    logic [COV_U_W-1:0]        p_rr;
    logic signed [COV_W-1:0]   p_rv;
    logic [COV_U_W-1:0]        p_vv;
    logic [ID_W-1:0]           id;
    logic [AGE_W-1:0]          age;
    logic [HIST_W-1:0]         history;
    logic [MISS_W-1:0]         misses;
    logic                      confirmed;
  } lh_trk_track_t;

  // Working set word, written by predict for every slot it predicts. The
  // update uses the inverse i, the gate its rounding g.
  typedef struct packed {
    logic                         saturated;
    logic signed [STATE_W-1:0]    r_pred;
    logic signed [STATE_W-1:0]    v_pred;
    logic [COV_U_W-1:0]           p_rr;
    logic signed [COV_W-1:0]      p_rv;
    logic [COV_U_W-1:0]           p_vv;
    logic signed [INV_W-1:0]      i_rr;
    logic signed [INV_W-1:0]      i_rv;
    logic signed [INV_W-1:0]      i_vv;
    logic signed [GATE_INV_W-1:0] g_rr;
    logic signed [GATE_INV_W-1:0] g_rv;
    logic signed [GATE_INV_W-1:0] g_vv;
  } lh_trk_ws_t;

  // Outcome of association per slot
  typedef struct packed {
    logic               assigned;
    logic [ENTRY_W-1:0] meas;
    logic [D2_W-1:0]    d2;
    logic               wrapped;
  } lh_trk_assign_t;

  // Outcome of the commit
  typedef struct packed {
    logic [TRACK_COUNT_W-1:0] assignments;
    logic [TRACK_COUNT_W-1:0] births;
    logic [TRACK_COUNT_W-1:0] deletions;
    logic [COUNT_W-1:0]       refused;
    logic [TRACK_COUNT_W-1:0] live;
    logic [TRACK_COUNT_W-1:0] confirmed;
    logic                     saturated;
    logic                     births_refused;
    logic                     gap;
    logic [ID_COUNT_W-1:0]    id_next;
  } lh_trk_update_result_t;

  // Track list entry, before packing into three beats
  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    lh_trk_status_e            status;
    lh_trk_cause_e             cause;
    logic                      born;
    logic [HIST_W-1:0]         history;
    logic [MISS_W-1:0]         misses;
    logic [ID_W-1:0]           id;
    logic [AGE_W-1:0]          age;
    logic                      assigned;
    logic [ENTRY_W-1:0]        meas;
    logic [D2_W-1:0]           d2;
    logic                      wrapped;
    logic                      saturated;
    logic signed [STATE_W-1:0] r;
    logic signed [STATE_W-1:0] v;
    logic [COV_U_W-1:0]        p_rr;
    logic signed [COV_W-1:0]   p_rv;
    logic [COV_U_W-1:0]        p_vv;
  } lh_trk_entry_t;

endpackage
