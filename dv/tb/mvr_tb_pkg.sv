// Top-level testbench classes

package mvr_tb_pkg;
  import mvr_pkg::*;

  `include "mvr_tb_mem.sv"
  `include "mvr_tb_flip.sv"
  `include "mvr_ref_crc.sv"
  `include "mvr_ref_desc.sv"
  `include "mvr_ref_view.sv"
  `include "mvr_ref_lut.sv"
  `include "mvr_ref_render.sv"
  `include "mvr_ref_model.sv"
  `include "mvr_tb_fetch.sv"
  `include "mvr_tb_build.sv"
  `include "mvr_tb_axi.sv"
  `include "mvr_tb_apb.sv"
  `include "mvr_tb_env.sv"
endpackage
