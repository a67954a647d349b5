// Lhotse-ISAC shared types, widths and register map
package lh_pkg;

  // Numerology
  localparam int NUM_CH = 4;
  localparam int CH_W = 2;
  localparam int FFT_N = 1024;
  localparam int BIN_W = 10;
  localparam int LANES = 4;
  localparam int BEATS_PER_BLOCK = FFT_N / LANES;
  localparam int BEAT_W = 8;
  localparam int RANGE_BINS = 256;
  localparam int RANGE_W = 8;
  localparam int RANGE_START_MAX = FFT_N - RANGE_BINS;
  localparam int M_MAX = 512;
  localparam int SYM_W = 9;
  localparam int CP_TABLE_DEPTH = 64;
  localparam int CP_IDX_W = 6;
  localparam int CP_LEN_W = 8;
  localparam int MARKER_OFFSET_W = 16;

  // Data formats
  localparam int SAMPLE_W = 16;
  localparam int DATA_W = 18;
  localparam int DOP_FRAC_W = 2;
  localparam int DOP_DATA_W = DATA_W + DOP_FRAC_W;
  localparam int EXP_W = 8;
  localparam int SHIFT_W = 5;
  localparam int LEVEL_W = 6;
  localparam int SCALE_CODE_W = 4;
  localparam int NUM_SCALES = 16;
  localparam int SCALE_W = 16;
  localparam int SCALE_FRAC_W = 10;
  localparam int COEF_W = 16;
  localparam int WIN_W = 16;
  localparam int CELL_W = 32;
  localparam int STAMP_W = 64;
  localparam int CHAN_VALUE_W = 30;
  localparam int CHAN_MANT_W = 12;

  // Frames and contexts
  localparam int NUM_CTX = 3;
  localparam int CTX_W = 2;
  localparam int RUN_FRAME_W = 8;
  localparam int SEQ_W = 32;
  localparam int GROUP_SYMS = 8;
  localparam int STAGE_GROUPS = 2;

  // Memory and bus
  localparam int ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 2;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int SB_RD_LAT = 2;
  localparam int FB_RD_LAT = 2;

  localparam logic [AXI_ID_W-1:0] AXI_ID_TILE_WR = 2'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_TILE_RD = 2'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_MAP = 2'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_LIST = 2'd3;

  // Write clients of the master port, in arbitration order
  localparam int NUM_WR_CLIENTS = 3;
  localparam int WR_CLIENT_TILE = 0;
  localparam int WR_CLIENT_MAP = 1;
  localparam int WR_CLIENT_LIST = 2;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Memory layout
  localparam logic [ADDR_W-1:0] CT_CTX_STRIDE = 40'h00_0020_0000;
  localparam logic [ADDR_W-1:0] MAP_CTX_STRIDE = 40'h00_0008_0000;
  localparam logic [ADDR_W-1:0] MAP_HDR_OFFSET = 40'h00_0018_0000;
  localparam int MAP_HDR_BYTES = 64;
  localparam logic [ADDR_W-1:0] LIST_CTX_STRIDE = 40'h00_0000_8000;
  localparam int LIST_HDR_BYTES = 64;
  localparam int DET_CAP_MAX = 1024;
  localparam logic [31:0] MAP_HDR_MAGIC = 32'h5052_484C;
  localparam logic [31:0] LIST_HDR_MAGIC = 32'h5444_484C;
  localparam logic [ADDR_W-1:0] CHAN_CTX_STRIDE = 40'h00_0020_0000;
  localparam logic [ADDR_W-1:0] CHAN_HDR_OFFSET = 40'h00_0060_0000;
  localparam logic [31:0] CHAN_HDR_MAGIC = 32'h4D43_484C;
  localparam int HDR_STAMP_WORD = 12;
  localparam int LIST_ENTRY_BYTES = 16;

  // Detector limits and number formats
  localparam int GUARD_R_MAX = 2;
  localparam int TRAIN_R_MAX = 4;
  localparam int GUARD_D_MAX = 4;
  localparam int TRAIN_D_MAX = 8;
  localparam int CFAR_ROWS = 2 * (GUARD_R_MAX + TRAIN_R_MAX) + 1;
  localparam int CFAR_X_W = 63;
  localparam int CFAR_SUM_W = CFAR_X_W + 4;
  localparam int ALPHA_W = 16;
  localparam int ALPHA_FRAC_W = 8;
  localparam int DET_CAP_W = 11;

  typedef enum logic [1:0] {
    FLEN_128 = 2'd0,
    FLEN_256 = 2'd1,
    FLEN_512 = 2'd2
  } lh_flen_e;

  // One complex sample at the ports and in the corner turn (I in the low half)
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } lh_sample_t;

  // One complex value inside the transform engine and the frequency buffer
  typedef struct packed {
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } lh_cplx_t;

  // One slow-time sample into the Doppler engine, with DOP_FRAC_W fraction bits
  typedef struct packed {
    logic signed [DOP_DATA_W-1:0] q;
    logic signed [DOP_DATA_W-1:0] i;
  } lh_dop_sample_t;

  // One reference subcarrier as sent by the mapper
  typedef struct packed {
    logic [SCALE_CODE_W-1:0]   code;
    logic signed [LEVEL_W-1:0] q;
    logic signed [LEVEL_W-1:0] i;
  } lh_ref_sc_t;

  // Frame flags, as written in the headers
  typedef struct packed {
    logic [26:0] reserved;
    logic overflow;
    logic headers_only;
    logic axi_error;
    logic aborted;
    logic valid;
  } lh_frame_flags_t;

  // Detector settings (CFAR_CFG, CFAR_ALPHA, CFAR_RANGE, DET_CAP)
  typedef struct packed {
    logic os_mode;
    logic [4:0] k;
    logic [1:0] guard_r;
    logic [2:0] train_r;
    logic [2:0] guard_d;
    logic [3:0] train_d;
    logic [ALPHA_W-1:0] alpha_r;
    logic [ALPHA_W-1:0] alpha_d;
    logic [RANGE_W-1:0] min_range;
    logic [RANGE_W-1:0] max_range;
    logic [DET_CAP_W-1:0] det_cap;
  } lh_cfar_cfg_t;

  // Configuration snapshot taken by a frame context at its start
  typedef struct packed {
    lh_flen_e flen;
    logic [BIN_W-1:0] range_start;
    logic clutter_en;
    logic coef_en;
    logic coef_bank;
    logic win_en;
    logic win_bank;
    logic chan_en;
    logic [NUM_SCALES-1:0][SCALE_W-1:0] scale;
    lh_cfar_cfg_t cfar;
    logic [SEQ_W-1:0] seq;
    logic [STAMP_W-1:0] stamp;
  } lh_ctx_cfg_t;

  // A framed symbol, announced by the framer and carried to the corner turn
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [RUN_FRAME_W-1:0] frame;
    logic [SYM_W-1:0] sym;
    logic last;
    logic token;
    logic abort;
  } lh_sym_tag_t;

  typedef struct packed {
    lh_sym_tag_t tag;
    logic bank;
    logic [NUM_CH-1:0][SHIFT_W-1:0] shift;
  } lh_sym_info_t;

  // One block (one symbol of one channel) in the transform engine
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [SYM_W-1:0] sym;
    logic [CH_W-1:0] ch;
    logic inverse;
    logic last;
    logic blank;
    logic signed [EXP_W-1:0] exp;
  } lh_blk_tag_t;

  // Slow-time sample from the corner-turn read side to the Doppler engine
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [RANGE_W-1:0] bin;
    logic [CH_W-1:0] ch;
    logic first;
    logic last;
  } lh_dop_tag_t;

  // Frame record passed through the back end, one per frame in frame order
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic signed [EXP_W-1:0] frame_exp;
    logic headers_only;
  } lh_be_frame_t;

  // One map cell leaving the Doppler engine
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [RANGE_W-1:0] bin;
    logic [SYM_W-1:0] doppler;
    logic row_last;
    logic frame_last;
  } lh_cell_tag_t;

  // One detection, from the detector's decision pipeline to its list writer.
  // Sums are in the fixed-point form of the cells (cell x 2^(4 - 2 x frame
  // exponent)).
  typedef struct packed {
    logic [RANGE_W-1:0] row;
    logic [SYM_W-1:0] doppler;
    logic [CELL_W-1:0] power;
    logic [CFAR_SUM_W-1:0] range_sum;
    logic [CFAR_SUM_W-1:0] doppler_stat;
  } lh_det_t;

  // One Doppler FFT output before the magnitude, in units of the frame
  // exponent less two, and its position in the FFT's output order
  // (bit-reversed Doppler index)
  typedef struct packed {
    logic signed [CHAN_VALUE_W-1:0] q;
    logic signed [CHAN_VALUE_W-1:0] i;
  } lh_chan_value_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [RANGE_W-1:0] bin;
    logic [CH_W-1:0] ch;
    logic [SYM_W-1:0] doppler;
    logic row_last;
    logic frame_last;
  } lh_chan_tag_t;

  // Write burst request of a DMA client
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } lh_axi_req_t;

  // Table access from the register block to a RAM inside a unit
  typedef struct packed {
    logic write;
    logic bank;
    logic [BIN_W-1:0] index;
    logic [15:0] wdata;
  } lh_tbl_req_t;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_CFG = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RANGE_START = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_MARKER_OFFSET = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CP_COUNT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CG_CTRL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CT_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CT_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BASE_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_MAP_BASE_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LIST_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_BASE_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_BASE_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CFAR_CFG = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CFAR_ALPHA = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CFAR_RANGE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_DET_CAP = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_COEF_ADDR = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_COEF_DATA = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_ADDR = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_DATA = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_SCALE_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_SYM_FRAMED = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_SYM_DONE = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_SYM_DROPPED = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_FRAMES_SKIPPED = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_REF_ERRORS = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_AXI_ERRORS = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_SEQ = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY_LAST = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY_MAX = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_LO = 12'h0E8;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLES_HI = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] REG_XFORM_EN_LO = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] REG_XFORM_EN_HI = 12'h0F4;
  localparam logic [APB_ADDR_W-1:0] REG_DOPPLER_EN_LO = 12'h0F8;
  localparam logic [APB_ADDR_W-1:0] REG_DOPPLER_EN_HI = 12'h0FC;
  localparam logic [APB_ADDR_W-1:0] REG_CP_TABLE_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CFAR_EN_LO = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CFAR_EN_HI = 12'h204;

  localparam logic [31:0] ID_VALUE = 32'h4C48_0110;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_COMMIT = 1;
  localparam int CTRL_ABORT = 2;
  localparam int CTRL_CYCLES_CLEAR = 3;

  // STATUS bits
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_RUNNING = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_CTX_LIVE_LSB = 4;

  // Interrupt bits
  localparam int NUM_IRQ = 6;
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_MAP_DONE = 1;
  localparam int IRQ_SYM_DROPPED = 2;
  localparam int IRQ_AXI_ERROR = 3;
  localparam int IRQ_LIST_OVERFLOW = 4;
  localparam int IRQ_REF_ERROR = 5;

  // FRAME_CFG fields
  localparam int FCFG_FLEN_LSB = 0;
  localparam int FCFG_CLUTTER_EN = 4;
  localparam int FCFG_COEF_EN = 8;
  localparam int FCFG_COEF_BANK = 9;
  localparam int FCFG_WIN_EN = 12;
  localparam int FCFG_WIN_BANK = 13;
  localparam int FCFG_CHAN_EN = 16;

  // CFAR_CFG fields
  localparam int CCFG_MODE = 0;
  localparam int CCFG_K_LSB = 4;
  localparam int CCFG_GUARD_R_LSB = 12;
  localparam int CCFG_TRAIN_R_LSB = 16;
  localparam int CCFG_GUARD_D_LSB = 20;
  localparam int CCFG_TRAIN_D_LSB = 24;

  // CG_CTRL bits
  localparam int CG_XFORM_FORCE = 0;
  localparam int CG_DOPPLER_FORCE = 1;
  localparam int CG_CFAR_FORCE = 2;

  // Default scale registers: inverse of the constellation normalisation, unsigned 6.10
  localparam logic [SCALE_W-1:0] SCALE_QPSK = 16'd1448;
  localparam logic [SCALE_W-1:0] SCALE_QAM16 = 16'd3238;
  localparam logic [SCALE_W-1:0] SCALE_QAM64 = 16'd6636;
  localparam logic [SCALE_W-1:0] SCALE_QAM256 = 16'd13351;
  localparam logic [SCALE_W-1:0] SCALE_QAM1024 = 16'd26742;

  // Detector reset settings
  localparam logic [4:0] CFAR_K_RESET = 5'd12;
  localparam logic [ALPHA_W-1:0] ALPHA_R_RESET = 16'h0200;
  localparam logic [ALPHA_W-1:0] ALPHA_D_RESET = 16'h0100;
  localparam logic [DET_CAP_W-1:0] DET_CAP_RESET = 11'd256;

  localparam logic [CP_LEN_W-1:0] CP_LONG = 8'd136;
  localparam logic [CP_LEN_W-1:0] CP_NORMAL = 8'd72;
  localparam int CP_DEFAULT_COUNT = 56;

  function automatic int flen_symbols(lh_flen_e flen);
    case (flen)
      FLEN_128: return 128;
      FLEN_256: return 256;
      default:  return 512;
    endcase
  endfunction

endpackage
