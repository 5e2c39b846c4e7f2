// AXI slave testbench on a two-slot ITCM, where one beat spans two rows

module tb_axi_slave_p2;

  tb_axi_slave #(
      .NUM_SLOTS(2),
      .ROUNDS   (6)
  ) u_tb ();

endmodule
