// Counter indices shared by the control submodules
package lh_ctrl_pkg;

  // Event counters, in register order
  localparam int NUM_EVENT_CNT = 6;
  localparam int EVT_SYM_FRAMED = 0;
  localparam int EVT_SYM_DONE = 1;
  localparam int EVT_SYM_DROPPED = 2;
  localparam int EVT_FRAMES_SKIPPED = 3;
  localparam int EVT_REF_ERRORS = 4;
  localparam int EVT_AXI_ERRORS = 5;

  // 64-bit cycle counters
  localparam int NUM_CYCLE_CNT = 4;
  localparam int CYC_TOTAL = 0;
  localparam int CYC_XFORM = 1;
  localparam int CYC_DOPPLER = 2;
  localparam int CYC_CFAR = 3;

  // Clock gates, in CG_CTRL bit order
  localparam int NUM_GATES = 3;

  // CFAR_CFG field widths and reset values (K and the scales are in lh_pkg)
  localparam int CCFG_K_W = 5;
  localparam int CCFG_GUARD_R_W = 2;
  localparam int CCFG_TRAIN_R_W = 3;
  localparam int CCFG_GUARD_D_W = 3;
  localparam int CCFG_TRAIN_D_W = 4;
  localparam logic [CCFG_GUARD_R_W-1:0] CFAR_GUARD_R_RESET = 2'd2;
  localparam logic [CCFG_TRAIN_R_W-1:0] CFAR_TRAIN_R_RESET = 3'd4;
  localparam logic [CCFG_GUARD_D_W-1:0] CFAR_GUARD_D_RESET = 3'd4;
  localparam logic [CCFG_TRAIN_D_W-1:0] CFAR_TRAIN_D_RESET = 4'd8;

endpackage
