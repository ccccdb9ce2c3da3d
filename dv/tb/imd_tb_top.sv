module imd_tb_top;
  import imd_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  imd_tb_if tb_if (.clk(clk));

  imd_top #(
    .Cfg(imd_tb_pkg::TbCfg)
  ) u_dut (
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

  imd_tb_cover #(
    .Cfg(imd_tb_pkg::TbCfg)
  ) u_cover (
    .clk_i    (clk),
    .rst_ni   (tb_if.rst_n),
    .seg_req_i(tb_if.seg_req),
    .seg_rsp_i(tb_if.seg_rsp),
    .axi_req_i(tb_if.axi_req),
    .axi_rsp_i(tb_if.axi_rsp),
    .cpl_req_i(tb_if.cpl_req),
    .cpl_rsp_i(tb_if.cpl_rsp),
    .apb_req_i(tb_if.apb_req),
    .apb_rsp_i(tb_if.apb_rsp),
    .irq_i    (tb_if.irq)
  );

  bind imd_rulemem imd_tb_rm_check #(.Cfg(Cfg)) u_tb_rm_check (.*);

  // Reset starts high and falls before the first clock edge, so the
  // asynchronous reset of every flop sees an edge.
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
