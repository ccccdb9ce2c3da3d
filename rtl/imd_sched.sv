// Tenant scheduler: per-tenant piece queues, context limits, read deficits and lane dispatch.
module imd_sched
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    output logic                              init_done_o,
    input  tenant_cfg_t                       tenant_cfg_i       [Cfg.NumTenants],
    input  logic         [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic         [Cfg.NumTenants-1:0] tenant_reset_i,
    input  rgen_t                             tenant_rgen_i      [Cfg.NumTenants],
    input  slot_info_t                        slot_info_i        [Cfg.NumTenants][2],
    // from the flow store
    input  logic                              sp_valid_i,
    input  sched_piece_t                      sp_i,
    output logic                              sp_ready_o,
    input  logic                              sgo_valid_i,
    input  state_go_t                         sgo_i,
    output logic                              sgo_ready_o,
    // to the lanes
    output logic                              disp_valid_o       [  Cfg.NumLanes],
    output dispatch_t                         disp_o             [  Cfg.NumLanes],
    output logic                              disp_stale_o       [  Cfg.NumLanes],
    input  logic                              disp_ready_i       [  Cfg.NumLanes],
    input  logic         [            CtxW:0] lane_busy_i        [  Cfg.NumLanes],
    input  logic                              charge_valid_i     [  Cfg.NumLanes],
    input  charge_t                           charge_i           [  Cfg.NumLanes],
    output logic                              charge_ready_o     [  Cfg.NumLanes],
    output logic         [Cfg.NumTenants-1:0] tenant_debt_o,       // reads held back
    // piece records back to ingress
    output logic                              piece_free_valid_o,
    output tenant_t                           piece_free_tenant_o,
    // counters
    output logic                              read_count_valid_o,
    output tenant_t                           read_count_tenant_o,
    output logic         [               8:0] read_count_o
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumPieces = Cfg.NumPieces;
  localparam int unsigned NumRecords = Cfg.NumRecords;
  localparam int unsigned TotalCtx = Cfg.NumLanes * Cfg.NumCtx;
  localparam int unsigned EntryW = $clog2(NumPieces);
  localparam int unsigned TenIdxW = clog2_min1(NumTenants);
  localparam int unsigned LaneIdxW = clog2_min1(NumLanes);
  localparam int unsigned RecIdxW = $clog2(NumRecords);
  localparam int unsigned QCountW = EntryW + 1;
  localparam int unsigned HeldW = $clog2(TotalCtx + 1);
  localparam int unsigned LimitW = (HeldW > 8) ? HeldW + 1 : 9;
  localparam int unsigned ResW = $clog2(NumTenants * TotalCtx + 1);
  localparam int unsigned ResParts = 8;
  localparam int unsigned DefW = 24;  // read credit, signed
  // Cycles without a charge before a tenant counts as idle. A context
  // charges every 32 reads, which takes about 440 cycles at its share of the
  // reads when every context of the pool reads, so a tenant with few
  // contexts still counts as reading.
  localparam int unsigned ReadIdle = 512;
  // A tenant's reads are held back at 2^HoldQuanta quanta of debt. The
  // deficit trails the reads by up to 31 per held context, so a hold at one
  // quantum would pause tenants that are not ahead of their share.
  localparam int unsigned HoldQuanta = 3;
  localparam int unsigned ReadClipQuanta = 3;  // credit kept by a tenant whose contexts read
  // A round waits for a reading tenant whose quantum would be clipped, for
  // up to 2^RoundWaitShift cycles per read of its quantum since the last
  // round, so a reading tenant is counted as reading at half a line per cycle.
  localparam int unsigned RoundWaitShift = 1;
  localparam int unsigned RoundAgeW = 16 + RoundWaitShift;
  // The reservation sum is two cycles old when it is used. One dispatch
  // and two releases can happen in that time, so lending keeps two contexts
  // in hand to stay inside every minimum.
  localparam int unsigned LendMargin = 2;

  typedef logic [EntryW-1:0] entry_t;

  typedef struct packed {
    ac_state_t state;
    logic      gap;
  } start_t;

  typedef struct packed {
    logic   moving;  // in its second dispatch cycle
    entry_t entry;
  } head_pick_t;

  // ENTRY ALLOCATION
  // Entries are handed out from a counter after reset and from the free
  // list once every entry has been used, so no sweep is needed.
  logic   [QCountW-1:0] fresh_q;
  entry_t               fl_rd_ptr_q;
  entry_t               fl_wr_ptr_q;
  logic   [QCountW-1:0] fl_count_q;
  logic                 fl_read_q;
  logic                 pf_valid_q;
  entry_t               pf_entry_q;
  entry_t               fl_rdata;
  logic                 fl_push;
  entry_t               fl_push_entry;
  logic                 alloc_valid;
  entry_t               alloc_entry;
  logic                 alloc_take;
  logic                 fl_read;

  assign alloc_valid = (fresh_q != QCountW'(NumPieces)) || pf_valid_q;
  assign alloc_entry = (fresh_q != QCountW'(NumPieces)) ? entry_t'(fresh_q) : pf_entry_q;
  assign fl_read     = !fl_read_q && (fl_count_q != '0)
                    && (!pf_valid_q || (alloc_take && (fresh_q == QCountW'(NumPieces))));
  assign init_done_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q     <= '0;
      fl_rd_ptr_q <= '0;
      fl_wr_ptr_q <= '0;
      fl_count_q  <= '0;
      fl_read_q   <= 1'b0;
      pf_valid_q  <= 1'b0;
      pf_entry_q  <= '0;
    end else begin
      if (alloc_take && (fresh_q != QCountW'(NumPieces))) begin
        fresh_q <= fresh_q + 1'b1;
      end
      fl_read_q <= fl_read;
      if (fl_read) begin
        fl_rd_ptr_q <= fl_rd_ptr_q + 1'b1;
      end
      if (fl_push) begin
        fl_wr_ptr_q <= fl_wr_ptr_q + 1'b1;
      end
      fl_count_q <= fl_count_q + QCountW'(fl_push) - QCountW'(fl_read);
      if (fl_read_q) begin
        pf_valid_q <= 1'b1;
        pf_entry_q <= fl_rdata;
      end else if (alloc_take && (fresh_q == QCountW'(NumPieces))) begin
        pf_valid_q <= 1'b0;
      end
    end
  end

  imd_ram_1r1w #(
      .Depth(NumPieces),
      .Width(EntryW)
  ) u_free_list (
      .clk_i  (clk_i),
      .we_i   (fl_push),
      .waddr_i(fl_wr_ptr_q),
      .wdata_i(fl_push_entry),
      .re_i   (fl_read),
      .raddr_i(fl_rd_ptr_q),
      .rdata_o(fl_rdata)
  );

  // PIECE STORE
  // Writes to the piece and start stores are registered, and the read
  // address comes straight from a register, because every address bit drives
  // a few dozen macro pins. A write lands one cycle late, which no read can
  // see: the earliest dequeue of an entry comes two cycles after its write.
  logic   piece_we;
  entry_t piece_waddr;
  piece_t piece_wdata;
  logic   piece_we_q;
  entry_t piece_waddr_q;
  piece_t piece_wdata_q;
  logic   piece_re;
  entry_t piece_raddr;
  piece_t piece_rdata;
  logic   start_we;
  entry_t start_waddr;
  start_t start_wdata;
  logic   start_we_q;
  entry_t start_waddr_q;
  start_t start_wdata_q;
  start_t start_rdata;
  entry_t next_rdata;
  logic   next_we;
  entry_t next_waddr;
  entry_t next_wdata;

  imd_ram_1r1w #(
      .Depth(NumPieces),
      .Width($bits(piece_t))
  ) u_piece_ram (
      .clk_i  (clk_i),
      .we_i   (piece_we_q),
      .waddr_i(piece_waddr_q),
      .wdata_i(piece_wdata_q),
      .re_i   (piece_re),
      .raddr_i(piece_raddr),
      .rdata_o(piece_rdata)
  );

  imd_ram_1r1w #(
      .Depth(NumPieces),
      .Width($bits(start_t))
  ) u_start_ram (
      .clk_i  (clk_i),
      .we_i   (start_we_q),
      .waddr_i(start_waddr_q),
      .wdata_i(start_wdata_q),
      .re_i   (piece_re),
      .raddr_i(piece_raddr),
      .rdata_o(start_rdata)
  );

  imd_ram_1r1w #(
      .Depth(NumPieces),
      .Width(EntryW)
  ) u_next_ram (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (piece_re),
      .raddr_i(piece_raddr),
      .rdata_o(next_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_we_q    <= 1'b0;
      piece_waddr_q <= '0;
      start_we_q    <= 1'b0;
      start_waddr_q <= '0;
    end else begin
      piece_we_q    <= piece_we;
      piece_waddr_q <= piece_waddr;
      start_we_q    <= start_we;
      start_waddr_q <= start_waddr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (piece_we) begin
      piece_wdata_q <= piece_wdata;
    end
    if (start_we) begin
      start_wdata_q <= start_wdata;
    end
  end

  // No port takes a transfer before the first cycle out of reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // STATE HAND-OFF SKID
  // sgo_ready_o comes straight from a register, so that no path runs from
  // the flow store through the parked lookup and back. A hand-off that is
  // not taken in the cycle it arrives waits in the skid and is taken from
  // there, so the takes fall in the same cycles as without the skid.
  logic      sgo_ready_q;
  logic      sgo_held_q;
  state_go_t sgo_held_data_q;
  logic      go_valid;
  // the discard flag is not used here
  // verilator lint_off UNUSEDSIGNAL
  state_go_t go;
  // verilator lint_on UNUSEDSIGNAL

  assign sgo_ready_o = sgo_ready_q;
  assign go_valid    = sgo_held_q || (sgo_valid_i && sgo_ready_q);
  assign go          = sgo_held_q ? sgo_held_data_q : sgo_i;

  // PARKED PIECES
  logic   [NumRecords-1:0] parked_q;
  logic                    park_we;
  logic   [   RecIdxW-1:0] park_waddr;
  logic                    park_re;
  entry_t                  park_rdata;

  imd_ram_1r1w #(
      .Depth(NumRecords),
      .Width(EntryW)
  ) u_park_ram (
      .clk_i  (clk_i),
      .we_i   (park_we),
      .waddr_i(park_waddr),
      .wdata_i(alloc_entry),
      .re_i   (park_re),
      .raddr_i(RecIdxW'(go.rec)),
      .rdata_o(park_rdata)
  );

  // ENQUEUE
  // A state hand-off reads the parked entry in its first cycle and
  // enqueues it in the second, which has priority over a new piece.
  logic                 sgo_stage_q;
  logic   [TenIdxW-1:0] sgo_tenant_q;
  start_t               sgo_start_q;
  logic                 sp_take;
  logic                 sgo_take;
  logic                 enq_valid;
  logic   [TenIdxW-1:0] enq_tenant;
  entry_t               enq_entry;

  assign sgo_take    = go_valid && !sgo_stage_q && parked_q[RecIdxW'(go.rec)];
  assign sp_ready_o  = active_q && alloc_valid && !sgo_stage_q;
  assign sp_take     = sp_valid_i && sp_ready_o;
  assign alloc_take  = sp_take;
  assign park_re     = sgo_take;
  assign park_we     = sp_take && sp_i.park;
  assign park_waddr  = RecIdxW'(sp_i.piece.rec);

  assign piece_we    = sp_take;
  assign piece_waddr = alloc_entry;
  assign piece_wdata = sp_i.piece;

  always_comb begin
    start_we    = 1'b0;
    start_waddr = alloc_entry;
    start_wdata = '{state: sp_i.piece.start, gap: sp_i.piece.gap};
    enq_valid   = 1'b0;
    enq_tenant  = TenIdxW'(sp_i.piece.tenant);
    enq_entry   = alloc_entry;
    if (sgo_stage_q) begin
      start_we    = 1'b1;
      start_waddr = park_rdata;
      start_wdata = sgo_start_q;
      enq_valid   = 1'b1;
      enq_tenant  = TenIdxW'(sgo_tenant_q);
      enq_entry   = park_rdata;
    end else if (sp_take) begin
      start_we  = 1'b1;
      enq_valid = !sp_i.park;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sgo_stage_q  <= 1'b0;
      sgo_tenant_q <= '0;
      sgo_start_q  <= '0;
      parked_q    <= '0;
    end else begin
      sgo_stage_q <= sgo_take;
      if (sgo_take) begin
        sgo_tenant_q <= TenIdxW'(go.tenant);
        sgo_start_q <= '{state: go.state, gap: go.gap};
        parked_q[RecIdxW'(go.rec)] <= 1'b0;
      end
      if (park_we) begin
        parked_q[park_waddr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sgo_ready_q <= 1'b0;
      sgo_held_q  <= 1'b0;
    end else begin
      sgo_held_q  <= go_valid && !sgo_take;
      sgo_ready_q <= !(go_valid && !sgo_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sgo_valid_i && sgo_ready_q) begin
      sgo_held_data_q <= sgo_i;
    end
  end

  // QUEUES
  entry_t               head_q                                                  [NumTenants];
  entry_t               tail_q                                                  [NumTenants];
  logic   [QCountW-1:0] count_q                                                 [NumTenants];
  logic   [  HeldW-1:0] held_q                                                  [NumTenants];
  logic   [  HeldW-1:0] total_held_q;

  // dispatch stages
  logic                 pick_valid_q;  // tenant chosen, head address registered
  logic   [TenIdxW-1:0] pick_idx_q;
  entry_t               pick_head_q;
  entry_t               pick_entry_q;  // copy of pick_head_q off the macro pins
  logic                 deq_valid;  // A: entry read
  logic   [TenIdxW-1:0] deq_tenant;
  logic                 stage_b_q;  // B: data back, merged
  logic   [TenIdxW-1:0] stage_b_tenant_q;
  entry_t               stage_b_entry_q;
  logic                 fwd_valid_q;  // next pointer written during A
  entry_t               fwd_entry_q;

  assign piece_re    = deq_valid;
  assign piece_raddr = pick_head_q;

  // Link into a non-empty queue. A link written onto the entry that is
  // being dequeued in the same cycle is forwarded to the head update.
  assign next_we    = enq_valid && (count_q[enq_tenant] != '0);
  assign next_waddr = tail_q[enq_tenant];
  assign next_wdata = enq_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        head_q[t]  <= '0;
        tail_q[t]  <= '0;
        count_q[t] <= '0;
      end
      fwd_valid_q <= 1'b0;
      fwd_entry_q <= '0;
    end else begin
      fwd_valid_q <= deq_valid && enq_valid && (enq_tenant == deq_tenant)
                  && (count_q[deq_tenant] == QCountW'(1));
      fwd_entry_q <= enq_entry;

      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic enq_here;
        logic deq_here;
        enq_here = enq_valid && (enq_tenant == TenIdxW'(t));
        deq_here = deq_valid && (deq_tenant == TenIdxW'(t));
        count_q[t] <= count_q[t] + QCountW'(enq_here) - QCountW'(deq_here);
        if (enq_here) begin
          tail_q[t] <= enq_entry;
          if (count_q[t] == '0) begin
            head_q[t] <= enq_entry;
          end
        end
        // new head from the next pointer once the dequeue's read returns
        if (stage_b_q && (stage_b_tenant_q == TenIdxW'(t)) && (count_q[t] != '0)) begin
          head_q[t] <= fwd_valid_q ? fwd_entry_q : next_rdata;
        end
      end
    end
  end

  // CONTEXT LIMITS
  // Minimums are clamped to the context total before they are summed, so
  // the reservation never wraps whatever the registers hold. A tenant in
  // debt reserves nothing, since it could not take the contexts held for it.
  logic [NumTenants-1:0] below_min;
  logic [NumTenants-1:0] below_max;
  logic [NumTenants-1:0] credit;  // deficit zero or more
  logic [     HeldW-1:0] min_clamped                     [NumTenants];
  logic [     HeldW-1:0] total_free;
  logic [      ResW-1:0] reserved_q;
  logic [      ResW-1:0] reserved_part_q                 [  ResParts];
  logic                  lend_ok;
  logic                  lane_free_any;

  assign total_free = HeldW'(TotalCtx) - total_held_q;
  assign lend_ok    = ResW'(total_free) > reserved_q + ResW'(LendMargin);

  always_comb begin
    lane_free_any = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_free_any |= disp_ready_i[l];
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic [LimitW-1:0] min_wide;
      min_wide       = LimitW'(tenant_cfg_i[t].ctx_min);
      min_clamped[t] = (min_wide > LimitW'(TotalCtx)) ? HeldW'(TotalCtx) : HeldW'(min_wide);
      below_min[t]   = LimitW'(held_q[t]) < min_wide;
      below_max[t]   = LimitW'(held_q[t]) < LimitW'(tenant_cfg_i[t].ctx_max);
    end
  end

  // Sum of unmet minimums in two pipelined steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      for (int unsigned p = 0; p < ResParts; p++) begin
        reserved_part_q[p] <= '0;
      end
    end else begin
      logic [ResW-1:0] total;
      total = '0;
      for (int unsigned p = 0; p < ResParts; p++) begin
        logic [ResW-1:0] part;
        part = '0;
        for (int unsigned t = p; t < NumTenants; t += ResParts) begin
          if (below_min[t] && credit[t]) begin
            part += ResW'(min_clamped[t] - held_q[t]);
          end
        end
        reserved_part_q[p] <= part;
        total += reserved_part_q[p];
      end
      reserved_q <= total;
    end
  end

  // DEFICITS
  // Signed per-tenant read credit. A charge takes its reads off, and a refill
  // adds one quantum and clips the credit to eight quanta for a tenant whose
  // held contexts were charged in the last ReadIdle cycles, to two quanta
  // for another tenant with queued pieces or held contexts, and to one
  // quantum for an idle tenant. A tenant whose queue runs empty while its
  // contexts still read keeps the credit it has not been able to use, so
  // rounds do not come faster than its reads.
  typedef logic signed [DefW-1:0] deficit_t;
  typedef logic signed [DefW+1:0] deficit_sum_t;

  localparam deficit_sum_t DebtLimit = -deficit_sum_t'(1 << (DefW - 1));

  deficit_t                  deficit_q       [NumTenants];
  logic                      refill_q;
  logic                      charge_q;
  logic     [   TenIdxW-1:0] charge_tenant_q;
  logic     [           8:0] charge_reads_q;
  logic     [NumTenants-1:0] reading;
  deficit_sum_t              quantum         [NumTenants];
  deficit_sum_t              clip            [NumTenants];
  logic [$clog2(ReadIdle)-1:0] idle_q        [NumTenants];

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      credit[t]  = !deficit_q[t][DefW-1];
      reading[t] = (held_q[t] != '0) && (idle_q[t] != '0);
      quantum[t] = (tenant_cfg_i[t].read_quantum == '0) ? deficit_sum_t'(1)
                 : deficit_sum_t'({1'b0, tenant_cfg_i[t].read_quantum});
      clip[t]    = reading[t] ? (quantum[t] <<< ReadClipQuanta)
                 : ((count_q[t] != '0) || (held_q[t] != '0)) ? (quantum[t] <<< 1) : quantum[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        deficit_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        deficit_sum_t sum;
        logic         charged;
        charged = charge_q && (charge_tenant_q == TenIdxW'(t));
        sum     = deficit_sum_t'(deficit_q[t])
                - (charged ? deficit_sum_t'({1'b0, charge_reads_q}) : '0)
                + (refill_q ? quantum[t] : '0);
        if (refill_q && (sum > clip[t])) begin
          sum = clip[t];
        end
        if (sum < DebtLimit) begin
          sum = DebtLimit;
        end
        deficit_q[t] <= deficit_t'(sum);
      end
    end
  end

  // ELIGIBILITY
  logic [NumTenants-1:0] fit;
  logic [NumTenants-1:0] want;
  logic [NumTenants-1:0] eligible;
  logic [NumTenants-1:0] first;  // stopped or below the minimum
  logic                  refill;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      fit[t]      = (count_q[t] != '0) && (total_free != '0) && lane_free_any
                 && (tenant_stop_i[t] || below_min[t] || (below_max[t] && lend_ok));
      want[t]     = (count_q[t] != '0) && (total_free != '0) && lane_free_any
                 && !tenant_stop_i[t] && (below_min[t] || below_max[t]);
      eligible[t] = fit[t] && (credit[t] || tenant_stop_i[t]);
      first[t] = tenant_stop_i[t] || below_min[t];
    end
  end

  // ROUNDS AND READ HOLD
  // A tenant in credit is active while it wants a context or its held
  // contexts were charged in the last ReadIdle cycles. A tenant more than
  // eight quanta in debt has its reads held back in the lanes while any
  // tenant is active, so contexts dispatched in credit cannot keep reading
  // past the tenant's share. With no tenant active the hold is released,
  // so tenants in debt that fill the pool read on until a piece ends and a
  // round can follow.
  //
  // A round ends when every tenant with work below its maximum is in debt
  // and no reading tenant would lose credit at the clip, so rounds come at
  // the pace of the tenants that read and not of a tenant in debt that
  // competes alone. A tenant held back only by the reservation still counts,
  // because a round would clip its credit while it waits for a context it
  // is owed. A reading tenant holds the round back for at most two cycles
  // per read of its quantum after the last round, so a tenant that reads
  // slowly slows the rounds but does not stop them.
  logic [     NumTenants-1:0] active;
  logic [     NumTenants-1:0] deep_debt;
  logic [     NumTenants-1:0] debt_q;
  logic [     NumTenants-1:0] round_wait;
  logic [     RoundAgeW-1:0] round_age_q;  // cycles since the last round, saturating

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      active[t]     = credit[t] && (want[t] || reading[t]);
      deep_debt[t]  = (deficit_sum_t'(deficit_q[t]) + (quantum[t] <<< HoldQuanta)) < 0;
      round_wait[t] = reading[t] && !tenant_stop_i[t]
                   && ((deficit_sum_t'(deficit_q[t]) + quantum[t]) > (quantum[t] <<< ReadClipQuanta))
                   && (deficit_sum_t'({1'b0, round_age_q}) < (quantum[t] <<< RoundWaitShift));
    end
  end

  assign refill = (want != '0) && ((want & credit) == '0) && (round_wait == '0) && !refill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_age_q <= '0;
    end else if (refill_q) begin
      round_age_q <= '0;
    end else if (round_age_q != '1) begin
      round_age_q <= round_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q <= 1'b0;
      debt_q   <= '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        idle_q[t] <= '0;
      end
    end else begin
      refill_q <= refill;
      debt_q   <= (active != '0) ? (deep_debt & ~tenant_stop_i) : '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (charge_q && (charge_tenant_q == TenIdxW'(t))) begin
          idle_q[t] <= '1;
        end else if (idle_q[t] != '0) begin
          idle_q[t] <= idle_q[t] - 1'b1;
        end
      end
    end
  end

  assign tenant_debt_o = debt_q;

  // TENANT CHOICE
  // Stopped tenants and those below their minimum go first, then round
  // robin from the last winner. The key is two bits wide, so the tree stays
  // six compares deep. The choice and the head entry of the winner are
  // registered, and the dequeue takes them in the next cycle. Dispatches are
  // two cycles apart, so a choice used by a dequeue already counts the
  // dispatch before it, and its round-robin pointer cannot have moved since.
  logic       [NumTenants-1:0] rr_after_q;  // above the last winner
  logic       [           1:0] tenant_key                           [NumTenants];
  head_pick_t                  tenant_head                          [NumTenants];
  logic                        pick_valid;
  logic       [   TenIdxW-1:0] pick_idx;
  head_pick_t                  pick_head;
  entry_t                      pick_head_next;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      tenant_key[t]  = {!first[t], !rr_after_q[t]};
      tenant_head[t] = '{moving: stage_b_q && (stage_b_tenant_q == TenIdxW'(t)), entry: head_q[t]};
    end
  end

  imd_sched_pick #(
      .N    (NumTenants),
      .KeyW (2),
      .DataW($bits(head_pick_t))
  ) u_tenant_pick (
      .valid_i(eligible),
      .key_i  (tenant_key),
      .data_i (tenant_head),
      .valid_o(pick_valid),
      .idx_o  (pick_idx),
      .data_o (pick_head)
  );

  // The head of the tenant in its second dispatch cycle moves on at this edge.
  // An empty queue cannot be chosen, so a new head from an enqueue never
  // applies.
  assign pick_head_next = !pick_head.moving ? pick_head.entry
                        : fwd_valid_q ? fwd_entry_q : next_rdata;

  // The head address drives every macro of the three stores, so the entry
  // that goes on to the free list is taken from a copy. The copy loads only
  // with a valid choice, which keeps synthesis from merging it back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
      pick_head_q  <= '0;
      pick_entry_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_idx_q   <= pick_idx;
      pick_head_q  <= pick_head_next;
      if (pick_valid) begin
        pick_entry_q <= pick_head_next;
      end
    end
  end

  // One dispatch every two cycles, so each choice sees the state after
  // the previous dispatch.
  assign deq_valid  = pick_valid_q && !stage_b_q;
  assign deq_tenant = pick_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_after_q <= '0;
    end else if (deq_valid) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        rr_after_q[t] <= TenIdxW'(t) > deq_tenant;
      end
    end
  end

  // LANE CHOICE
  // The lane with the fewest busy contexts is chosen in the cycle ahead of
  // the output. Only a dispatch can fill a lane, and none happens in between.
  logic [NumLanes-1:0] lane_ready;
  logic [      CtxW:0] lane_key          [NumLanes];
  // lanes carry no data through the tree
  logic                lane_data         [NumLanes];
  // verilator lint_off UNUSEDSIGNAL
  logic                lane_pick_data;
  // verilator lint_on UNUSEDSIGNAL
  logic                lane_pick_valid;
  logic [LaneIdxW-1:0] lane_pick;
  logic                lane_pick_valid_q;
  logic [LaneIdxW-1:0] lane_pick_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_ready[l] = disp_ready_i[l];
      lane_key[l]   = lane_busy_i[l];
      lane_data[l]  = 1'b0;
    end
  end

  imd_sched_pick #(
      .N   (NumLanes),
      .KeyW(CtxW + 1)
  ) u_lane_pick (
      .valid_i(lane_ready),
      .key_i  (lane_key),
      .data_i (lane_data),
      .valid_o(lane_pick_valid),
      .idx_o  (lane_pick),
      .data_o (lane_pick_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pick_valid_q <= 1'b0;
      lane_pick_q       <= '0;
    end else begin
      lane_pick_valid_q <= lane_pick_valid;
      lane_pick_q       <= lane_pick;
    end
  end

  // DISPATCH OUTPUT
  // A piece is stale when its tenant was reset after its admission. The
  // generation seen here counts every reset pulse up to the cycle before, so
  // a pulse of this cycle is added. The lane adds a pulse in the cycle of
  // the dispatch itself.
  logic      out_valid_q;
  dispatch_t merged;
  logic      merged_stale;
  logic      piece_slot;

  always_comb begin
    merged             = '0;
    merged.piece       = piece_rdata;
    merged.piece.start = start_rdata.state;
    merged.piece.gap   = start_rdata.gap;
    piece_slot         = piece_rdata.slot;
    merged.base        = slot_info_i[stage_b_tenant_q][piece_slot].base;
    merged.limit       = slot_info_i[stage_b_tenant_q][piece_slot].limit;
    merged.trunc       = tenant_cfg_i[stage_b_tenant_q].trunc;
    merged_stale       = (piece_rdata.rgen != tenant_rgen_i[stage_b_tenant_q])
                      || tenant_reset_i[stage_b_tenant_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_b_q        <= 1'b0;
      stage_b_tenant_q <= '0;
      stage_b_entry_q  <= '0;
      out_valid_q      <= 1'b0;
    end else begin
      stage_b_q <= deq_valid;
      if (deq_valid) begin
        stage_b_tenant_q <= deq_tenant;
        stage_b_entry_q  <= pick_entry_q;
      end
      out_valid_q <= stage_b_q;
    end
  end

  // Every lane has its own copy of the dispatch register, because one
  // register cannot drive the inputs of all lanes within the cycle.
  // Synthesis merges registers with equal inputs, so copy l also loads in
  // the first l + 1 cycles after reset, a load enable of its own from a
  // chain of boot bits. A load outside a dispatch is harmless, as
  // disp_valid_o is low then.
  logic      [NumLanes-1:0] boot_q;
  dispatch_t                out_q      [NumLanes];
  logic      [NumLanes-1:0] out_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= '1;
    end else begin
      boot_q <= boot_q << 1;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q[l]       <= '0;
        out_stale_q[l] <= 1'b0;
      end else if (stage_b_q || boot_q[l]) begin
        out_q[l]       <= merged;
        out_stale_q[l] <= merged_stale;
      end
    end

    assign disp_valid_o[l] = out_valid_q && (lane_pick_q == LaneIdxW'(l));
    assign disp_o[l]       = out_q[l];
    assign disp_stale_o[l] = out_stale_q[l];
  end

  assign fl_push             = stage_b_q;
  assign fl_push_entry       = stage_b_entry_q;
  assign piece_free_valid_o  = stage_b_q;
  assign piece_free_tenant_o = piece_rdata.tenant;

  // CHARGES
  // Each lane's charge waits in a slot, and the choice among the lanes looks
  // at the slots alone, so charge_ready_o depends on no input. A chosen slot
  // takes the lane's next charge in the same cycle.
  logic    [NumLanes-1:0] charge_held_q;
  charge_t                charge_slot_q [NumLanes];
  logic    [NumLanes-1:0] charge_gnt;
  logic    [LaneIdxW-1:0] charge_idx;
  logic                   charge_any;
  charge_t                charge_sel;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      charge_ready_o[l] = active_q && (!charge_held_q[l] || charge_gnt[l]);
    end
    charge_sel = charge_slot_q[charge_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_held_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (charge_ready_o[l]) begin
          charge_held_q[l] <= charge_valid_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (charge_valid_i[l] && charge_ready_o[l]) begin
        charge_slot_q[l] <= charge_i[l];
      end
    end
  end

  imd_rr_arb #(
      .N(NumLanes)
  ) u_charge_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (charge_held_q),
      .accept_i(charge_any),
      .gnt_o   (charge_gnt),
      .idx_o   (charge_idx),
      .valid_o (charge_any)
  );

  assign read_count_valid_o  = charge_any && (charge_sel.reads != '0);
  assign read_count_tenant_o = charge_sel.tenant;
  assign read_count_o        = charge_sel.reads;

  // The deficit takes the charge one cycle later, off the arbiter path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q        <= 1'b0;
      charge_tenant_q <= '0;
      charge_reads_q  <= '0;
    end else begin
      charge_q        <= charge_any && (charge_sel.reads != '0);
      charge_tenant_q <= TenIdxW'(charge_sel.tenant);
      charge_reads_q  <= charge_sel.reads;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_held_q <= '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= '0;
      end
    end else begin
      logic release_ctx;
      release_ctx = charge_any && charge_sel.ctx_free;
      total_held_q <= total_held_q + HeldW'(deq_valid) - HeldW'(release_ctx);
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= held_q[t]
                   + HeldW'(deq_valid && (deq_tenant == TenIdxW'(t)))
                   - HeldW'(release_ctx && (TenIdxW'(charge_sel.tenant) == TenIdxW'(t)));
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Entry shadows: handed out, parked for a hand-off, linked into a queue.
  // Each start state is kept as it was written, by the piece or its hand-off.
  logic   [NumPieces-1:0] shadow_out_q;
  logic   [NumPieces-1:0] shadow_parked_q;
  logic   [NumPieces-1:0] shadow_queued_q;
  start_t                 shadow_start_q   [NumPieces];
  entry_t                 out_entry_q;
  start_t                 shadow_out_start;

  assign shadow_out_start = shadow_start_q[out_entry_q];

  // copy of the hand-off skid one cycle back
  logic      sgo_held_last_q;
  logic      sgo_take_last_q;
  state_go_t sgo_held_last_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sgo_held_last_q <= 1'b0;
      sgo_take_last_q <= 1'b0;
    end else begin
      sgo_held_last_q <= sgo_held_q;
      sgo_take_last_q <= sgo_take;
    end
  end

  always_ff @(posedge clk_i) begin
    sgo_held_last_data_q <= sgo_held_data_q;
  end

  // copy of the charge slots one cycle back
  logic    [NumLanes-1:0] charge_kept_q;
  charge_t                charge_last_q       [NumLanes];
  logic    [NumLanes-1:0] charge_slot_changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_kept_q <= '0;
    end else begin
      charge_kept_q <= charge_held_q & ~charge_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      charge_last_q[l] <= charge_slot_q[l];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      charge_slot_changed[l] = charge_kept_q[l]
          && (!charge_held_q[l] || (charge_ready_o[l] != charge_gnt[l])
              || (charge_slot_q[l] != charge_last_q[l]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_out_q    <= '0;
      shadow_parked_q <= '0;
      shadow_queued_q <= '0;
      out_entry_q     <= '0;
    end else begin
      if (fl_push) begin
        shadow_out_q[fl_push_entry] <= 1'b0;
      end
      if (alloc_take) begin
        shadow_out_q[alloc_entry] <= 1'b1;
      end
      if (sgo_stage_q) begin
        shadow_parked_q[park_rdata] <= 1'b0;
      end
      if (park_we) begin
        shadow_parked_q[alloc_entry] <= 1'b1;
      end
      if (deq_valid) begin
        shadow_queued_q[piece_raddr] <= 1'b0;
      end
      if (enq_valid) begin
        shadow_queued_q[enq_entry] <= 1'b1;
      end
      if (stage_b_q) begin
        out_entry_q <= stage_b_entry_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_we) begin
      shadow_start_q[start_waddr] <= start_wdata;
    end
  end

  // Progress. Cycles a tenant has stayed eligible without a dispatch. A
  // tenant below its minimum or stopped goes first by design, so the count
  // starts again while such another tenant is eligible and this one is not.
  localparam int unsigned WaitBound = 2 * NumTenants + 1;
  localparam int unsigned WaitW = $clog2(WaitBound + 2);

  logic [WaitW-1:0] wait_q[NumTenants];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        wait_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic overtaken;
        overtaken = !first[t] && ((eligible & first & ~(NumTenants'(1) << t)) != '0);
        if (!eligible[t] || overtaken || (deq_valid && (deq_tenant == TenIdxW'(t)))) begin
          wait_q[t] <= '0;
        end else if (wait_q[t] != '1) begin
          wait_q[t] <= wait_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : g_wait
    dispatch_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[t]) <= WaitBound)
    else $error("imd_sched: tenant %0d eligible for %0d cycles without a dispatch", t, wait_q[t]);
  end

  // Exclusive ownership
  entry_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_take || !shadow_out_q[alloc_entry])
  else $error("imd_sched: piece entry %0d handed out twice", alloc_entry);
  entry_returned_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fl_push || shadow_out_q[fl_push_entry])
  else $error("imd_sched: piece entry %0d returned while free", fl_push_entry);
  enqueue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enq_valid || !shadow_queued_q[enq_entry])
  else $error("imd_sched: piece entry %0d queued twice", enq_entry);
  lane_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid_q || (lane_pick_valid_q && disp_ready_i[lane_pick_q]))
  else $error("imd_sched: no lane with a free context for a dispatch");
  // The stale bit matches the generation of the dispatch cycle, which ingress
  // moves on in the cycle after each reset pulse.
  stale_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid_q || (disp_stale_o[lane_pick_q]
                 == (disp_o[lane_pick_q].piece.rgen
                     != tenant_rgen_i[TenIdxW'(disp_o[lane_pick_q].piece.tenant)])))
  else $error("imd_sched: dispatch to lane %0d with a wrong stale bit", lane_pick_q);
  held_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(charge_any && charge_sel.ctx_free) || (held_q[TenIdxW'(charge_sel.tenant)] != '0))
  else $error("imd_sched: context released by a tenant that holds none");
  held_within_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_held_q <= HeldW'(TotalCtx));

  // Per-flow order: a parked piece is queued only by its own hand-off, and
  // only a queued piece is dispatched, with the start state last written.
  dispatch_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !deq_valid || (shadow_queued_q[piece_raddr] && !shadow_parked_q[piece_raddr]))
  else $error("imd_sched: entry %0d dispatched without a queue entry", piece_raddr);
  handoff_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sgo_stage_q || shadow_parked_q[park_rdata])
  else $error("imd_sched: state hand-off to entry %0d, which is not parked", park_rdata);
  start_from_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid_q || ((disp_o[lane_pick_q].piece.start == shadow_out_start.state)
                 && (disp_o[lane_pick_q].piece.gap == shadow_out_start.gap)))
  else $error("imd_sched: dispatch of entry %0d with a stale start state", out_entry_q);
  tenant_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !deq_valid || ((count_q[deq_tenant] != '0) && (piece_raddr == head_q[deq_tenant])))
  else $error("imd_sched: dequeue of an empty queue or of a stale head");
  charge_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charge_slot_changed == '0)
  else $error("imd_sched: held charge lost or changed before it was taken");
  sgo_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sgo_take || parked_q[RecIdxW'(go.rec)]);
  // A held hand-off keeps its place and its fields until it is taken.
  sgo_skid_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sgo_held_last_q && !sgo_take_last_q) || (sgo_held_q && !sgo_ready_o
                                             && (sgo_held_data_q == sgo_held_last_data_q)))
  else $error("imd_sched: held state hand-off lost or changed before it was taken");
  no_double_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !park_we || !parked_q[park_waddr])
  else $error("imd_sched: record parked twice");

`ifndef FORMAL
  dispatch_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deq_valid |=> !deq_valid);
  no_double_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_q |=> !refill_q);
  sp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sp_valid_i && !sp_ready_o |=> sp_valid_i && $stable(
      sp_i
  ));
  sgo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgo_valid_i && !sgo_ready_o |=> sgo_valid_i && $stable(
      sgo_i
  ));
`endif

`ifndef FORMAL
  // SCHEDULER TRACE
  // With +SCHED_TRACE=<cycles> each interval prints, per tenant, the cycles
  // it was backlogged (pieces queued, contexts below its maximum) and ready
  // (also in credit, with a free context on a ready lane), the dispatches
  // that passed it over while it was ready, its dispatches in debt, and the
  // reads charged to it while another tenant was backlogged or ready.
  int unsigned                  trace_every;
  longint                       trace_cycle;
  longint                       trace_backlog      [NumTenants];
  longint                       trace_ready        [NumTenants];
  longint                       trace_passed       [NumTenants];
  longint                       trace_deq          [NumTenants];
  longint                       trace_deq_debt     [NumTenants];
  longint                       trace_deq_debt_wait[NumTenants];
  longint                       trace_reads        [NumTenants];
  longint                       trace_reads_backlog[NumTenants];
  longint                       trace_reads_ready  [NumTenants];
  longint                       trace_reads_debt   [NumTenants];
  longint                       trace_held         [NumTenants];
  longint                       trace_hold         [NumTenants];
  longint                       trace_clipped      [NumTenants];
  longint                       trace_refills;
  longint                       trace_pool_full;
  logic        [NumTenants-1:0] trace_backlogged;
  logic        [NumTenants-1:0] trace_is_ready;

  initial begin
    trace_every = 0;
    void'($value$plusargs("SCHED_TRACE=%d", trace_every));
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      trace_backlogged[t] = (count_q[t] != '0) && below_max[t] && !tenant_stop_i[t];
      trace_is_ready[t]   = trace_backlogged[t] && credit[t] && (total_free != '0) && lane_free_any;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_cycle <= 0;
      trace_refills <= 0;
      trace_pool_full <= 0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        trace_backlog[t]       <= 0;
        trace_ready[t]         <= 0;
        trace_passed[t]        <= 0;
        trace_deq[t]           <= 0;
        trace_deq_debt[t]      <= 0;
        trace_deq_debt_wait[t] <= 0;
        trace_reads[t]         <= 0;
        trace_reads_backlog[t] <= 0;
        trace_reads_ready[t]   <= 0;
        trace_reads_debt[t]    <= 0;
        trace_held[t]          <= 0;
        trace_hold[t]          <= 0;
        trace_clipped[t]       <= 0;
      end
    end else if (trace_every != 0) begin
      trace_cycle <= trace_cycle + 1;
      trace_refills <= trace_refills + longint'(refill_q);
      trace_pool_full <= trace_pool_full + longint'(total_free == '0);
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic others_backlogged;
        logic others_ready;
        logic charged_here;
        others_backlogged = (trace_backlogged & ~(NumTenants'(1) << t)) != '0;
        others_ready      = (trace_is_ready & ~(NumTenants'(1) << t)) != '0;
        charged_here      = charge_q && (charge_tenant_q == TenIdxW'(t));
        trace_backlog[t] <= trace_backlog[t] + longint'(trace_backlogged[t]);
        trace_ready[t] <= trace_ready[t] + longint'(trace_is_ready[t]);
        trace_passed[t]  <= trace_passed[t] + longint'(trace_is_ready[t] && deq_valid && (deq_tenant != TenIdxW'(t)));
        trace_held[t] <= trace_held[t] + longint'(held_q[t]);
        trace_hold[t] <= trace_hold[t] + longint'(debt_q[t]);
        if (refill_q) begin
          longint credit_after;
          credit_after = longint'(deficit_q[t]) + longint'(quantum[t])
                       - (charged_here ? longint'(charge_reads_q) : 0);
          if (credit_after > longint'(clip[t])) begin
            trace_clipped[t] <= trace_clipped[t] + credit_after - longint'(clip[t]);
          end
        end
        if (deq_valid && (deq_tenant == TenIdxW'(t))) begin
          trace_deq[t]           <= trace_deq[t] + 1;
          trace_deq_debt[t]      <= trace_deq_debt[t] + longint'(!credit[t]);
          trace_deq_debt_wait[t] <= trace_deq_debt_wait[t] + longint'(!credit[t] && others_ready);
        end
        if (charged_here) begin
          trace_reads[t] <= trace_reads[t] + longint'(charge_reads_q);
          trace_reads_backlog[t] <= trace_reads_backlog[t] + (others_backlogged ? longint'(charge_reads_q) : 0);
          trace_reads_ready[t]   <= trace_reads_ready[t] + (others_ready ? longint'(charge_reads_q) : 0);
          trace_reads_debt[t] <= trace_reads_debt[t] + (!credit[t] ? longint'(charge_reads_q) : 0);
        end
      end
      if ((trace_cycle + 1) % longint'(trace_every) == 0) begin
        $display("sched trace: cycle %0d, %0d rounds, pool full %0d cycles", trace_cycle + 1,
                 trace_refills, trace_pool_full);
        for (int unsigned t = 0; t < NumTenants; t++) begin
          if (trace_deq[t] != 0 || trace_backlog[t] != 0) begin
            $display(
                "sched trace:   tenant %0d backlogged %0d ready %0d passed over %0d dispatches %0d",
                t, trace_backlog[t], trace_ready[t], trace_passed[t], trace_deq[t]);
            $display("sched trace:   tenant %0d dispatches in debt %0d, beside a ready tenant %0d",
                     t, trace_deq_debt[t], trace_deq_debt_wait[t]);
            $display(
                "sched trace:   tenant %0d reads %0d, beside a backlogged tenant %0d, a ready one %0d",
                t, trace_reads[t], trace_reads_backlog[t], trace_reads_ready[t]);
            $display("sched trace:   tenant %0d reads in debt %0d held %0.1f deficit %0d", t,
                     trace_reads_debt[t], real'(trace_held[t]) / real'(trace_cycle + 1),
                     deficit_q[t]);
            $display("sched trace:   tenant %0d cycles in read hold %0d, credit lost at the clip %0d", t,
                     trace_hold[t], trace_clipped[t]);
          end
        end
      end
    end
  end
`endif
`endif

endmodule
