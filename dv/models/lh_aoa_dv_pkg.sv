// Memory image, model and scene of the angle-of-arrival estimator
package lh_aoa_dv_pkg;
  `include "lh_aoa_model.svh"
  `include "lh_aoa_scene.svh"
endpackage
