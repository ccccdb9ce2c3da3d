// Segment buffer: eight banks of 32-byte chunks, free-block list and reference counts.
module imd_segbuf
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic               init_done_o,
    // allocation
    output logic               alloc_valid_o,
    output block_t             alloc_block_o,
    input  logic               alloc_take_i,
    input  tenant_t            alloc_tenant_i,
    input  logic               ref_valid_i,
    input  block_t             ref_block_i,
    input  logic       [  1:0] ref_count_i,
    input  logic               ref_release_i,  // one reference less, count unused
    output logic               ref_ready_o,
    output logic               freed_valid_o,
    output tenant_t            freed_tenant_o,
    // ingress writes
    input  logic               wr_valid_i,
    input  chunk_t             wr_chunk_i,
    input  logic       [255:0] wr_data_i,
    output logic               wr_ready_o,
    // lane fetch and release
    input  logic               fetch_valid_i    [Cfg.NumLanes],
    input  fetch_req_t         fetch_req_i      [Cfg.NumLanes],
    output logic               fetch_ready_o    [Cfg.NumLanes],
    output logic               fetch_rsp_valid_o[Cfg.NumLanes],
    output fetch_rsp_t         fetch_rsp_o      [Cfg.NumLanes],
    input  logic               rel_valid_i      [Cfg.NumLanes],
    input  block_t             rel_block_i      [Cfg.NumLanes],
    output logic               rel_ready_o      [Cfg.NumLanes]
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumBlocks = Cfg.NumBlocks;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankSelW = 3;
  localparam int unsigned BankRows = NumBlocks / 4;
  localparam int unsigned RowW = $clog2(BankRows);
  localparam int unsigned LaneIdxW = clog2_min1(NumLanes);
  localparam int unsigned BlockIdxW = $clog2(NumBlocks);
  localparam int unsigned RefPorts = NumLanes + 1;  // lanes, then ingress
  localparam int unsigned RefIdxW = clog2_min1(RefPorts);

  typedef logic [RowW-1:0] row_t;
  typedef logic [LaneIdxW-1:0] lane_idx_t;
  typedef logic [BlockIdxW-1:0] block_idx_t;
  typedef logic [1:0] refcnt_t;

  // FREE LIST
  tenant_t    owner_rdata;
  logic       free_init_done;
  logic       free_push;
  block_idx_t free_push_block;
  block_idx_t free_pop_block;

  imd_segbuf_freelist #(
      .Depth(NumBlocks),
      .Width(BlockIdxW),
      .TagW (TenantW)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (free_init_done),
      .pop_valid_o (alloc_valid_o),
      .pop_data_o  (free_pop_block),
      .pop_i       (alloc_take_i),
      .push_i      (free_push),
      .push_data_i (free_push_block),
      .push_tag_i  (owner_rdata),
      .seen_valid_o(freed_valid_o),
      .seen_tag_o  (freed_tenant_o)
  );

  assign alloc_block_o = block_t'(free_pop_block);
  assign init_done_o   = free_init_done;

  // BLOCK OWNERS
  logic       ref_op_valid_q;
  block_idx_t ref_op_block_q;

  imd_ram_1r1w #(
      .Depth(NumBlocks),
      .Width(TenantW)
  ) u_owner (
      .clk_i  (clk_i),
      .we_i   (alloc_take_i),
      .waddr_i(free_pop_block),
      .wdata_i(alloc_tenant_i),
      .re_i   (ref_op_valid_q),
      .raddr_i(ref_op_block_q),
      .rdata_o(owner_rdata)
  );

  // No port takes a transfer before the first cycle out of reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // REFERENCE COUNT ARBITRATION
  // One count update per cycle, round robin over the lanes' releases and the
  // ingress count setting. Each lane's release waits in a slot, and the
  // ingress port takes its turn whether it asks or not, so the choice and
  // every ready output depend on registers alone. A chosen slot takes the
  // lane's next release in the same cycle. A turn of the ingress port
  // without a count is lost, which leaves each waiting release the same bound
  // of NumLanes other turns.
  logic [RefPorts-1:0] ref_req;
  logic [RefPorts-1:0] ref_gnt;
  logic [ RefIdxW-1:0] ref_idx;
  logic                ref_any;
  logic                ref_op;
  logic [NumLanes-1:0] rel_slot_valid_q;
  block_t              rel_slot_q       [NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      ref_req[l] = rel_slot_valid_q[l];
    end
    ref_req[NumLanes] = active_q;
  end

  imd_rr_arb #(
      .N(RefPorts)
  ) u_ref_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ref_req),
      .accept_i(1'b1),
      .gnt_o   (ref_gnt),
      .idx_o   (ref_idx),
      .valid_o (ref_any)
  );

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rel_ready_o[l] = active_q && (!rel_slot_valid_q[l] || ref_gnt[l]);
    end
  end
  assign ref_ready_o = ref_gnt[NumLanes];
  assign ref_op      = ref_any && (!ref_gnt[NumLanes] || ref_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_slot_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (rel_ready_o[l]) begin
          rel_slot_valid_q[l] <= rel_valid_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (rel_valid_i[l] && rel_ready_o[l]) begin
        rel_slot_q[l] <= rel_block_i[l];
      end
    end
  end

  // REFERENCE COUNT UPDATE
  // Stage one reads the count and owner, stage two writes the new count. The
  // count RAM returns old data for an address written in the same cycle, so the
  // previous update is forwarded.
  logic       ref_op_set_q;
  refcnt_t    ref_op_count_q;
  logic       upd_valid_q;
  block_idx_t upd_block_q;
  logic       upd_set_q;
  refcnt_t    upd_count_q;
  logic       last_valid_q;
  block_idx_t last_block_q;
  refcnt_t    last_count_q;
  refcnt_t    count_rdata;
  refcnt_t    count_cur;
  refcnt_t    count_new;
  block_idx_t sel_block;

  always_comb begin
    sel_block = block_idx_t'(ref_block_i);
    if (!ref_gnt[NumLanes]) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (ref_gnt[l]) begin
          sel_block = block_idx_t'(rel_slot_q[l]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_op_valid_q <= 1'b0;
      ref_op_block_q <= '0;
      ref_op_set_q   <= 1'b0;
      ref_op_count_q <= '0;
      upd_valid_q    <= 1'b0;
      upd_block_q    <= '0;
      upd_set_q      <= 1'b0;
      upd_count_q    <= '0;
      last_valid_q   <= 1'b0;
      last_block_q   <= '0;
      last_count_q   <= '0;
    end else begin
      ref_op_valid_q <= ref_op;
      ref_op_block_q <= sel_block;
      ref_op_set_q   <= (32'(ref_idx) == NumLanes) && !ref_release_i;
      ref_op_count_q <= ref_count_i;
      upd_valid_q    <= ref_op_valid_q;
      upd_block_q    <= ref_op_block_q;
      upd_set_q      <= ref_op_set_q;
      upd_count_q    <= ref_op_count_q;
      last_valid_q   <= upd_valid_q;
      last_block_q   <= upd_block_q;
      last_count_q   <= count_new;
    end
  end

  assign count_cur = (last_valid_q && (last_block_q == upd_block_q)) ? last_count_q : count_rdata;
  assign count_new = upd_set_q ? upd_count_q : count_cur - 1'b1;

  imd_ram_1r1w #(
      .Depth(NumBlocks),
      .Width(2)
  ) u_count (
      .clk_i  (clk_i),
      .we_i   (upd_valid_q),
      .waddr_i(upd_block_q),
      .wdata_i(count_new),
      .re_i   (ref_op_valid_q),
      .raddr_i(ref_op_block_q),
      .rdata_o(count_rdata)
  );

  assign free_push       = upd_valid_q && (count_new == '0);
  assign free_push_block = upd_block_q;

  // REQUEST SKIDS
  // The write and fetch ready outputs come straight from registers, so that
  // no path runs from a lane or ingress through the bank arbitration back
  // out. A request that does not win its bank in the cycle it is taken waits
  // in its port's skid and competes from there, which leaves the requests
  // the banks see as they were without the skids.
  logic                     wr_ready_q;
  logic                     wr_skid_valid_q;
  chunk_t                   wr_skid_chunk_q;
  logic                     wr_valid;
  chunk_t                   wr_chunk;
  logic                     wr_won;
  logic      [NumLanes-1:0] fetch_ready_q;
  logic      [NumLanes-1:0] fetch_skid_valid_q;
  fetch_req_t               fetch_skid_q      [NumLanes];
  logic      [NumLanes-1:0] fetch_valid;
  fetch_req_t               fetch_req         [NumLanes];
  logic      [NumLanes-1:0] fetch_won;

  assign wr_ready_o = wr_ready_q;
  assign wr_valid   = wr_skid_valid_q || (wr_valid_i && wr_ready_q);
  assign wr_chunk   = wr_skid_valid_q ? wr_skid_chunk_q : wr_chunk_i;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fetch_ready_o[l] = fetch_ready_q[l];
      fetch_valid[l]   = fetch_skid_valid_q[l] || (fetch_valid_i[l] && fetch_ready_q[l]);
      fetch_req[l]     = fetch_skid_valid_q[l] ? fetch_skid_q[l] : fetch_req_i[l];
    end
  end

  // Both ready registers are low in reset and in the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ready_q         <= 1'b0;
      wr_skid_valid_q    <= 1'b0;
      fetch_ready_q      <= '0;
      fetch_skid_valid_q <= '0;
    end else begin
      wr_ready_q         <= !(wr_valid && !wr_won);
      wr_skid_valid_q    <= wr_valid && !wr_won;
      fetch_ready_q      <= ~(fetch_valid & ~fetch_won);
      fetch_skid_valid_q <= fetch_valid & ~fetch_won;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_ready_q) begin
      wr_skid_chunk_q <= wr_chunk_i;
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (fetch_valid_i[l] && fetch_ready_q[l]) begin
        fetch_skid_q[l] <= fetch_req_i[l];
      end
    end
  end

  // BANK ARBITRATION
  // A write and a fetch that meet at a bank alternate, so a write waits at most
  // one cycle and a fetch at most 2*NumLanes-1 cycles behind the other lanes.
  logic [NumBanks-1:0]               wr_bank_hit;
  logic [NumBanks-1:0][NumLanes-1:0] fetch_hit;
  logic [NumBanks-1:0][NumLanes-1:0] fetch_gnt;
  logic [NumBanks-1:0][LaneIdxW-1:0] fetch_idx;
  logic [NumBanks-1:0]               fetch_any;
  logic [NumBanks-1:0]               write_win;
  logic [NumBanks-1:0]               fetch_win;
  logic [NumBanks-1:0]               write_pri_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_arb
    always_comb begin
      wr_bank_hit[b] = wr_valid && (32'(wr_chunk[BankSelW-1:0]) == b);
      for (int unsigned l = 0; l < NumLanes; l++) begin
        fetch_hit[b][l] = fetch_valid[l] && (32'(fetch_req[l].chunk[BankSelW-1:0]) == b);
      end
    end

    imd_rr_arb #(
        .N(NumLanes)
    ) u_fetch_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (fetch_hit[b]),
        .accept_i(fetch_win[b]),
        .gnt_o   (fetch_gnt[b]),
        .idx_o   (fetch_idx[b]),
        .valid_o (fetch_any[b])
    );

    assign write_win[b] = wr_bank_hit[b] && (!fetch_any[b] || write_pri_q[b]);
    assign fetch_win[b] = fetch_any[b] && !write_win[b];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pri_q <= '1;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (wr_bank_hit[b] && fetch_any[b]) begin
          write_pri_q[b] <= !write_win[b];
        end
      end
    end
  end

  assign wr_won = |(wr_bank_hit & write_win);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fetch_won[l] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        fetch_won[l] |= fetch_gnt[b][l] && fetch_win[b];
      end
    end
  end

  // BANK ACCESS
  logic      [NumBanks-1:0]        mem_req_q;
  logic      [NumBanks-1:0]        mem_we_q;
  row_t      [NumBanks-1:0]        mem_row_q;
  lane_idx_t [NumBanks-1:0]        mem_lane_q;
  ctx_t      [NumBanks-1:0]        mem_ctx_q;
  logic      [NumBanks-1:0]        mem_sel_q;
  logic      [       255:0]        mem_wdata_q;
  logic      [NumBanks-1:0][255:0] mem_rdata;
  logic      [NumBanks-1:0]        rd_valid_q;
  lane_idx_t [NumBanks-1:0]        rd_lane_q;
  ctx_t      [NumBanks-1:0]        rd_ctx_q;
  logic      [NumBanks-1:0]        rd_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_q  <= '0;
      mem_we_q   <= '0;
      mem_row_q  <= '0;
      mem_lane_q <= '0;
      mem_ctx_q  <= '0;
      mem_sel_q  <= '0;
      rd_valid_q <= '0;
      rd_lane_q  <= '0;
      rd_ctx_q   <= '0;
      rd_sel_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        mem_req_q[b]  <= write_win[b] || fetch_win[b];
        mem_we_q[b]   <= write_win[b];
        mem_lane_q[b] <= fetch_idx[b];
        mem_ctx_q[b]  <= fetch_req[fetch_idx[b]].ctx;
        mem_sel_q[b]  <= fetch_req[fetch_idx[b]].sel;
        if (write_win[b]) begin
          mem_row_q[b] <= row_t'(wr_chunk[ChunkW-1:BankSelW]);
        end else begin
          mem_row_q[b] <= row_t'(fetch_req[fetch_idx[b]].chunk[ChunkW-1:BankSelW]);
        end
      end
      rd_valid_q <= mem_req_q & ~mem_we_q;
      rd_lane_q  <= mem_lane_q;
      rd_ctx_q   <= mem_ctx_q;
      rd_sel_q   <= mem_sel_q;
    end
  end

  // Write data needs no reset, it is used only with mem_we_q. It loads when
  // the write is taken, which may be a cycle before the write wins its bank.
  // No other write is taken until the skid has emptied, so the data stays
  // until the bank has written it.
  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_ready_o) begin
      mem_wdata_q <= wr_data_i;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    imd_ram_sp #(
        .Depth(BankRows),
        .Width(256)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (mem_req_q[b]),
        .we_i   (mem_we_q[b]),
        .addr_i (mem_row_q[b]),
        .wdata_i(mem_wdata_q),
        .rdata_o(mem_rdata[b])
    );
  end

  // FETCH RESPONSE
  // A lane has at most one read in flight per cycle, so at most one bank
  // answers a lane in any cycle.
  logic       rsp_valid_q[NumLanes];
  fetch_rsp_t rsp_q      [NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        rsp_valid_q[l] <= 1'b0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        rsp_valid_q[l] <= 1'b0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (rd_valid_q[b] && (32'(rd_lane_q[b]) == l)) begin
            rsp_valid_q[l] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (rd_valid_q[b] && (32'(rd_lane_q[b]) == l)) begin
          rsp_q[l].ctx  <= rd_ctx_q[b];
          rsp_q[l].sel  <= rd_sel_q[b];
          rsp_q[l].data <= mem_rdata[b];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fetch_rsp_valid_o[l] = rsp_valid_q[l];
      fetch_rsp_o[l]       = rsp_q[l];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow of the allocated blocks, simulation only
  logic [NumBlocks-1:0] shadow_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_used_q <= '0;
    end else begin
      if (alloc_take_i) begin
        shadow_used_q[free_pop_block] <= 1'b1;
      end
      if (free_push) begin
        shadow_used_q[upd_block_q] <= 1'b0;
      end
    end
  end

  initial begin
    assert (NumBlocks % 32 == 0 && BankRows == (1 << RowW))
    else $fatal(1, "imd_segbuf: NumBlocks must be a power of two of at least 32");
  end

  take_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_take_i |-> alloc_valid_o);
  alloc_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_take_i |-> !shadow_used_q[free_pop_block])
  else $error("imd_segbuf: block %0d handed out twice", free_pop_block);
  ref_on_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> shadow_used_q[block_idx_t'(ref_block_i)])
  else $error("imd_segbuf: count set on free block %0d", ref_block_i);
  no_release_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_q && !upd_set_q |-> (count_cur != '0))
  else $error("imd_segbuf: release of block %0d with count zero", upd_block_q);
  release_on_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_q && !upd_set_q |-> shadow_used_q[upd_block_q])
  else $error("imd_segbuf: release of free block %0d", upd_block_q);
  ref_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i |-> (32'(ref_block_i) < NumBlocks));
  ref_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_i && !ref_ready_o |=> ref_valid_i && $stable(
      ref_block_i
  ) && $stable(
      ref_count_i
  ) && $stable(
      ref_release_i
  ));
  wr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> (32'(wr_chunk_i) < 2 * NumBlocks));
  wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_chunk_i
  ) && $stable(
      wr_data_i
  ));
  write_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i && !wr_ready_o |=> wr_ready_o);
  // A held write has lost one meeting, so the turn is its own.
  held_write_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_skid_valid_q || wr_won)
  else $error("imd_segbuf: held write to chunk %0d lost its bank again", wr_skid_chunk_q);
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_assert
    for (genvar c = b + 1; c < NumBanks; c++) begin : g_pair
      one_answer_per_lane :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_valid_q[b] && rd_valid_q[c] |-> (rd_lane_q[b] != rd_lane_q[c]));
    end
  end

  // Held requests at the ports and in the skids and slots, checked against
  // registered copies because $stable inside a generate loop is mis-sampled
  // by Verilator. A held fetch or release keeps its fields until it is
  // chosen, and its port takes nothing else meanwhile.
  logic       [NumLanes-1:0] fetch_held_q;
  logic       [NumLanes-1:0] rel_held_q;
  logic       [NumLanes-1:0] skid_kept_q;
  logic       [NumLanes-1:0] slot_kept_q;
  fetch_req_t                fetch_prev_q       [NumLanes];
  block_t                    rel_prev_q         [NumLanes];
  fetch_req_t                skid_prev_q        [NumLanes];
  block_t                    slot_prev_q        [NumLanes];
  logic       [NumLanes-1:0] fetch_dropped;
  logic       [NumLanes-1:0] rel_dropped;
  logic       [NumLanes-1:0] skid_changed;
  logic       [NumLanes-1:0] slot_changed;
  logic       [NumLanes-1:0] fetch_out_of_range;
  logic       [NumLanes-1:0] rel_out_of_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_held_q <= '0;
      rel_held_q   <= '0;
      skid_kept_q  <= '0;
      slot_kept_q  <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        fetch_held_q[l] <= fetch_valid_i[l] && !fetch_ready_o[l];
        rel_held_q[l]   <= rel_valid_i[l] && !rel_ready_o[l];
        skid_kept_q[l]  <= fetch_skid_valid_q[l] && !fetch_won[l];
        slot_kept_q[l]  <= rel_slot_valid_q[l] && !ref_gnt[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fetch_prev_q[l] <= fetch_req_i[l];
      rel_prev_q[l]   <= rel_block_i[l];
      skid_prev_q[l]  <= fetch_skid_q[l];
      slot_prev_q[l]  <= rel_slot_q[l];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fetch_dropped[l] = fetch_held_q[l]
                      && (!fetch_valid_i[l] || (fetch_req_i[l] != fetch_prev_q[l]));
      rel_dropped[l] = rel_held_q[l] && (!rel_valid_i[l] || (rel_block_i[l] != rel_prev_q[l]));
      skid_changed[l] = skid_kept_q[l]
                     && (!fetch_skid_valid_q[l] || fetch_ready_o[l] || (fetch_skid_q[l] != skid_prev_q[l]));
      slot_changed[l] = slot_kept_q[l]
                     && (!rel_slot_valid_q[l] || (rel_ready_o[l] != ref_gnt[l])
                         || (rel_slot_q[l] != slot_prev_q[l]));
      fetch_out_of_range[l] = fetch_valid_i[l] && (32'(fetch_req_i[l].chunk) >= 2 * NumBlocks);
      rel_out_of_range[l] = rel_valid_i[l] && (32'(rel_block_i[l]) >= NumBlocks);
    end
  end

  fetch_skid_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_changed == '0)
  else $error("imd_segbuf: held fetch lost or changed before it won its bank");
  release_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_changed == '0)
  else $error("imd_segbuf: held release lost or changed before it was chosen");
  fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_dropped == '0);
  rel_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_dropped == '0);
  fetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_out_of_range == '0);
  rel_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_out_of_range == '0);
`endif

endmodule
