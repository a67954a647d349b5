// Scene, radio synthesis and transaction-level model for the testbenches
package lh_dv_pkg;
  import lh_pkg::*;

  `include "lh_scene.svh"
  `include "lh_tlm.svh"
  `include "lh_radio.svh"
endpackage
