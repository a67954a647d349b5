tb_isac_SRC := -f rtl/lh_isac.f dv/models/lh_dv_pkg.sv dv/models/lh_radio.sv dv/models/lh_mapper.sv \
  dv/models/lh_apb_host.sv dv/models/lh_axi_mem.sv dv/top/tb_isac.sv

TOP_TESTS := top_scene_m128 top_scene_m512 top_flen_change top_reset top_abort top_late_ref \
  top_axi_error top_masked top_clutter top_near top_bad_ref top_blank_clutter
TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 600))

top_scene_m128_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_scene_m128 2
top_scene_m512_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_scene_m512 2
top_scene_m512_TIMEOUT := 900
top_flen_change_TIMEOUT := 900

# The M = 128 scene with memory answering at full rate, and with slow memory
TESTS += top_fast_mem top_slow_mem
top_fast_mem_TOP := tb_isac
top_fast_mem_ARGS := +test=top_scene_m128 +name=top_fast_mem +axi_mem_lat_min=1 +axi_mem_lat_max=2 \
  +axi_mem_aw_ready=100 +axi_mem_w_ready=100 +axi_mem_ar_ready=100 +axi_mem_b_valid=100 +axi_mem_r_valid=100
top_fast_mem_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_fast_mem 2
top_fast_mem_TIMEOUT := 600
top_slow_mem_TOP := tb_isac
top_slow_mem_ARGS := +test=top_scene_m128 +name=top_slow_mem +axi_mem_lat_min=100 +axi_mem_lat_max=400 \
  +axi_mem_aw_ready=30 +axi_mem_w_ready=40 +axi_mem_ar_ready=30 +axi_mem_b_valid=40 +axi_mem_r_valid=40
top_slow_mem_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_slow_mem 2
top_slow_mem_TIMEOUT := 600
