// Matcher lane at the reduced configuration with two contexts, for layout.
module imd_lane_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall,
    parameter int unsigned NumCtx = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic       [Cfg.NumTenants-1:0] tenant_held_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_wait_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_drop_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_reset_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_credit_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_debt_i,
    input  logic                            disp_valid_i,
    input  dispatch_t                       disp_i,
    input  logic                            disp_stale_i,
    output logic                            disp_ready_o,
    output logic       [            CtxW:0] busy_o,
    output rm_req_t                         rm_req_o          [CandPerLane],
    input  logic       [   CandPerLane-1:0] rm_gnt_i,
    input  rm_rsp_t                         rm_rsp_i,
    output logic                            fetch_valid_o,
    output fetch_req_t                      fetch_req_o,
    input  logic                            fetch_ready_i,
    input  logic                            fetch_rsp_valid_i,
    input  fetch_rsp_t                      fetch_rsp_i,
    output logic                            rel_valid_o,
    output block_t                          rel_block_o,
    input  logic                            rel_ready_i,
    output logic                            rpt_valid_o,
    output lane_rpt_t                       rpt_o,
    output logic                            rpt_more_o,
    input  logic                            rpt_take_i,
    output logic                            fstate_valid_o,
    output fstate_t                         fstate_o,
    input  logic                            fstate_ready_i,
    output logic                            charge_valid_o,
    output charge_t                         charge_o,
    input  logic                            charge_ready_i,
    output logic                            malformed_valid_o,
    output tenant_t                         malformed_tenant_o
);

  function automatic imd_cfg_t with_contexts(imd_cfg_t base, int unsigned contexts);
    imd_cfg_t cfg;
    cfg        = base;
    cfg.NumCtx = contexts;
    return cfg;
  endfunction

  localparam imd_cfg_t LaneCfg = with_contexts(Cfg, NumCtx);

  imd_lane #(
      .Cfg    (LaneCfg),
      .LaneIdx(0)
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_held_i     (tenant_held_i),
      .tenant_wait_i     (tenant_wait_i),
      .tenant_drop_i     (tenant_drop_i),
      .tenant_stop_i     (tenant_stop_i),
      .tenant_reset_i    (tenant_reset_i),
      .tenant_credit_i   (tenant_credit_i),
      .tenant_debt_i     (tenant_debt_i),
      .disp_valid_i      (disp_valid_i),
      .disp_i            (disp_i),
      .disp_stale_i      (disp_stale_i),
      .disp_ready_o      (disp_ready_o),
      .busy_o            (busy_o),
      .rm_req_o          (rm_req_o),
      .rm_gnt_i          (rm_gnt_i),
      .rm_rsp_i          (rm_rsp_i),
      .fetch_valid_o     (fetch_valid_o),
      .fetch_req_o       (fetch_req_o),
      .fetch_ready_i     (fetch_ready_i),
      .fetch_rsp_valid_i (fetch_rsp_valid_i),
      .fetch_rsp_i       (fetch_rsp_i),
      .rel_valid_o       (rel_valid_o),
      .rel_block_o       (rel_block_o),
      .rel_ready_i       (rel_ready_i),
      .rpt_valid_o       (rpt_valid_o),
      .rpt_o             (rpt_o),
      .rpt_more_o        (rpt_more_o),
      .rpt_take_i        (rpt_take_i),
      .fstate_valid_o    (fstate_valid_o),
      .fstate_o          (fstate_o),
      .fstate_ready_i    (fstate_ready_i),
      .charge_valid_o    (charge_valid_o),
      .charge_o          (charge_o),
      .charge_ready_i    (charge_ready_i),
      .malformed_valid_o (malformed_valid_o),
      .malformed_tenant_o(malformed_tenant_o)
  );

endmodule
