// Corner-turn private types
package lh_ctdma_pkg;
  import lh_pkg::*;

  // Staging: two groups, four banks each, bank = (bin + channel) mod 4
  localparam int STG_DEPTH = GROUP_SYMS * NUM_CH * RANGE_BINS / NUM_CH;
  localparam int STG_AW = $clog2(STG_DEPTH);
  localparam int TILE_BEATS = 16;
  localparam int TILES_PER_GROUP = RANGE_BINS / 2;
  localparam int CTX_REGION_SHIFT = 21;

  // Bin buffer: two banks, one RAM per channel, word {valid, sample}
  localparam int BB_DEPTH = 2 * M_MAX;
  localparam int BB_AW = $clog2(BB_DEPTH);
  localparam int BB_W = 1 + 2 * SAMPLE_W;

  localparam int COUNT_W = SYM_W + 1;
  localparam int SUM_W = SAMPLE_W + SYM_W;
  localparam int MEAN_W = SAMPLE_W + 1 + DOP_FRAC_W;
  localparam int RECIP_W = 26;
  localparam int RECIP_FRAC = 25;
  localparam int READ_BURST_BEATS = 256;

  typedef struct packed {
    logic valid;
    logic signed [EXP_W-1:0] exp;
  } lh_ctdma_exp_t;

  typedef struct packed {
    logic signed [EXP_W-1:0] max_exp;
    logic [NUM_CH-1:0][COUNT_W-1:0] count;
  } lh_ctdma_stats_t;

  // A closed staging group, or the end of a frame with nothing staged
  typedef struct packed {
    logic staged;
    logic group;
    logic has_data;
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic [SYM_W-1:0] first_sym;
    logic frame_end;
    logic aborted;
    lh_ctdma_stats_t stats;
  } lh_ctdma_close_t;

  // A frame whose tile writes are all acknowledged
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    logic headers_only;
    lh_ctdma_stats_t stats;
  } lh_ctdma_frame_t;

  typedef struct packed {
    logic signed [MEAN_W-1:0] q;
    logic signed [MEAN_W-1:0] i;
  } lh_ctdma_mean_t;

  // One bin pair handed from the fill side to the stream side
  typedef struct packed {
    logic bank;
    logic [RANGE_W-2:0] pair;
    logic [CTX_W-1:0] ctx;
    lh_flen_e flen;
    lh_ctdma_mean_t [1:0][NUM_CH-1:0] mean;
  } lh_ctdma_pair_t;

endpackage
