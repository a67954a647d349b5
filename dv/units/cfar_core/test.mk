tb_cfar_core_SRC := rtl/lh_pkg.sv rtl/lh_ram_sp.sv rtl/lh_fifo.sv rtl/lh_cfar_fix.sv rtl/lh_cfar_rank.sv \
  rtl/lh_cfar_thresh.sv rtl/lh_cfar_core.sv dv/units/cfar_core/tb_cfar_core.sv

CFAR_CORE_TESTS := isolated plateau wrap edges limits os_first os_last backpressure random reset idle
TESTS += $(addprefix cfar_core_,$(CFAR_CORE_TESTS))

$(foreach t,$(CFAR_CORE_TESTS),$(eval cfar_core_$(t)_TOP := tb_cfar_core))
$(foreach t,$(CFAR_CORE_TESTS),$(eval cfar_core_$(t)_ARGS := +test=$(t) +seed=31))
