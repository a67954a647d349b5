tb_tlm_SRC := -f rtl/lh_common.f dv/models/lh_dv_pkg.sv dv/units/tlm/tb_tlm.sv

TESTS += tlm_scene_m128
tlm_scene_m128_TOP := tb_tlm
tlm_scene_m128_ARGS := +tlm_symbols=128 +tlm_name=tlm_scene_m128
tlm_scene_m128_POST := $(PYTHON) dv/scripts/check_tlm.py $(BUILD)/results/tlm_scene_m128
tlm_scene_m128_TIMEOUT := 300

TESTS += tlm_scene_m512
tlm_scene_m512_TOP := tb_tlm
tlm_scene_m512_ARGS := +tlm_symbols=512 +tlm_name=tlm_scene_m512
tlm_scene_m512_POST := $(PYTHON) dv/scripts/check_tlm.py $(BUILD)/results/tlm_scene_m512
tlm_scene_m512_TIMEOUT := 300

TESTS += tlm_clutter
tlm_clutter_TOP := tb_tlm
tlm_clutter_ARGS := +tlm_symbols=256 +tlm_clutter=1 +tlm_drops=9 +tlm_range_start=3 +tlm_name=tlm_clutter
tlm_clutter_POST := $(PYTHON) dv/scripts/check_tlm.py $(BUILD)/results/tlm_clutter
tlm_clutter_TIMEOUT := 300

tb_models_SRC := -f rtl/lh_common.f dv/models/lh_dv_pkg.sv dv/models/lh_radio.sv \
  dv/models/lh_mapper.sv dv/models/lh_apb_host.sv dv/units/tlm/tb_models.sv

TESTS += dv_models
dv_models_TOP := tb_models
dv_models_TIMEOUT := 120

TESTS += tlm_near
tlm_near_TOP := tb_tlm
tlm_near_ARGS := +tlm_symbols=128 +tlm_near=1 +tlm_name=tlm_near
tlm_near_POST := $(PYTHON) dv/scripts/check_tlm.py $(BUILD)/results/tlm_near
tlm_near_TIMEOUT := 300
