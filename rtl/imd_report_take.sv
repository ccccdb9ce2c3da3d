// Report collection from the lanes, weighted by tenant with a deficit in reports.
module imd_report_take
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] entry_block_i,  // entries of these tenants wait
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic mark_room_i,
    // lanes, registered offers and takes
    input logic rpt_valid_i[Cfg.NumLanes],
    input lane_rpt_t rpt_i[Cfg.NumLanes],
    input logic rpt_more_i[Cfg.NumLanes],  // lane holds another report of a tenant with credit
    output logic rpt_take_o[Cfg.NumLanes],
    output logic [Cfg.NumTenants-1:0] tenant_credit_o,  // lanes offer these tenants first
    // taken report or marker, one cycle after its take
    output logic take_valid_o,
    output lane_rpt_t take_o
);

  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned NumL = Cfg.NumLanes;
  localparam int unsigned TIdxW = clog2_min1(NumT);
  localparam int unsigned LIdxW = clog2_min1(NumL);
  // A take is charged the cycle after its grant, so a tenant can go below
  // zero. Every take is charged, also one made while its tenant has no
  // credit, down to a floor of two quanta and the charge lag below zero.
  localparam int unsigned DeficitW = 11;
  localparam int DeficitLag = 4;

  typedef logic [TIdxW-1:0] tidx_t;
  typedef logic signed [DeficitW-1:0] deficit_t;

  // Lanes are not taken from until the first cycle after reset has ended
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // LANE CHOICE
  // Lanes whose tenant has more than one quantum left go first, then lanes
  // whose tenant still has a positive deficit. Only when no such lane asks
  // is any asking lane taken, and the deficits are refilled. The first tier
  // spends the larger deficits early, while the lanes still offer every
  // tenant, so little credit is left to be clipped by the refill.
  // A lane taken in the last cycle is passed over, because its offer was
  // registered before it saw the take and may repeat the taken report.
  logic      [ NumT-1:0] credit_q;  // deficit above zero
  logic      [ NumT-1:0] surplus_q;  // deficit above one quantum
  logic      [ NumL-1:0] taken_q;
  logic      [ NumL-1:0] void_q;  // offer of the cycle before met its tenant's reset
  logic      [ NumL-1:0] lane_req;
  logic      [ NumL-1:0] lane_surplus;
  logic      [ NumL-1:0] lane_first;
  logic      [ NumL-1:0] lane_waits;  // passed over after a take, with credit
  logic      [ NumL-1:0] lane_stale;  // offer chosen on a credit view that has changed
  logic      [ NumL-1:0] arb_req;
  logic      [ NumL-1:0] lane_gnt;
  logic      [LIdxW-1:0] lane_idx;
  logic                  lane_any;
  logic                  refill;
  logic                  refill_q;
  logic      [      1:0] rise_q;  // refills of two and three cycles before
  logic                  take_valid_q;
  lane_rpt_t             take_q;

  always_comb begin
    for (int unsigned l = 0; l < NumL; l++) begin
      if (rpt_i[l].kind == RptMarker) begin
        lane_req[l] = live_q && rpt_valid_i[l] && !taken_q[l] && mark_room_i;
      end else begin
        lane_req[l] = live_q && rpt_valid_i[l] && !taken_q[l]
                      && !entry_block_i[tidx_t'(rpt_i[l].tenant)];
      end
      lane_surplus[l] = lane_req[l] && surplus_q[tidx_t'(rpt_i[l].tenant)];
      lane_first[l] = lane_req[l] && credit_q[tidx_t'(rpt_i[l].tenant)];
      lane_waits[l] = live_q && rpt_valid_i[l] && taken_q[l] && credit_q[tidx_t'(rpt_i[l].tenant)];
      lane_stale[l] = live_q && rpt_valid_i[l] && rpt_more_i[l]
                      && !credit_q[tidx_t'(rpt_i[l].tenant)];
      rpt_take_o[l] = taken_q[l] && !void_q[l];
    end
  end

  // An entry chosen in its tenant's reset cycle is dropped by its lane, so
  // its take is held back in the next cycle and nothing of it is counted
  // here. The pulse is registered per lane to keep it off the lane choice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      void_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumL; l++) begin
        void_q[l] <= (rpt_i[l].kind == RptEntry) && tenant_reset_i[tidx_t'(rpt_i[l].tenant)];
      end
    end
  end

  // A refill reaches the deficits two cycles after the round ends, so the
  // cycle after a refill starts no second one. A lane with credit that is
  // passed over after its take still counts as asking. Otherwise a tenant
  // alone on one lane would start a refill every second cycle.

  // The lanes choose their offers on the credit of two cycles before, so
  // the refill also waits while a lane offers a tenant without credit and
  // flags another report of a tenant with credit, and for two cycles after
  // a refill has reached the deficits. Otherwise a refill would clip the
  // credit of a tenant whose report a lane is about to offer.
  assign arb_req = (lane_surplus != '0) ? lane_surplus : (lane_first != '0) ? lane_first : lane_req;
  assign refill  = (lane_req != '0) && (lane_first == '0) && (lane_waits == '0)
                   && (lane_stale == '0) && !refill_q && (rise_q == '0);

  imd_rr_arb #(
      .N(NumL)
  ) u_lane_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (arb_req),
      .accept_i(1'b1),
      .gnt_o   (lane_gnt),
      .idx_o   (lane_idx),
      .valid_o (lane_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      take_valid_q <= 1'b0;
      take_q       <= '0;
      refill_q     <= 1'b0;
      rise_q       <= '0;
    end else begin
      taken_q      <= lane_gnt;
      take_valid_q <= lane_any;
      if (lane_any) begin
        take_q <= rpt_i[lane_idx];
      end
      refill_q <= refill;
      rise_q   <= {rise_q[0], refill_q};
    end
  end

  assign take_valid_o    = take_valid_q && ((taken_q & void_q) == '0);
  assign tenant_credit_o = credit_q;
  assign take_o          = take_q;

  // DEFICITS
  // Every taken report costs its tenant one. A refill adds twice each
  // tenant's quantum and clips the deficit there, which is all that an idle
  // tenant keeps. A refill reaches the choice two cycles after it starts, so
  // with a quantum of one a single quantum would fall behind the takes in
  // between. Markers are weighed like reports but cost nothing. Takes
  // without credit are charged in full down to the floor, so a tenant on
  // many lanes pays for the takes it gets while a tenant alone on one lane
  // is passed over after its take.
  logic  charge_valid;
  tidx_t charge_tenant;

  assign charge_valid  = take_valid_o && (take_q.kind == RptEntry);
  assign charge_tenant = tidx_t'(take_q.tenant);

  for (genvar t = 0; t < NumT; t++) begin : g_deficit
    deficit_t deficit_q;
    deficit_t quantum;
    deficit_t refill_amount;
    deficit_t floor;
    deficit_t topped;
    deficit_t deficit_raw;
    deficit_t deficit_next;
    logic     charge;

    assign quantum = (tenant_cfg_i[t].rpt_quantum == 8'd0) ? deficit_t'(1)
                   : deficit_t'({2'b00, tenant_cfg_i[t].rpt_quantum});
    assign refill_amount = quantum <<< 1;
    assign floor = -refill_amount - deficit_t'(DeficitLag);
    assign topped = (deficit_q + refill_amount > refill_amount) ? refill_amount
                  : deficit_q + refill_amount;
    assign charge = charge_valid && (32'(charge_tenant) == t);
    assign deficit_raw = (refill_q ? topped : deficit_q) - deficit_t'(charge);
    assign deficit_next = (deficit_raw < floor) ? floor : deficit_raw;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deficit_q    <= '0;
        credit_q[t]  <= 1'b0;
        surplus_q[t] <= 1'b0;
      end else begin
        deficit_q    <= deficit_next;
        credit_q[t]  <= (deficit_next > deficit_t'(0));
        surplus_q[t] <= (deficit_next > quantum);
      end
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    deficit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      deficit_q <= deficit_t'(510) && deficit_q >= -deficit_t'(510 + DeficitLag));
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_gnt & (lane_gnt - 1'b1)) == '0);
  take_not_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_gnt & taken_q) == '0);
  take_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (taken_q != '0) == take_valid_q);
  // No entry is taken whose tenant was reset in the cycle of its choice
  logic [NumT-1:0] reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= '0;
    end else begin
      reset_seen_q <= tenant_reset_i;
    end
  end

  void_at_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take_valid_o || (take_o.kind != RptEntry) || !reset_seen_q[tidx_t'(take_o.tenant)])
  else $error("imd_report_take: entry of tenant %0d taken after its reset cycle", take_o.tenant);
  take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lane_any || (rpt_valid_i[lane_idx] && lane_req[lane_idx]));
  lane_tenant_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lane_any || (32'(rpt_i[lane_idx].tenant) < NumT));
  first_served_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_first == '0) || ((lane_gnt & lane_first) != '0));
  surplus_served_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_surplus == '0) || ((lane_gnt & lane_surplus) != '0));
  take_every_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_req == '0) || lane_any)
  else $error("imd_report_take: a lane asks and nothing is taken");

  // Entries of other lanes taken while an eligible lane waits. Every other
  // lane's tenant takes at most its quantum and the charge lag before the
  // round ends, and the round-robin pointer reaches the lane within NumL
  // rounds. Markers cost their tenant nothing, so they are not counted and
  // their rate is bounded by the lanes' pieces instead. The largest quantum
  // since reset is used because a deficit can outlive a lowered quantum.
  localparam int unsigned RptWaitW = 20;

  logic [ 7:0] quantum_max_q;
  logic [ 7:0] quantum_max;
  logic [31:0] rpt_wait_max;

  always_comb begin
    quantum_max = quantum_max_q;
    for (int unsigned t = 0; t < NumT; t++) begin
      if (tenant_cfg_i[t].rpt_quantum > quantum_max) begin
        quantum_max = tenant_cfg_i[t].rpt_quantum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_max_q <= 8'd1;
    end else begin
      quantum_max_q <= quantum_max;
    end
  end

  assign rpt_wait_max = NumL * ((NumL - 1) * (32'(quantum_max_q) + 2) + 3);

  logic other_entry;

  assign other_entry = lane_any && (rpt_i[lane_idx].kind == RptEntry);

  for (genvar l = 0; l < NumL; l++) begin : g_wait
    logic [RptWaitW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!lane_req[l] || lane_gnt[l]) begin
        wait_q <= '0;
      end else if (other_entry && (32'(wait_q) <= rpt_wait_max)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    take_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) <= rpt_wait_max)
    else $error("imd_report_take: lane %0d passed over for %0d entries", l, wait_q);
  end
`endif

endmodule
