rtl/lh_refdiv_recip_rom.sv
rtl/lh_refdiv_lane.sv
rtl/lh_refdiv_store.sv
rtl/lh_refdiv_fbuf.sv
rtl/lh_refdiv.sv
