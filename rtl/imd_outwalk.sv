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
    input logic [Cfg.NumTenants-1:0] tenant_drop_i,  // ring off, reports dropped here
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,
    // context fields
    input tenant_t ctx_tenant_i[NumCtx],
    input rec_t ctx_rec_i[NumCtx],
    input flow_t ctx_flow_i[NumCtx],
    input seq_t ctx_seq_i[NumCtx],
    input logic [NumCtx-1:0] ctx_trunc_i,
    input logic [NumCtx-1:0] clear_i,  // piece dispatched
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
    // reports and markers
    output logic rpt_valid_o,
    output lane_rpt_t rpt_o,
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
  logic [NumCtx-1:0] drop_now_q;  // ring off, or held in truncate mode
  logic [NumCtx-1:0] drop_hold_q;  // held in truncate mode, ring on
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
  logic [ NumCtx-1:0] rpt_req;
  logic [ NumCtx-1:0] rpt_gnt;
  logic [CtxIdxW-1:0] rpt_idx;
  logic               rpt_any;
  logic [ NumCtx-1:0] marker_req;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      marker_req[c] = (phase_q[c] == OwIdle) && end_i[c] && !marker_done_q[c];
      rpt_req[c] = ((phase_q[c] == OwEmit) && (idx_q[c] < n_q[c]) && !drop_now_q[c])
                   || marker_req[c];
    end
  end

  // The offer may change every cycle, so the pointer moves on every cycle and
  // an entry the report path skips never hides another context's entry.
  imd_rr_arb #(
      .N(NumCtx)
  ) u_rpt_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rpt_req),
      .accept_i(1'b1),
      .gnt_o   (rpt_gnt),
      .idx_o   (rpt_idx),
      .valid_o (rpt_any)
  );

  always_comb begin
    rpt_o        = '0;
    rpt_o.tenant = ctx_tenant_i[rpt_idx];
    rpt_o.rec    = ctx_rec_i[rpt_idx];
    rpt_o.flow   = ctx_flow_i[rpt_idx];
    rpt_o.seq    = ctx_seq_i[rpt_idx];
    if (marker_req[rpt_idx]) begin
      rpt_o.kind      = RptMarker;
      rpt_o.n_reports = n_reports_q[rpt_idx];
      rpt_o.n_drops   = n_drops_q[rpt_idx];
      rpt_o.trunc     = trunc_q[rpt_idx];
      rpt_o.status    = end_status_i[rpt_idx];
    end else begin
      rpt_o.kind   = RptEntry;
      rpt_o.rule   = ids_q[rpt_idx][idx_q[rpt_idx][2:0]];
      rpt_o.offset = offset_q[rpt_idx];
      rpt_o.status = StOk;
    end
  end

  assign rpt_valid_o = rpt_any;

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
  logic [NumCtx-1:0] taken;
  logic [NumCtx-1:0] held;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      taken[c] = rpt_take_i && rpt_any && rpt_gnt[c];
      held[c]  = tenant_held_i[TenIdxW'(ctx_tenant_i[c])];
    end
  end

  // The drop view is registered per context, off the path from the report
  // path's hold to the lane's offer. A truncating tenant then adds at most
  // two reports to its queue after the hold level is crossed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_now_q  <= '0;
      drop_hold_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        logic ring_off;
        ring_off = tenant_drop_i[TenIdxW'(ctx_tenant_i[c])];
        drop_now_q[c]  <= ring_off || (ctx_trunc_i[c] && held[c]);
        drop_hold_q[c] <= !ring_off && ctx_trunc_i[c] && held[c];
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
              if (taken[c]) begin
                marker_done_q[c] <= 1'b1;
              end
            end

            OwHold: begin
              if (tenant_stop_i[TenIdxW'(ctx_tenant_i[c])]) begin
                phase_q[c] <= OwIdle;
                n_q[c]     <= '0;
              end else if (drop_now_q[c] || ctx_trunc_i[c] || !held[c]) begin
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
              if (drop_now_q[c] && !drop_q[c]) begin
                // the report in hand and the rest of the output
                drop_q[c]          <= 1'b1;
                drop_for_hold_q[c] <= drop_hold_q[c];
                n_drops_q[c]       <= n_drops_q[c] + count_t'(n_q[c]) - count_t'(idx_q[c]);
                n_q[c]             <= idx_q[c];
                trunc_q[c]         <= trunc_q[c] || (drop_hold_q[c] && (n_q[c] != idx_q[c]));
                phase_q[c]         <= more_q[c] ? OwRead : OwIdle;
              end else begin
                if (taken[c]) begin
                  idx_q[c]       <= idx_q[c] + 4'd1;
                  n_reports_q[c] <= n_reports_q[c] + 1'b1;
                end
                if ((idx_q[c] == n_q[c]) || (taken[c] && (idx_q[c] + 4'd1 == n_q[c]))) begin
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
                    trunc_q[c]   <= trunc_q[c] || (drop_for_hold_q[c] && (line_n_ids != '0));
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_take_i |-> rpt_valid_o);

  take_only_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_take_i & ~read_o) == '0);

  no_dropped_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_valid_o && (rpt_o.kind == RptEntry) |-> !drop_now_q[rpt_idx]);

  marker_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_valid_o && (rpt_o.kind == RptMarker) |-> (phase_q[rpt_idx] == OwIdle));
`endif

endmodule
