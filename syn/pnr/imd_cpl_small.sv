// Completion unit at the reduced configuration, for layout.
module imd_cpl_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic rc_valid_i,
    input rec_create_t rc_i,
    output logic rc_ready_o,
    input logic sdone_valid_i,
    input rec_t sdone_rec_i,
    output logic sdone_ready_o,
    input logic pend_valid_i,
    input piece_end_t pend_i,
    output logic pend_ready_o,
    input logic drop_valid_i,
    input rpt_drop_t drop_i,
    output logic drop_ready_o,
    output logic drop_done_valid_o,
    output rpt_drop_t drop_done_o,
    input rptcnt_t acked_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] ring_err_i,
    input rgen_t tenant_rgen_i[Cfg.NumTenants],
    output cpl_req_t m_cpl_req_o,
    input cpl_rsp_t m_cpl_rsp_i,
    output logic rec_free_valid_o,
    output rec_t rec_free_rec_o,
    output tenant_t rec_free_tenant_o,
    output logic rec_free_half_o,
    output logic retire_valid_o,
    output tenant_t retire_tenant_o,
    output logic retire_slot_o,
    output logic retire_hold_o
);

  imd_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_o(init_done_o),
      .rc_valid_i(rc_valid_i),
      .rc_i(rc_i),
      .rc_ready_o(rc_ready_o),
      .sdone_valid_i(sdone_valid_i),
      .sdone_rec_i(sdone_rec_i),
      .sdone_ready_o(sdone_ready_o),
      .pend_valid_i(pend_valid_i),
      .pend_i(pend_i),
      .pend_ready_o(pend_ready_o),
      .drop_valid_i(drop_valid_i),
      .drop_i(drop_i),
      .drop_ready_o(drop_ready_o),
      .drop_done_valid_o(drop_done_valid_o),
      .drop_done_o(drop_done_o),
      .acked_i(acked_i),
      .ring_err_i(ring_err_i),
      .tenant_rgen_i(tenant_rgen_i),
      .m_cpl_req_o(m_cpl_req_o),
      .m_cpl_rsp_i(m_cpl_rsp_i),
      .rec_free_valid_o(rec_free_valid_o),
      .rec_free_rec_o(rec_free_rec_o),
      .rec_free_tenant_o(rec_free_tenant_o),
      .rec_free_half_o(rec_free_half_o),
      .retire_valid_o(retire_valid_o),
      .retire_tenant_o(retire_tenant_o),
      .retire_slot_o(retire_slot_o),
      .retire_hold_o(retire_hold_o)
  );

endmodule
