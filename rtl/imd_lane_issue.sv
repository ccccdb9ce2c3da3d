// Rule-memory candidate selection of a lane, oldest ready context first.
module imd_lane_issue
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    localparam int unsigned NumCtx = Cfg.NumCtx,
    localparam int unsigned HalfW = $clog2(Cfg.NumBanks) + 1,
    localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0] ready_i,  // has a read to offer
    input logic [NumCtx-1:0] root_ready_i,  // at the root, needs a pass without a read
    input logic [NumCtx-1:0] enter_i,  // joins the age order as the youngest
    input logic [NumCtx-1:0] next_ready_i,  // offered from NEXT, already the youngest
    input logic [HalfW-1:0] half_i[NumCtx],
    input line_t line_i[NumCtx],
    input line_t base_i[NumCtx],
    input line_t limit_i[NumCtx],
    input tenant_t tenant_i[NumCtx],
    input logic [Cfg.NumTenants-1:0] tenant_debt_i,  // reads held back
    output rm_req_t rm_req_o[CandPerLane],
    input logic [CandPerLane-1:0] rm_gnt_i,
    output logic [NumCtx-1:0] offer_o,
    output logic [NumCtx-1:0] denied_o,  // offered three cycles ago and not granted
    output logic pass_valid_o,  // reaches RANK1 three cycles later
    output ctx_t pass_ctx_o,
    output logic pass_inject_o
);

  localparam int unsigned RankW = $clog2(NumCtx + 1);
  localparam int unsigned RootWaitMax = 3;

  logic [     NumCtx-1:0] older_q       [     NumCtx];  // older_q[i][j]: i became ready before j
  logic [     NumCtx-1:0] older         [     NumCtx];  // as seen by this cycle's offers
  logic [     NumCtx-1:0] debt_q;  // context's tenant has its reads held back
  logic [     NumCtx-1:0] offer_ready;
  logic [     NumCtx-1:0] blocked;
  logic [     NumCtx-1:0] eligible;
  logic [      RankW-1:0] rank          [     NumCtx];
  logic                   suppress;
  logic [            1:0] root_wait_q;
  logic [     NumCtx-1:0] root_oldest;

  logic [CandPerLane-1:0] slot_valid;
  ctx_t                   slot_ctx      [CandPerLane];
  logic [CandPerLane-1:0] slot_valid_q1;
  ctx_t                   slot_ctx_q1   [CandPerLane];
  logic [CandPerLane-1:0] slot_valid_q2;
  ctx_t                   slot_ctx_q2   [CandPerLane];
  logic [CandPerLane-1:0] slot_valid_q3;
  ctx_t                   slot_ctx_q3   [CandPerLane];
  logic [     NumCtx-1:0] pick_q1       [CandPerLane];
  logic [     NumCtx-1:0] pick_q2       [CandPerLane];
  logic [     NumCtx-1:0] pick_q3       [CandPerLane];  // one-hot, for the denial
  logic [CandPerLane-1:0] granted;

  // READ HOLD
  // The hold is taken one cycle late per context, so the tenant decode is
  // off the offer path. A held context stays ready and keeps its age.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debt_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        debt_q[i] <= (32'(tenant_i[i]) < Cfg.NumTenants) && tenant_debt_i[TenIdxW'(tenant_i[i])];
      end
    end
  end

  assign offer_ready = ready_i & ~debt_q;

  // ELIGIBILITY
  // A context offered from NEXT enters the age order at the end of the
  // cycle, but is already the youngest for its first offer. A context yields
  // to an older ready context on the same bank half, so at most one candidate
  // per half is offered.
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      for (int unsigned j = 0; j < NumCtx; j++) begin
        older[i][j] = (older_q[i][j] && !next_ready_i[i]) || (next_ready_i[j] && (i != j));
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      blocked[i] = 1'b0;
      for (int unsigned j = 0; j < NumCtx; j++) begin
        if (offer_ready[j] && older[j][i] && (half_i[j] == half_i[i])) begin
          blocked[i] = 1'b1;
        end
      end
    end
    eligible = suppress ? '0 : (offer_ready & ~blocked);
  end

  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < NumCtx; j++) begin
        rank[i] = rank[i] + RankW'(eligible[j] && older[j][i]);
      end
    end
  end

  // CANDIDATES
  // Eligible ranks are distinct, so each slot picks its context one-hot and
  // the request fields are an AND-OR without an index decode.
  logic [NumCtx-1:0] pick[CandPerLane];

  always_comb begin
    offer_o = '0;
    for (int unsigned k = 0; k < CandPerLane; k++) begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        pick[k][i] = eligible[i] && (32'(rank[i]) == k);
      end
      offer_o = offer_o | pick[k];
    end
  end

  rm_req_t sel_req[CandPerLane];

  always_comb begin
    for (int unsigned k = 0; k < CandPerLane; k++) begin
      slot_valid[k] = |pick[k];
      slot_ctx[k]   = '0;
      sel_req[k]    = '0;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (pick[k][i]) begin
          slot_ctx[k]       = slot_ctx[k] | ctx_t'(i);
          sel_req[k].line   = sel_req[k].line | line_i[i];
          sel_req[k].base   = sel_req[k].base | base_i[i];
          sel_req[k].limit  = sel_req[k].limit | limit_i[i];
          sel_req[k].tenant = sel_req[k].tenant | tenant_i[i];
          sel_req[k].half   = sel_req[k].half | RmHalfW'(half_i[i]);
        end
      end
      sel_req[k].valid = slot_valid[k];
      sel_req[k].ctx   = slot_ctx[k];
    end
  end

  // REQUEST REGISTER
  // The requests leave the lane from flops, because the choice above and the
  // crossbar's first iteration do not fit in one cycle. The valid bits are
  // the first stage of the offer pipeline.
  rm_req_t req_q[CandPerLane];

  always_ff @(posedge clk_i) begin
    req_q <= sel_req;
  end

  always_comb begin
    for (int unsigned k = 0; k < CandPerLane; k++) begin
      rm_req_o[k]       = req_q[k];
      rm_req_o[k].valid = slot_valid_q1[k];
    end
  end

  // OFFER PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q1 <= '0;
      slot_valid_q2 <= '0;
      slot_valid_q3 <= '0;
      for (int unsigned k = 0; k < CandPerLane; k++) begin
        slot_ctx_q1[k] <= '0;
        slot_ctx_q2[k] <= '0;
        slot_ctx_q3[k] <= '0;
        pick_q1[k]     <= '0;
        pick_q2[k]     <= '0;
        pick_q3[k]     <= '0;
      end
    end else begin
      slot_valid_q1 <= slot_valid;
      slot_valid_q2 <= slot_valid_q1;
      slot_valid_q3 <= slot_valid_q2;
      slot_ctx_q1   <= slot_ctx;
      slot_ctx_q2   <= slot_ctx_q1;
      slot_ctx_q3   <= slot_ctx_q2;
      pick_q1       <= pick;
      pick_q2       <= pick_q1;
      pick_q3       <= pick_q2;
    end
  end

  assign granted = slot_valid_q3 & rm_gnt_i;

  // The offer is kept one-hot as well, so the grant meets no context decode
  // on its way to the next offer.
  always_comb begin
    denied_o = '0;
    for (int unsigned k = 0; k < CandPerLane; k++) begin
      denied_o = denied_o | (pick_q3[k] & {NumCtx{!rm_gnt_i[k]}});
    end
  end

  // ROOT PASSES
  // A context at the root steps without a read, so it takes the RANK1 slot of
  // a cycle whose offers won no grant. A root context that waits too long
  // suppresses one cycle of offers to make such a slot.
  always_comb begin
    for (int unsigned i = 0; i < NumCtx; i++) begin
      root_oldest[i] = root_ready_i[i];
      for (int unsigned j = 0; j < NumCtx; j++) begin
        if (root_ready_i[j] && older_q[j][i]) begin
          root_oldest[i] = 1'b0;
        end
      end
    end
  end

  assign suppress = (root_wait_q == 2'(RootWaitMax));

  always_comb begin
    pass_valid_o  = 1'b0;
    pass_ctx_o    = '0;
    pass_inject_o = 1'b0;
    for (int unsigned k = 0; k < CandPerLane; k++) begin
      if (granted[k]) begin
        pass_valid_o = 1'b1;
        pass_ctx_o   = slot_ctx_q3[k];
      end
    end
    if (!pass_valid_o && (root_ready_i != '0)) begin
      pass_valid_o  = 1'b1;
      pass_inject_o = 1'b1;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (root_oldest[i]) begin
          pass_ctx_o = ctx_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_wait_q <= '0;
    end else if (pass_inject_o || suppress || (root_ready_i == '0)) begin
      root_wait_q <= '0;
    end else begin
      root_wait_q <= root_wait_q + 2'd1;
    end
  end

  // AGE ORDER
  // Contexts entering together are ordered by index.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        for (int unsigned j = 0; j < NumCtx; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        for (int unsigned j = 0; j < NumCtx; j++) begin
          if (i == j) begin
            older_q[i][j] <= 1'b0;
          end else if (enter_i[i] && enter_i[j]) begin
            older_q[i][j] <= (i < j);
          end else if (enter_i[i]) begin
            older_q[i][j] <= 1'b0;
          end else if (enter_i[j]) begin
            older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_grant_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(granted))
  else $error("imd_lane_issue: more than one grant in a cycle");

  grant_only_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rm_gnt_i & ~slot_valid_q3) == '0)
  else $error("imd_lane_issue: grant for a slot that was not offered");

  offered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (offer_o & ~ready_i) == '0);

  // The crossbar's grant bound counts on the oldest ready context being
  // candidate 0 whenever offers are not held back.
  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx_sva
    logic older_ready;
    always_comb begin
      older_ready = 1'b0;
      for (int unsigned j = 0; j < NumCtx; j++) begin
        older_ready = older_ready | (offer_ready[j] && older[j][i]);
      end
    end
    oldest_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(offer_ready[i] && !older_ready && !suppress) || pick[0][i]);
  end

  root_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_i & root_ready_i) == '0);

  age_antisymmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    older_q[0][NumCtx-1] != older_q[NumCtx-1][0]);
`endif

endmodule
