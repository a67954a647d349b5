rtl/lh_axi_mst_skid.sv
rtl/lh_axi_mst.sv
