// Bus interfaces of the testbench

interface mvr_tb_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  mvr_pkg::axi_req_t req;
  mvr_pkg::axi_rsp_t rsp;
endinterface

interface mvr_tb_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  mvr_pkg::apb_req_t req;
  mvr_pkg::apb_rsp_t rsp;
endinterface

interface mvr_tb_ctrl_if (
    input logic clk_i
);
  logic rst_n;
  logic irq;
endinterface
