// Timing top of the matcher core: rule memory with lane 0 attached, the other lanes at the boundary.
module imd_core_syn
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // lanes 1 and up, entry 0 unused
    input  rm_req_t                         req_i             [Cfg.NumLanes][CandPerLane],
    output logic       [   CandPerLane-1:0] gnt_o             [Cfg.NumLanes],
    output rm_rsp_t                         rsp_o             [Cfg.NumLanes],
    // load writes
    input  logic                            wr_valid_i,
    input  rm_wr_t                          wr_i,
    output logic                            wr_ready_o,
    // lane 0
    input  logic       [Cfg.NumTenants-1:0] tenant_held_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_wait_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_reset_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_drop_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_credit_i,
    input  logic       [Cfg.NumTenants-1:0] tenant_debt_i,
    input  logic                            disp_valid_i,
    input  dispatch_t                       disp_i,
    input  logic                            disp_stale_i,
    output logic                            disp_ready_o,
    output logic       [            CtxW:0] busy_o,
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

  rm_req_t lane_req[ CandPerLane];
  rm_req_t req     [Cfg.NumLanes] [CandPerLane];

  always_comb begin
    for (int unsigned l = 0; l < Cfg.NumLanes; l++) begin
      for (int unsigned c = 0; c < CandPerLane; c++) begin
        req[l][c] = (l == 0) ? lane_req[c] : req_i[l][c];
      end
    end
  end

  imd_lane #(
      .Cfg    (Cfg),
      .LaneIdx(0)
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_held_i     (tenant_held_i),
      .tenant_wait_i     (tenant_wait_i),
      .tenant_stop_i     (tenant_stop_i),
      .tenant_reset_i    (tenant_reset_i),
      .tenant_drop_i     (tenant_drop_i),
      .tenant_credit_i   (tenant_credit_i),
      .tenant_debt_i     (tenant_debt_i),
      .disp_valid_i      (disp_valid_i),
      .disp_i            (disp_i),
      .disp_stale_i      (disp_stale_i),
      .disp_ready_o      (disp_ready_o),
      .busy_o            (busy_o),
      .rm_req_o          (lane_req),
      .rm_gnt_i          (gnt_o[0]),
      .rm_rsp_i          (rsp_o[0]),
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

  imd_rulemem #(
      .Cfg(Cfg)
  ) u_rulemem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req),
      .gnt_o     (gnt_o),
      .rsp_o     (rsp_o),
      .wr_valid_i(wr_valid_i),
      .wr_i      (wr_i),
      .wr_ready_o(wr_ready_o)
  );

endmodule
