# Layout runs of make pnr, every unit of the three blocks
#
# A unit within 40,000 cells after synthesis is one run. A larger unit is one
# run of its own logic with its large children cut out, and one run of each
# distinct child taken from inside it, down to runs within 40,000 cells
# (all but the detector core's own logic).
# Children that are the same module with the same parameters, such as the
# four divider lanes, are laid out once. doc/layout.rst gives the cells of
# every run.

PNR_ISAC := lh_axi_mst lh_mapx lh_ctrl lh_ingest
PNR_ISAC += lh_ctdma/lh_ctdma_rd+lh_ctdma_tile lh_ctdma.u_rd lh_ctdma.u_tile
PNR_ISAC += lh_refdiv/lh_refdiv_lane lh_refdiv.g_lane[0].u_lane
PNR_ISAC += lh_cfar/lh_cfar_core lh_cfar.u_core/lh_cfar_fix+lh_cfar_rank+lh_cfar_thresh
PNR_ISAC += lh_cfar.u_core.g_fix[0].u_fix lh_cfar.u_core.u_rank lh_cfar.u_core.u_range_thresh
PNR_ISAC += lh_doppler/lh_doppler_fft lh_doppler.u_fft/lh_doppler_bf+lh_doppler_twmul
PNR_ISAC += $(foreach stage,0 1 2 3 4 5 6 7 8,lh_doppler.u_fft.g_stage[$(stage)].u_bf)
PNR_ISAC += $(foreach stage,0 2 4 6,lh_doppler.u_fft.g_stage[$(stage)].g_mul.u_twmul)
PNR_ISAC += lh_xform/lh_fft_core lh_xform.u_core/lh_fft_rotator+lh_fft_sdf_stage
PNR_ISAC += lh_xform.u_core.u_rotate_lanes
PNR_ISAC += $(foreach pair,0 1 2,lh_xform.u_core.g_pair[$(pair)].g_rotate.u_rotate)
PNR_ISAC += $(foreach pair,0 1 2 3,lh_xform.u_core.g_pair[$(pair)].u_first lh_xform.u_core.g_pair[$(pair)].u_second)

PNR_AOA := lh_aoa_ctrl lh_aoa_fetch lh_aoa_snap lh_aoa_peak lh_aoa_wr
PNR_AOA += lh_aoa_beam/lh_aoa_dot lh_aoa_beam.u_az_dot lh_aoa_beam.u_el_dot

PNR_TRK := lh_trk_ctrl lh_trk_fetch lh_trk_predict lh_trk_wr
PNR_TRK += lh_trk_assoc/lh_trk_gate lh_trk_assoc.g_lane[0].u_gate
PNR_TRK += lh_trk_update/lh_trk_birth lh_trk_update.u_birth

PNR_UNITS := $(PNR_ISAC) $(PNR_AOA) $(PNR_TRK)

# Flow settings of single runs. Cut tops whose ports need more die edge than
# 40% utilization gives get a lower one, allowing about 0.14 um of edge a
# pin, which the 1,142 pins of lh_axi_mst had.
PNR_ARGS_lh_xform_u_core_lh_fft_rotator_lh_fft_sdf_stage := CORE_UTILIZATION=4
PNR_ARGS_lh_xform_lh_fft_core := CORE_UTILIZATION=30
PNR_ARGS_lh_trk_assoc_lh_trk_gate := CORE_UTILIZATION=30
PNR_ARGS_lh_trk_update_lh_trk_birth := CORE_UTILIZATION=25

# The ingest unit's 32 bank macros, 8 um wide with their pins on one long
# edge, were placed in rows 4 um apart, and the detailed router left
# thousands of M2 spacing and short violations in those channels (5,010 after
# its first pass, also at density 0.40). A 6 um halo gives each channel 12 um.
# The divider's and the corner turn's own logic carry 140 and 111 macros.
PNR_ARGS_lh_ingest := CORE_UTILIZATION=30 MACRO_PLACE_HALO="6 6"
PNR_ARGS_lh_refdiv_lh_refdiv_lane := CORE_UTILIZATION=30 MACRO_PLACE_HALO="4 4"
PNR_ARGS_lh_ctdma_lh_ctdma_rd_lh_ctdma_tile := CORE_UTILIZATION=30 MACRO_PLACE_HALO="6 6"
