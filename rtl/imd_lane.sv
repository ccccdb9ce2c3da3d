// Matcher lane: twelve contexts walk the automaton through one rule-memory port.
// verilog_format: off
module imd_lane import imd_pkg::*; #(
  parameter imd_cfg_t    Cfg     = ImdCfgFull,
  parameter int unsigned LaneIdx = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [Cfg.NumTenants-1:0] tenant_held_i,   // report queue full, stall mode
  input  logic [Cfg.NumTenants-1:0] tenant_drop_i,   // ring off, reports dropped
  input  logic [Cfg.NumTenants-1:0] tenant_stop_i,
  // dispatch
  input  logic        disp_valid_i,
  input  dispatch_t   disp_i,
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
  // reports and piece-end markers, offer may change every cycle
  output logic        rpt_valid_o,
  output lane_rpt_t   rpt_o,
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

  typedef enum logic [2:0] {
    CtxFree,
    CtxReady,    // read to offer
    CtxRoot,     // pass without a read, at the root or on a chain
    CtxOffered,
    CtxFlight,
    CtxOut,      // output walker busy
    CtxEnd
  } ctx_phase_e;

  // PIECE AND CONTEXT STATE
  // verilator lint_off UNUSEDSIGNAL
  dispatch_t disp_q[NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  ctx_phase_e phase_q[NumCtx];
  lane_step_e step_q[NumCtx];
  line_t line_q[NumCtx];  // line of the next read
  logic [DepthW-1:0] exp_q[NumCtx];  // depth the read is checked against
  logic [HalfW-1:0] half_q[NumCtx];
  logic [NumCtx-1:0] list_q;  // the pending read is a list line
  line_t list_line_q[NumCtx];
  logic [HalfW-1:0] list_half_q[NumCtx];
  len_t pos_q[NumCtx];  // next byte to consume
  logic [PosW-1:0] cpos_q[NumCtx];  // state in the path node
  line_t st_line_q[NumCtx];
  logic [PosW-1:0] st_pos_q[NumCtx];
  logic [DepthW-1:0] st_depth_q[NumCtx];
  status_e status_q[NumCtx];
  logic [255:0] root_bm_q[NumCtx];
  line_t root_child_q[NumCtx];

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
  logic [ NumCtx-1:0] free;
  logic [ NumCtx-1:0] disp_take;
  logic [CtxIdxW-1:0] disp_ctx;

  // Busy count and ready come from state alone, because the scheduler
  // picks the lane from them in the cycle it dispatches.
  always_comb begin
    disp_ctx = '0;
    busy_o   = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      free[c] = (phase_q[c] == CtxFree);
      busy_o  = busy_o + (CtxW + 1)'(!free[c]);
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (free[c]) begin
        disp_ctx = CtxIdxW'(c);
      end
    end
    disp_ready_o = (free != '0);
  end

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
      win_active[c] = (phase_q[c] != CtxFree) && (phase_q[c] != CtxEnd);
      win_ending[c] = (phase_q[c] == CtxEnd);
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
      ready[c] = ((phase_q[c] == CtxReady) || denied[c]) && (!needs_byte || byte_ok[c]);
      root_ready[c] = (phase_q[c] == CtxRoot) && (byte_ok[c] || (pos_q[c] == ctx_last[c]));
      issue_half[c] = list_q[c] ? list_half_q[c] : half_q[c];
      issue_line[c] = list_q[c] ? list_line_q[c] : line_q[c];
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
      .half_i       (issue_half),
      .line_i       (issue_line),
      .base_i       (ctx_base),
      .limit_i      (ctx_limit),
      .tenant_i     (ctx_tenant),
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
    out_node  = bitmap_node_t'({(LineBits - FieldW)'(0), next_q.fields});
    list_line = list_line_t'({(LineBits - FieldW)'(0), next_q.fields});
    ow_start  = next_q.valid && next_q.output_hit;
    ow_line   = next_q.valid && next_q.list;
    next_half = HalfW'(ctx_base[next_q.ctx]) + HalfW'(next_q.line);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ow_read_take[c] = (phase_q[c] == CtxOut) && ow_read[c];
      ow_end[c]       = (phase_q[c] == CtxEnd);
    end
  end

  imd_outwalk #(
      .Cfg(Cfg)
  ) u_outwalk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tenant_held_i   (tenant_held_i),
      .tenant_drop_i   (tenant_drop_i),
      .tenant_stop_i   (tenant_stop_i),
      .ctx_tenant_i    (ctx_tenant),
      .ctx_rec_i       (ctx_rec),
      .ctx_flow_i      (ctx_flow),
      .ctx_seq_i       (ctx_seq),
      .ctx_trunc_i     (ctx_trunc),
      .clear_i         (disp_take),
      .start_valid_i   (ow_start),
      .start_ctx_i     (next_q.ctx),
      .start_ids_i     (out_node.ids),
      .start_n_inline_i(out_node.n_inline),
      .start_list_vld_i(out_node.list_vld),
      .start_list_i    (out_node.list),
      .start_depth_i   (out_node.depth),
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
  logic [NumCtx-1:0] next_here;  // pass result for the context in NEXT
  logic [NumCtx-1:0] read_back;  // line for the context in RANK1
  logic [NumCtx-1:0] ending;
  logic [NumCtx-1:0] scanning;
  logic [NumCtx-1:0] freed;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ending[c]   = (phase_q[c] == CtxEnd);
      scanning[c] = (phase_q[c] != CtxFree) && (phase_q[c] != CtxEnd);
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

  // CONTEXT UPDATE

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      next_here[c] = next_q.valid && (32'(next_q.ctx) == c);
      read_back[c] = r1_q.valid && !r1_q.inject && (32'(r1_q.ctx) == c);
      enter[c] = disp_take[c] ||
          (next_here[c] && !next_q.list && !next_q.output_hit &&
           (next_q.step != StepEnd) && !(next_q.bad || next_q.stopped)) ||
          (ow_read_take[c]) ||
          ((phase_q[c] == CtxOut) && ow_idle[c] && !ow_read[c] &&
           (step_q[c] != StepEnd) && !(next_here[c] && next_q.list));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        disp_q[c]       <= '0;
        phase_q[c]      <= CtxFree;
        step_q[c]       <= StepRootLoad;
        line_q[c]       <= '0;
        exp_q[c]        <= '0;
        half_q[c]       <= '0;
        list_line_q[c]  <= '0;
        list_half_q[c]  <= '0;
        pos_q[c]        <= '0;
        cpos_q[c]       <= '0;
        st_line_q[c]    <= '0;
        st_pos_q[c]     <= '0;
        st_depth_q[c]   <= '0;
        status_q[c]     <= StOk;
        root_bm_q[c]    <= '0;
        root_child_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin

        // root cache, written as the root line streams through RANK1
        if (read_back[c] && (r1_q.step == StepRootLoad) && !r1_q.list) begin
          root_bm_q[c]    <= node.bitmap;
          root_child_q[c] <= node.child;
        end

        if (disp_take[c]) begin
          disp_q[c] <= disp_i;
          // A piece of a refused segment comes empty and only releases
          // its blocks, so it ends without a rule-memory read.
          phase_q[c]    <= (tenant_stop_i[TenIdxW'(disp_i.piece.tenant)] ||
                            (disp_i.piece.first == disp_i.piece.last)) ? CtxEnd : CtxReady;
          status_q[c] <= tenant_stop_i[TenIdxW'(disp_i.piece.tenant)] ? StImageErr : StOk;
          step_q[c] <= StepRootLoad;
          line_q[c] <= line_t'(RootLine);
          exp_q[c] <= '0;
          half_q[c] <= HalfW'(disp_i.base + line_t'(RootLine));
          list_q[c] <= 1'b0;
          pos_q[c] <= disp_i.piece.first;
          cpos_q[c] <= '0;
          st_line_q[c] <= line_t'(RootLine);
          st_pos_q[c] <= '0;
          st_depth_q[c] <= '0;
        end else if (next_here[c]) begin
          // pass result
          pos_q[c] <= pos_q[c] + len_t'(next_q.pos_add);
          if (next_q.st_upd) begin
            st_line_q[c]  <= next_q.st_line;
            st_pos_q[c]   <= next_q.st_pos;
            st_depth_q[c] <= next_q.st_depth;
          end
          if (next_q.list) begin
            list_q[c] <= 1'b0;
            if (next_q.stopped || line_bad) begin
              phase_q[c]  <= CtxEnd;
              status_q[c] <= StImageErr;
            end else begin
              phase_q[c] <= CtxOut;
            end
          end else begin
            step_q[c] <= next_q.step;
            line_q[c] <= next_q.line;
            cpos_q[c] <= next_q.cpos;
            exp_q[c]  <= next_q.exp;
            half_q[c] <= next_half;
            if (next_q.bad || next_q.stopped) begin
              phase_q[c]  <= CtxEnd;
              status_q[c] <= StImageErr;
            end else if (next_q.output_hit) begin
              phase_q[c] <= CtxOut;
            end else begin
              phase_q[c] <= phase_of(next_q.step);
            end
          end
        end else begin
          unique case (phase_q[c])
            CtxReady: begin
              if (offer[c]) begin
                phase_q[c] <= CtxOffered;
              end
            end
            CtxRoot: begin
              if (pass_valid && pass_inject && (32'(pass_ctx) == c)) begin
                phase_q[c] <= CtxFlight;
              end
            end
            CtxOffered: begin
              if (pass_valid && !pass_inject && (32'(pass_ctx) == c)) begin
                phase_q[c] <= CtxFlight;
              end else if (denied[c]) begin
                phase_q[c] <= offer[c] ? CtxOffered : CtxReady;
              end
            end
            CtxOut: begin
              if (ow_read_take[c]) begin
                phase_q[c]     <= CtxReady;
                list_q[c]      <= 1'b1;
                list_line_q[c] <= ow_read_line[c];
                list_half_q[c] <= HalfW'(ctx_base[c]) + HalfW'(ow_read_line[c]);
              end else if (ow_idle[c]) begin
                phase_q[c] <= phase_of(step_q[c]);
              end
            end
            CtxEnd: begin
              if (freed[c]) begin
                phase_q[c] <= CtxFree;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  function automatic ctx_phase_e phase_of(lane_step_e step);
    unique case (step)
      StepRoot: return CtxRoot;
      StepPath: return CtxRoot;
      StepEnd:  return CtxEnd;
      default:  return CtxReady;
    endcase
  endfunction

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_q.valid |-> (phase_q[next_q.ctx] == CtxFlight));

  byte_ready_in_rank1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p4_valid_q && !list_q[p4_ctx_q] && (pos_q[p4_ctx_q] != ctx_last[p4_ctx_q]) &&
    (step_q[p4_ctx_q] != StepRootLoad) |-> byte_ok[p4_ctx_q]);

  dispatch_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_i && disp_ready_o |-> phase_q[disp_ctx] == CtxFree);



`endif

endmodule
