// Port invariants on the netlist, which is the default build
bind lh_isac lh_isac_invariants #(
    .CFAR_EN      (1'b1),
    .MAP_EXPORT_EN(1'b1)
) u_invariants (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awvalid(o_axi_awvalid),
    .i_awready(i_axi_awready),
    .i_awid   (o_axi_awid),
    .i_awaddr (o_axi_awaddr),
    .i_awlen  (o_axi_awlen),
    .i_wvalid (o_axi_wvalid),
    .i_wready (i_axi_wready),
    .i_wdata  (o_axi_wdata),
    .i_wlast  (o_axi_wlast),
    .i_bvalid (i_axi_bvalid),
    .i_bready (o_axi_bready),
    .i_bid    (i_axi_bid),
    .i_psel   (i_apb_psel),
    .i_penable(i_apb_penable),
    .i_pwrite (i_apb_pwrite),
    .i_paddr  (i_apb_paddr),
    .i_pwdata (i_apb_pwdata),
    .i_prdata (o_apb_prdata),
    .i_pready (o_apb_pready),
    .i_pslverr(o_apb_pslverr)
);
