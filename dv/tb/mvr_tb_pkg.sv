// Top-level testbench classes

package mvr_tb_pkg;
  import mvr_pkg::*;

  // Overlap rejection and the lost-event counter, by value, so that the testbench builds
  // with and without them in the design's package
  localparam status_e STATUS_REJ_OVERLAP = status_e'(8'h19);
  localparam logic [APB_ADDR_W-1:0] ELOG_LOST_OFFSET = 12'h080;

  `include "mvr_tb_mem.sv"
  `include "mvr_tb_flip.sv"
  `include "mvr_ref_crc.sv"
  `include "mvr_ref_desc.sv"
  `include "mvr_ref_view.sv"
  `include "mvr_ref_warp.sv"
  `include "mvr_ref_lut.sv"
  `include "mvr_ref_render.sv"
  `include "mvr_ref_model.sv"
  `include "mvr_ref_fetch_order.sv"
  `include "mvr_tb_fetch.sv"
  `include "mvr_tb_build.sv"
  `include "mvr_tb_axi.sv"
  `include "mvr_tb_apb.sv"
  `include "mvr_tb_policy.sv"
  `include "mvr_tb_job_item.sv"
  `include "mvr_tb_regress_cov.sv"
  `include "mvr_tb_env.sv"
  `include "mvr_tb_stage_count.sv"
endpackage
