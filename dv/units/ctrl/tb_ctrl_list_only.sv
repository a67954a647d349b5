// Control testbench for the build without the map export
module tb_ctrl_list_only;
  tb_ctrl #(
      .CFAR_EN      (1'b1),
      .MAP_EXPORT_EN(1'b0)
  ) u_tb ();
endmodule
