// I-cache testbench, four-slot bundles

module tb_icache_small;

  tb_icache #(.NUM_SLOTS(4)) tb ();

endmodule
