// Scheduler at the reduced configuration, for layout.
module imd_sched_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output logic                              init_done_o,
    input  tenant_cfg_t                       tenant_cfg_i       [Cfg.NumTenants],
    input  logic         [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic         [Cfg.NumTenants-1:0] tenant_reset_i,
    input  rgen_t                             tenant_rgen_i      [Cfg.NumTenants],
    input  slot_info_t                        slot_info_i        [Cfg.NumTenants][2],
    input  logic                              sp_valid_i,
    input  sched_piece_t                      sp_i,
    output logic                              sp_ready_o,
    input  logic                              sgo_valid_i,
    input  state_go_t                         sgo_i,
    output logic                              sgo_ready_o,
    output logic                              disp_valid_o       [  Cfg.NumLanes],
    output dispatch_t                         disp_o             [  Cfg.NumLanes],
    output logic                              disp_stale_o       [  Cfg.NumLanes],
    input  logic                              disp_ready_i       [  Cfg.NumLanes],
    input  logic         [            CtxW:0] lane_busy_i        [  Cfg.NumLanes],
    input  logic                              charge_valid_i     [  Cfg.NumLanes],
    input  charge_t                           charge_i           [  Cfg.NumLanes],
    output logic                              charge_ready_o     [  Cfg.NumLanes],
    output logic         [Cfg.NumTenants-1:0] tenant_debt_o,
    output logic                              piece_free_valid_o,
    output tenant_t                           piece_free_tenant_o,
    output logic                              read_count_valid_o,
    output tenant_t                           read_count_tenant_o,
    output logic         [               8:0] read_count_o
);

  imd_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_o(init_done_o),
      .tenant_cfg_i(tenant_cfg_i),
      .tenant_stop_i(tenant_stop_i),
      .tenant_reset_i(tenant_reset_i),
      .tenant_rgen_i(tenant_rgen_i),
      .slot_info_i(slot_info_i),
      .sp_valid_i(sp_valid_i),
      .sp_i(sp_i),
      .sp_ready_o(sp_ready_o),
      .sgo_valid_i(sgo_valid_i),
      .sgo_i(sgo_i),
      .sgo_ready_o(sgo_ready_o),
      .disp_valid_o(disp_valid_o),
      .disp_o(disp_o),
      .disp_stale_o(disp_stale_o),
      .disp_ready_i(disp_ready_i),
      .lane_busy_i(lane_busy_i),
      .charge_valid_i(charge_valid_i),
      .charge_i(charge_i),
      .charge_ready_o(charge_ready_o),
      .tenant_debt_o(tenant_debt_o),
      .piece_free_valid_o(piece_free_valid_o),
      .piece_free_tenant_o(piece_free_tenant_o),
      .read_count_valid_o(read_count_valid_o),
      .read_count_tenant_o(read_count_tenant_o),
      .read_count_o(read_count_o)
  );

endmodule
