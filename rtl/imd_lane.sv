// Matcher lane: twelve contexts walk the automaton through one rule-memory port.
// verilog_format: off
module imd_lane import imd_pkg::*; #(
  parameter imd_cfg_t    Cfg     = ImdCfgFull,
  parameter int unsigned LaneIdx = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [Cfg.NumTenants-1:0] tenant_held_i,   // report queue full, stall mode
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
  localparam int unsigned RankW = 9;

  typedef enum logic [2:0] {
    CtxFree,
    CtxReady,    // read to offer
    CtxRoot,     // pass without a read, at the root or on a chain
    CtxOffered,
    CtxFlight,
    CtxOut,      // output walker busy
    CtxEnd
  } ctx_phase_e;

  // next step of a context
  typedef enum logic [2:0] {
    StepRootLoad,
    StepStart,
    StepGoto,
    StepFail,
    StepRoot,
    StepPath,  // on a chain, cached path line
    StepEnd
  } step_e;

  // PIECE AND CONTEXT STATE
  // verilator lint_off UNUSEDSIGNAL
  dispatch_t disp_q[NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  ctx_phase_e phase_q[NumCtx];
  step_e step_q[NumCtx];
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
    step_e                     step;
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

  // RANK1
  logic         [LineBits-1:0] line_data;
  logic         [       255:0] node_bm;
  logic         [         7:0] ext_byte;
  logic                        path_pass;
  logic                        root_pass;

  // The cached root stands in for the line of a pass without a read.
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t                root_node;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    root_node       = '0;
    root_node.kind  = LineBitmap;
    root_node.child = r1_q.root_child;
    root_node.fail  = line_t'(RootLine);
    path_pass       = r1_q.inject && (r1_q.step == StepPath);
    line_data       = path_pass ? cache_rdata : rm_rsp_i.data;
    root_pass       = r1_q.inject && !path_pass;
    node_bm         = root_pass ? r1_q.root_bm : node.bitmap;
  end

  // rank units, RANK1 to RANK2
  logic                          node_hit;
  logic [  RankW-1:0]            node_rank;
  logic [PathBytes:0]            root_hit;
  logic [PathBytes:0][RankW-1:0] root_rank;

  imd_lane_rank #(
      .NumBytes(PathBytes)
  ) u_rank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .node_bm_i  (node_bm),
      .root_bm_i  (r1_q.root_bm),
      .bytes_i    (r1_q.data_bytes),
      .ext_byte_i (ext_byte),
      .node_hit_o (node_hit),
      .node_rank_o(node_rank),
      .root_hit_o (root_hit),
      .root_rank_o(root_rank)
  );

  // chained compare, RANK1 to RANK2
  logic                               p_line_bad;
  logic                               p_pos_bad;
  logic       [           DepthW-1:0] p_depth;
  logic                               p_here_out;
  line_t                              p_here_list;
  logic                               p_miss;
  logic                               p_next;
  logic                               p_out;
  logic       [$clog2(PathBytes)-1:0] p_stop_at;
  logic       [            UsedW-1:0] p_used;
  logic       [             PosW-1:0] p_cpos;
  fail_code_e                         p_miss_code;
  line_t                              p_miss_ptr;
  logic       [           DepthW-1:0] p_miss_depth;
  line_t                              p_out_list;
  logic       [           DepthW-1:0] p_out_depth;
  line_t                              p_next_line;
  logic       [           DepthW-1:0] p_next_depth;

  imd_lane_path #(
      .NumBytes(PathBytes)
  ) u_path (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_i      (line_data),
      .cpos_i      (r1_q.cpos),
      .bytes_i     (r1_q.data_bytes),
      .avail_i     (r1_q.avail),
      .owned_i     (r1_q.owned_at),
      .ext_byte_o  (ext_byte),
      .line_bad_o  (p_line_bad),
      .pos_bad_o   (p_pos_bad),
      .depth_o     (p_depth),
      .here_out_o  (p_here_out),
      .here_list_o (p_here_list),
      .miss_o      (p_miss),
      .next_o      (p_next),
      .out_o       (p_out),
      .stop_at_o   (p_stop_at),
      .used_o      (p_used),
      .cpos_o      (p_cpos),
      .miss_code_o (p_miss_code),
      .miss_ptr_o  (p_miss_ptr),
      .miss_depth_o(p_miss_depth),
      .out_list_o  (p_out_list),
      .out_depth_o (p_out_depth),
      .next_line_o (p_next_line),
      .next_depth_o(p_next_depth)
  );

  typedef struct packed {
    logic              valid;
    ctx_t              ctx;
    logic              list;
    step_e             step;
    line_t             line;
    logic [PosW-1:0]   cpos;
    logic [DepthW-1:0] exp;
    logic              err;
    logic [FieldW-1:0] fields;
    line_t             root_child;
    logic              at_last;
    logic              next_last;
    logic [UsedW-1:0]  avail;
    logic              ends;
    logic              owned;
    off_t              offset;
    logic              stopped;
    ac_state_t         start;
    tenant_t           tenant;
  } rank2_t;

  rank2_t r2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_q <= '0;
    end else begin
      r2_q.valid      <= r1_q.valid;
      r2_q.ctx        <= r1_q.ctx;
      r2_q.list       <= r1_q.list;
      r2_q.step       <= r1_q.step;
      r2_q.line       <= root_pass ? line_t'(RootLine) : r1_q.line;
      r2_q.cpos       <= r1_q.cpos;
      r2_q.exp        <= r1_q.exp;
      r2_q.err        <= !r1_q.inject && rm_rsp_i.err;
      r2_q.fields     <= root_pass ? root_node[FieldW-1:0] : line_data[FieldW-1:0];
      r2_q.root_child <= r1_q.root_child;
      r2_q.at_last    <= r1_q.at_last;
      r2_q.next_last  <= r1_q.next_last;
      r2_q.avail      <= r1_q.avail;
      r2_q.ends       <= r1_q.ends;
      r2_q.owned      <= r1_q.owned;
      r2_q.offset     <= r1_q.offset;
      r2_q.stopped    <= r1_q.stopped;
      r2_q.start      <= r1_q.start;
      r2_q.tenant     <= r1_q.tenant;
    end
  end

  // RANK2
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t fields_node;
  // verilator lint_on UNUSEDSIGNAL
  line_t        node_child;
  line_t        root_child;
  logic         is_root;
  logic         is_path;
  logic         read_pass;
  logic         bad;
  logic         output_hit;

  typedef struct packed {
    logic              valid;
    ctx_t              ctx;
    logic              list;
    logic              err;
    logic              stopped;
    logic              bad;
    logic              output_hit;
    step_e             step;        // next step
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

  next_t next_d;
  next_t next_q;

  // Output of a path state, in the fields of a bitmap node without inline IDs.
  function automatic logic [FieldW-1:0] path_output(line_t list, logic [DepthW-1:0] depth);
    // verilator lint_off UNUSEDSIGNAL
    bitmap_node_t out_fields;
    // verilator lint_on UNUSEDSIGNAL
    out_fields          = '0;
    out_fields.kind     = LineBitmap;
    out_fields.depth    = depth;
    out_fields.out      = 1'b1;
    out_fields.list_vld = 1'b1;
    out_fields.list     = list;
    return out_fields[FieldW-1:0];
  endfunction

  always_comb begin
    logic             ran_out;
    logic [UsedW-1:0] fail_unit;
    logic [RankW-1:0] fail_rank;
    logic             fail_hit;
    fields_node = bitmap_node_t'({(LineBits - FieldW)'(0), r2_q.fields});
    node_child  = fields_node.child + line_t'(node_rank);
    root_child  = r2_q.root_child + line_t'(root_rank[0]);
    is_root     = (r2_q.line == line_t'(RootLine));
    is_path     = (fields_node.kind == LinePath);
    read_pass   = (r2_q.step != StepRoot) && (r2_q.step != StepPath);
    ran_out     = r2_q.ends && (p_used == r2_q.avail);

    // The consumed byte of a code-1 failure is the byte before the
    // mismatch, or the byte that led to the pass's first state.
    fail_unit   = (p_stop_at == '0) ? UsedW'(PathBytes) : UsedW'(p_stop_at - 1'b1);
    fail_rank   = root_rank[fail_unit];
    fail_hit    = root_hit[fail_unit];

    // image checks
    bad         = r2_q.err;
    if (is_path) begin
      bad = bad || (read_pass && p_line_bad) || (r2_q.step == StepRootLoad) ||
          ((r2_q.step == StepStart) && p_pos_bad);
    end else begin
      bad = bad || (fields_node.kind != LineBitmap) || (fields_node.n_inline > 4'(InlineIds)) ||
          ((r2_q.step == StepStart) && (r2_q.cpos != '0));
    end
    unique case (r2_q.step)
      StepRootLoad: bad = bad || (fields_node.depth != '0);
      StepGoto:     bad = bad || (fields_node.depth != r2_q.exp);
      StepFail:     bad = bad || (fields_node.depth >= r2_q.exp);
      default:      ;
    endcase
    output_hit = (r2_q.step == StepGoto) && r2_q.owned && (is_path ? p_here_out : fields_node.out);

    next_d = '0;
    next_d.valid = r2_q.valid;
    next_d.ctx = r2_q.ctx;
    next_d.list = r2_q.list;
    next_d.err = r2_q.err;
    next_d.stopped = r2_q.stopped;
    next_d.fields = r2_q.fields;
    next_d.offset = r2_q.offset;
    next_d.tenant = r2_q.tenant;
    next_d.st_line = r2_q.line;
    next_d.st_depth = fields_node.depth;
    if (r2_q.list) begin
      next_d.step = StepEnd;
    end else if (r2_q.stopped) begin
      next_d.step = StepEnd;
    end else if (bad) begin
      next_d.bad  = 1'b1;
      next_d.step = StepEnd;
    end else if ((r2_q.step == StepRootLoad) && (r2_q.start.line != line_t'(RootLine))) begin
      next_d.step   = StepStart;
      next_d.line   = r2_q.start.line;
      next_d.cpos   = r2_q.start.pos;
      next_d.st_upd = 1'b1;
    end else if (is_path) begin
      // An output on arrival at s_0 takes the pass, and the chain is
      // compared from the next pass on.
      next_d.st_upd   = 1'b1;
      next_d.st_pos   = r2_q.cpos;
      next_d.st_depth = p_depth;
      next_d.line     = r2_q.line;
      next_d.cpos     = r2_q.cpos;
      if (output_hit) begin
        next_d.output_hit = 1'b1;
        next_d.fields     = path_output(p_here_list, p_depth);
        next_d.step       = r2_q.at_last ? StepEnd : StepPath;
      end else if (r2_q.at_last) begin
        next_d.step = StepEnd;
      end else if (p_miss) begin
        next_d.pos_add = UsedW'(p_stop_at);
        unique case (p_miss_code)
          FailRoot: begin
            next_d.pos_add = UsedW'(p_stop_at) + 1'b1;
            next_d.cpos    = '0;
            if (root_hit[UsedW'(p_stop_at)]) begin
              next_d.step = StepGoto;
              next_d.line = r2_q.root_child + line_t'(root_rank[UsedW'(p_stop_at)]);
              next_d.exp  = DepthW'(1);
            end else begin
              next_d.step     = (r2_q.ends && (32'(p_stop_at) + 1 == 32'(r2_q.avail))) ?
                    StepEnd : StepRoot;
              next_d.line = line_t'(RootLine);
              next_d.st_line = line_t'(RootLine);
              next_d.st_pos = '0;
              next_d.st_depth = '0;
            end
          end
          FailDepth1: begin
            next_d.bad  = !fail_hit;
            next_d.step = fail_hit ? StepFail : StepEnd;
            next_d.line = r2_q.root_child + line_t'(fail_rank);
            next_d.exp  = p_miss_depth;
            next_d.cpos = '0;
          end
          FailPtr: begin
            next_d.step = StepFail;
            next_d.line = p_miss_ptr;
            next_d.exp  = p_miss_depth;
            next_d.cpos = '0;
          end
          default: begin
            next_d.bad  = 1'b1;
            next_d.step = StepEnd;
          end
        endcase
      end else if (p_next) begin
        next_d.pos_add = p_used;
        next_d.step    = StepGoto;
        next_d.line    = p_next_line;
        next_d.exp     = p_next_depth;
        next_d.cpos    = '0;
      end else begin
        // ran along the chain, maybe onto a state with an owned output
        next_d.pos_add    = p_used;
        next_d.cpos       = p_cpos;
        next_d.st_pos     = p_cpos;
        next_d.st_depth   = p_out_depth;
        next_d.step       = ran_out ? StepEnd : StepPath;
        next_d.output_hit = p_out;
        next_d.fields     = path_output(p_out_list, p_out_depth);
        next_d.offset     = r2_q.offset + off_t'(p_used);
      end
    end else begin
      next_d.output_hit = output_hit;
      next_d.st_upd     = 1'b1;
      if (r2_q.at_last) begin
        next_d.step = StepEnd;
      end else if (node_hit) begin
        next_d.step    = StepGoto;
        next_d.line    = node_child;
        next_d.exp     = fields_node.depth + 1'b1;
        next_d.pos_add = UsedW'(1);
      end else if (is_root || (fields_node.fail == line_t'(RootLine))) begin
        // failure to the root, resolved with the cached root rank
        next_d.pos_add = UsedW'(1);
        if (!is_root && root_hit[0]) begin
          next_d.step = StepGoto;
          next_d.line = root_child;
          next_d.exp  = DepthW'(1);
        end else begin
          next_d.step     = r2_q.next_last ? StepEnd : StepRoot;
          next_d.line     = line_t'(RootLine);
          next_d.st_line  = line_t'(RootLine);
          next_d.st_depth = '0;
        end
      end else begin
        next_d.step = StepFail;
        next_d.line = fields_node.fail;
        next_d.exp  = fields_node.depth;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end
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

  function automatic ctx_phase_e phase_of(step_e step);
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
