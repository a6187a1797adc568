// Traversal testbench with an accumulator ring one row short

module tb_traverse_ring;
  import mvr_pkg::*;

  // Short tiles need up to 2 * MAX_DIM rows near 45 degrees, so this ring must refuse some
  // supervolume jobs with ST_REJ_FIT.
  tb_traverse #(
      .CFG      (CFG_SMALL),
      .RING_ROWS(2 * CFG_SMALL.max_dim - 1)
  ) u_tb ();

endmodule
