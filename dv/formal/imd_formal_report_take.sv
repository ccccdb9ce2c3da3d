// Proof harness of report collection with two lanes and two tenants.
module imd_formal_report_take
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = '{
        NumLanes: 2,
        NumCtx: 12,
        NumBanks: 2,
        NumTenants: 2,
        NumFlows: 16,
        NumBlocks: 32,
        NumRecords: 16,
        NumPieces: 16,
        RptQueueDepth: 4,
        MaxSegBytes: 9216,
        GenW: 8,
        EpochW: 8
    }
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input tenant_cfg_t                      tenant_cfg_i [Cfg.NumTenants],
    input logic        [Cfg.NumTenants-1:0] entry_block_i,
    input logic        [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic                             mark_room_i,
    input logic                             rpt_valid_i  [  Cfg.NumLanes],
    input lane_rpt_t                        rpt_i        [  Cfg.NumLanes],
    input logic                             rpt_more_i   [  Cfg.NumLanes]
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // LANE SIDE
  // The take answers the offer of the cycle before. A lane that was not
  // taken keeps its report, and every lane names a configured tenant. In the
  // cycle after a take the lane's offer is free, because it cannot be taken.
  logic      rpt_take[Cfg.NumLanes];
  logic      offered_q[Cfg.NumLanes];
  rpt_kind_e kind_q   [Cfg.NumLanes];
  tenant_t   tenant_q [Cfg.NumLanes];

  for (genvar l = 0; l < Cfg.NumLanes; l++) begin : g_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offered_q[l] <= 1'b0;
      end else begin
        offered_q[l] <= rpt_valid_i[l];
      end
    end

    always_ff @(posedge clk_i) begin
      kind_q[l]   <= rpt_i[l].kind;
      tenant_q[l] <= rpt_i[l].tenant;
    end

    always_comb begin
      if (offered_q[l] && !rpt_take[l]) begin
        assume (rpt_valid_i[l] && (rpt_i[l].kind == kind_q[l]) && (rpt_i[l].tenant == tenant_q[l]));
      end
      assume (32'(rpt_i[l].tenant) < Cfg.NumTenants);
    end
  end

  // TENANT SIDE
  // Quanta are kept small so that the wait bound is within reach of the
  // proof. They can still change at any cycle.
  for (genvar t = 0; t < Cfg.NumTenants; t++) begin : g_tenant
    always_comb begin
      assume (tenant_cfg_i[t].rpt_quantum <= 8'd2);
    end
  end

  imd_report_take #(
      .Cfg(Cfg)
  ) u_take (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tenant_cfg_i (tenant_cfg_i),
      .entry_block_i(entry_block_i),
      .tenant_reset_i(tenant_reset_i),
      .mark_room_i  (mark_room_i),
      .rpt_valid_i  (rpt_valid_i),
      .rpt_i        (rpt_i),
      .rpt_more_i   (rpt_more_i),
      .rpt_take_o   (rpt_take),
      .tenant_credit_o(),
      .take_valid_o (),
      .take_o       ()
  );

endmodule
