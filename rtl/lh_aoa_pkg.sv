// Angle-of-arrival estimator types, widths and register map
package lh_aoa_pkg;

  // Array and grid
  localparam int NUM_ELEM = 16;
  localparam int ELEM_W = 4;
  localparam int ARRAY_DIM = 4;
  localparam int NUM_SRC = 4;
  localparam int SRC_W = 2;
  localparam int CHAN_W = 2;
  localparam int GRID_N = 16;
  localparam int GRID_W = 4;
  localparam int NUM_BEAMS = GRID_N * GRID_N;
  localparam int BEAM_IDX_W = 8;
  localparam int AZ_OUTPUTS = ARRAY_DIM * GRID_N;

  // Channel map cells and snapshots
  localparam int CELL_MANT_W = 12;
  localparam int CELL_EXP_W = 8;
  localparam int CELL_W = 32;
  localparam logic signed [CELL_EXP_W-1:0] CELL_EXP_MIN = -8'sd128;
  localparam int ALIGN_GUARD = 4;
  localparam int ALIGN_W = 16;
  localparam int SNAP_EXP_W = 9;
  localparam int CAL_W = 16;
  localparam int CAL_FRAC_W = 15;
  localparam int SNAP_W = 18;

  // Beamformer and peak
  localparam int TWIDDLE_W = 18;
  localparam int TWIDDLE_FRAC_W = 16;
  localparam int AZ_W = 20;
  localparam int EL_W = 22;
  localparam int POWER_W = 2 * EL_W;
  localparam int DIR_W = 16;
  localparam int GRID_STEP = 4096;
  localparam int RECIP_INDEX_W = 10;
  localparam int RECIP_W = 17;

  // Frames, lists and jobs
  localparam int ROWS = 256;
  localparam int ROW_W = 8;
  localparam int DOPPLER_W = 16;
  localparam int M_MAX = 512;
  localparam int ENTRY_MAX = 1024;
  localparam int ENTRY_W = 10;
  localparam int COUNT_W = 11;
  localparam int QUEUE_DEPTH = 2;
  localparam int TIME_W = 64;
  localparam int SEQ_W = 32;

  // Memory and bus
  localparam int ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 2;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int MAX_READS = 32;
  localparam int HDR_BEATS = 4;
  localparam int HDR_BYTES = 64;
  localparam int ENTRY_BYTES = 16;
  localparam int MAX_BURST = 16;
  localparam int CHAN_CTX_BYTES = 32'h20_0000;
  localparam logic [AXI_ID_W-1:0] AXI_ID_READ = '0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = '0;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Header magics
  localparam logic [31:0] LIST_MAGIC = 32'h5444_484C;
  localparam logic [31:0] CHAN_MAGIC = 32'h4D43_484C;
  localparam logic [31:0] RESULT_MAGIC = 32'h414F_484C;

  // Header words, shared by the list, channel map and result headers
  localparam int HW_MAGIC = 0;
  localparam int HW_SEQ = 1;
  localparam int HW_CHAN_M = 2;
  localparam int HW_LIST_COUNT = 2;
  localparam int HW_LIST_FLAGS = 3;
  localparam int HW_CHAN_FLAGS = 4;
  localparam int HW_LIST_M = 5;
  localparam int HW_RANGE_START = 6;
  localparam int HW_TIME_LO = 12;
  localparam int HW_TIME_HI = 13;

  // Flags of the Lhotse-ISAC headers
  localparam int SRC_FLAG_VALID = 0;
  localparam int SRC_FLAG_ABORTED = 1;
  localparam int SRC_FLAG_AXI_ERROR = 2;
  localparam int SRC_FLAG_HEADERS_ONLY = 3;
  localparam int SRC_FLAG_OVERFLOW = 4;

  // Result header flags
  typedef struct packed {
    logic [21:0] reserved;
    logic list_overflow;
    logic list_axi_error;
    logic format;
    logic stale;
    logic mismatch;
    logic overflow;
    logic headers_only;
    logic axi_error;
    logic aborted;
    logic valid;
  } lh_aoa_hdr_flags_t;

  // Result entry flags
  typedef struct packed {
    logic format;
    logic entry_error;
    logic elem_error;
    logic invisible;
  } lh_aoa_entry_flags_t;

  // Channel map cell
  typedef struct packed {
    logic signed [CELL_EXP_W-1:0]  exponent;
    logic signed [CELL_MANT_W-1:0] q;
    logic signed [CELL_MANT_W-1:0] i;
  } lh_aoa_cell_t;

  // Element map entry and calibration coefficient
  typedef struct packed {
    logic [SRC_W-1:0]  source;
    logic [CHAN_W-1:0] channel;
  } lh_aoa_elem_map_t;

  typedef struct packed {
    logic signed [CAL_W-1:0] im;
    logic signed [CAL_W-1:0] re;
  } lh_aoa_cal_t;

  // Job as pushed into the queue
  typedef struct packed {
    logic [ADDR_W-1:0] row_base;
    logic [ADDR_W-1:0] header;
  } lh_aoa_source_t;

  typedef struct packed {
    logic [ADDR_W-1:0] list;
    logic [ADDR_W-1:0] result;
    logic [COUNT_W-1:0] cap;
    lh_aoa_source_t [NUM_SRC-1:0] sources;
  } lh_aoa_job_t;

  // Outcome of the header check, fetch to result writer
  typedef struct packed {
    logic headers_only;
    logic axi_error;
    logic mismatch;
    logic overflow;
    logic list_axi_error;
    logic list_overflow;
    logic [SEQ_W-1:0] seq;
    logic [COUNT_W-1:0] list_count;
    logic [COUNT_W-1:0] entries;
    logic [9:0] m;
    logic [9:0] range_start;
    logic [TIME_W-1:0] time_stamp;
  } lh_aoa_check_t;

  // End of the reads of a job, fetch to result writer
  typedef struct packed {
    logic aborted;
    logic axi_error;
    logic format;
    logic stale;
  } lh_aoa_fetch_end_t;

  // Entry tag, carried from fetch to the result writer with each entry
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [31:0] position;
    logic entry_error;
    logic format;
    logic skip;
  } lh_aoa_tag_t;

  // One element read, fetch to snapshot; a skipped entry sends one record
  typedef struct packed {
    lh_aoa_tag_t tag;
    logic [ELEM_W-1:0] element;
    logic last;
    logic error;
    lh_aoa_cell_t value;
  } lh_aoa_elem_t;

  // Calibrated snapshot of one entry, snapshot to beamformer
  typedef struct packed {
    lh_aoa_tag_t tag;
    logic elem_error;
    logic [4:0] failed;
    logic signed [SNAP_EXP_W-1:0] exponent;
    logic [NUM_ELEM-1:0][1:0][SNAP_W-1:0] z;
  } lh_aoa_snap_t;

  // One beam of the elevation stage, beamformer to peak
  typedef struct packed {
    logic [BEAM_IDX_W-1:0] index;
    logic last;
    logic signed [EL_W-1:0] re;
    logic signed [EL_W-1:0] im;
  } lh_aoa_beam_t;

  // Per-entry side information, beamformer to peak with the first beam
  typedef struct packed {
    lh_aoa_tag_t tag;
    logic elem_error;
    logic [4:0] failed;
    logic signed [SNAP_EXP_W-1:0] exponent;
  } lh_aoa_beam_tag_t;

  // Result entry, peak to result writer
  typedef struct packed {
    logic [AXI_DATA_W-1:0] beat;
    logic flagged;
  } lh_aoa_result_t;

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CG_CTRL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CFG = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_FLAGS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CAP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SRC_BASE = 12'h040;
  localparam int SRC_STRIDE = 16;
  localparam logic [APB_ADDR_W-1:0] REG_ELEM_MAP0 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ELEM_MAP1 = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_BASE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_JOBS_DONE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ENTRIES_DONE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ENTRIES_FLAGGED = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_CYCLES = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERRORS = 12'h110;

  localparam logic [31:0] ID_VALUE = 32'h4C41_0100;
  localparam logic [31:0] ELEM_MAP0_RESET = 32'h7654_3210;
  localparam logic [31:0] ELEM_MAP1_RESET = 32'hFEDC_BA98;
  localparam logic [31:0] CAL_RESET = 32'h0000_7FFF;

  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_COUNT_CLEAR = 2;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_QUEUED_LSB = 4;
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int NUM_IRQ = 2;
  localparam int CFG_CAL_EN = 0;
  localparam int LAST_FLAGS_HEADER_ERROR = 16;

endpackage
