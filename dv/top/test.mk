# Top-level builds: the default, one without the detector, one without the map export
tb_isac_SRC := -f rtl/lh_isac.f -Idv/top dv/models/lh_dv_pkg.sv dv/models/lh_radio.sv \
  dv/models/lh_mapper.sv dv/models/lh_apb_host.sv dv/models/lh_axi_mem.sv \
  dv/top/lh_isac_invariants.sv dv/top/tb_isac.sv
tb_isac_cfar0_SRC := $(tb_isac_SRC)
tb_isac_cfar0_MODULE := tb_isac
tb_isac_cfar0_FLAGS := -GCFAR_EN=0
tb_isac_nomap_SRC := $(tb_isac_SRC)
tb_isac_nomap_MODULE := tb_isac
tb_isac_nomap_FLAGS := -GMAP_EXPORT_EN=0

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

# Detector, list and latency tests, with the CFAR dumps checked by NumPy
CFAR_TESTS := top_cfar_ca_m128 top_cfar_os_m128 top_cfar_ca_m512 top_cfar_os_m512 top_cfar_cap \
  top_latency_m512
TESTS += $(CFAR_TESTS) top_nomap_scene top_cfar0_scene
$(foreach t,$(CFAR_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 600))
top_cfar_ca_m128_SEED := 3
top_cfar_os_m128_SEED := 4
top_cfar_ca_m512_SEED := 5
top_cfar_os_m512_SEED := 6
top_cfar_cap_SEED := 7
top_latency_m512_SEED := 8
top_cfar_ca_m512_TIMEOUT := 900
top_cfar_os_m512_TIMEOUT := 900
top_latency_m512_TIMEOUT := 900
$(foreach t,top_cfar_ca_m128 top_cfar_os_m128 top_cfar_ca_m512 top_cfar_os_m512,$(eval $(t)_POST := \
  $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/$(t) 1))

top_nomap_scene_TOP := tb_isac_nomap
top_nomap_scene_ARGS := +test=top_nomap_scene
top_nomap_scene_SEED := 9
top_nomap_scene_TIMEOUT := 600

top_cfar0_scene_TOP := tb_isac_cfar0
top_cfar0_scene_ARGS := +test=top_cfar0_scene
top_cfar0_scene_SEED := 10
top_cfar0_scene_TIMEOUT := 600
top_cfar0_scene_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_cfar0_scene 1

# Every test on a build with the detector dumps the detector input of each
# checked frame, and NumPy recomputes the detections
$(foreach t,$(TOP_TESTS) top_fast_mem top_slow_mem $(CFAR_TESTS) top_nomap_scene,$(eval $(t)_POST := \
  $(if $($(t)_POST),$($(t)_POST) && )$(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/$(t)_cfar.list))
