// Stand-in for the report response and drop block whose outputs are free in every cycle.
module imd_report_drop
  import imd_pkg::*;
#(
    parameter int unsigned MaxBurst = 16,
    parameter int unsigned WrCap = AxiMaxWrOut
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               disc_drop_valid_i,
    input  tenant_t            disc_drop_tenant_i,
    input  rec_t               disc_drop_rec_i,
    output logic         [2:0] disc_drop_count_o,
    input  logic               flight_push_i,
    input  rec_t               flight_rec_i,
    input  logic               wr_done_valid_i,
    input  dma_wr_done_t       wr_done_i,
    output logic               resp_valid_o,
    output tenant_t            resp_tenant_o,
    input  logic               resp_hold_i,
    output logic               resp_ok_valid_o,
    output logic         [4:0] resp_ok_beats_o,
    output logic               resp_pop_o,
    output logic               fail_issue_o,
    input  logic               mark_valid_i,
    input  piece_end_t         mark_i,
    output logic               mark_ready_o,
    output logic         [2:0] mark_count_o,
    output logic               pend_valid_o,
    output piece_end_t         pend_o,
    input  logic               pend_ready_i,
    output logic               drop_valid_o,
    output rpt_drop_t          drop_o,
    input  logic               drop_ready_i
);

  (* anyseq *) logic [2:0] free_disc_count;
  (* anyseq *) logic free_resp_valid;
  (* anyseq *) tenant_t free_resp_tenant;
  (* anyseq *) logic free_resp_ok_valid;
  (* anyseq *) logic [4:0] free_resp_ok_beats;
  (* anyseq *) logic free_resp_pop;
  (* anyseq *) logic free_fail_issue;
  (* anyseq *) logic free_mark_ready;
  (* anyseq *) logic [2:0] free_mark_count;
  (* anyseq *) logic free_pend_valid;
  (* anyseq *) piece_end_t free_pend;
  (* anyseq *) logic free_drop_valid;
  (* anyseq *) rpt_drop_t free_drop;

  assign disc_drop_count_o = free_disc_count;
  assign resp_valid_o      = free_resp_valid;
  assign resp_tenant_o     = free_resp_tenant;
  assign resp_ok_valid_o   = free_resp_ok_valid;
  assign resp_ok_beats_o   = free_resp_ok_beats;
  assign resp_pop_o        = free_resp_pop;
  assign fail_issue_o      = free_fail_issue;
  assign mark_ready_o      = free_mark_ready;
  assign mark_count_o      = free_mark_count;
  assign pend_valid_o      = free_pend_valid;
  assign pend_o            = free_pend;
  assign drop_valid_o      = free_drop_valid;
  assign drop_o            = free_drop;

endmodule
