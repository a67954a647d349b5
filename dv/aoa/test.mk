# Estimator model against the scene and the NumPy beamscan
tb_aoa_model_SRC := -Idv/aoa dv/models/lh_aoa_dv_pkg.sv dv/aoa/tb_aoa_model.sv

TESTS += aoa_model
aoa_model_TOP := tb_aoa_model
aoa_model_ARGS := +name=aoa_model
aoa_model_POST := $(PYTHON) dv/scripts/check_aoa.py $(BUILD)/results/aoa_model_cells.txt
aoa_model_TIMEOUT := 300
