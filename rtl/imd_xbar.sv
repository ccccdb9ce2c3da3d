// Rule-memory request crossbar with two request-grant-accept iterations and the region check.
module imd_xbar
  import imd_pkg::*;
#(
    parameter  imd_cfg_t    Cfg       = ImdCfgFull,
    localparam int unsigned NumLanes  = Cfg.NumLanes,
    localparam int unsigned NumHalves = 2 * Cfg.NumBanks,
    localparam int unsigned HalfW     = $clog2(NumHalves),
    localparam int unsigned RowW      = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input rm_req_t req_i[NumLanes][CandPerLane],
    input logic [NumHalves-1:0] hold_i,  // half grants no read to this offer
    output logic [CandPerLane-1:0] gnt_o[NumLanes],
    output logic [NumHalves-1:0] rd_o,  // read issued by this ARB cycle
    output logic [RowW-1:0] row_o[NumHalves],
    output logic [NumLanes-1:0] tag_valid_o,
    output ctx_t tag_ctx_o[NumLanes],
    output logic [NumLanes-1:0] tag_err_o,
    output logic [HalfW-1:0] tag_half_o[NumLanes]
);

  localparam int unsigned NumCand = CandPerLane;
  localparam int unsigned MemLines = NumHalves << RowW;
  localparam int unsigned PriorityCycles = 8;  // cycles each lane keeps the priority
  localparam int unsigned PriorityW = $clog2(PriorityCycles);

  typedef logic [NumLanes-1:0] lanes_t;
  typedef logic [NumHalves-1:0] halves_t;
  typedef logic [NumCand-1:0] cands_t;

  // Round robin over lanes: the lanes above the last winner come first.
  function automatic lanes_t rr_pick(lanes_t req, lanes_t mask);
    logic [2*NumLanes-1:0] both;
    logic [2*NumLanes-1:0] seen;
    logic [2*NumLanes-1:0] first;
    both = {req, req & mask};
    seen = both;
    for (int unsigned step = 1; step < 2 * NumLanes; step = step * 2) begin
      seen = seen | (seen << step);
    end
    first = both & ~(seen << 1);
    return first[NumLanes-1:0] | first[2*NumLanes-1:NumLanes];
  endfunction

  // Inclusive prefix OR, low index first
  function automatic lanes_t lanes_from(lanes_t onehot);
    lanes_t seen;
    seen = onehot;
    for (int unsigned step = 1; step < NumLanes; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return seen;
  endfunction

  // Candidate 0 is the lane's oldest
  function automatic cands_t first_cand(cands_t gnt);
    cands_t pick;
    pick = '0;
    for (int c = NumCand - 1; c >= 0; c--) begin
      if (gnt[c]) begin
        pick = '0;
        pick[c] = 1'b1;
      end
    end
    return pick;
  endfunction

  // REQ: DECODE AND REGION CHECK
  // The lane sends the bank half it computed beside the line, so the
  // decode needs no add. The sum is only registered for the row and the
  // region check, which take effect in ARB, where a refused candidate still
  // takes its grant but no read.
  logic    [  LineW:0] abs_sum  [NumLanes][NumCand];
  logic    [HalfW-1:0] half     [NumLanes][NumCand];
  halves_t             dec      [NumLanes][NumCand];
  logic                in_region[NumLanes][NumCand];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        abs_sum[l][c] = {1'b0, req_i[l][c].base} + {1'b0, req_i[l][c].line};
        half[l][c] = req_i[l][c].half[HalfW-1:0];
        dec[l][c] = '0;
        dec[l][c][half[l][c]] = req_i[l][c].valid;
        in_region[l][c] = (req_i[l][c].line < req_i[l][c].limit) && (32'(abs_sum[l][c]) < MemLines);
      end
    end
  end

  // PRIORITY LANE
  // The lane holding the priority has its candidate 0 granted ahead of the
  // pointers. The pointer rule alone lets a lane that declines a grant keep
  // a half's pointer in place, and the priority gives every lane its turn.
  lanes_t                 prio_lane_q;
  logic   [PriorityW-1:0] prio_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_lane_q  <= lanes_t'(1);
      prio_count_q <= '0;
    end else begin
      prio_count_q <= prio_count_q + 1'b1;
      if (32'(prio_count_q) == PriorityCycles - 1) begin
        prio_lane_q <= {prio_lane_q[NumLanes-2:0], prio_lane_q[NumLanes-1]};
      end
    end
  end

  // REQ: ITERATION 1
  lanes_t  mask_q     [NumHalves];
  lanes_t  req_vec    [NumHalves];
  lanes_t  prio_req   [NumHalves];
  lanes_t  grant1     [NumHalves];
  halves_t gnt_col1   [ NumLanes];
  cands_t  cand_gnt1  [ NumLanes];
  cands_t  accept1    [ NumLanes];
  lanes_t  lane_done1;

  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        req_vec[h][l] = 1'b0;
        for (int unsigned c = 0; c < NumCand; c++) begin
          req_vec[h][l] = req_vec[h][l] | dec[l][c][h];
        end
        prio_req[h][l] = prio_lane_q[l] && dec[l][0][h] && !hold_i[h];
      end
      grant1[h] = (prio_req[h] != '0) ? prio_req[h] :
          rr_pick(req_vec[h] & {NumLanes{!hold_i[h]}}, mask_q[h]);
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        gnt_col1[l][h] = grant1[h][l];
      end
      for (int unsigned c = 0; c < NumCand; c++) begin
        cand_gnt1[l][c] = |(dec[l][c] & gnt_col1[l]);
      end
      accept1[l]    = first_cand(cand_gnt1[l]);
      lane_done1[l] = |gnt_col1[l];
    end
  end

  // REQ TO ARB REGISTERS
  logic    [NumCand-1:0] valid1_q     [ NumLanes];
  logic    [  HalfW-1:0] half1_q      [ NumLanes] [NumCand];
  logic    [   RowW-1:0] row1_q       [ NumLanes] [NumCand];
  logic    [NumCand-1:0] ok1_q        [ NumLanes];
  ctx_t                  ctx1_q       [ NumLanes] [NumCand];
  lanes_t                req_vec_q    [NumHalves];
  cands_t                accept1_q    [ NumLanes];
  lanes_t                lane_done1_q;
  halves_t               hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        valid1_q[l]  <= '0;
        accept1_q[l] <= '0;
      end
      for (int unsigned h = 0; h < NumHalves; h++) begin
        req_vec_q[h] <= '0;
      end
      lane_done1_q <= '0;
      hold_q       <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          valid1_q[l][c] <= req_i[l][c].valid;
        end
        accept1_q[l] <= accept1[l];
      end
      for (int unsigned h = 0; h < NumHalves; h++) begin
        req_vec_q[h] <= req_vec[h];
      end
      lane_done1_q <= lane_done1;
      hold_q       <= hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        half1_q[l][c] <= half[l][c];
        row1_q[l][c]  <= abs_sum[l][c][HalfW+:RowW];
        ok1_q[l][c]   <= in_region[l][c];
        ctx1_q[l][c]  <= req_i[l][c].ctx;
      end
    end
  end

  // ARB: ITERATION 2
  halves_t dec2       [ NumLanes] [NumCand];
  lanes_t  win1       [NumHalves];
  halves_t half_done1;
  lanes_t  req2       [NumHalves];
  lanes_t  grant2     [NumHalves];
  halves_t gnt_col2   [ NumLanes];
  cands_t  cand_gnt2  [ NumLanes];
  cands_t  accept     [ NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        dec2[l][c] = '0;
        dec2[l][c][half1_q[l][c]] = valid1_q[l][c];
      end
    end

    for (int unsigned h = 0; h < NumHalves; h++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        win1[h][l] = 1'b0;
        for (int unsigned c = 0; c < NumCand; c++) begin
          win1[h][l] = win1[h][l] | (accept1_q[l][c] && dec2[l][c][h]);
        end
      end
      half_done1[h] = (|win1[h]) || hold_q[h];
      req2[h] = req_vec_q[h] & ~lane_done1_q & {NumLanes{!half_done1[h]}};
      grant2[h] = rr_pick(req2[h], mask_q[h]);
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        gnt_col2[l][h] = grant2[h][l];
      end
      for (int unsigned c = 0; c < NumCand; c++) begin
        cand_gnt2[l][c] = |(dec2[l][c] & gnt_col2[l]);
      end
      accept[l] = accept1_q[l] | first_cand(cand_gnt2[l]);
    end
  end

  // POINTERS
  // A pointer moves only past a first-iteration match. It is updated from
  // ARB, one offer late, to keep the update off the REQ path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        mask_q[h] <= '1;
      end
    end else begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        if (|win1[h]) begin
          mask_q[h] <= lanes_from(win1[h]) << 1;
        end
      end
    end
  end

  // ARB: HALF SELECT
  // Every accepted candidate sits on a half of its own, so an AND-OR over
  // all candidates picks the row without a priority chain.
  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      rd_o[h]  = 1'b0;
      row_o[h] = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          if (accept[l][c] && dec2[l][c][h]) begin
            rd_o[h]  = rd_o[h] | ok1_q[l][c];
            row_o[h] = row_o[h] | row1_q[l][c];
          end
        end
      end
    end
  end

  // ARB: GRANTS AND RESPONSE TAGS
  logic [NumLanes-1:0] tag_valid_d;
  logic [NumLanes-1:0] tag_err_d;
  ctx_t                tag_ctx_d   [NumLanes];
  logic [   HalfW-1:0] tag_half_d  [NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      tag_valid_d[l] = |accept[l];
      tag_err_d[l]   = !(|(accept[l] & ok1_q[l]));
      tag_ctx_d[l]   = '0;
      tag_half_d[l]  = '0;
      for (int unsigned c = 0; c < NumCand; c++) begin
        if (accept[l][c]) begin
          tag_ctx_d[l]  = tag_ctx_d[l] | ctx1_q[l][c];
          tag_half_d[l] = tag_half_d[l] | half1_q[l][c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        gnt_o[l] <= '0;
      end
      tag_valid_o <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        gnt_o[l] <= accept[l];
      end
      tag_valid_o <= tag_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_err_o <= tag_err_d;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      tag_ctx_o[l]  <= tag_ctx_d[l];
      tag_half_o[l] <= tag_half_d[l];
    end
  end

  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        unused_bits = unused_bits ^ (^req_i[l][c].tenant) ^ (^req_i[l][c].half) ^ (^abs_sum[l][c][HalfW-1:0]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Request fields kept one cycle for the region monitor
  line_t line1_q [NumLanes][NumCand];
  line_t base1_q [NumLanes][NumCand];
  line_t limit1_q[NumLanes][NumCand];

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        line1_q[l][c]  <= req_i[l][c].line;
        base1_q[l][c]  <= req_i[l][c].base;
        limit1_q[l][c] <= req_i[l][c].limit;
      end
    end
  end

  // Read row and half rebuilt from the accepted request of each half
  logic [NumHalves-1:0] read_in_region;

  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      read_in_region[h] = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          if (accept[l][c] && (32'(half1_q[l][c]) == h)
              && (line1_q[l][c] < limit1_q[l][c])
              && (32'(base1_q[l][c]) + 32'(line1_q[l][c]) < MemLines)
              && ((32'(row_o[h]) << HalfW) + h == 32'(base1_q[l][c]) + 32'(line1_q[l][c]))) begin
            read_in_region[h] = 1'b1;
          end
        end
      end
    end
  end

  // Accepted in-region candidates checked against their request fields
  logic [NumLanes*NumCand-1:0] accept_outside;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        accept_outside[l*NumCand+c] = accept[l][c] && ok1_q[l][c]
            && !((line1_q[l][c] < limit1_q[l][c])
                 && (32'(base1_q[l][c]) + 32'(line1_q[l][c]) < MemLines)
                 && (32'({row1_q[l][c], half1_q[l][c]})
                     == 32'(base1_q[l][c]) + 32'(line1_q[l][c])));
      end
    end
  end

  // A context that a lane offers as candidate 0 at least once in every
  // OfferGap cycles is granted by the end of the first priority period of
  // its lane that begins after its first offer, because a write hold can
  // take only one of its two offers in that period. A first offer held in
  // the last OfferGap cycles of a period leaves the next period
  // PriorityCycles * NumLanes - OfferGap cycles away.
  localparam int unsigned OfferGap = 4;
  localparam int unsigned GrantWaitMax = PriorityCycles * (NumLanes + 1) - OfferGap - 1;
  localparam int unsigned GrantWaitW = $clog2(GrantWaitMax + 2);
  localparam int unsigned GapW = $clog2(OfferGap + 1);

  localparam int unsigned RoundCycles = PriorityCycles * NumLanes;
  localparam int unsigned RoundW = $clog2(RoundCycles);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_sva
    // Cycles since the REQ cycle that began this lane's latest priority period
    logic [RoundW-1:0] prio_age;

    always_comb begin
      prio_age = RoundW'(prio_count_q);
      for (int unsigned k = 0; k < NumLanes; k++) begin
        if (prio_lane_q[(l+k)%NumLanes]) begin
          prio_age = RoundW'(prio_count_q) + RoundW'(k * PriorityCycles);
        end
      end
    end

    for (genvar x = 0; x < Cfg.NumCtx; x++) begin : g_ctx_sva
      logic                  offered;
      logic                  granted;
      logic                  open_q;  // offered as candidate 0, not yet granted
      logic [      GapW-1:0] since_q;  // cycles since its last offer as candidate 0
      logic [GrantWaitW-1:0] grant_wait_q;  // cycles since the first offer of the run

      always_comb begin
        offered = valid1_q[l][0] && (32'(ctx1_q[l][0]) == x);
        granted = 1'b0;
        for (int unsigned c = 0; c < NumCand; c++) begin
          granted = granted | (accept[l][c] && (32'(ctx1_q[l][c]) == x));
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          open_q       <= 1'b0;
          since_q      <= '0;
          grant_wait_q <= '0;
        end else if (granted) begin
          open_q <= 1'b0;
        end else if (offered) begin
          open_q  <= 1'b1;
          since_q <= GapW'(1);
          if (open_q) begin
            grant_wait_q <= (32'(grant_wait_q) > GrantWaitMax) ? grant_wait_q : grant_wait_q + 1'b1;
          end else begin
            grant_wait_q <= GrantWaitW'(1);
          end
        end else if (open_q && (32'(since_q) < OfferGap)) begin
          since_q      <= since_q + 1'b1;
          grant_wait_q <= (32'(grant_wait_q) > GrantWaitMax) ? grant_wait_q : grant_wait_q + 1'b1;
        end else begin
          open_q <= 1'b0;
        end
      end

      grant_wait_bounded :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !open_q || (32'(grant_wait_q) <= GrantWaitMax))
      else $error("imd_xbar: lane %0d ctx %0d waited %0d cycles for a grant", l, x, grant_wait_q);

      // A run still open two cycles after the last cycle of a priority
      // period began in that period's last OfferGap cycles or later, because
      // the period held two offers of it and a hold can take only one.
      grant_wait_period :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !open_q || ((32'(prio_age) > PriorityCycles)
                    ? (32'(grant_wait_q) + OfferGap + 1 <= 32'(prio_age))
                    : (32'(grant_wait_q) + OfferGap + 1 <= 32'(prio_age) + RoundCycles)));
    end

    one_grant_per_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (accept[l] & (accept[l] - 1'b1)) == '0);
    grant_only_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (accept[l] & ~valid1_q[l]) == '0);
    for (genvar c = 0; c < NumCand; c++) begin : g_cand_sva
      for (genvar d = c + 1; d < NumCand; d++) begin : g_pair_sva
        one_cand_per_half :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(req_i[l][c].valid && req_i[l][d].valid && (half[l][c] == half[l][d])))
        else $error("imd_xbar: lane %0d offers two candidates on half %0d", l, half[l][c]);
      end
      half_of_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_i[l][c].valid
          || (32'(req_i[l][c].half) == (32'(req_i[l][c].base) + 32'(req_i[l][c].line)) % NumHalves))
      else
        $error(
            "imd_xbar: lane %0d offers half %0d for line %0d", l, req_i[l][c].half, req_i[l][c].line
        );
      accept_in_region :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_outside[l*NumCand+c])
      else $error("imd_xbar: lane %0d read outside its region", l);
    end
  end

  // The run monitor adds state to every lane and slows a simulation of the
  // crossbar by about 60%, so only the rule-memory bench and the proofs of
  // the bound build it.
`ifdef FORMAL
`ifdef IMD_FORMAL_CTX_WAIT
`define IMD_XBAR_CTX_WAIT
`endif
`elsif IMD_XBAR_CTX_MONITOR
`define IMD_XBAR_CTX_WAIT
`endif
`ifdef IMD_XBAR_CTX_WAIT
  // A run of a context lasts from an offer in any slot until its grant, with
  // offers at most OfferGap cycles apart. While a lane offers its open runs
  // in the order they began, slot 0 first, its oldest open run (the lead) is
  // offered as candidate 0 within OfferGap cycles of taking the lead, and so
  // is granted within CtxWaitStep cycles. A context that found k older runs
  // open in its lane is therefore granted within (k + 1) x CtxWaitStep
  // cycles.
  localparam int unsigned CtxWaitStep = PriorityCycles * NumLanes + OfferGap + 3;
  localparam int unsigned CtxWaitMax = Cfg.NumCtx * CtxWaitStep;
  localparam int unsigned CtxWaitW = $clog2(CtxWaitMax + 2);
  localparam int unsigned LeadW = $clog2(CtxWaitStep + 1);
  localparam int unsigned AheadW = $clog2(Cfg.NumCtx + 1);

  for (genvar l = 0; l < NumLanes; l++) begin : g_run_sva
    typedef logic [Cfg.NumCtx-1:0] ctxs_t;

    ctxs_t                 run_offered;
    ctxs_t                 run_granted;
    ctxs_t                 run_start;
    ctxs_t                 run_live;  // open run that goes on after this cycle
    ctxs_t                 slot_ctx     [NumCand];  // context of each valid slot, one-hot
    ctxs_t                 run_below    [Cfg.NumCtx];  // runs starting in a lower slot
    logic [    AheadW-1:0] run_ahead    [Cfg.NumCtx];
    logic [    AheadW-1:0] run_behind   [Cfg.NumCtx];  // open runs older than it
    ctxs_t                 run_lead;  // oldest open run
    logic [     LeadW-1:0] lead_age;  // cycles in the lead since the last break
    logic                  order_broken;
    ctxs_t                 run_open_q;
    ctxs_t                 run_kept_q;  // offers in run order since it began
    ctxs_t                 run_older_q  [Cfg.NumCtx];  // runs that began before its own
    logic [      GapW-1:0] run_since_q  [Cfg.NumCtx];
    logic [  CtxWaitW-1:0] run_wait_q   [Cfg.NumCtx];
    logic [    AheadW-1:0] run_ahead_q  [Cfg.NumCtx];  // older runs open at its start
    ctxs_t                 run_lead_q;
    logic                  order_broken_q;
    logic [     LeadW-1:0] lead_age_q;

    // Offers and grants by context
    always_comb begin
      run_offered = '0;
      run_granted = '0;
      for (int unsigned c = 0; c < NumCand; c++) begin
        slot_ctx[c] = '0;
        if (valid1_q[l][c] && (32'(ctx1_q[l][c]) < Cfg.NumCtx)) begin
          slot_ctx[c][ctx1_q[l][c]] = 1'b1;
        end
        run_offered = run_offered | slot_ctx[c];
        run_granted = run_granted | (slot_ctx[c] & {Cfg.NumCtx{accept[l][c]}});
      end
      run_start = run_offered & ~run_open_q;
      for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
        run_live[x] = run_open_q[x] && !run_granted[x]
            && (run_offered[x] || (32'(run_since_q[x]) < OfferGap));
      end

      // Runs that start in a slot below the lowest slot of each context
      for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
        run_below[x] = '0;
      end
      for (int c = NumCand - 1; c >= 0; c--) begin
        ctxs_t lower;
        lower = '0;
        for (int d = 0; d < c; d++) begin
          lower = lower | slot_ctx[d];
        end
        for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
          if (slot_ctx[c][x]) begin
            run_below[x] = lower & run_start & ~run_granted;
          end
        end
      end

      for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
        ctxs_t others;
        others      = '1;
        others[x]   = 1'b0;
        run_ahead[x]  = AheadW'($countones((run_live | run_below[x]) & others));
        run_behind[x] = AheadW'($countones(run_open_q & run_older_q[x] & others));
        run_lead[x]   = run_open_q[x] && ((run_open_q & run_older_q[x] & others) == '0);
      end
      lead_age = ((run_lead == run_lead_q) && !order_broken_q) ? lead_age_q : '0;
    end

    // Run order, a slot above an empty one or offering a run that began
    // after a later slot's
    always_comb begin
      order_broken = 1'b0;
      for (int unsigned c = 1; c < NumCand; c++) begin
        if (valid1_q[l][c] && !valid1_q[l][c-1]) begin
          order_broken = 1'b1;
        end
      end
      for (int unsigned c = 0; c < NumCand; c++) begin
        for (int unsigned d = c + 1; d < NumCand; d++) begin
          for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
            if (slot_ctx[c][x] && ((slot_ctx[d] & run_open_q & ~slot_ctx[c]
                                    & (run_open_q[x] ? run_older_q[x] : '1)) != '0)) begin
              order_broken = 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_open_q     <= '0;
        run_kept_q     <= '0;
        run_lead_q     <= '0;
        order_broken_q <= 1'b0;
        lead_age_q     <= '0;
        for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
          run_older_q[x] <= '0;
          run_since_q[x] <= '0;
          run_wait_q[x]  <= '0;
          run_ahead_q[x] <= '0;
        end
      end else begin
        run_lead_q     <= run_lead;
        order_broken_q <= order_broken;
        lead_age_q     <= (32'(lead_age) > CtxWaitStep - 1) ? lead_age : lead_age + 1'b1;
        for (int unsigned x = 0; x < Cfg.NumCtx; x++) begin
          if (run_granted[x]) begin
            run_open_q[x] <= 1'b0;
          end else if (run_offered[x]) begin
            run_open_q[x]  <= 1'b1;
            run_since_q[x] <= GapW'(1);
            if (run_open_q[x]) begin
              run_kept_q[x] <= run_kept_q[x] && !order_broken;
              run_wait_q[x] <= (32'(run_wait_q[x]) > CtxWaitMax) ? run_wait_q[x] : run_wait_q[x] + 1'b1;
            end else begin
              run_kept_q[x] <= !order_broken;
              run_wait_q[x] <= CtxWaitW'(1);
            end
          end else if (run_open_q[x] && (32'(run_since_q[x]) < OfferGap)) begin
            run_since_q[x] <= run_since_q[x] + 1'b1;
            run_kept_q[x]  <= run_kept_q[x] && !order_broken;
            run_wait_q[x]  <= (32'(run_wait_q[x]) > CtxWaitMax) ? run_wait_q[x] : run_wait_q[x] + 1'b1;
          end else begin
            run_open_q[x] <= 1'b0;
          end

          if (run_start[x]) begin
            run_ahead_q[x] <= run_ahead[x];
            run_older_q[x] <= run_open_q | run_below[x];
          end else begin
            run_older_q[x] <= run_older_q[x] & ~run_start;
          end
        end
      end
    end

    // The lead is granted within CtxWaitStep cycles of taking the lead.
    lead_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_lead == '0) || (32'(lead_age) < CtxWaitStep));

    for (genvar x = 0; x < Cfg.NumCtx; x++) begin : g_run_ctx_sva
      ctx_grant_wait_bounded :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(run_open_q[x] && run_kept_q[x])
          || (32'(run_wait_q[x]) <= (32'(run_ahead_q[x]) + 1) * CtxWaitStep))
      else $error("imd_xbar: lane %0d ctx %0d waited %0d cycles behind %0d older runs", l, x,
                  run_wait_q[x], run_ahead_q[x]);

      // Steps of the bound for the induction. A lead of OfferGap cycles or
      // more runs as candidate 0, and a run has waited at most a whole step
      // for every older run that closed since it began.
      ctx_grant_wait_lead :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(run_lead[x] && (32'(lead_age) >= OfferGap))
          || (g_lane_sva[l].g_ctx_sva[x].open_q
              && (32'(g_lane_sva[l].g_ctx_sva[x].grant_wait_q) + OfferGap - 1 >= 32'(lead_age))));
      ctx_grant_wait_step :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(run_open_q[x] && run_kept_q[x])
          || (32'(run_wait_q[x]) + 32'(run_behind[x]) * CtxWaitStep
              <= 32'(run_ahead_q[x]) * CtxWaitStep + 32'(lead_age) + 1));
      ctx_grant_wait_behind :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !run_open_q[x] || (run_behind[x] <= run_ahead_q[x]));
      for (genvar z = 0; z < Cfg.NumCtx; z++) begin : g_pair_run_sva
        if (z != x) begin : g_other
          ctx_grant_wait_order :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(run_open_q[x] && run_open_q[z])
              || ((run_older_q[z][x] != run_older_q[x][z]) && (run_behind[x] != run_behind[z])));
        end
      end
    end
  end
`undef IMD_XBAR_CTX_WAIT
`endif

  priority_one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prio_lane_q != '0) && ((prio_lane_q & (prio_lane_q - 1'b1)) == '0));

  for (genvar h = 0; h < NumHalves; h++) begin : g_half_sva
    logic [31:0] takers;
    always_comb begin
      takers = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          takers = takers + 32'(accept[l][c] && dec2[l][c][h]);
        end
      end
    end
    one_grant_per_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) takers <= 1);
    read_only_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_o[h] || read_in_region[h])
    else $error("imd_xbar: half %0d read row %0d outside the reader's region", h, row_o[h]);
    hold_blocks_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_q[h] || !rd_o[h]);
  end
`endif

endmodule
