# Layout runs of make pnr, every unit of the three blocks
#
# A unit within 40,000 cells after synthesis is one run. A larger unit is one
# run of its own logic with its large children cut out (<unit>/<child>+...)
# and one run for each distinct child, in the same way further down. A block's
# top is a run of its own with every unit cut out. doc/layout.rst gives the
# cells of every run.

PNR_ISAC_UNITS := lh_ctrl lh_ingest lh_xform lh_refdiv lh_ctdma lh_doppler lh_mapx lh_cfar lh_axi_mst
PNR_AOA_UNITS := lh_aoa_ctrl lh_aoa_fetch lh_aoa_snap lh_aoa_beam lh_aoa_peak lh_aoa_wr
PNR_TRK_UNITS := lh_trk_ctrl lh_trk_fetch lh_trk_predict lh_trk_assoc lh_trk_update lh_trk_wr
plus = $(subst $(eval) ,+,$(strip $(1)))

PNR_ISAC := lh_isac/$(call plus,$(PNR_ISAC_UNITS))
PNR_ISAC += lh_axi_mst lh_mapx lh_ctrl lh_ingest
PNR_ISAC += lh_ctdma/lh_ctdma_rd lh_ctdma_rd
PNR_ISAC += lh_refdiv/lh_refdiv_lane lh_refdiv_lane
PNR_ISAC += lh_cfar/lh_cfar_core lh_cfar_core/lh_cfar_fix+lh_cfar_rank lh_cfar_fix lh_cfar_rank:SLOTS=32,KEY_W=32
PNR_ISAC += lh_doppler/lh_doppler_fft lh_doppler_fft/lh_doppler_bf+lh_doppler_twmul
PNR_ISAC += $(foreach s,0 1 2 3 4 5 6 7 8,lh_doppler_bf:DELAY=$(shell echo $$((256 >> $(s)))),IN_W=$(shell echo $$((21 + $(s)))),ROTATE=$(shell echo $$(($(s) % 2))))
PNR_ISAC += $(foreach s,0 2 4 6,lh_doppler_twmul:STAGE=$(shell echo $$((256 >> $(s)))),W=$(shell echo $$((22 + $(s)))))
PNR_ISAC += lh_xform/lh_fft_core lh_fft_core/lh_fft_rotator+lh_fft_sdf_stage
PNR_ISAC += lh_fft_rotator:SPAN=1024,SPATIAL=1 $(foreach span,256 64 16,lh_fft_rotator:SPAN=$(span),SPATIAL=0)
PNR_ISAC += $(foreach delay,128 32 8 2,lh_fft_sdf_stage:DELAY=$(delay),TRIVIAL=0)
PNR_ISAC += $(foreach delay,64 16 4 1,lh_fft_sdf_stage:DELAY=$(delay),TRIVIAL=1)

PNR_AOA := lh_aoa/$(call plus,$(PNR_AOA_UNITS))
PNR_AOA += lh_aoa_ctrl lh_aoa_fetch lh_aoa_snap lh_aoa_peak lh_aoa_wr
PNR_AOA += lh_aoa_beam/lh_aoa_dot lh_aoa_dot:IN_W=18,OUT_W=20,TAG_W=7 lh_aoa_dot:IN_W=20,OUT_W=22,TAG_W=68

PNR_TRK := lh_trk/$(call plus,$(PNR_TRK_UNITS))
PNR_TRK += lh_trk_ctrl lh_trk_fetch lh_trk_predict lh_trk_wr
PNR_TRK += lh_trk_assoc/lh_trk_gate lh_trk_gate:TAG_W=18
PNR_TRK += lh_trk_update/lh_trk_birth lh_trk_birth

PNR_UNITS := $(PNR_ISAC) $(PNR_AOA) $(PNR_TRK)
