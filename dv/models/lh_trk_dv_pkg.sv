// Model and scene of the Kalman tracker
package lh_trk_dv_pkg;
  import lh_trk_pkg::*;
  `include "lh_trk_model.svh"
  `include "lh_trk_scene.svh"
endpackage
