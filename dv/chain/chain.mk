# Lhotse-ISAC lists tracked by lh_trk, outside CI (make chain-trk)

# The shared wrappers are in both file lists and are read once
tb_isac_trk_SRC := -f rtl/lh_isac.f $(filter-out $(shell cat rtl/lh_common.f),$(shell cat rtl/lh_trk.f)) \
  dv/models/lh_dv_pkg.sv dv/models/lh_trk_dv_pkg.sv dv/models/lh_radio.sv dv/models/lh_mapper.sv \
  dv/models/lh_apb_host.sv dv/models/lh_axi_mem.sv dv/top/lh_isac_invariants.sv \
  dv/formal/lh_ctrl_ctx_props_bind.sv dv/formal/lh_ingest_props_bind.sv dv/formal/lh_ctdma_props_bind.sv \
  dv/formal/lh_axi_mst_props_bind.sv dv/chain/tb_isac_trk.sv
tb_isac_trk_FLAGS := -Wno-IMPURE

chain_trk_TOP := tb_isac_trk
chain_trk_ARGS := +frames=16
chain_trk_SEED := 41
chain_trk_TIMEOUT := 1200

.PHONY: chain-trk

$(eval $(call BUILD_template,tb_isac_trk))
$(eval $(call RUN_template,chain_trk))

chain-trk: run-chain_trk
	@[ "$$(cat $(BUILD)/results/chain_trk.status)" = pass ]

# Four Lhotse-ISAC blocks of a 4 x 4 array and lh_aoa on one memory, outside CI (make chain-aoa)
tb_isac_aoa_SRC := -f rtl/lh_isac.f $(filter-out $(shell cat rtl/lh_common.f),$(shell cat rtl/lh_aoa.f)) \
  dv/models/lh_dv_pkg.sv dv/models/lh_aoa_dv_pkg.sv dv/models/lh_radio.sv dv/models/lh_mapper.sv \
  dv/models/lh_apb_host.sv dv/models/lh_axi_mem.sv dv/top/lh_isac_invariants.sv \
  dv/formal/lh_ctrl_ctx_props_bind.sv dv/formal/lh_ingest_props_bind.sv dv/formal/lh_ctdma_props_bind.sv \
  dv/formal/lh_axi_mst_props_bind.sv dv/formal/lh_aoa_ctrl_props_bind.sv \
  dv/formal/lh_aoa_fetch_props_bind.sv dv/formal/lh_aoa_wr_props_bind.sv dv/chain/tb_isac_aoa.sv
tb_isac_aoa_FLAGS := -Wno-IMPURE

chain_aoa_TOP := tb_isac_aoa
chain_aoa_SEED := 43
chain_aoa_TIMEOUT := 2400
chain_aoa_POST := $(PYTHON) dv/scripts/check_chain_aoa.py $(BUILD)/results/chain_aoa_maps.txt

.PHONY: chain-aoa

$(eval $(call BUILD_template,tb_isac_aoa))
$(eval $(call RUN_template,chain_aoa))

chain-aoa: run-chain_aoa
	@[ "$$(cat $(BUILD)/results/chain_aoa.status)" = pass ]
