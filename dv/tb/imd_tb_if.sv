interface imd_tb_if (
  input logic clk
);
  import imd_pkg::*;

  logic     rst_n;
  seg_req_t seg_req;
  seg_rsp_t seg_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  cpl_req_t cpl_req;
  cpl_rsp_t cpl_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic     irq;
endinterface
