// Report path at the reduced configuration, for layout.
module imd_report_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic [Cfg.NumTenants-1:0] tail_write_i,
    output logic [Cfg.NumTenants-1:0] tenant_held_o,
    output logic [Cfg.NumTenants-1:0] tenant_wait_o,
    output logic [Cfg.NumTenants-1:0] tenant_drop_o,
    input logic rpt_valid_i[Cfg.NumLanes],
    input lane_rpt_t rpt_i[Cfg.NumLanes],
    input logic rpt_more_i[Cfg.NumLanes],
    output logic rpt_take_o[Cfg.NumLanes],
    output logic [Cfg.NumTenants-1:0] tenant_credit_o,
    output logic wr_req_valid_o,
    output dma_wr_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output logic [127:0] wr_data_o,
    output logic wr_data_last_o,
    input logic wr_data_ready_i,
    input logic wr_done_valid_i,
    input dma_wr_done_t wr_done_i,
    output logic pend_valid_o,
    output piece_end_t pend_o,
    input logic pend_ready_i,
    output logic drop_valid_o,
    output rpt_drop_t drop_o,
    input logic drop_ready_i,
    input logic drop_done_valid_i,
    input rpt_drop_t drop_done_i,
    output rptcnt_t acked_o[Cfg.NumTenants],
    output logic [Cfg.NumTenants-1:0] ring_err_o,
    output logic [15:0] ring_head_o[Cfg.NumTenants],
    output logic rpt_count_valid_o,
    output tenant_t rpt_count_tenant_o
);

  imd_report #(
      .Cfg(Cfg)
  ) u_report (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tenant_cfg_i(tenant_cfg_i),
      .tenant_reset_i(tenant_reset_i),
      .tail_write_i(tail_write_i),
      .tenant_held_o(tenant_held_o),
      .tenant_wait_o(tenant_wait_o),
      .tenant_drop_o(tenant_drop_o),
      .rpt_valid_i(rpt_valid_i),
      .rpt_i(rpt_i),
      .rpt_more_i(rpt_more_i),
      .rpt_take_o(rpt_take_o),
      .tenant_credit_o(tenant_credit_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o(wr_req_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_o(wr_data_o),
      .wr_data_last_o(wr_data_last_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_done_valid_i(wr_done_valid_i),
      .wr_done_i(wr_done_i),
      .pend_valid_o(pend_valid_o),
      .pend_o(pend_o),
      .pend_ready_i(pend_ready_i),
      .drop_valid_o(drop_valid_o),
      .drop_o(drop_o),
      .drop_ready_i(drop_ready_i),
      .drop_done_valid_i(drop_done_valid_i),
      .drop_done_i(drop_done_i),
      .acked_o(acked_o),
      .ring_err_o(ring_err_o),
      .ring_head_o(ring_head_o),
      .rpt_count_valid_o(rpt_count_valid_o),
      .rpt_count_tenant_o(rpt_count_tenant_o)
  );

endmodule
