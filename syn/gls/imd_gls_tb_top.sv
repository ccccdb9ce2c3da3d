// Top-level testbench on the synthesized netlist of the reduced imd_top.
module imd_gls_tb_top;
  import imd_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  imd_tb_if tb_if (.clk(clk));

  // The netlist carries the reduced configuration and flat ports, so it
  // takes no parameters, and the rule-memory checker is bound through
  // imd_gls_rm_check.
  imd_top u_dut (
    .clk_i      (clk),
    .rst_ni     (tb_if.rst_n),
    .s_seg_req_i(tb_if.seg_req),
    .s_seg_rsp_o(tb_if.seg_rsp),
    .m_axi_req_o(tb_if.axi_req),
    .m_axi_rsp_i(tb_if.axi_rsp),
    .m_cpl_req_o(tb_if.cpl_req),
    .m_cpl_rsp_i(tb_if.cpl_rsp),
    .s_apb_req_i(tb_if.apb_req),
    .s_apb_rsp_o(tb_if.apb_rsp),
    .irq_o      (tb_if.irq)
  );

  initial begin
    tb_if.rst_n = 1'b1;
    #0.5 tb_if.rst_n = 1'b0;
    tb_if.seg_req = '0;
    tb_if.axi_rsp = '0;
    tb_if.cpl_rsp = '0;
    tb_if.apb_req = '0;
    imd_tb_tests_pkg::run_test(tb_if);
  end
endmodule
