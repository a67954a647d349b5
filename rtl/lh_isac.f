-f rtl/lh_common.f
-f rtl/lh_ctrl.f
-f rtl/lh_ingest.f
-f rtl/lh_xform.f
-f rtl/lh_refdiv.f
-f rtl/lh_ctdma.f
-f rtl/lh_doppler.f
-f rtl/lh_mapx.f
-f rtl/lh_cfar.f
-f rtl/lh_axi_mst.f
rtl/lh_isac.sv
