// Tenant generations, open-flow counts and tenant resets of the flow context store.
module imd_flowctx_gen
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter int unsigned FlowCntW = 15
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic reset_slot_i,  // the one cycle of a frame where a reset may apply
    input logic count_i,  // header op computes
    input tenant_t count_tenant_i,
    input logic flow_inc_i,
    input logic flow_dec_i,
    input logic sweep_first_i,  // sweep pass starts
    input logic sweep_last_i,  // sweep pass ends
    output logic [Cfg.GenW-1:0] cur_gen_o[Cfg.NumTenants],
    output logic [FlowCntW-1:0] flows_o[Cfg.NumTenants],  // open flows
    output logic reset_blocked_o
);

  localparam int unsigned NumTenants = Cfg.NumTenants;

  typedef logic [Cfg.GenW-1:0] gen_t;

  gen_t                  oldest_q     [NumTenants];  // oldest generation a context may hold
  gen_t                  snap_q       [NumTenants];  // generations at the start of the sweep pass
  logic [NumTenants-1:0] reset_pend_q;
  logic [NumTenants-1:0] reset_apply;

  // A reset waits while the next generation number could still be held by a
  // context that the sweep has not closed.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      reset_apply[t] = (reset_pend_q[t] || tenant_reset_i[t]) && reset_slot_i
                       && (gen_t'(cur_gen_o[t] + 1'b1) != oldest_q[t]);
    end
  end

  assign reset_blocked_o = (reset_pend_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_pend_q <= '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        cur_gen_o[t] <= '0;
        oldest_q[t]  <= '0;
        snap_q[t]    <= '0;
        flows_o[t]   <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        reset_pend_q[t] <= (reset_pend_q[t] || tenant_reset_i[t]) && !reset_apply[t];
        if (reset_apply[t]) begin
          cur_gen_o[t] <= cur_gen_o[t] + 1'b1;
          flows_o[t]   <= '0;
        end else if (count_i && (count_tenant_i == tenant_t'(t))) begin
          flows_o[t] <= flows_o[t] + FlowCntW'(flow_inc_i) - FlowCntW'(flow_dec_i);
        end
        if (sweep_first_i) begin
          snap_q[t] <= cur_gen_o[t];
        end
        if (sweep_last_i) begin
          oldest_q[t] <= snap_q[t];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  count_outside_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_i |-> !reset_slot_i);
`endif

endmodule
