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

endpackage
