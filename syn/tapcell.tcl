# Tap and end cells, with rows kept clear of the macro grid regions
tapcell -distance 25 -tapcell_master $::env(TAP_CELL_NAME) -endcap_master $::env(TAP_CELL_NAME) \
  -halo_width_x 3 -halo_width_y 3 -row_min_width 6
