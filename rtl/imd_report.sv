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
    output logic [Cfg.NumTenants-1:0] tenant_held_o,
    // lanes
    input logic rpt_valid_i[Cfg.NumLanes],
    input lane_rpt_t rpt_i[Cfg.NumLanes],
    output logic rpt_take_o[Cfg.NumLanes],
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
    output rptcnt_t acked_o[Cfg.NumTenants],  // reports written or dropped after an error
    output logic [Cfg.NumTenants-1:0] ring_err_o,
    output logic [15:0] ring_head_o[Cfg.NumTenants],
    // counters
    output logic rpt_count_valid_o,
    output tenant_t rpt_count_tenant_o
);

  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned NumL = Cfg.NumLanes;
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
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCntW = $clog2(BeatDepth + 1);
  localparam int unsigned BurstFifoDepth = 4;
  localparam int unsigned OutW = $clog2(AxiMaxWrOut + BurstFifoDepth + 3);
  // A tenant is held once fewer entries are free than there are lanes,
  // so every report already offered on a lane port still fits.
  localparam int unsigned HeldLevel = (QDepth > NumL) ? QDepth - NumL : 0;

  typedef logic [TIdxW-1:0] tidx_t;
  typedef logic [QPtrW-1:0] qptr_t;
  typedef logic [QCntW-1:0] qcnt_t;
  typedef logic [BurstW-1:0] burst_t;

  typedef struct packed {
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
  qptr_t              wr_ptr_q   [NumT];  // next entry written
  qptr_t              rd_ptr_q   [NumT];  // next entry handed to a burst
  qptr_t              flush_ptr_q[NumT];  // end of entries dropped by a tenant reset
  logic               flush_q    [NumT];
  qcnt_t              used_q     [NumT];  // taken from a lane and not yet read out
  logic    [    15:0] issue_q    [NumT];  // ring position of the next burst
  logic    [    15:0] head_q     [NumT];  // entries written and acknowledged
  logic    [OutW-1:0] out_q      [NumT];  // ring bursts awaiting their response
  logic    [OutW-1:0] stale_q    [NumT];  // of those, issued before a tenant reset
  rptcnt_t            enq_q      [NumT];
  rptcnt_t            acked_q    [NumT];
  logic    [NumT-1:0] ring_err_q;
  logic    [NumT-1:0] full_q;
  logic    [NumT-1:0] held_q;
  logic    [NumT-1:0] credit_q;
  logic    [NumT-1:0] ring_off;

  for (genvar t = 0; t < NumT; t++) begin : g_ring_off
    assign ring_off[t] = !tenant_cfg_i[t].ring_en || ring_err_q[t];
  end

  // Lanes are not taken from until the first cycle after reset has ended
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // COLLECTION
  logic      [        NumL-1:0] lane_req;
  logic      [        NumL-1:0] lane_gnt;
  logic      [$clog2(NumL)-1:0] lane_idx;
  logic                         lane_any;
  logic                         mark_room;
  logic      [    MarkCntW-1:0] mark_count;
  logic                         take_valid_q;
  lane_rpt_t                    take_q;
  tidx_t                        take_tenant;

  assign mark_room = (32'(mark_count) + 32'(take_valid_q && take_q.kind == RptMarker)) < MarkDepth;

  always_comb begin
    for (int unsigned l = 0; l < NumL; l++) begin
      if (rpt_i[l].kind == RptMarker) begin
        lane_req[l] = live_q && rpt_valid_i[l] && mark_room;
      end else begin
        lane_req[l] = live_q && rpt_valid_i[l] && !full_q[tidx_t'(rpt_i[l].tenant)];
      end
      rpt_take_o[l] = lane_gnt[l];
    end
  end

  imd_rr_arb #(
      .N(NumL)
  ) u_lane_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (lane_req),
      .accept_i(1'b1),
      .gnt_o   (lane_gnt),
      .idx_o   (lane_idx),
      .valid_o (lane_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
      take_q       <= '0;
    end else begin
      take_valid_q <= lane_any;
      if (lane_any) begin
        take_q <= rpt_i[lane_idx];
      end
    end
  end

  assign take_tenant = tidx_t'(take_q.tenant);

  // ENQUEUE
  logic       enq_entry;
  logic       enq_write;
  rpt_word_t  enq_word;
  logic       mark_push;
  logic       mark_ready;
  piece_end_t mark_in;

  assign enq_entry = take_valid_q && (take_q.kind == RptEntry);
  assign enq_write = enq_entry && !ring_off[take_tenant];
  assign enq_word = '{
          seq: take_q.seq,
          offset: take_q.offset,
          flow : take_q.flow,
          rule: take_q.rule
      };
  assign mark_push = take_valid_q && (take_q.kind == RptMarker);

  always_comb begin
    mark_in           = '0;
    mark_in.rec       = take_q.rec;
    mark_in.tenant    = take_q.tenant;
    mark_in.n_reports = take_q.n_reports;
    mark_in.n_drops   = take_q.n_drops;
    mark_in.status    = take_q.status;
    mark_in.snapshot  = enq_q[take_tenant];
  end

  imd_fifo #(
      .data_t(piece_end_t),
      .Depth (MarkDepth)
  ) u_mark_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mark_push),
      .in_ready_o (mark_ready),
      .in_data_i  (mark_in),
      .out_valid_o(pend_valid_o),
      .out_ready_i(pend_ready_i),
      .out_data_o (pend_o),
      .count_o    (mark_count)
  );

  // BURST SCHEDULE
  // Three stages: pick a tenant, read its ring state, size the burst. A
  // tenant in flight is masked from the pick so each stage sees its own
  // updated pointers.
  logic        [ NumT-1:0] sched_req;
  logic        [ NumT-1:0] sched_gnt;
  tidx_t                   sched_idx;
  logic                    sched_any;
  logic        [ NumT-1:0] busy;
  logic                    advance;

  logic                    s1_valid_q;
  tidx_t                   s1_tenant_q;

  logic                    s2_valid_q;
  tidx_t                   s2_tenant_q;
  logic                    s2_discard_q;
  logic                    s2_clear_flush_q;
  burst_t                  s2_disc_n_q;
  burst_t                  s2_avail_q;
  burst_t                  s2_credit_q;
  burst_t                  s2_wrap_q;
  burst_t                  s2_page_q;
  burst_t                  s2_quantum_q;
  logic        [     14:0] s2_index_q;
  logic        [     63:0] s2_base_q;
  logic        [QIdxW-1:0] s2_start_q;
  burst_t                  s2_n;
  logic                    s2_kill;
  logic                    s2_fire;
  logic                    s2_move;

  logic                    wrq_valid_q;
  dma_wr_req_t             wrq_q;
  logic                    bfifo_ready;

  always_comb begin
    for (int unsigned t = 0; t < NumT; t++) begin
      busy[t] = (s1_valid_q && (32'(s1_tenant_q) == t)) || (s2_valid_q && (32'(s2_tenant_q) == t));
      sched_req[t] = (wr_ptr_q[t] != rd_ptr_q[t]) && !busy[t] && !tenant_reset_i[t]
                     && (ring_off[t] || flush_q[t] || credit_q[t]);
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
  assign s2_kill = s2_valid_q && tenant_reset_i[s2_tenant_q];

  // A burst with no room (credits gone since the pick) leaves as a bubble.
  assign s2_move = bfifo_ready && (s2_discard_q || (s2_n == '0) || !wrq_valid_q || wr_req_ready_i);
  assign s2_fire = s2_valid_q && !s2_kill && s2_move && (s2_n != '0);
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

  // Entries are read one per cycle into a small beat FIFO. A read is issued
  // only when the FIFO can take it together with the read in flight.
  burst_t                   beat_q;
  logic                     rd_issue;
  logic                     rd_last;
  logic                     discard_now;
  logic                     rd_pending_q;
  logic                     rd_pending_last_q;
  logic      [RamAddrW-1:0] rd_addr;
  rpt_word_t                rd_word;
  logic      [BeatCntW-1:0] beat_count;
  logic                     beat_ready;
  beat_t                    beat_in;
  beat_t                    beat_out;
  logic      [   QIdxW-1:0] rd_index;

  assign discard_now = bfifo_valid && bfifo_out.discard;
  assign rd_issue    = bfifo_valid && !bfifo_out.discard
                       && ((32'(beat_count) + 32'(rd_pending_q)) < BeatDepth);
  assign rd_last = (beat_q == bfifo_out.n - burst_t'(1));
  assign bfifo_pop = discard_now || (rd_issue && rd_last);
  assign rd_index = bfifo_out.start + QIdxW'(beat_q);
  assign rd_addr = {bfifo_out.tenant, rd_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q            <= '0;
      rd_pending_q      <= 1'b0;
      rd_pending_last_q <= 1'b0;
    end else begin
      if (rd_issue) begin
        beat_q <= rd_last ? '0 : beat_q + burst_t'(1);
      end
      rd_pending_q      <= rd_issue;
      rd_pending_last_q <= rd_last;
    end
  end

  imd_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(rpt_word_t))
  ) u_queue_ram (
      .clk_i  (clk_i),
      .we_i   (enq_write),
      .waddr_i({take_tenant, wr_ptr_q[take_tenant][QIdxW-1:0]}),
      .wdata_i(enq_word),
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
      .in_valid_i (rd_pending_q),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  assign wr_data_o      = beat_out.data;
  assign wr_data_last_o = beat_out.last;

  // TENANT UPDATE
  tidx_t done_tenant;
  assign done_tenant = tidx_t'(wr_done_i.tenant);

  for (genvar t = 0; t < NumT; t++) begin : g_tenant
    logic             take_here;
    logic             enq_here;
    logic             burst_here;
    logic             read_here;
    logic             disc_here;
    logic             done_here;
    logic             done_stale;
    qcnt_t            used_next;
    logic  [    15:0] issue_next;
    logic  [    15:0] size;
    logic  [OutW-1:0] out_next;
    logic  [     5:0] ack_add;

    assign take_here  = lane_any && (rpt_i[lane_idx].kind == RptEntry)
                        && (32'(tidx_t'(rpt_i[lane_idx].tenant)) == t);
    assign enq_here = enq_entry && (32'(take_tenant) == t);
    assign burst_here = s2_fire && (32'(s2_tenant_q) == t);
    assign read_here = rd_issue && (32'(bfifo_out.tenant) == t);
    assign disc_here = discard_now && (32'(bfifo_out.tenant) == t);
    assign done_here = wr_done_valid_i && (32'(done_tenant) == t);

    assign used_next = used_q[t] + qcnt_t'(take_here) - qcnt_t'(enq_here && ring_off[t])
                       - qcnt_t'(read_here) - (disc_here ? qcnt_t'(bfifo_out.n) : '0);
    assign issue_next = tenant_reset_i[t] ? '0
                      : (burst_here && !s2_discard_q) ? issue_q[t] + 16'(s2_n)
                      : issue_q[t];
    assign size = 16'd1 << ((tenant_cfg_i[t].ring_log2 < 4'd4) ? 4'd4 : tenant_cfg_i[t].ring_log2);

    // Responses of bursts issued before a tenant reset still count as
    // acknowledged, but they neither move the new head nor set an error.
    assign done_stale = (stale_q[t] != '0);
    assign out_next = out_q[t] + OutW'(burst_here && !s2_discard_q) - OutW'(done_here);
    assign ack_add    = 6'(enq_here && ring_off[t]) + (disc_here ? 6'(bfifo_out.n) : 6'd0)
                        + (done_here ? 6'(wr_done_i.beats) : 6'd0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[t]    <= '0;
        rd_ptr_q[t]    <= '0;
        flush_ptr_q[t] <= '0;
        flush_q[t]     <= 1'b0;
        used_q[t]      <= '0;
        full_q[t]      <= 1'b0;
        held_q[t]      <= 1'b0;
        issue_q[t]     <= '0;
        credit_q[t]    <= 1'b0;
        head_q[t]      <= '0;
        out_q[t]       <= '0;
        stale_q[t]     <= '0;
        enq_q[t]       <= '0;
        acked_q[t]     <= '0;
        ring_err_q[t]  <= 1'b0;
      end else begin
        // queue pointers
        if (enq_write && (32'(take_tenant) == t)) begin
          wr_ptr_q[t] <= wr_ptr_q[t] + qptr_t'(1);
        end
        if (burst_here) begin
          rd_ptr_q[t] <= rd_ptr_q[t] + qptr_t'(s2_n);
        end
        if (tenant_reset_i[t]) begin
          flush_ptr_q[t] <= wr_ptr_q[t];
          flush_q[t]     <= (wr_ptr_q[t] != rd_ptr_q[t]);
        end else if (burst_here && s2_discard_q && s2_clear_flush_q) begin
          flush_q[t] <= 1'b0;
        end

        // occupancy, hold and full
        used_q[t] <= used_next;
        full_q[t] <= (32'(used_next) >= QDepth);
        held_q[t] <= (32'(used_next) > HeldLevel);

        // ring position and credits
        issue_q[t] <= issue_next;
        credit_q[t] <= (16'(issue_next - tenant_cfg_i[t].ring_tail) < size);

        // responses and head
        out_q[t] <= out_next;
        if (tenant_reset_i[t]) begin
          stale_q[t] <= out_next;
        end else if (done_here && done_stale) begin
          stale_q[t] <= stale_q[t] - OutW'(1);
        end
        if (tenant_reset_i[t]) begin
          head_q[t] <= '0;
        end else if (done_here && !done_stale && !wr_done_i.err) begin
          head_q[t] <= head_q[t] + 16'(wr_done_i.beats);
        end

        // report counts
        if (enq_here) begin
          enq_q[t] <= enq_q[t] + rptcnt_t'(1);
        end
        acked_q[t] <= acked_q[t] + rptcnt_t'(ack_add);

        // write errors
        if (tenant_reset_i[t]) begin
          ring_err_q[t] <= 1'b0;
        end else if (done_here && !done_stale && wr_done_i.err) begin
          ring_err_q[t] <= 1'b1;
        end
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

  assign tenant_held_o = held_q;
  assign ring_err_o    = ring_err_q;
  for (genvar t = 0; t < NumT; t++) begin : g_out
    assign acked_o[t]     = acked_q[t];
    assign ring_head_o[t] = head_q[t];
  end

  logic unused;
  assign unused = ^{s1_cfg, sched_gnt, bfifo_count, beat_ready, mark_ready};

  // ASSERTIONS
`ifndef SYNTHESIS
  depth_pow2 :
  assert property (@(posedge clk_i) (QDepth & (QDepth - 1)) == 0);
  take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_gnt));
  lane_tenant_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_any |-> 32'(rpt_i[lane_idx].tenant) < NumT);
  mark_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_push |-> mark_ready);
  used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q[take_tenant]) <= QDepth);
  beat_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> beat_ready);
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enq_write |-> 32'(qptr_t'(wr_ptr_q[take_tenant] - rd_ptr_q[take_tenant])) < QDepth);
  burst_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_fire |-> 32'(s2_n) <= 32'(qptr_t'(wr_ptr_q[s2_tenant_q] - rd_ptr_q[s2_tenant_q])));
  burst_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_fire |-> 32'(s2_n) <= MaxBurst);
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
`endif

endmodule
