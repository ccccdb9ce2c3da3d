// Output walker of a lane: unrolls owned outputs into reports, one list line per context step.
module imd_outwalk
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    localparam int unsigned NumCtx = Cfg.NumCtx
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumTenants-1:0] tenant_held_i,
    input logic [Cfg.NumTenants-1:0] tenant_wait_i,  // held after a reset, truncation waits
    input logic [Cfg.NumTenants-1:0] tenant_drop_i,  // ring off, reports dropped here
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic [Cfg.NumTenants-1:0] tenant_credit_i,  // report deficit above zero
    // context fields
    input tenant_t ctx_tenant_i[NumCtx],
    input rec_t ctx_rec_i[NumCtx],
    input flow_t ctx_flow_i[NumCtx],
    input seq_t ctx_seq_i[NumCtx],
    input logic [NumCtx-1:0] ctx_trunc_i,
    input logic [NumCtx-1:0] clear_i,  // piece dispatched
    input logic clear_stale_i,  // dispatched piece is of before a tenant reset
    // output event, node fields as read
    input logic start_valid_i,
    input ctx_t start_ctx_i,
    input logic [InlineIds-1:0][RuleW-1:0] start_ids_i,
    input logic [3:0] start_n_inline_i,
    input logic start_list_vld_i,
    input line_t start_list_i,
    input logic [DepthW-1:0] start_depth_i,
    input logic start_node_i,  // first line is the depth-1 node of an implicit output
    input off_t start_offset_i,
    // returned match-list line
    input logic line_valid_i,
    input ctx_t line_ctx_i,
    input logic line_err_i,
    input logic line_stop_i,  // tenant stopped, drop the output
    // verilator lint_off UNUSEDSIGNAL
    input list_line_t line_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic line_bad_o,  // malformed, for line_valid_i
    // list-line reads
    output logic [NumCtx-1:0] read_o,
    output line_t read_line_o[NumCtx],
    input logic [NumCtx-1:0] read_take_i,
    output logic [NumCtx-1:0] idle_o,
    // piece end
    input logic [NumCtx-1:0] end_i,
    input status_e end_status_i[NumCtx],
    output logic [NumCtx-1:0] marker_done_o,
    // reports and markers, the take answers the offer of the cycle before
    output logic rpt_valid_o,
    output lane_rpt_t rpt_o,
    output logic rpt_more_o,  // another context of a tenant with credit asks
    input logic rpt_take_i
);

  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned LinesW = $clog2(MaxListLines + 1);
  localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants);

  typedef enum logic [2:0] {
    OwIdle,
    OwHold,  // output captured, waiting for the tenant's queue in stall mode
    OwEmit,
    OwRead,
    OwWait
  } ow_phase_e;

  typedef enum logic [1:0] {
    ExpFirst,
    ExpCont,
    ExpSuffix,
    ExpNode     // depth-1 bitmap node of an implicit output
  } ow_expect_e;

  // CONTEXT STATE
  ow_phase_e phase_q[NumCtx];
  logic [IdsPerLine-1:0][RuleW-1:0] ids_q[NumCtx];
  logic [3:0] n_q[NumCtx];  // IDs in the slot
  logic [3:0] idx_q[NumCtx];  // next ID to report
  off_t offset_q[NumCtx];
  logic [NumCtx-1:0] drop_q;  // rest of the output dropped
  logic [NumCtx-1:0] drop_for_hold_q;  // and that for a hold
  logic [NumCtx-1:0] drop_now_q;  // ring off, stale, or held in truncate mode
  logic [NumCtx-1:0] drop_hold_q;  // held in truncate mode, ring on, not stale
  logic [NumCtx-1:0] mute_q;  // offers no report: ring off, stale or held
  logic [NumCtx-1:0] stale_q;  // tenant reset since the piece was admitted
  logic [NumCtx-1:0] trunc_q;  // a report of the piece dropped for a hold
  logic [NumCtx-1:0] more_q;  // a list line follows
  line_t line_q[NumCtx];
  ow_expect_e expect_q[NumCtx];
  logic [DepthW-1:0] prev_depth_q[NumCtx];
  logic [5:0] prev_cont_q[NumCtx];
  logic [LinesW-1:0] lines_q[NumCtx];
  count_t n_reports_q[NumCtx];
  count_t n_drops_q[NumCtx];
  logic [NumCtx-1:0] marker_done_q;

  // LINE CHECKS
  logic [3:0] line_n_ids;
  logic line_more;
  line_t line_next;
  logic [DepthW-1:0] line_depth;
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t line_node;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [5:0] cont_expected;
    line_node = bitmap_node_t'(line_i);
    cont_expected = prev_cont_q[line_ctx_i] - 6'd1;
    line_bad_o = line_err_i || (line_i.kind != LineList) ||
        (line_i.n_ids > 4'(IdsPerLine)) || (32'(lines_q[line_ctx_i]) >= MaxListLines);
    unique case (expect_q[line_ctx_i])
      ExpNode: begin
        line_bad_o = line_err_i || (line_node.kind != LineBitmap) ||
            (line_node.depth != DepthW'(1)) || !line_node.out ||
            (line_node.n_inline > 4'(InlineIds));
      end
      ExpFirst: begin
        line_bad_o = line_bad_o || (line_i.depth > prev_depth_q[line_ctx_i]);
      end
      ExpCont: begin
        line_bad_o = line_bad_o || (line_i.depth != prev_depth_q[line_ctx_i]) ||
            (line_i.cont != cont_expected);
      end
      default: begin
        line_bad_o = line_bad_o || (line_i.depth >= prev_depth_q[line_ctx_i]);
      end
    endcase
    line_bad_o = line_valid_i && !line_stop_i && line_bad_o;
    if (expect_q[line_ctx_i] == ExpNode) begin
      line_n_ids = line_node.n_inline;
      line_more  = line_node.list_vld;
      line_next  = line_node.list;
      line_depth = line_node.depth;
    end else begin
      line_n_ids = line_i.n_ids;
      line_more  = line_i.next_vld;
      line_next  = line_i.next;
      line_depth = line_i.depth;
    end
  end

  // REPORT SELECTION
  // The offer is registered, and the take comes back registered one cycle
  // after the offer it answers. The context of that offer is kept in
  // sent_ctx_q. A context whose take arrives now is chosen with its next
  // report. The report path never takes the lane in the cycle after a take,
  // because the offer of that cycle was chosen before the take was known.
  logic                        offer_valid_q;
  lane_rpt_t                   offer_q;
  ctx_t                        offer_ctx_q;
  logic                        sent_valid_q;
  logic                        sent_marker_q;
  ctx_t                        sent_ctx_q;
  logic      [NumCtx-1:0]      taken;
  logic      [NumCtx-1:0]      on_offer;
  logic      [NumCtx-1:0]      reset_now;
  logic      [NumCtx-1:0]      kept;  // entry taken and queued
  logic      [NumCtx-1:0]      lost;  // entry taken in its tenant's reset cycle, not queued
  logic      [NumCtx-1:0][3:0] idx_next;
  logic      [NumCtx-1:0][3:0] left;  // IDs of the slot not taken
  logic      [NumCtx-1:0]      rpt_req;
  logic      [NumCtx-1:0]      marker_req;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      taken[c] = rpt_take_i && (32'(sent_ctx_q) == c);
      on_offer[c] = offer_valid_q && (32'(offer_ctx_q) == c);
      reset_now[c] = tenant_reset_i[TenIdxW'(ctx_tenant_i[c])];
      kept[c] = taken[c] && !sent_marker_q && !reset_now[c];
      lost[c] = taken[c] && !sent_marker_q && reset_now[c];
      idx_next[c] = idx_q[c] + 4'(taken[c] && !sent_marker_q);
      left[c] = n_q[c] - idx_next[c];
      marker_req[c] = (phase_q[c] == OwIdle) && end_i[c] && !marker_done_q[c] && !taken[c];
      rpt_req[c] = ((phase_q[c] == OwEmit) && (idx_next[c] < n_q[c]) && !mute_q[c])
                   || marker_req[c];
    end
  end

  // Contexts of tenants with report credit are offered first. The credit
  // view is registered per context, off the path to the offer, so it is
  // two cycles old at the take.
  logic [NumCtx-1:0] credit_q;
  logic [NumCtx-1:0] credit_req;
  logic [NumCtx-1:0] tier_req;
  logic              offer_more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        credit_q[c] <= tenant_credit_i[TenIdxW'(ctx_tenant_i[c])];
      end
    end
  end

  assign credit_req = rpt_req & credit_q;
  assign tier_req   = (credit_req != '0) ? credit_req : rpt_req;

  // The round robin moves past every context offered, so a refused offer
  // never hides another context's. An offer made in the cycle after a take
  // cannot be taken and does not count as a turn. Without that, two busy
  // contexts would alternate in step with the takes and one of them would
  // only be offered in the cycles the report path skips the lane.
  logic [ NumCtx-1:0] turn_q;  // contexts after the last one offered
  logic [ NumCtx-1:0] turn_prev_q;  // the same before that offer
  logic [ NumCtx-1:0] turn;
  logic [ NumCtx-1:0] turn_req;
  logic [ NumCtx-1:0] pick;
  logic [CtxIdxW-1:0] pick_idx;
  logic               pick_any;

  assign turn = rpt_take_i ? turn_prev_q : turn_q;
  assign turn_req = tier_req & turn;
  assign pick = (turn_req != '0) ? (turn_req & (~turn_req + 1'b1)) : (tier_req & (~tier_req + 1'b1));
  assign pick_any = (rpt_req != '0);

  always_comb begin
    pick_idx = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (pick[c]) begin
        pick_idx = CtxIdxW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q        <= '1;
      turn_prev_q   <= '1;
      offer_valid_q <= 1'b0;
      offer_more_q  <= 1'b0;
      offer_q       <= '0;
      offer_ctx_q   <= '0;
      sent_valid_q  <= 1'b0;
      sent_marker_q <= 1'b0;
      sent_ctx_q    <= '0;
    end else begin
      turn_prev_q <= turn;
      if (pick_any) begin
        turn_q <= ~((pick << 1) - 1'b1);
      end else begin
        turn_q <= turn;
      end

      offer_valid_q  <= pick_any;
      offer_more_q   <= (credit_req & ~pick) != '0;
      offer_ctx_q    <= ctx_t'(pick_idx);
      offer_q        <= '0;
      offer_q.tenant <= ctx_tenant_i[pick_idx];
      offer_q.rec    <= ctx_rec_i[pick_idx];
      offer_q.flow   <= ctx_flow_i[pick_idx];
      offer_q.seq    <= ctx_seq_i[pick_idx];
      if (marker_req[pick_idx]) begin
        offer_q.kind      <= RptMarker;
        offer_q.n_reports <= n_reports_q[pick_idx];
        offer_q.n_drops   <= n_drops_q[pick_idx];
        offer_q.trunc     <= trunc_q[pick_idx];
        offer_q.status    <= end_status_i[pick_idx];
      end else begin
        offer_q.kind   <= RptEntry;
        offer_q.rule   <= ids_q[pick_idx][idx_next[pick_idx][2:0]];
        offer_q.offset <= offset_q[pick_idx];
        offer_q.status <= StOk;
      end

      sent_valid_q  <= offer_valid_q;
      sent_marker_q <= (offer_q.kind == RptMarker);
      sent_ctx_q    <= offer_ctx_q;
    end
  end

  assign rpt_valid_o = offer_valid_q;
  assign rpt_o       = offer_q;
  assign rpt_more_o  = offer_more_q;

  // CONTEXT OUTPUTS
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      read_o[c]        = (phase_q[c] == OwRead);
      read_line_o[c]   = line_q[c];
      idle_o[c]        = (phase_q[c] == OwIdle);
      marker_done_o[c] = marker_done_q[c];
    end
  end

  // UNROLL
  logic [NumCtx-1:0] held;
  logic [NumCtx-1:0] trunc_now;  // held in truncate mode, outside the post-reset hold
  logic [NumCtx-1:0] hold_drop;  // rest of the output dropped for a hold, not stale

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      held[c] = tenant_held_i[TenIdxW'(ctx_tenant_i[c])];
      trunc_now[c] = ctx_trunc_i[c] && held[c] && !tenant_wait_i[TenIdxW'(ctx_tenant_i[c])];
      hold_drop[c] = drop_for_hold_q[c] && !stale_q[c];
    end
  end

  // The views of the hold, the ring state and the tenant reset are
  // registered per context, off the path from the report path to the
  // lane's offer. An offer is therefore chosen on a hold two cycles old,
  // which the report path's hold level allows for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_now_q  <= '0;
      drop_hold_q <= '0;
      mute_q      <= '0;
      stale_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        logic ring_off;
        logic stale;
        ring_off = tenant_drop_i[TenIdxW'(ctx_tenant_i[c])];
        stale = clear_i[c] ? clear_stale_i : (stale_q[c] || reset_now[c]);
        stale_q[c]     <= stale;
        drop_now_q[c]  <= ring_off || stale || trunc_now[c];
        drop_hold_q[c] <= !ring_off && !stale && trunc_now[c];
        mute_q[c]      <= ring_off || stale || held[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q          <= '0;
      drop_for_hold_q <= '0;
      trunc_q         <= '0;
      more_q          <= '0;
      marker_done_q   <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        phase_q[c]      <= OwIdle;
        ids_q[c]        <= '0;
        n_q[c]          <= '0;
        idx_q[c]        <= '0;
        offset_q[c]     <= '0;
        line_q[c]       <= '0;
        expect_q[c]     <= ExpFirst;
        prev_depth_q[c] <= '0;
        prev_cont_q[c]  <= '0;
        lines_q[c]      <= '0;
        n_reports_q[c]  <= '0;
        n_drops_q[c]    <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (clear_i[c]) begin
          phase_q[c]       <= OwIdle;
          n_q[c]           <= '0;
          idx_q[c]         <= '0;
          n_reports_q[c]   <= '0;
          n_drops_q[c]     <= '0;
          trunc_q[c]       <= 1'b0;
          marker_done_q[c] <= 1'b0;
        end else begin
          unique case (phase_q[c])
            OwIdle: begin
              if (start_valid_i && (32'(start_ctx_i) == c)) begin
                phase_q[c] <= OwHold;
                ids_q[c] <= start_ids_i;
                n_q[c] <= start_n_inline_i;
                idx_q[c] <= '0;
                offset_q[c] <= start_offset_i;
                more_q[c] <= start_list_vld_i;
                line_q[c] <= start_list_i;
                expect_q[c] <= start_node_i ? ExpNode : ExpFirst;
                prev_depth_q[c] <= start_depth_i;
                lines_q[c] <= '0;
              end
              if (taken[c] && sent_marker_q) begin
                marker_done_q[c] <= 1'b1;
              end
            end

            OwHold: begin
              if (tenant_stop_i[TenIdxW'(ctx_tenant_i[c])]) begin
                phase_q[c] <= OwIdle;
                n_q[c]     <= '0;
              end else if (drop_now_q[c] || trunc_now[c] || !held[c]) begin
                phase_q[c]         <= OwEmit;
                drop_q[c]          <= drop_now_q[c];
                drop_for_hold_q[c] <= drop_hold_q[c];
                if (drop_now_q[c]) begin
                  n_drops_q[c] <= n_drops_q[c] + count_t'(n_q[c]);
                  n_q[c]       <= '0;
                  trunc_q[c]   <= trunc_q[c] || (drop_hold_q[c] && (n_q[c] != '0));
                end
              end
            end

            OwEmit: begin
              n_reports_q[c] <= n_reports_q[c] + count_t'(kept[c]);
              idx_q[c]       <= idx_next[c];
              // A context on offer does not drop, because the offer may be
              // taken in this cycle. It is left out of the next choice and
              // drops in the cycle after, once the take is known.
              if (drop_now_q[c] && !drop_q[c] && !on_offer[c]) begin
                drop_q[c]          <= 1'b1;
                drop_for_hold_q[c] <= drop_hold_q[c];
                n_drops_q[c]       <= n_drops_q[c] + count_t'(left[c]) + count_t'(lost[c]);
                n_q[c]             <= idx_next[c];
                trunc_q[c]         <= trunc_q[c] || (drop_hold_q[c] && (left[c] != '0));
                phase_q[c]         <= more_q[c] ? OwRead : OwIdle;
              end else begin
                n_drops_q[c] <= n_drops_q[c] + count_t'(lost[c]);
                if (idx_next[c] == n_q[c]) begin
                  phase_q[c] <= more_q[c] ? OwRead : OwIdle;
                end
              end
            end

            OwRead: begin
              if (read_take_i[c]) begin
                phase_q[c] <= OwWait;
              end
            end

            default: begin
              if (line_valid_i && (32'(line_ctx_i) == c)) begin
                if (line_stop_i || line_bad_o) begin
                  phase_q[c] <= OwIdle;
                  n_q[c]     <= '0;
                end else begin
                  phase_q[c]      <= OwEmit;
                  ids_q[c]        <= line_i.ids;
                  idx_q[c]        <= '0;
                  more_q[c]       <= line_more;
                  line_q[c]       <= line_next;
                  expect_q[c]     <= (expect_q[c] == ExpNode) ? ExpFirst :
                      (line_i.cont != '0) ? ExpCont : ExpSuffix;
                  prev_depth_q[c] <= line_depth;
                  prev_cont_q[c]  <= line_i.cont;
                  lines_q[c]      <= lines_q[c] + LinesW'(expect_q[c] != ExpNode);
                  if (drop_q[c]) begin
                    n_drops_q[c] <= n_drops_q[c] + count_t'(line_n_ids);
                    n_q[c]       <= '0;
                    trunc_q[c]   <= trunc_q[c] || (hold_drop[c] && (line_n_ids != '0));
                  end else begin
                    n_q[c] <= line_n_ids;
                  end
                end
              end
            end
          endcase
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_valid_i |-> phase_q[start_ctx_i] == OwIdle)
  else $error("imd_outwalk: output for context %0d while it unrolls", start_ctx_i);

  line_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i |-> phase_q[line_ctx_i] == OwWait)
  else $error("imd_outwalk: list line for context %0d that asked for none", line_ctx_i);

  take_only_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_take_i |-> sent_valid_q);

  credit_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (credit_req != '0) |-> ((pick & credit_req) != '0) && ((pick & (pick - 1'b1)) == '0));

  take_not_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_take_i |=> !rpt_take_i);

  take_only_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_take_i & ~read_o) == '0);

  entry_taken_emitting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_take_i && !sent_marker_q |-> (phase_q[sent_ctx_q] == OwEmit)
                                     && (idx_q[sent_ctx_q] < n_q[sent_ctx_q]));

  // An offer the report path may take, that is one not made in the cycle
  // after a take, is the context's next report and not one it dropped.
  offer_is_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q && !rpt_take_i && (offer_q.kind == RptEntry)
      |-> (phase_q[offer_ctx_q] == OwEmit) && !drop_q[offer_ctx_q]
          && (idx_q[offer_ctx_q] < n_q[offer_ctx_q])
          && (offer_q.rule == ids_q[offer_ctx_q][idx_q[offer_ctx_q][2:0]]));

  marker_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q && !rpt_take_i && (offer_q.kind == RptMarker)
      |-> (phase_q[offer_ctx_q] == OwIdle) && !marker_done_q[offer_ctx_q]
          && (offer_q.n_reports == n_reports_q[offer_ctx_q])
          && (offer_q.n_drops == n_drops_q[offer_ctx_q]));

  // No entry of a stale piece is taken after the cycle of its reset pulse.
  // An offer made in the pulse cycle counts as stale, because stale_q only
  // rises in the cycle after.
  logic sent_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_stale_q <= 1'b0;
    end else begin
      sent_stale_q <= offer_valid_q && (stale_q[offer_ctx_q] || reset_now[offer_ctx_q]);
    end
  end

  stale_never_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_take_i && !sent_marker_q |-> !sent_stale_q)
  else $error("imd_outwalk: entry of a stale piece taken");

`endif

endmodule
