// Matcher lane: twelve contexts walk the automaton through one rule-memory port.
// verilog_format: off
module imd_lane import imd_pkg::*; #(
  parameter imd_cfg_t    Cfg     = ImdCfgFull,
  parameter int unsigned LaneIdx = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [Cfg.NumTenants-1:0] tenant_held_i,   // report queue full, stall mode
  input  logic [Cfg.NumTenants-1:0] tenant_wait_i,   // held after a reset, truncation waits
  input  logic [Cfg.NumTenants-1:0] tenant_drop_i,   // ring off, reports dropped
  input  logic [Cfg.NumTenants-1:0] tenant_stop_i,
  input  logic [Cfg.NumTenants-1:0] tenant_reset_i,  // pulse, pieces running become stale
  input  logic [Cfg.NumTenants-1:0] tenant_credit_i, // report deficit above zero
  input  logic [Cfg.NumTenants-1:0] tenant_debt_i,   // reads held back
  // dispatch
  input  logic        disp_valid_i,
  input  dispatch_t   disp_i,
  input  logic        disp_stale_i,    // piece admitted before a tenant reset
  output logic        disp_ready_o,
  output logic [CtxW:0] busy_o,
  // rule memory: offer in cycle t, grant in t+2, response in t+5
  output rm_req_t     rm_req_o [CandPerLane],
  input  logic [CandPerLane-1:0] rm_gnt_i,
  input  rm_rsp_t     rm_rsp_i,
  // segment buffer
  output logic        fetch_valid_o,
  output fetch_req_t  fetch_req_o,
  input  logic        fetch_ready_i,
  input  logic        fetch_rsp_valid_i,
  input  fetch_rsp_t  fetch_rsp_i,
  output logic        rel_valid_o,
  output block_t      rel_block_o,
  input  logic        rel_ready_i,
  // reports and piece-end markers: registered offer, the take answers the
  // offer of the cycle before
  output logic        rpt_valid_o,
  output lane_rpt_t   rpt_o,
  output logic        rpt_more_o,      // another context of a tenant with credit asks
  input  logic        rpt_take_i,
  // final state
  output logic        fstate_valid_o,
  output fstate_t     fstate_o,
  input  logic        fstate_ready_i,
  // read charges and context release
  output logic        charge_valid_o,
  output charge_t     charge_o,
  input  logic        charge_ready_i,
  // malformed image
  output logic        malformed_valid_o,
  output tenant_t     malformed_tenant_o
);
// verilog_format: on

  localparam int unsigned NumCtx = Cfg.NumCtx;
  localparam int unsigned HalfW = $clog2(Cfg.NumBanks) + 1;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants);
  localparam int unsigned FieldW = 224;  // low part of a line, every field but the bitmap or bytes
  localparam int unsigned PathBytes = 4;  // chain bytes compared per pass
  localparam int unsigned UsedW = $clog2(PathBytes + 1);

  // PIECE AND CONTEXT STATE
  // verilator lint_off UNUSEDSIGNAL
  dispatch_t disp_q[NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  lane_step_e step_q[NumCtx];
  line_t line_q[NumCtx];
  logic [DepthW-1:0] exp_q[NumCtx];
  logic [NumCtx-1:0] list_q;
  line_t list_line_q[NumCtx];
  len_t pos_q[NumCtx];
  logic [PosW-1:0] cpos_q[NumCtx];
  line_t st_line_q[NumCtx];
  logic [PosW-1:0] st_pos_q[NumCtx];
  logic [DepthW-1:0] st_depth_q[NumCtx];
  status_e status_q[NumCtx];
  logic [255:0] root_bm_q[NumCtx];
  line_t root_child_q[NumCtx];
  logic [NumCtx-1:0] ctx_free;
  logic [NumCtx-1:0] ctx_ready;
  logic [NumCtx-1:0] ctx_root;
  logic [NumCtx-1:0] ctx_flight;
  logic [NumCtx-1:0] ctx_end;

  // per-context views for the submodules
  tenant_t ctx_tenant[NumCtx];
  rec_t ctx_rec[NumCtx];
  flow_t ctx_flow[NumCtx];
  seq_t ctx_seq[NumCtx];
  line_t ctx_base[NumCtx];
  line_t ctx_limit[NumCtx];
  len_t ctx_first[NumCtx];
  len_t ctx_last[NumCtx];
  logic [3:0] ctx_n_blocks[NumCtx];
  block_t [MaxPieceBlocks-1:0] ctx_blocks[NumCtx];
  logic [NumCtx-1:0] ctx_trunc;
  logic [NumCtx-1:0] ctx_final;
  logic [NumCtx-1:0] ctx_stopped;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_tenant[c]   = disp_q[c].piece.tenant;
      ctx_rec[c]      = disp_q[c].piece.rec;
      ctx_flow[c]     = disp_q[c].piece.flow;
      ctx_seq[c]      = disp_q[c].piece.seq;
      ctx_base[c]     = disp_q[c].base;
      ctx_limit[c]    = disp_q[c].limit;
      ctx_first[c]    = disp_q[c].piece.first;
      ctx_last[c]     = disp_q[c].piece.last;
      ctx_n_blocks[c] = disp_q[c].piece.n_blocks;
      ctx_blocks[c]   = disp_q[c].piece.blocks;
      ctx_trunc[c]    = disp_q[c].trunc;
      ctx_final[c]    = disp_q[c].piece.final_st;
      ctx_stopped[c]  = tenant_stop_i[TenIdxW'(disp_q[c].piece.tenant)];
    end
  end

  // DISPATCH
  // A reset pulse in the cycle of a dispatch makes the piece stale too,
  // because its generation is the one the pulse ends.
  logic               disp_stale;
  logic [ NumCtx-1:0] free;
  logic [ NumCtx-1:0] disp_take;
  logic [CtxIdxW-1:0] disp_ctx;

  // Busy count and ready come from state alone, because the scheduler
  // picks the lane from them in the cycle it dispatches.
  always_comb begin
    disp_ctx = '0;
    busy_o   = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      free[c] = ctx_free[c];
      busy_o  = busy_o + (CtxW + 1)'(!free[c]);
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (free[c]) begin
        disp_ctx = CtxIdxW'(c);
      end
    end
    disp_ready_o = (free != '0);
  end

  assign disp_stale = disp_stale_i || tenant_reset_i[TenIdxW'(disp_i.piece.tenant)];

  always_comb begin
    disp_take = '0;
    if (disp_valid_i && disp_ready_o) begin
      disp_take[disp_ctx] = 1'b1;
    end
  end

  // BYTE WINDOWS
  logic                      p3_valid_q;  // pass in RSP1
  ctx_t                      p3_ctx_q;
  logic                      p3_inject_q;
  logic [   NumCtx-1:0]      byte_ok;
  logic [PathBytes-1:0][7:0] win_bytes;
  logic [   NumCtx-1:0]      fetch_idle;
  logic [   NumCtx-1:0]      released;
  logic [   NumCtx-1:0]      win_active;
  logic [   NumCtx-1:0]      win_ending;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      win_active[c] = !ctx_free[c] && !ctx_end[c];
      win_ending[c] = ctx_end[c];
    end
  end

  imd_lane_window #(
      .Cfg     (Cfg),
      .NumBytes(PathBytes)
  ) u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (disp_take),
      .start_first_i    (disp_i.piece.first),
      .first_i          (ctx_first),
      .last_i           (ctx_last),
      .n_blocks_i       (ctx_n_blocks),
      .blocks_i         (ctx_blocks),
      .pos_i            (pos_q),
      .active_i         (win_active),
      .ending_i         (win_ending),
      .byte_ok_o        (byte_ok),
      .rd_valid_i       (p3_valid_q),
      .rd_ctx_i         (p3_ctx_q),
      .rd_bytes_o       (win_bytes),
      .fetch_idle_o     (fetch_idle),
      .released_o       (released),
      .fetch_valid_o    (fetch_valid_o),
      .fetch_req_o      (fetch_req_o),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_rsp_valid_i(fetch_rsp_valid_i),
      .fetch_rsp_i      (fetch_rsp_i),
      .rel_valid_o      (rel_valid_o),
      .rel_block_o      (rel_block_o),
      .rel_ready_i      (rel_ready_i)
  );

  // ISSUE
  logic  [NumCtx-1:0] ready;
  logic  [NumCtx-1:0] root_ready;
  logic  [NumCtx-1:0] enter;
  logic  [NumCtx-1:0] next_ready;
  logic  [NumCtx-1:0] offer;
  logic  [NumCtx-1:0] denied;
  logic  [ HalfW-1:0] issue_half  [NumCtx];
  line_t              issue_line  [NumCtx];
  logic               pass_valid;
  ctx_t               pass_ctx;
  logic               pass_inject;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic needs_byte;
      needs_byte = !list_q[c] && (pos_q[c] != ctx_last[c]) &&
          !((step_q[c] == StepRootLoad) && (disp_q[c].piece.start.line != line_t'(RootLine)));
      ready[c] = (ctx_ready[c] || denied[c]) && (!needs_byte || byte_ok[c]);
      root_ready[c] = ctx_root[c] && (byte_ok[c] || (pos_q[c] == ctx_last[c]));
    end
  end

  imd_lane_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready),
      .root_ready_i (root_ready),
      .enter_i      (enter),
      .next_ready_i (next_ready),
      .half_i       (issue_half),
      .line_i       (issue_line),
      .base_i       (ctx_base),
      .limit_i      (ctx_limit),
      .tenant_i     (ctx_tenant),
      .tenant_debt_i(tenant_debt_i),
      .rm_req_o     (rm_req_o),
      .rm_gnt_i     (rm_gnt_i),
      .offer_o      (offer),
      .denied_o     (denied),
      .pass_valid_o (pass_valid),
      .pass_ctx_o   (pass_ctx),
      .pass_inject_o(pass_inject)
  );

  // RSP1, RSP2
  logic p4_valid_q;
  ctx_t p4_ctx_q;
  logic p4_inject_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q  <= 1'b0;
      p3_ctx_q    <= '0;
      p3_inject_q <= 1'b0;
      p4_valid_q  <= 1'b0;
      p4_ctx_q    <= '0;
      p4_inject_q <= 1'b0;
    end else begin
      p3_valid_q  <= pass_valid;
      p3_ctx_q    <= pass_ctx;
      p3_inject_q <= pass_inject;
      p4_valid_q  <= p3_valid_q;
      p4_ctx_q    <= p3_ctx_q;
      p4_inject_q <= p3_inject_q;
    end
  end

  // Context fields are picked in RSP2 so that RANK1 starts from flops.
  typedef struct packed {
    logic                      valid;
    ctx_t                      ctx;
    logic                      inject;
    logic                      list;
    lane_step_e                step;
    line_t                     line;
    logic [PosW-1:0]           cpos;
    logic [DepthW-1:0]         exp;
    logic [PathBytes-1:0][7:0] data_bytes;
    logic [UsedW-1:0]          avail;       // bytes in the chunk and the piece, at most PathBytes
    logic                      ends;        // avail reaches the end of the piece
    logic [255:0]              root_bm;
    line_t                     root_child;
    logic                      at_last;     // no byte left
    logic                      next_last;   // the byte is the last one
    logic                      owned;       // the consumed byte is an owned end offset
    logic [PathBytes-1:0]      owned_at;    // byte j of the pass is an owned end offset
    off_t                      offset;      // flow offset of the consumed byte
    logic                      stopped;
    ac_state_t                 start;
    tenant_t                   tenant;
  } rank1_t;

  rank1_t r1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_q <= '0;
    end else begin
      len_t             left;
      logic [      5:0] chunk_left;
      logic [UsedW-1:0] avail;
      left       = ctx_last[p4_ctx_q] - pos_q[p4_ctx_q];
      chunk_left = 6'd32 - 6'(pos_q[p4_ctx_q][4:0]);
      avail      = UsedW'(PathBytes);
      if (32'(chunk_left) < 32'(avail)) avail = UsedW'(chunk_left);
      if (32'(left) < 32'(avail)) avail = UsedW'(left);
      r1_q.valid <= p4_valid_q;
      r1_q.ctx <= p4_ctx_q;
      r1_q.inject <= p4_inject_q;
      r1_q.list <= list_q[p4_ctx_q];
      r1_q.step <= (p4_inject_q && (step_q[p4_ctx_q] != StepPath)) ? StepRoot : step_q[p4_ctx_q];
      r1_q.line <= list_q[p4_ctx_q] ? list_line_q[p4_ctx_q] : line_q[p4_ctx_q];
      r1_q.cpos <= cpos_q[p4_ctx_q];
      r1_q.exp <= exp_q[p4_ctx_q];
      r1_q.data_bytes <= win_bytes;
      r1_q.avail <= avail;
      r1_q.ends <= (32'(left) == 32'(avail));
      r1_q.root_bm <= root_bm_q[p4_ctx_q];
      r1_q.root_child <= root_child_q[p4_ctx_q];
      r1_q.at_last <= (pos_q[p4_ctx_q] == ctx_last[p4_ctx_q]);
      r1_q.next_last <= (pos_q[p4_ctx_q] + 1'b1 == ctx_last[p4_ctx_q]);
      r1_q.owned <= (pos_q[p4_ctx_q] > disp_q[p4_ctx_q].piece.own);
      for (int unsigned j = 0; j < PathBytes; j++) begin
        r1_q.owned_at[j] <= (pos_q[p4_ctx_q] + len_t'(j) >= disp_q[p4_ctx_q].piece.own);
      end
      r1_q.offset  <= disp_q[p4_ctx_q].piece.seg_off + off_t'(pos_q[p4_ctx_q]) - 1'b1;
      r1_q.stopped <= ctx_stopped[p4_ctx_q];
      r1_q.start   <= disp_q[p4_ctx_q].piece.start;
      r1_q.tenant  <= ctx_tenant[p4_ctx_q];
    end
  end

  // PATH LINE CACHE
  // A context on a chain keeps its path line here, so the passes along the
  // chain make no rule-memory read. Read in RSP2, data in RANK1.
  logic         [LineBits-1:0] cache_rdata;
  logic                        cache_we;
  logic                        cache_re;

  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t                node;
  // verilator lint_on UNUSEDSIGNAL

  assign node = bitmap_node_t'(rm_rsp_i.data);
  assign cache_we = r1_q.valid && !r1_q.inject && !r1_q.list && !rm_rsp_i.err &&
      (node.kind == LinePath) && (32'(r1_q.ctx) < NumCtx);
  assign cache_re = p4_valid_q && p4_inject_q && (step_q[p4_ctx_q] == StepPath) &&
      (32'(p4_ctx_q) < NumCtx);

  imd_ram_1r1w #(
      .Depth(NumCtx),
      .Width(LineBits)
  ) u_path_cache (
      .clk_i  (clk_i),
      .we_i   (cache_we),
      .waddr_i(CtxIdxW'(r1_q.ctx)),
      .wdata_i(rm_rsp_i.data),
      .re_i   (cache_re),
      .raddr_i(CtxIdxW'(p4_ctx_q)),
      .rdata_o(cache_rdata)
  );

  typedef struct packed {
    logic              valid;
    ctx_t              ctx;
    logic              list;
    logic              err;
    logic              stopped;
    logic              bad;
    logic              output_hit;
    logic              implicit;    // output of a depth-1 node, read first
    lane_step_e        step;        // next step
    line_t             line;
    logic [PosW-1:0]   cpos;
    logic [DepthW-1:0] exp;
    logic [UsedW-1:0]  pos_add;
    logic              st_upd;
    line_t             st_line;
    logic [PosW-1:0]   st_pos;
    logic [DepthW-1:0] st_depth;
    logic [FieldW-1:0] fields;
    off_t              offset;
    tenant_t           tenant;
  } next_t;

  next_t next_q;

  imd_lane_step #(
      .NumBytes(PathBytes),
      .rank1_t (rank1_t),
      .next_t  (next_t)
  ) u_step (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .r1_i      (r1_q),
      .rsp_err_i (rm_rsp_i.err),
      .rsp_data_i(rm_rsp_i.data),
      .cache_i   (cache_rdata),
      .next_o    (next_q)
  );

  // NEXT
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t              out_node;
  list_line_t                list_line;
  // verilator lint_on UNUSEDSIGNAL
  logic                      line_bad;
  logic                      ow_start;
  logic                      ow_line;
  logic         [NumCtx-1:0] ow_read;
  line_t                     ow_read_line [NumCtx];
  logic         [NumCtx-1:0] ow_read_take;
  logic         [NumCtx-1:0] ow_idle;
  logic         [NumCtx-1:0] ow_end;
  logic         [NumCtx-1:0] marker_done;
  logic         [ HalfW-1:0] next_half;

  always_comb begin
    out_node = bitmap_node_t'({(LineBits - FieldW)'(0), next_q.fields});
    list_line = list_line_t'({(LineBits - FieldW)'(0), next_q.fields});
    ow_start = next_q.valid && next_q.output_hit;
    ow_line = next_q.valid && next_q.list;
    next_half = HalfW'(ctx_base[next_q.ctx]) + HalfW'(next_q.line);
    ow_end = ctx_end;
  end

  imd_outwalk #(
      .Cfg(Cfg)
  ) u_outwalk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tenant_held_i   (tenant_held_i),
      .tenant_wait_i   (tenant_wait_i),
      .tenant_drop_i   (tenant_drop_i),
      .tenant_stop_i   (tenant_stop_i),
      .tenant_reset_i  (tenant_reset_i),
      .tenant_credit_i (tenant_credit_i),
      .ctx_tenant_i    (ctx_tenant),
      .ctx_rec_i       (ctx_rec),
      .ctx_flow_i      (ctx_flow),
      .ctx_seq_i       (ctx_seq),
      .ctx_trunc_i     (ctx_trunc),
      .clear_i         (disp_take),
      .clear_stale_i   (disp_stale),
      .start_valid_i   (ow_start),
      .start_ctx_i     (next_q.ctx),
      .start_ids_i     (out_node.ids),
      .start_n_inline_i(out_node.n_inline),
      .start_list_vld_i(out_node.list_vld),
      .start_list_i    (out_node.list),
      .start_depth_i   (out_node.depth),
      .start_node_i    (next_q.implicit),
      .start_offset_i  (next_q.offset),
      .line_valid_i    (ow_line),
      .line_ctx_i      (next_q.ctx),
      .line_err_i      (next_q.err),
      .line_stop_i     (next_q.stopped),
      .line_i          (list_line),
      .line_bad_o      (line_bad),
      .read_o          (ow_read),
      .read_line_o     (ow_read_line),
      .read_take_i     (ow_read_take),
      .idle_o          (ow_idle),
      .end_i           (ow_end),
      .end_status_i    (status_q),
      .marker_done_o   (marker_done),
      .rpt_valid_o     (rpt_valid_o),
      .rpt_o           (rpt_o),
      .rpt_more_o      (rpt_more_o),
      .rpt_take_i      (rpt_take_i)
  );

  // MALFORMED IMAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_valid_o  <= 1'b0;
      malformed_tenant_o <= '0;
    end else begin
      malformed_valid_o  <= next_q.valid && !next_q.stopped && (next_q.bad || line_bad);
      malformed_tenant_o <= next_q.tenant;
    end
  end

  // PIECE END
  logic [NumCtx-1:0] read_back;  // line for the context in RANK1
  logic [NumCtx-1:0] root_load;
  logic [NumCtx-1:0] ending;
  logic [NumCtx-1:0] scanning;
  logic [NumCtx-1:0] freed;

  always_comb begin
    ending   = ctx_end;
    scanning = ~ctx_free & ~ctx_end;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      read_back[c] = r1_q.valid && !r1_q.inject && (32'(r1_q.ctx) == c);
      root_load[c] = read_back[c] && (r1_q.step == StepRootLoad) && !r1_q.list;
    end
  end

  imd_lane_end #(
      .Cfg(Cfg)
  ) u_end (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (disp_take),
      .read_i        (read_back),
      .ending_i      (ending),
      .scanning_i    (scanning),
      .final_i       (ctx_final),
      .marker_done_i (marker_done),
      .released_i    (released),
      .fetch_idle_i  (fetch_idle),
      .tenant_i      (ctx_tenant),
      .rec_i         (ctx_rec),
      .flow_i        (ctx_flow),
      .st_line_i     (st_line_q),
      .st_pos_i      (st_pos_q),
      .st_depth_i    (st_depth_q),
      .status_i      (status_q),
      .freed_o       (freed),
      .fstate_valid_o(fstate_valid_o),
      .fstate_o      (fstate_o),
      .fstate_ready_i(fstate_ready_i),
      .charge_valid_o(charge_valid_o),
      .charge_o      (charge_o),
      .charge_ready_i(charge_ready_i)
  );

  // CONTEXT STATE
  imd_lane_ctx #(
      .Cfg   (Cfg),
      .next_t(next_t)
  ) u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tenant_stop_i (tenant_stop_i),
      .start_i       (disp_take),
      .disp_i        (disp_i),
      .next_i        (next_q),
      .next_half_i   (next_half),
      .line_bad_i    (line_bad),
      .byte_ok_i     (byte_ok),
      .root_load_i   (root_load),
      .root_bm_i     (node.bitmap),
      .root_child_i  (node.child),
      .offer_i       (offer),
      .denied_i      (denied),
      .pass_valid_i  (pass_valid),
      .pass_ctx_i    (pass_ctx),
      .pass_inject_i (pass_inject),
      .ow_read_i     (ow_read),
      .ow_read_line_i(ow_read_line),
      .ow_idle_i     (ow_idle),
      .freed_i       (freed),
      .disp_o        (disp_q),
      .free_o        (ctx_free),
      .ready_o       (ctx_ready),
      .next_ready_o  (next_ready),
      .offer_line_o  (issue_line),
      .offer_half_o  (issue_half),
      .root_o        (ctx_root),
      .flight_o      (ctx_flight),
      .end_o         (ctx_end),
      .ow_read_take_o(ow_read_take),
      .enter_o       (enter),
      .step_o        (step_q),
      .line_o        (line_q),
      .exp_o         (exp_q),
      .list_o        (list_q),
      .list_line_o   (list_line_q),
      .pos_o         (pos_q),
      .cpos_o        (cpos_q),
      .st_line_o     (st_line_q),
      .st_pos_o      (st_pos_q),
      .st_depth_o    (st_depth_q),
      .status_o      (status_q),
      .root_bm_o     (root_bm_q),
      .root_child_o  (root_child_q)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  rsp_when_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rm_rsp_i.valid == (r1_q.valid && !r1_q.inject))
  else $error("imd_lane %0d: response out of the loop's schedule", LaneIdx);

  rsp_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rm_rsp_i.valid |-> (rm_rsp_i.ctx == r1_q.ctx))
  else
    $error("imd_lane %0d: response for context %0d, expected %0d", LaneIdx, rm_rsp_i.ctx, r1_q.ctx);

  pass_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_q.valid |-> ctx_flight[next_q.ctx]);

  byte_ready_in_rank1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p4_valid_q && !list_q[p4_ctx_q] && (pos_q[p4_ctx_q] != ctx_last[p4_ctx_q]) &&
    (step_q[p4_ctx_q] != StepRootLoad) |-> byte_ok[p4_ctx_q]);

  dispatch_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i && disp_ready_o |-> ctx_free[disp_ctx]);
`endif

endmodule
