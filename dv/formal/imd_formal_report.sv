// Proof harness of the report queues with two lanes, two tenants and four entries a tenant.
module imd_formal_report
  import imd_pkg::*;
#(
    parameter int unsigned NumLanes   = 2,
    parameter int unsigned NumTenants = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input tenant_cfg_t                   tenant_cfg_i     [NumTenants],
    input logic         [NumTenants-1:0] tenant_reset_i,
    input logic         [NumTenants-1:0] tail_write_i,
    input logic                          rpt_valid_i      [  NumLanes],
    input lane_rpt_t                     rpt_i            [  NumLanes],
    input logic                          rpt_more_i       [  NumLanes],
    input logic                          wr_req_ready_i,
    input logic                          wr_data_ready_i,
    input logic                          wr_done_valid_i,
    input dma_wr_done_t                  wr_done_i,
    input logic                          pend_ready_i,
    input logic                          drop_ready_i,
    input logic                          drop_done_valid_i,
    input rpt_drop_t                     drop_done_i
);

  localparam imd_cfg_t Cfg = '{
      NumLanes: NumLanes,
      NumCtx: 12,
      NumBanks: 2,
      NumTenants: NumTenants,
      NumFlows: 16,
      NumBlocks: 32,
      NumRecords: 16,
      NumPieces: 16,
      RptQueueDepth: 4,
      MaxSegBytes: 9216,
      GenW: 8,
      EpochW: 8
  };

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Lanes name configured tenants and offer an entry only while its tenant
  // was not held two cycles before, which is the lane's registered view of
  // the hold followed by its offer register. Everything else is free, and
  // the response and drop block is a black box, so its outputs are free as
  // well.
  logic [NumTenants-1:0] held;
  logic [NumTenants-1:0] held_q;
  logic [NumTenants-1:0] held_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      held_seen_q <= '0;
    end else begin
      held_q      <= held;
      held_seen_q <= held_q;
    end
  end

  for (genvar l = 0; l < Cfg.NumLanes; l++) begin : g_lane
    always_comb begin
      assume (32'(rpt_i[l].tenant) < Cfg.NumTenants);
      if (rpt_valid_i[l] && (rpt_i[l].kind == RptEntry)) begin
        assume (!held_seen_q[rpt_i[l].tenant[$clog2(NumTenants)-1:0]]);
      end
    end
  end

  imd_report #(
      .Cfg(Cfg)
  ) u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_cfg_i      (tenant_cfg_i),
      .tenant_reset_i    (tenant_reset_i),
      .tail_write_i      (tail_write_i),
      .tenant_held_o     (held),
      .tenant_wait_o     (),
      .tenant_drop_o     (),
      .rpt_valid_i       (rpt_valid_i),
      .rpt_i             (rpt_i),
      .rpt_more_i        (rpt_more_i),
      .rpt_take_o        (),
      .tenant_credit_o   (),
      .wr_req_valid_o    (),
      .wr_req_o          (),
      .wr_req_ready_i    (wr_req_ready_i),
      .wr_data_valid_o   (),
      .wr_data_o         (),
      .wr_data_last_o    (),
      .wr_data_ready_i   (wr_data_ready_i),
      .wr_done_valid_i   (wr_done_valid_i),
      .wr_done_i         (wr_done_i),
      .pend_valid_o      (),
      .pend_o            (),
      .pend_ready_i      (pend_ready_i),
      .drop_valid_o      (),
      .drop_o            (),
      .drop_ready_i      (drop_ready_i),
      .drop_done_valid_i (drop_done_valid_i),
      .drop_done_i       (drop_done_i),
      .acked_o           (),
      .ring_err_o        (),
      .ring_head_o       (),
      .rpt_count_valid_o (),
      .rpt_count_tenant_o()
  );

endmodule
