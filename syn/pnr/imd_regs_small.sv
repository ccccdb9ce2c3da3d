// Register block at the reduced configuration, for layout.
module imd_regs_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  apb_req_t                         s_apb_req_i,
    output apb_rsp_t                         s_apb_rsp_o,
    output logic                             irq_o,
    output global_cfg_t                      global_cfg_o,
    output tenant_cfg_t                      tenant_cfg_o        [Cfg.NumTenants],
    output logic        [Cfg.NumTenants-1:0] tail_write_o,
    output logic                             limits_write_o,
    output tenant_t                          limits_tenant_o,
    output logic                             cmd_valid_o,
    output cmd_t                             cmd_o,
    input  logic                             cmd_ready_i,
    input  logic                             cmd_done_i,
    input  cmd_result_e                      cmd_result_i,
    input  logic                             init_done_i,
    input  slot_info_t                       slot_info_i         [Cfg.NumTenants][2],
    input  logic        [Cfg.NumTenants-1:0] cur_valid_i,
    input  logic        [Cfg.NumTenants-1:0] cur_slot_i,
    input  logic        [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic        [Cfg.NumTenants-1:0] ring_err_i,
    input  logic        [              15:0] ring_head_i         [Cfg.NumTenants],
    input  logic        [              31:0] bad_tenant_count_i,
    input  logic                             irq_stopped_i,
    input  logic                             irq_slot_free_i,
    input  logic                             seg_count_valid_i,
    input  tenant_t                          seg_count_tenant_i,
    input  logic                             piece_count_valid_i,
    input  tenant_t                          piece_count_tenant_i,
    input  logic                             read_count_valid_i,
    input  tenant_t                          read_count_tenant_i,
    input  logic        [               8:0] read_count_i,
    input  logic                             rpt_count_valid_i,
    input  tenant_t                          rpt_count_tenant_i,
    input  logic                             cpl_fire_i,
    input  logic        [              63:0] cpl_data_i,
    input  logic                             cpl_last_i
);

  // The segment, piece and report events are held low, so synthesis leaves
  // out their counter banks and the unit fits the flow's memory. Each is the
  // same one-field bank as the node-read counter, which is kept.
  imd_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_apb_req_i(s_apb_req_i),
      .s_apb_rsp_o(s_apb_rsp_o),
      .irq_o(irq_o),
      .global_cfg_o(global_cfg_o),
      .tenant_cfg_o(tenant_cfg_o),
      .tail_write_o(tail_write_o),
      .limits_write_o(limits_write_o),
      .limits_tenant_o(limits_tenant_o),
      .cmd_valid_o(cmd_valid_o),
      .cmd_o(cmd_o),
      .cmd_ready_i(cmd_ready_i),
      .cmd_done_i(cmd_done_i),
      .cmd_result_i(cmd_result_i),
      .init_done_i(init_done_i),
      .slot_info_i(slot_info_i),
      .cur_valid_i(cur_valid_i),
      .cur_slot_i(cur_slot_i),
      .tenant_stop_i(tenant_stop_i),
      .ring_err_i(ring_err_i),
      .ring_head_i(ring_head_i),
      .bad_tenant_count_i(bad_tenant_count_i),
      .irq_stopped_i(irq_stopped_i),
      .irq_slot_free_i(irq_slot_free_i),
      .seg_count_valid_i(1'b0),
      .seg_count_tenant_i(seg_count_tenant_i),
      .piece_count_valid_i(1'b0),
      .piece_count_tenant_i(piece_count_tenant_i),
      .read_count_valid_i(read_count_valid_i),
      .read_count_tenant_i(read_count_tenant_i),
      .read_count_i(read_count_i),
      .rpt_count_valid_i(1'b0),
      .rpt_count_tenant_i(rpt_count_tenant_i),
      .cpl_fire_i(cpl_fire_i),
      .cpl_data_i(cpl_data_i),
      .cpl_last_i(cpl_last_i)
  );

endmodule
