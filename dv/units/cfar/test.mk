tb_cfar_SRC := -f rtl/lh_common.f -f rtl/lh_axi_mst.f -f rtl/lh_cfar.f dv/models/lh_axi_mem.sv \
  dv/units/cfar/tb_cfar.sv
tb_cfar_FLAGS := -Idv/units/cfar

CFAR_CHECK := $(PYTHON) dv/scripts/check_cfar.py

TESTS += cfar_ca
cfar_ca_TOP := tb_cfar
cfar_ca_ARGS := +test=ca +dump=cfar_ca
cfar_ca_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_ca.list

TESTS += cfar_os
cfar_os_TOP := tb_cfar
cfar_os_ARGS := +test=os +dump=cfar_os
cfar_os_SEED := 3
cfar_os_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_os.list

TESTS += cfar_limits
cfar_limits_TOP := tb_cfar
cfar_limits_ARGS := +test=limits +dump=cfar_limits
cfar_limits_SEED := 7
cfar_limits_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_limits.list

TESTS += cfar_directed
cfar_directed_TOP := tb_cfar
cfar_directed_ARGS := +test=directed +dump=cfar_directed \
  +case0=dv/tests/cases/cfar_ca_wrap.txt +case1=dv/tests/cases/cfar_os_ties.txt
cfar_directed_POST := $(CFAR_CHECK) dv/tests/cases/cfar_ca_wrap.txt dv/tests/cases/cfar_os_ties.txt \
  $(BUILD)/results/cfar_directed.list

TESTS += cfar_m256
cfar_m256_TOP := tb_cfar
cfar_m256_ARGS := +test=m256 +dump=cfar_m256
cfar_m256_SEED := 4
cfar_m256_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_m256.list

TESTS += cfar_m512
cfar_m512_TOP := tb_cfar
cfar_m512_ARGS := +test=m512 +dump=cfar_m512
cfar_m512_SEED := 5
cfar_m512_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_m512.list

TESTS += cfar_full_rate
cfar_full_rate_TOP := tb_cfar
cfar_full_rate_ARGS := +test=full_rate
cfar_full_rate_SEED := 6

TESTS += cfar_cap
cfar_cap_TOP := tb_cfar
cfar_cap_ARGS := +test=cap +dump=cfar_cap
cfar_cap_SEED := 8
cfar_cap_POST := $(CFAR_CHECK) $(BUILD)/results/cfar_cap.list

TESTS += cfar_headers_only
cfar_headers_only_TOP := tb_cfar
cfar_headers_only_ARGS := +test=headers_only
cfar_headers_only_SEED := 9

TESTS += cfar_slow_memory
cfar_slow_memory_TOP := tb_cfar
cfar_slow_memory_ARGS := +test=slow_memory
cfar_slow_memory_SEED := 10

TESTS += cfar_errors
cfar_errors_TOP := tb_cfar
cfar_errors_ARGS := +test=errors
cfar_errors_SEED := 11

TESTS += cfar_reset
cfar_reset_TOP := tb_cfar
cfar_reset_ARGS := +test=reset
cfar_reset_SEED := 12

TESTS += cfar_gate
cfar_gate_TOP := tb_cfar
cfar_gate_ARGS := +test=gate
cfar_gate_SEED := 13
