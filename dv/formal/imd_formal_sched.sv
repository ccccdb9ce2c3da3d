// Proof harness of the tenant scheduler with two lanes of two contexts.
module imd_formal_sched
  import imd_pkg::*;
#(
    parameter int unsigned Tenants = 2,
    parameter int unsigned Pieces = 4,
    parameter imd_cfg_t Cfg = '{
        NumLanes: 2,
        NumCtx: 2,
        NumBanks: 2,
        NumTenants: Tenants,
        NumFlows: 16,
        NumBlocks: 16,
        NumRecords: Pieces,
        NumPieces: Pieces,
        RptQueueDepth: 4,
        MaxSegBytes: 9216,
        GenW: 8,
        EpochW: 8
    },
    localparam int unsigned TenIdxW = clog2_min1(Tenants),
    localparam int unsigned RecIdxW = $clog2(Pieces)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [        2:0] ctx_min_i      [Tenants],
    input logic [        2:0] ctx_max_i      [Tenants],
    input logic [        1:0] quantum_i      [Tenants],
    input logic [Tenants-1:0] tenant_stop_i,
    input logic [Tenants-1:0] tenant_reset_i,
    input logic               sp_valid_i,
    input logic [TenIdxW-1:0] sp_tenant_i,
    input logic [RecIdxW-1:0] sp_rec_i,
    input logic               sp_park_i,
    input logic [        1:0] sp_start_i,
    input logic               sp_gap_i,
    input logic               sp_old_i,  // admitted a generation back
    input logic               sgo_valid_i,
    input logic [TenIdxW-1:0] sgo_tenant_i,
    input logic [RecIdxW-1:0] sgo_rec_i,
    input logic [        1:0] sgo_state_i,
    input logic               sgo_gap_i,
    input logic               charge_valid_i [      2],
    input logic [TenIdxW-1:0] charge_tenant_i[      2],
    input logic [        1:0] charge_reads_i [      2],
    input logic               charge_free_i  [      2]
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumRecords = Cfg.NumRecords;
  localparam int unsigned CountW = $clog2(Cfg.NumCtx + 1);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // TENANT RESETS
  // Generations move on in the cycle after each reset pulse, as in ingress.
  rgen_t tenant_rgen[NumTenants];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        tenant_rgen[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        tenant_rgen[t] <= tenant_rgen[t] + rgen_t'(tenant_reset_i[t]);
      end
    end
  end

  // INPUTS
  // Only the fields the scheduler decides on are free. The rest stay zero.
  tenant_cfg_t  tenant_cfg[NumTenants];
  slot_info_t   slot_info [NumTenants] [2];
  sched_piece_t sp;
  state_go_t    sgo;
  charge_t      charge    [  NumLanes];

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      tenant_cfg[t]              = '0;
      tenant_cfg[t].ctx_min      = 8'(ctx_min_i[t]);
      tenant_cfg[t].ctx_max      = 8'(ctx_max_i[t]);
      tenant_cfg[t].read_quantum = 16'(quantum_i[t]);
      slot_info[t][0]            = '0;
      slot_info[t][1]            = '0;
    end
    sp                  = '0;
    sp.piece.tenant     = tenant_t'(sp_tenant_i);
    sp.piece.rec        = rec_t'(sp_rec_i);
    sp.piece.start.line = line_t'(sp_start_i);
    sp.piece.gap        = sp_gap_i;
    sp.piece.rgen       = tenant_rgen[TenIdxW'(sp_tenant_i)] - rgen_t'(sp_old_i);
    sp.park             = sp_park_i;
    sgo                 = '0;
    sgo.tenant          = tenant_t'(sgo_tenant_i);
    sgo.rec             = rec_t'(sgo_rec_i);
    sgo.state.line      = line_t'(sgo_state_i);
    sgo.gap             = sgo_gap_i;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      charge[l]          = '0;
      charge[l].tenant   = tenant_t'(charge_tenant_i[l]);
      charge[l].reads    = 9'(charge_reads_i[l]);
      charge[l].ctx_free = charge_free_i[l];
    end
  end

  // LANES
  // Each lane counts the contexts of each tenant. A lane is ready while it
  // has a free context, and a charge names a tenant with a context on it.
  logic                   dispatch_valid[NumLanes];
  dispatch_t              dispatch      [NumLanes];
  logic                   lane_ready    [NumLanes];
  logic      [    CtxW:0] lane_busy     [NumLanes];
  logic                   charge_ready  [NumLanes];
  logic      [CountW-1:0] ctx_q         [NumLanes] [NumTenants];

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic [CountW-1:0] busy;

    always_comb begin
      busy = '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        busy += ctx_q[l][t];
      end
      lane_ready[l] = 32'(busy) < Cfg.NumCtx;
      lane_busy[l]  = (CtxW + 1)'(busy);
      assume (32'(charge_tenant_i[l]) < NumTenants);
      assume (!charge_valid_i[l] || (ctx_q[l][charge_tenant_i[l]] != '0));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          ctx_q[l][t] <= '0;
        end
      end else begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          ctx_q[l][t] <= ctx_q[l][t]
              + CountW'(dispatch_valid[l] && (32'(dispatch[l].piece.tenant) == t))
              - CountW'(charge_valid_i[l] && charge_ready[l] && charge_free_i[l]
                        && (32'(charge_tenant_i[l]) == t));
        end
      end
    end

    lane_not_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !dispatch_valid[l] || lane_ready[l]);
  end

  // FLOW STORE
  // Pieces name a configured tenant, and a record is parked once at a time.
  // A hand-off names the tenant of its record's piece, which may be parked
  // after the hand-off was sent. The port holds one hand-off at a time, and
  // sgo_ready high in a later cycle shows that it has been taken on, so the
  // record can be parked again only after that.
  logic [NumRecords-1:0] rec_parked_q;
  logic [   TenIdxW-1:0] rec_tenant_q [NumRecords];
  logic                  go_open_q;  // hand-off taken by the port, not yet on
  logic                  go_matched_q;  // its piece is parked
  logic [   RecIdxW-1:0] go_rec_q;
  logic [   TenIdxW-1:0] go_tenant_q;
  logic                  go_pending;
  logic                  park_take;
  logic                  go_take;
  logic                  sp_ready;
  logic                  sgo_ready;

  assign go_pending = go_open_q && !sgo_ready;
  assign park_take  = sp_valid_i && sp_ready && sp_park_i;
  assign go_take    = sgo_valid_i && sgo_ready;

  always_comb begin
    assume (32'(sp_tenant_i) < NumTenants);
    assume (32'(sgo_tenant_i) < NumTenants);
    assume (!(sp_valid_i && sp_park_i) || !rec_parked_q[sp_rec_i]);
    assume (!(sp_valid_i && sp_park_i && go_pending && (go_rec_q == sp_rec_i)) || !go_matched_q);
    assume (!(sp_valid_i && sp_park_i && go_pending && (go_rec_q == sp_rec_i))
            || (sp_tenant_i == go_tenant_q));
    assume (!(sgo_valid_i && rec_parked_q[sgo_rec_i]) || (sgo_tenant_i == rec_tenant_q[sgo_rec_i]));
    assume (!(sgo_valid_i && sp_valid_i && sp_park_i && (sgo_rec_i == sp_rec_i))
            || (sgo_tenant_i == sp_tenant_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_parked_q <= '0;
      go_open_q    <= 1'b0;
      go_matched_q <= 1'b0;
      go_rec_q     <= '0;
      go_tenant_q  <= '0;
    end else begin
      if (go_open_q && sgo_ready) begin
        go_open_q <= 1'b0;
      end
      if (park_take) begin
        if (go_pending && (go_rec_q == sp_rec_i)) begin
          go_matched_q <= 1'b1;
        end else begin
          rec_parked_q[sp_rec_i] <= 1'b1;
        end
      end
      if (go_take) begin
        rec_parked_q[sgo_rec_i] <= 1'b0;
        go_open_q    <= 1'b1;
        go_matched_q <= rec_parked_q[sgo_rec_i] || (park_take && (sp_rec_i == sgo_rec_i));
        go_rec_q     <= sgo_rec_i;
        go_tenant_q  <= sgo_tenant_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_take) begin
      rec_tenant_q[sp_rec_i] <= sp_tenant_i;
    end
  end

  imd_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (),
      .tenant_cfg_i       (tenant_cfg),
      .tenant_stop_i      (tenant_stop_i),
      .tenant_reset_i     (tenant_reset_i),
      .tenant_rgen_i      (tenant_rgen),
      .slot_info_i        (slot_info),
      .sp_valid_i         (sp_valid_i),
      .sp_i               (sp),
      .sp_ready_o         (sp_ready),
      .sgo_valid_i        (sgo_valid_i),
      .sgo_i              (sgo),
      .sgo_ready_o        (sgo_ready),
      .disp_valid_o       (dispatch_valid),
      .disp_o             (dispatch),
      .disp_stale_o       (),
      .disp_ready_i       (lane_ready),
      .lane_busy_i        (lane_busy),
      .charge_valid_i     (charge_valid_i),
      .charge_i           (charge),
      .charge_ready_o     (charge_ready),
      .tenant_debt_o      (),
      .piece_free_valid_o (),
      .piece_free_tenant_o(),
      .read_count_valid_o (),
      .read_count_tenant_o(),
      .read_count_o       ()
  );

  // ROUND PROGRESS
  // A round ends at the latest in the cycle 2 * QuantumMax + 2 after the
  // last one, so a competing set that is wholly in debt waits at most
  // 2 * QuantumMax + 1 cycles. The waiting count starts again whenever a
  // tenant that competes has credit or none competes.
  localparam int unsigned QuantumMax = 3;  // two-bit quantum, 0 acts as 1
  localparam int unsigned RoundBound = 2 * QuantumMax + 1;

  logic       round_pending;
  logic [3:0] round_due_q;

  assign round_pending = (u_sched.want != '0) && ((u_sched.want & u_sched.credit) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_due_q <= '0;
    end else if (!round_pending || u_sched.refill) begin
      round_due_q <= '0;
    end else if (round_due_q != '1) begin
      round_due_q <= round_due_q + 1'b1;
    end
  end

  round_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(round_due_q) <= RoundBound);

endmodule
