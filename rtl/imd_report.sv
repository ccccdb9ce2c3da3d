// Report collection, per-tenant report queues and ring-burst scheduling.
module imd_report
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic [Cfg.NumTenants-1:0] tail_write_i,  // RegTRingTail written in the cycle before
    output logic [Cfg.NumTenants-1:0] tenant_held_o,
    output logic [Cfg.NumTenants-1:0] tenant_wait_o,  // held after a reset, no truncation
    output logic [Cfg.NumTenants-1:0] tenant_drop_o,  // ring off, lanes drop the reports
    // lanes
    input logic rpt_valid_i[Cfg.NumLanes],
    input lane_rpt_t rpt_i[Cfg.NumLanes],
    input logic rpt_more_i[Cfg.NumLanes],  // lane holds another report of a tenant with credit
    output logic rpt_take_o[Cfg.NumLanes],
    output logic [Cfg.NumTenants-1:0] tenant_credit_o,  // report deficit above zero
    // DMA ring writes
    output logic wr_req_valid_o,
    output dma_wr_req_t wr_req_o,
    input logic wr_req_ready_i,
    output logic wr_data_valid_o,
    output logic [127:0] wr_data_o,
    output logic wr_data_last_o,
    input logic wr_data_ready_i,
    input logic wr_done_valid_i,
    input dma_wr_done_t wr_done_i,
    // completion unit
    output logic pend_valid_o,
    output piece_end_t pend_o,
    input logic pend_ready_i,
    output logic drop_valid_o,
    output rpt_drop_t drop_o,
    input logic drop_ready_i,
    input logic drop_done_valid_i,  // the completion unit has counted the drop
    input rpt_drop_t drop_done_i,
    output rptcnt_t acked_o[Cfg.NumTenants],  // reports written or dropped after an error
    output logic [Cfg.NumTenants-1:0] ring_err_o,
    output logic [15:0] ring_head_o[Cfg.NumTenants],
    // counters
    output logic rpt_count_valid_o,
    output tenant_t rpt_count_tenant_o
);

  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned QDepth = Cfg.RptQueueDepth;
  localparam int unsigned QIdxW = $clog2(QDepth);
  localparam int unsigned QPtrW = QIdxW + 1;
  localparam int unsigned QCntW = $clog2(QDepth + 1);
  localparam int unsigned TIdxW = clog2_min1(NumT);
  localparam int unsigned RamDepth = NumT * QDepth;
  localparam int unsigned RamAddrW = TIdxW + QIdxW;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned BurstW = 5;  // 0 to 16 entries
  localparam int unsigned MarkDepth = 4;
  localparam int unsigned MarkCntW = $clog2(MarkDepth + 1);
  localparam int unsigned DropDepth = 4;
  localparam int unsigned WrCap = AxiMaxWrOut;  // ring bursts from issue to processed response
  localparam int unsigned WrOutW = $clog2(WrCap + 1);
  localparam int unsigned AgeLimit = 32;  // cycles a short burst waits for more entries
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCntW = $clog2(BeatDepth + 1);
  localparam int unsigned BurstFifoDepth = 4;
  localparam int unsigned OutW = $clog2(AxiMaxWrOut + BurstFifoDepth + 3);
  // An entry counts from the second cycle after its take, and a lane offers
  // on a hold it registered from the held register, so an entry taken in
  // cycle y was offered on the takes up to y-4. Four entries of room above
  // the hold level keep the queue from overflowing, and one more is a margin.
  localparam int unsigned HoldRoom = 5;
  localparam int unsigned HeldLevel = (QDepth > HoldRoom) ? QDepth - HoldRoom : 0;

  typedef logic [TIdxW-1:0] tidx_t;
  typedef logic [QPtrW-1:0] qptr_t;
  typedef logic [QCntW-1:0] qcnt_t;
  typedef logic [BurstW-1:0] burst_t;

  typedef struct packed {
    rec_t rec;
    seq_t seq;
    off_t offset;
    flow_t flow;
    rule_t rule;
  } rpt_word_t;

  typedef struct packed {
    tidx_t            tenant;
    logic [QIdxW-1:0] start;
    burst_t           n;
    logic             discard;
  } burst_cmd_t;

  typedef struct packed {
    logic [127:0] data;
    logic         last;
  } beat_t;

  function automatic burst_t clamp16(logic [16:0] value);
    return (value > 17'(MaxBurst)) ? burst_t'(MaxBurst) : burst_t'(value);
  endfunction

  function automatic burst_t min2(burst_t a, burst_t b);
    return (a < b) ? a : b;
  endfunction

  // TENANT STATE
  qptr_t wr_ptr_q[NumT];  // next entry written
  qptr_t rd_ptr_q[NumT];  // next entry handed to a burst
  qptr_t flush_ptr_q[NumT];  // end of entries dropped by a tenant reset
  logic flush_q[NumT];
  qcnt_t used_q[NumT];  // taken from a lane and not yet read out
  logic [15:0] issue_q[NumT];  // ring position of the next burst
  logic [15:0] head_q[NumT];  // entries written and acknowledged
  logic [OutW-1:0] out_q[NumT];  // ring bursts awaiting their response
  logic [OutW-1:0] stale_q[NumT];  // of those, issued before a tenant reset
  rptcnt_t enq_q[NumT];
  rptcnt_t acked_q[NumT];
  rptcnt_t old_end_q[NumT];  // enqueued count when the tenant was reset
  logic [AgeW-1:0] age_q[NumT];  // cycles since the queue's last burst
  logic [NumT-1:0] rebase_q;  // reports of before the reset still unresolved
  logic [NumT-1:0] entry_block;
  logic [NumT-1:0] ring_err_q;
  logic [NumT-1:0] err_at_reset_q;  // ring failed before the reset pulse of the last cycle
  logic [NumT-1:0] held_q;
  logic [NumT-1:0] credit_q;
  logic [NumT-1:0] ring_hold_q;  // reset, tail not written since
  logic [NumT-1:0] reset_last_q;  // tenant reset pulse of the last cycle
  logic [NumT-1:0] ring_off;

  // Every queued report is resolved in its tenant's queue order: written by
  // an OKAY burst or dropped, once the completion unit has taken its record
  // index. The acknowledged count then covers a prefix of the queue, which
  // the snapshot wait relies on. A tenant therefore uses one way at a time:
  // ring writes or discards of queued entries. Reports of a tenant whose
  // ring is off are dropped in the lanes and never queued.
  logic [3:0] wr_pend_q[NumT];  // ring bursts fired, response not processed
  logic [4:0] fail_pend_q[NumT];  // drops of failed bursts not yet taken
  logic [5:0] disc_pend_q[NumT];  // discarded entries not yet taken
  logic [NumT-1:0] write_ok;
  logic [NumT-1:0] disc_ok;
  logic [NumT-1:0] ring_en_q;
  logic [NumT-1:0] err_coming;

  // The ring-enable bit is registered, and the take of a tenant waits in
  // any cycle its ring state is about to change, so no entry is taken in a
  // cycle whose lanes should have dropped it.
  for (genvar t = 0; t < NumT; t++) begin : g_ring_off
    assign ring_off[t] = !ring_en_q[t] || ring_err_q[t];
    assign write_ok[t] = (disc_pend_q[t] == '0);
    assign disc_ok[t]  = (wr_pend_q[t] == '0) && (fail_pend_q[t] == '0);
  end

  // COLLECTION
  logic                     mark_room;
  logic      [MarkCntW-1:0] mark_count;
  logic                     take_valid;
  lane_rpt_t                take_q;
  tidx_t                    take_tenant;

  assign mark_room = (32'(mark_count) + 32'(take_valid && take_q.kind == RptMarker)) < MarkDepth;

  // An entry waits on its lane while the reports of before a tenant reset
  // are still unresolved, which starts in the cycle after the reset pulse.
  // The take itself voids an entry chosen in the pulse cycle. An entry of a
  // tenant whose ring is off is never taken, because its lane drops it. No
  // entry waits for room, because of the hold level.
  always_comb begin
    for (int unsigned t = 0; t < NumT; t++) begin
      err_coming[t] = wr_done_valid_i && wr_done_i.err && (32'(wr_done_i.tenant) == t);
      entry_block[t] = rebase_q[t] || err_coming[t]
                       || (tenant_cfg_i[t].ring_en != ring_en_q[t]) || ring_off[t];
    end
  end

  imd_report_take #(
      .Cfg(Cfg)
  ) u_take (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tenant_cfg_i (tenant_cfg_i),
      .entry_block_i(entry_block),
      .tenant_reset_i(tenant_reset_i),
      .mark_room_i  (mark_room),
      .rpt_valid_i  (rpt_valid_i),
      .rpt_i        (rpt_i),
      .rpt_more_i   (rpt_more_i),
      .rpt_take_o   (rpt_take_o),
      .tenant_credit_o(tenant_credit_o),
      .take_valid_o (take_valid),
      .take_o       (take_q)
  );

  assign take_tenant = tidx_t'(take_q.tenant);

  // ENQUEUE
  logic       enq_entry;
  logic       enq_write;
  rpt_word_t  enq_word;
  logic       mark_push;
  logic       mark_ready;
  piece_end_t mark_in;

  // An entry taken in the cycle before its tenant's reset pulse is not
  // queued. Its lane sees the take with the pulse and counts it as dropped.
  assign enq_entry = take_valid && (take_q.kind == RptEntry) && !tenant_reset_i[take_tenant];
  assign enq_write = enq_entry;
  assign enq_word = '{
          rec: take_q.rec,
          seq: take_q.seq,
          offset: take_q.offset,
          flow : take_q.flow,
          rule: take_q.rule
      };
  assign mark_push = take_valid && (take_q.kind == RptMarker);

  always_comb begin
    mark_in           = '0;
    mark_in.rec       = take_q.rec;
    mark_in.tenant    = take_q.tenant;
    mark_in.n_reports = take_q.n_reports;
    mark_in.n_drops   = take_q.n_drops;
    mark_in.trunc     = take_q.trunc;
    mark_in.status    = take_q.status;
    mark_in.snapshot  = enq_q[take_tenant];
  end

  // BURST SCHEDULE
  // Three stages: pick a tenant, read its ring state, size the burst. A
  // tenant in flight is masked from the pick so each stage sees its own
  // updated pointers.
  logic        [  NumT-1:0] sched_req;
  logic        [  NumT-1:0] sched_gnt;
  tidx_t                    sched_idx;
  logic                     sched_any;
  logic        [  NumT-1:0] busy;
  logic                     advance;

  logic                     s1_valid_q;
  tidx_t                    s1_tenant_q;

  logic                     s2_valid_q;
  tidx_t                    s2_tenant_q;
  logic                     s2_discard_q;
  logic                     s2_clear_flush_q;
  burst_t                   s2_disc_n_q;
  burst_t                   s2_avail_q;
  burst_t                   s2_credit_q;
  burst_t                   s2_wrap_q;
  burst_t                   s2_page_q;
  burst_t                   s2_quantum_q;
  logic        [      14:0] s2_index_q;
  logic        [      63:0] s2_base_q;
  logic        [ QIdxW-1:0] s2_start_q;
  burst_t                   s2_n;
  logic                     s2_kill;
  logic                     s2_ok;
  logic                     s2_fire;
  logic                     s2_move;

  logic                     wrq_valid_q;
  dma_wr_req_t              wrq_q;
  logic                     bfifo_ready;
  logic        [WrOutW-1:0] wr_out_q;
  logic                     wr_room;
  logic        [  NumT-1:0] burst_ready;

  // A ring burst waits until a full quantum of entries is queued or its
  // oldest entry has waited AgeLimit cycles, so bursts stay long under load.
  always_comb begin
    for (int unsigned t = 0; t < NumT; t++) begin
      qptr_t avail;
      qptr_t quantum;
      avail = wr_ptr_q[t] - rd_ptr_q[t];
      quantum = (tenant_cfg_i[t].rpt_quantum == 8'd0) ? qptr_t'(1)
              : (tenant_cfg_i[t].rpt_quantum >= 8'(MaxBurst)) ? qptr_t'(MaxBurst)
              : qptr_t'(tenant_cfg_i[t].rpt_quantum);
      burst_ready[t] = (avail >= quantum) || (32'(age_q[t]) >= AgeLimit);
      busy[t] = (s1_valid_q && (32'(s1_tenant_q) == t)) || (s2_valid_q && (32'(s2_tenant_q) == t));
      sched_req[t] = (wr_ptr_q[t] != rd_ptr_q[t]) && !busy[t] && !tenant_reset_i[t]
                     && ((ring_off[t] || flush_q[t]) ? disc_ok[t]
                         : (credit_q[t] && !ring_hold_q[t] && burst_ready[t] && write_ok[t]));
    end
  end

  imd_rr_arb #(
      .N(NumT)
  ) u_sched_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (sched_req),
      .accept_i(advance),
      .gnt_o   (sched_gnt),
      .idx_o   (sched_idx),
      .valid_o (sched_any)
  );

  // Stage 1, ring state of the picked tenant
  tenant_cfg_t        s1_cfg;
  logic        [ 3:0] s1_log2;
  logic        [15:0] s1_size;
  logic        [15:0] s1_used;
  logic        [15:0] s1_index;
  logic        [15:0] s1_credit;
  logic        [ 8:0] s1_page;
  qptr_t              s1_avail;
  qptr_t              s1_flush_n;
  logic        [ 7:0] s1_page_off;

  assign s1_cfg      = tenant_cfg_i[s1_tenant_q];
  assign s1_log2     = (s1_cfg.ring_log2 < 4'd4) ? 4'd4 : s1_cfg.ring_log2;
  assign s1_size     = 16'd1 << s1_log2;
  assign s1_used     = issue_q[s1_tenant_q] - s1_cfg.ring_tail;
  assign s1_index    = issue_q[s1_tenant_q] & (s1_size - 16'd1);
  assign s1_credit   = (s1_used >= s1_size) ? 16'd0 : s1_size - s1_used;
  assign s1_page_off = s1_cfg.ring_base[11:4] + s1_index[7:0];
  assign s1_page     = 9'd256 - {1'b0, s1_page_off};
  assign s1_avail    = wr_ptr_q[s1_tenant_q] - rd_ptr_q[s1_tenant_q];
  assign s1_flush_n  = flush_ptr_q[s1_tenant_q] - rd_ptr_q[s1_tenant_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_tenant_q      <= '0;
      s2_valid_q       <= 1'b0;
      s2_tenant_q      <= '0;
      s2_discard_q     <= 1'b0;
      s2_clear_flush_q <= 1'b0;
      s2_disc_n_q      <= '0;
      s2_avail_q       <= '0;
      s2_credit_q      <= '0;
      s2_wrap_q        <= '0;
      s2_page_q        <= '0;
      s2_quantum_q     <= '0;
      s2_index_q       <= '0;
      s2_base_q        <= '0;
      s2_start_q       <= '0;
    end else if (advance) begin
      s1_valid_q <= sched_any;
      s1_tenant_q <= sched_idx;

      s2_valid_q <= s1_valid_q && !tenant_reset_i[s1_tenant_q];
      s2_tenant_q <= s1_tenant_q;
      s2_discard_q <= ring_off[s1_tenant_q] || flush_q[s1_tenant_q];
      s2_clear_flush_q <= ring_off[s1_tenant_q] ? (32'(s1_avail) <= MaxBurst)
                          : (32'(s1_flush_n) <= MaxBurst);
      s2_disc_n_q <= ring_off[s1_tenant_q] ? clamp16(17'(s1_avail)) : clamp16(17'(s1_flush_n));
      s2_avail_q <= clamp16(17'(s1_avail));
      s2_credit_q <= clamp16({1'b0, s1_credit});
      s2_wrap_q <= clamp16({1'b0, s1_size - s1_index});
      s2_page_q <= clamp16(17'(s1_page));
      s2_quantum_q <= (s1_cfg.rpt_quantum == 8'd0) ? burst_t'(1) : clamp16(17'(s1_cfg.rpt_quantum));
      s2_index_q <= s1_index[14:0];
      s2_base_q <= s1_cfg.ring_base;
      s2_start_q <= rd_ptr_q[s1_tenant_q][QIdxW-1:0];
    end
  end

  // Stage 2, burst size and address
  logic [63:0] s2_addr;

  assign s2_n = s2_discard_q ? s2_disc_n_q : min2(
      min2(min2(s2_avail_q, s2_credit_q), min2(s2_wrap_q, s2_page_q)), s2_quantum_q
  );
  assign s2_addr = s2_base_q + {45'd0, s2_index_q, 4'd0};
  // A write burst not yet fired when its tenant's error response arrives is
  // dropped here, so no burst of the tenant starts after the error. Its
  // entries stay queued and are discarded.
  assign s2_kill = s2_valid_q && (tenant_reset_i[s2_tenant_q]
                                  || (!s2_discard_q && (ring_err_q[s2_tenant_q]
                                                        || err_coming[s2_tenant_q])));
  assign s2_ok = s2_discard_q ? disc_ok[s2_tenant_q] : write_ok[s2_tenant_q];

  // A burst with no room (credits gone since the pick) leaves as a bubble.
  assign wr_room = (32'(wr_out_q) < WrCap);
  assign s2_move = bfifo_ready
                   && (s2_discard_q || (s2_n == '0) || ((!wrq_valid_q || wr_req_ready_i) && wr_room));
  assign s2_fire = s2_valid_q && !s2_kill && s2_move && (s2_n != '0) && s2_ok;
  assign advance = !s2_valid_q || s2_kill || s2_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrq_valid_q <= 1'b0;
      wrq_q       <= '0;
    end else begin
      if (s2_fire && !s2_discard_q) begin
        wrq_valid_q  <= 1'b1;
        wrq_q.tenant <= tenant_t'(s2_tenant_q);
        wrq_q.addr   <= s2_addr;
        wrq_q.len    <= 4'(s2_n - burst_t'(1));
      end else if (wr_req_ready_i) begin
        wrq_valid_q <= 1'b0;
      end
    end
  end

  assign wr_req_valid_o = wrq_valid_q;
  assign wr_req_o       = wrq_q;

  // BURST DATA
  burst_cmd_t                                bfifo_in;
  logic                                      bfifo_valid;
  burst_cmd_t                                bfifo_out;
  logic                                      bfifo_pop;
  logic       [$clog2(BurstFifoDepth+1)-1:0] bfifo_count;

  assign bfifo_in = '{tenant: s2_tenant_q, start: s2_start_q, n: s2_n, discard: s2_discard_q};

  imd_fifo #(
      .data_t(burst_cmd_t),
      .Depth (BurstFifoDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s2_fire),
      .in_ready_o (bfifo_ready),
      .in_data_i  (bfifo_in),
      .out_valid_o(bfifo_valid),
      .out_ready_i(bfifo_pop),
      .out_data_o (bfifo_out),
      .count_o    (bfifo_count)
  );

  // Entries are read one per cycle, into a small beat FIFO for a ring write
  // or as drop messages for a discard. A read is issued only when its FIFO
  // can take it together with the read in flight.
  burst_t                   beat_q;
  logic                     rd_issue;
  logic                     rd_last;
  logic                     rd_room;
  logic                     rd_pending_q;
  logic                     rd_pending_last_q;
  logic                     rd_pending_disc_q;
  tidx_t                    rd_pending_tenant_q;
  logic      [         2:0] disc_drop_count;
  logic      [RamAddrW-1:0] rd_addr;
  rpt_word_t                rd_word;
  logic      [BeatCntW-1:0] beat_count;
  logic                     beat_ready;
  beat_t                    beat_in;
  beat_t                    beat_out;
  logic      [   QIdxW-1:0] rd_index;

  assign rd_room = bfifo_out.discard ? ((32'(disc_drop_count) + 32'(rd_pending_q)) < DropDepth)
                   : ((32'(beat_count) + 32'(rd_pending_q)) < BeatDepth);
  assign rd_issue = bfifo_valid && rd_room;
  assign rd_last = (beat_q == bfifo_out.n - burst_t'(1));
  assign bfifo_pop = rd_issue && rd_last;
  assign rd_index = bfifo_out.start + QIdxW'(beat_q);
  assign rd_addr = {bfifo_out.tenant, rd_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q              <= '0;
      rd_pending_q        <= 1'b0;
      rd_pending_last_q   <= 1'b0;
      rd_pending_disc_q   <= 1'b0;
      rd_pending_tenant_q <= '0;
    end else begin
      if (rd_issue) begin
        beat_q <= rd_last ? '0 : beat_q + burst_t'(1);
      end
      rd_pending_q        <= rd_issue;
      rd_pending_last_q   <= rd_last;
      rd_pending_disc_q   <= bfifo_out.discard;
      rd_pending_tenant_q <= bfifo_out.tenant;
    end
  end

  // The queue write is registered, because the pointer select would sit in
  // front of the macro's address setup. An entry is read at least three
  // cycles after its write pointer moves, so the late write is never missed.
  logic                     ram_we_q;
  logic      [RamAddrW-1:0] ram_waddr_q;
  rpt_word_t                ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q    <= 1'b0;
      ram_waddr_q <= '0;
    end else begin
      ram_we_q <= enq_write;
      if (enq_write) begin
        ram_waddr_q <= {take_tenant, wr_ptr_q[take_tenant][QIdxW-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_write) begin
      ram_wdata_q <= enq_word;
    end
  end

  imd_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(rpt_word_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata_q),
      .re_i   (rd_issue),
      .raddr_i(rd_addr),
      .rdata_o(rd_word)
  );

  always_comb begin
    ring_entry_t entry;
    entry        = '0;
    entry.seq    = rd_word.seq;
    entry.offset = rd_word.offset;
    entry.flow   = rd_word.flow;
    entry.rule   = rd_word.rule;
    beat_in      = '{data: entry, last: rd_pending_last_q};
  end

  imd_fifo #(
      .data_t(beat_t),
      .Depth (BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pending_q && !rd_pending_disc_q),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  assign wr_data_o      = beat_out.data;
  assign wr_data_last_o = beat_out.last;

  // RESPONSES AND DROPS
  // After a failed burst the later responses of the tenant count as failed
  // too, so no report is counted as written behind a head that stays at the
  // failed burst. Responses of bursts from before a tenant reset keep their
  // own result.
  // The DMA registers each B response, so one that arrives in the cycle
  // after a reset pulse was taken on the bus in the pulse cycle, before the
  // reset took effect. It still counts as failed if the ring had failed.
  dma_wr_done_t  wr_done_seen;

  always_comb begin
    wr_done_seen     = wr_done_i;
    wr_done_seen.err = wr_done_i.err || (ring_err_q[tidx_t'(wr_done_i.tenant)]
                                         && (stale_q[tidx_t'(wr_done_i.tenant)] == '0))
                       || err_at_reset_q[tidx_t'(wr_done_i.tenant)];
  end

  logic          resp_valid;
  tenant_t       resp_tenant;
  logic          resp_hold;
  logic          resp_ok_valid;
  logic    [4:0] resp_ok_beats;
  logic          resp_pop;
  logic          fail_issue;

  assign resp_hold = (fail_pend_q[tidx_t'(resp_tenant)] != '0);

  imd_report_drop #(
      .MaxBurst(MaxBurst),
      .WrCap   (WrCap)
  ) u_drop (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .disc_drop_valid_i (rd_pending_q && rd_pending_disc_q),
      .disc_drop_tenant_i(tenant_t'(rd_pending_tenant_q)),
      .disc_drop_rec_i   (rd_word.rec),
      .disc_drop_count_o (disc_drop_count),
      .flight_push_i     (rd_pending_q && !rd_pending_disc_q),
      .flight_rec_i      (rd_word.rec),
      .wr_done_valid_i   (wr_done_valid_i),
      .wr_done_i         (wr_done_seen),
      .resp_valid_o      (resp_valid),
      .resp_tenant_o     (resp_tenant),
      .resp_hold_i       (resp_hold),
      .resp_ok_valid_o   (resp_ok_valid),
      .resp_ok_beats_o   (resp_ok_beats),
      .resp_pop_o        (resp_pop),
      .fail_issue_o      (fail_issue),
      .mark_valid_i      (mark_push),
      .mark_i            (mark_in),
      .mark_ready_o      (mark_ready),
      .mark_count_o      (mark_count),
      .pend_valid_o      (pend_valid_o),
      .pend_o            (pend_o),
      .pend_ready_i      (pend_ready_i),
      .drop_valid_o      (drop_valid_o),
      .drop_o            (drop_o),
      .drop_ready_i      (drop_ready_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else begin
      wr_out_q <= wr_out_q + WrOutW'(s2_fire && !s2_discard_q) - WrOutW'(resp_pop);
    end
  end

  // TENANT UPDATE
  tidx_t done_tenant;
  assign done_tenant = tidx_t'(wr_done_i.tenant);

  for (genvar t = 0; t < NumT; t++) begin : g_tenant
    logic               take_here;
    logic               enq_here;
    logic               burst_here;
    logic               read_here;
    logic               done_here;
    logic               done_stale;
    logic               ok_here;
    logic               drop_here;
    logic               resp_here;
    logic               fail_here;
    logic               write_here;
    qcnt_t              used_next;
    logic    [    15:0] issue_next;
    logic    [    15:0] size;
    logic    [OutW-1:0] out_next;
    logic    [     5:0] ack_add;
    rptcnt_t            enq_next;
    rptcnt_t            enq_base;

    // An entry counts from the cycle after its take register, which keeps
    // the lane choice out of the per-tenant counters. A read leaves the
    // count one cycle after its issue, which keeps the burst FIFO out of the
    // hold.
    assign enq_here = enq_entry && (32'(take_tenant) == t);
    assign take_here = enq_here;
    assign write_here = enq_write && (32'(take_tenant) == t);
    assign burst_here = s2_fire && (32'(s2_tenant_q) == t);
    assign read_here = rd_pending_q && (32'(rd_pending_tenant_q) == t);
    assign done_here = wr_done_valid_i && (32'(done_tenant) == t);
    assign resp_here = resp_valid && resp_pop && (32'(resp_tenant) == t);
    assign ok_here = resp_here && resp_ok_valid;
    assign drop_here = drop_done_valid_i && (32'(drop_done_i.tenant) == t);
    assign fail_here = fail_issue && (32'(resp_tenant) == t);

    assign used_next = used_q[t] + qcnt_t'(take_here) - qcnt_t'(read_here);
    assign issue_next = tenant_reset_i[t] ? '0
                      : (burst_here && !s2_discard_q) ? issue_q[t] + 16'(s2_n)
                      : issue_q[t];
    assign size = 16'd1 << ((tenant_cfg_i[t].ring_log2 < 4'd4) ? 4'd4 : tenant_cfg_i[t].ring_log2);

    // Responses of bursts issued before a tenant reset still count as
    // acknowledged, but they neither move the new head nor set an error.
    assign done_stale = (stale_q[t] != '0);
    assign out_next = out_q[t] + OutW'(burst_here && !s2_discard_q) - OutW'(done_here);
    assign ack_add = (ok_here ? 6'(resp_ok_beats) : 6'd0) + 6'(drop_here);

    // A tenant reset starts the new count at a multiple of 2^16, so the low
    // half of every later snapshot is the ring position since the reset.
    assign enq_next = enq_q[t] + rptcnt_t'(enq_here);
    assign enq_base = {enq_next[RptCntW-1:16] + 16'(enq_next[15:0] != '0), 16'd0};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[t]    <= '0;
        rd_ptr_q[t]    <= '0;
        flush_ptr_q[t] <= '0;
        flush_q[t]     <= 1'b0;
        used_q[t]      <= '0;
        held_q[t]      <= 1'b0;
        issue_q[t]     <= '0;
        credit_q[t]    <= 1'b0;
        ring_hold_q[t] <= 1'b0;
        reset_last_q[t] <= 1'b0;
        head_q[t]      <= '0;
        out_q[t]       <= '0;
        stale_q[t]     <= '0;
        enq_q[t]       <= '0;
        acked_q[t]     <= '0;
        old_end_q[t]   <= '0;
        rebase_q[t]    <= 1'b0;
        age_q[t]       <= '0;
        ring_err_q[t]  <= 1'b0;
        err_at_reset_q[t] <= 1'b0;
        ring_en_q[t]   <= 1'b0;
        wr_pend_q[t]   <= '0;
        fail_pend_q[t] <= '0;
        disc_pend_q[t] <= '0;
      end else begin
        // ring enable and resolution ways
        ring_en_q[t] <= tenant_cfg_i[t].ring_en;
        wr_pend_q[t] <= wr_pend_q[t] + 4'(burst_here && !s2_discard_q) - 4'(resp_here);
        fail_pend_q[t] <= fail_pend_q[t] + 5'(fail_here) - 5'(drop_here && drop_done_i.fail);
        disc_pend_q[t] <= disc_pend_q[t] + ((burst_here && s2_discard_q) ? 6'(s2_n) : 6'd0)
                          - 6'(drop_here && !drop_done_i.fail);

        // queue pointers
        if (write_here) begin
          wr_ptr_q[t] <= wr_ptr_q[t] + qptr_t'(1);
        end
        if (burst_here) begin
          rd_ptr_q[t] <= rd_ptr_q[t] + qptr_t'(s2_n);
        end
        if (tenant_reset_i[t]) begin
          flush_ptr_q[t] <= wr_ptr_q[t] + qptr_t'(write_here);
          flush_q[t]     <= (wr_ptr_q[t] + qptr_t'(write_here) != rd_ptr_q[t]);
        end else if (burst_here && s2_discard_q && s2_clear_flush_q) begin
          flush_q[t] <= 1'b0;
        end

        // occupancy, hold and age
        used_q[t] <= used_next;
        held_q[t] <= (32'(used_next) > HeldLevel);
        if (burst_here || (wr_ptr_q[t] == rd_ptr_q[t])) begin
          age_q[t] <= '0;
        end else if (32'(age_q[t]) < AgeLimit) begin
          age_q[t] <= age_q[t] + AgeW'(1);
        end

        // ring position and credits
        issue_q[t] <= issue_next;
        credit_q[t] <= (16'(issue_next - tenant_cfg_i[t].ring_tail) < size);

        // Ring hold after a reset. The tail strobe is registered in the
        // register block, so a strobe in the cycle after the pulse comes from
        // a write in the pulse cycle, which must not end the hold.
        reset_last_q[t] <= tenant_reset_i[t];
        if (tenant_reset_i[t]) begin
          ring_hold_q[t] <= 1'b1;
        end else if (tail_write_i[t] && !reset_last_q[t]) begin
          ring_hold_q[t] <= 1'b0;
        end

        // responses and head
        out_q[t] <= out_next;
        if (tenant_reset_i[t]) begin
          stale_q[t] <= out_next;
        end else if (done_here && done_stale) begin
          stale_q[t] <= stale_q[t] - OutW'(1);
        end
        if (tenant_reset_i[t]) begin
          head_q[t] <= '0;
        end else if (done_here && !done_stale && !wr_done_seen.err) begin
          head_q[t] <= head_q[t] + 16'(wr_done_i.beats);
        end

        // report counts, rebased once the reports of before a reset resolve
        if (tenant_reset_i[t]) begin
          enq_q[t] <= enq_base;
        end else if (enq_here) begin
          enq_q[t] <= enq_q[t] + rptcnt_t'(1);
        end
        if (tenant_reset_i[t] && !rebase_q[t]) begin
          old_end_q[t] <= enq_next;
          rebase_q[t]  <= 1'b1;
        end else if (rebase_q[t] && !tenant_reset_i[t] && acked_q[t] == old_end_q[t]) begin
          rebase_q[t] <= 1'b0;
        end
        if (rebase_q[t] && !tenant_reset_i[t] && acked_q[t] == old_end_q[t]) begin
          acked_q[t] <= enq_q[t];
        end else begin
          acked_q[t] <= acked_q[t] + rptcnt_t'(ack_add);
        end

        // write errors
        if (tenant_reset_i[t]) begin
          ring_err_q[t] <= 1'b0;
        end else if (done_here && !done_stale && wr_done_i.err) begin
          ring_err_q[t] <= 1'b1;
        end
        err_at_reset_q[t] <= tenant_reset_i[t] && (stale_q[t] == OutW'(done_here && done_stale))
                             && (ring_err_q[t] || (done_here && !done_stale && wr_done_i.err));
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_count_valid_o  <= 1'b0;
      rpt_count_tenant_o <= '0;
    end else begin
      rpt_count_valid_o  <= enq_entry;
      rpt_count_tenant_o <= take_q.tenant;
    end
  end

  // While a reset tenant's old reports resolve, the acknowledged count is
  // shown rounded down to the old 2^16 boundary. Records of before the reset
  // then never leave early, and records of after it read a head of zero.
  assign tenant_held_o = held_q | rebase_q;
  assign tenant_wait_o = rebase_q;
  assign tenant_drop_o = ring_off;
  assign ring_err_o    = ring_err_q;
  for (genvar t = 0; t < NumT; t++) begin : g_out
    assign acked_o[t]     = rebase_q[t] ? {acked_q[t][RptCntW-1:16], 16'd0} : acked_q[t];
    assign ring_head_o[t] = head_q[t];
  end

  logic unused;
  assign unused = ^{s1_cfg, sched_gnt, bfifo_count, beat_ready, mark_ready, drop_done_i.rec};

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  depth_pow2 :
  assert property (@(posedge clk_i) (QDepth & (QDepth - 1)) == 0);
  mark_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_push |-> mark_ready);
  wr_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_out_q) <= WrCap);
  no_entry_ring_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_entry |-> !ring_off[take_tenant]);
  rebase_no_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_entry |-> !rebase_q[take_tenant]);
  used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q[take_tenant]) <= QDepth);
  beat_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_pending_q && !rd_pending_disc_q |-> beat_ready);
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enq_write |-> 32'(qptr_t'(wr_ptr_q[take_tenant] - rd_ptr_q[take_tenant])) < QDepth);
  burst_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_fire |-> 32'(s2_n) <= 32'(qptr_t'(wr_ptr_q[s2_tenant_q] - rd_ptr_q[s2_tenant_q])));
  read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_we_q && rd_issue |-> rd_addr != ram_waddr_q);
  burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_fire |-> 32'(s2_n) <= MaxBurst);
  no_burst_ring_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_fire && !s2_discard_q |-> !ring_hold_q[s2_tenant_q]);
  no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_fire && !s2_discard_q |-> (13'(s2_addr[11:0]) + (13'(s2_n) << 4)) <= 13'd4096);
  wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrq_valid_q && !wr_req_ready_i |=> wrq_valid_q && $stable(
      wrq_q
  ));
  done_tenant_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_done_valid_i |-> 32'(wr_done_i.tenant) < NumT && out_q[done_tenant] != '0);

  // Offers registered before the lanes saw a reset pulse are refused in the
  // cycle after it by the rebase hold.
  rebase_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_last_q & ~rebase_q) == '0);
  no_entry_at_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_entry |-> !reset_last_q[take_tenant]);
  // A response taken on the bus in its tenant's reset cycle counts as
  // failed when the ring had failed before the reset
  logic [NumT-1:0] ring_err_last_q;
  logic [NumT-1:0] stale_none_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_err_last_q   <= '0;
      stale_none_last_q <= '0;
    end else begin
      ring_err_last_q <= ring_err_q;
      for (int unsigned t = 0; t < NumT; t++) begin
        stale_none_last_q[t] <= (stale_q[t] == '0);
      end
    end
  end

  failed_ring_at_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_done_valid_i && reset_last_q[done_tenant] && ring_err_last_q[done_tenant]
    && stale_none_last_q[done_tenant] |-> wr_done_seen.err)
  else $error("imd_report: response of tenant %0d in its reset cycle counted apart from its failed ring", done_tenant);
`endif

  // Queue entries read, as ring beats or drops
  qptr_t read_ptr_q[NumT];

  // Bursts in the burst FIFO, oldest first, continue each tenant's reads
  // without gap and end at its handed-out pointer.
  localparam int unsigned BurstPtrW = $clog2(BurstFifoDepth);

  qptr_t        burst_next      [NumT];
  logic  [31:0] burst_total     [NumT];  // entries handed out and not yet read
  logic         bursts_continue;

  always_comb begin
    logic [BurstPtrW-1:0] slot;
    logic [31:0] skip;
    bursts_continue = (beat_q == '0) || (bfifo_valid && (beat_q < bfifo_out.n));
    for (int unsigned t = 0; t < NumT; t++) begin
      burst_next[t]  = read_ptr_q[t];
      burst_total[t] = '0;
    end
    for (int unsigned k = 0; k < BurstFifoDepth; k++) begin
      slot = BurstPtrW'(u_burst_fifo.rd_ptr_q + BurstPtrW'(k));
      skip = (k == 0) ? 32'(beat_q) : 32'd0;
      if (32'(u_burst_fifo.count_q) > k) begin
        bursts_continue = bursts_continue && (u_burst_fifo.mem_q[slot].n != '0)
            && (32'(u_burst_fifo.mem_q[slot].n) <= QDepth)
            && (u_burst_fifo.mem_q[slot].start + QIdxW'(skip)
                == burst_next[u_burst_fifo.mem_q[slot].tenant][QIdxW-1:0]);
        burst_next[u_burst_fifo.mem_q[slot].tenant] = burst_next[u_burst_fifo.mem_q[slot].tenant]
            + qptr_t'(u_burst_fifo.mem_q[slot].n) - qptr_t'(skip);
        burst_total[u_burst_fifo.mem_q[slot].tenant] = burst_total[u_burst_fifo.mem_q[slot].tenant]
            + 32'(u_burst_fifo.mem_q[slot].n) - skip;
      end
    end
    for (int unsigned t = 0; t < NumT; t++) begin
      bursts_continue = bursts_continue && (burst_next[t] == rd_ptr_q[t])
          && (burst_total[t] <= QDepth);
    end
  end

  burst_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_continue);
  burst_fifo_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_burst_fifo.wr_ptr_q == BurstPtrW'(u_burst_fifo.rd_ptr_q + BurstPtrW'(u_burst_fifo.count_q)))
    && (32'(u_burst_fifo.count_q) <= BurstFifoDepth));

  one_burst_per_tenant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s1_valid_q && s2_valid_q) || (s1_tenant_q != s2_tenant_q));

  for (genvar t = 0; t < NumT; t++) begin : g_queue_sva
    logic read_tenant;

    assign read_tenant = rd_issue && (32'(bfifo_out.tenant) == t);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q[t] <= '0;
      end else if (read_tenant) begin
        read_ptr_q[t] <= read_ptr_q[t] + qptr_t'(1);
      end
    end

    used_tracks_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      used_q[t] == qcnt_t'(qptr_t'(wr_ptr_q[t] - read_ptr_q[t]))
                   + qcnt_t'(rd_pending_q && (32'(rd_pending_tenant_q) == t)));
    used_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q[t]) <= QDepth);
    enq_with_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enq_write && (32'(take_tenant) == t)) || (32'(used_q[t]) <= QDepth - 1));
    held_tracks_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[t] == (32'(used_q[t]) > HeldLevel));
    handed_after_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      qptr_t'(rd_ptr_q[t] - read_ptr_q[t]) <= qptr_t'(wr_ptr_q[t] - read_ptr_q[t]));
    flush_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_q[t] || ((flush_ptr_q[t] != rd_ptr_q[t])
                      && (qptr_t'(flush_ptr_q[t] - rd_ptr_q[t])
                          <= qptr_t'(wr_ptr_q[t] - rd_ptr_q[t]))));
    stage_clears_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_valid_q && (32'(s2_tenant_q) == t) && s2_discard_q && flush_q[t])
        || (s2_clear_flush_q == (32'(s2_disc_n_q) >= 32'(qptr_t'(flush_ptr_q[t] - rd_ptr_q[t])))));
    stage_discards_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_valid_q && (32'(s2_tenant_q) == t) && flush_q[t]) || s2_discard_q);
    stage_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_valid_q && (32'(s2_tenant_q) == t))
        || (32'(s2_discard_q ? s2_disc_n_q : s2_avail_q)
            <= 32'(qptr_t'(wr_ptr_q[t] - rd_ptr_q[t]))));
    queue_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(qptr_t'(wr_ptr_q[t] - read_ptr_q[t])) <= QDepth);
    burst_from_handed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_valid_q && (32'(s2_tenant_q) == t)) || (s2_start_q == rd_ptr_q[t][QIdxW-1:0]));
    entry_read_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_tenant || (rd_index == read_ptr_q[t][QIdxW-1:0]))
    else $error("imd_report: tenant %0d read entry %0d out of order", t, rd_index);
    entry_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_tenant || (read_ptr_q[t] != wr_ptr_q[t]))
    else $error("imd_report: tenant %0d read an entry never written", t);
    entry_kept_until_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enq_write && (32'(take_tenant) == t))
        || (32'(qptr_t'(wr_ptr_q[t] - read_ptr_q[t])) < QDepth))
    else $error("imd_report: tenant %0d wrote over an entry not yet read", t);
  end
`endif

endmodule
