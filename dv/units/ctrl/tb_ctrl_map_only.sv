// Control testbench for the build without the CFAR detector
module tb_ctrl_map_only;
  tb_ctrl #(
      .CFAR_EN      (1'b0),
      .MAP_EXPORT_EN(1'b1)
  ) u_tb ();
endmodule
