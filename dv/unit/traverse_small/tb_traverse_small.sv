// Traversal testbench in the small tiling build

module tb_traverse_small;
  import mvr_pkg::*;

  tb_traverse #(.CFG(CFG_SMALL)) u_tb ();

endmodule
