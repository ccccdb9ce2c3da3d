module tb_lanesmoke
  import imd_pkg::*;
  import lanesmoke_pkg::*;
#(
    parameter int unsigned LaneCtx = ImdCfg.NumCtx  // contexts per lane
);

  localparam imd_cfg_t Cfg = with_contexts(ImdCfg, LaneCtx);
  localparam int unsigned NumCtx = Cfg.NumCtx;
  localparam int unsigned HalfW = $clog2(Cfg.NumBanks) + 1;
  localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants);

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;
  int   cycle;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // DUT
  logic       [Cfg.NumTenants-1:0] tenant_held_i;
  logic       [Cfg.NumTenants-1:0] tenant_debt_i;
  logic       [Cfg.NumTenants-1:0] tenant_stop_i;
  logic       [Cfg.NumTenants-1:0] tenant_reset_i;
  logic       [Cfg.NumTenants-1:0] tenant_wait_i;
  logic                            disp_valid_i;
  dispatch_t                       disp_i;
  logic                            disp_stale_i;
  logic                            disp_ready_o;
  logic       [            CtxW:0] busy_o;
  rm_req_t                         rm_req_o           [CandPerLane];
  logic       [   CandPerLane-1:0] rm_gnt_i;
  rm_rsp_t                         rm_rsp_i;
  logic                            fetch_valid_o;
  fetch_req_t                      fetch_req_o;
  logic                            fetch_ready_i;
  logic                            fetch_rsp_valid_i;
  fetch_rsp_t                      fetch_rsp_i;
  logic                            rel_valid_o;
  block_t                          rel_block_o;
  logic                            rel_ready_i;
  logic                            rpt_valid_o;
  lane_rpt_t                       rpt_o;
  logic                            rpt_take_i;
  logic                            fstate_valid_o;
  fstate_t                         fstate_o;
  logic                            fstate_ready_i;
  logic                            charge_valid_o;
  charge_t                         charge_o;
  logic                            charge_ready_i;
  logic                            malformed_valid_o;
  tenant_t                         malformed_tenant_o;

  imd_lane #(
      .Cfg    (Cfg),
      .LaneIdx(0)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tenant_held_i     (tenant_held_i),
      .tenant_wait_i     (tenant_wait_i),
      .tenant_drop_i     ('0),
      .tenant_stop_i     (tenant_stop_i),
      .tenant_reset_i    (tenant_reset_i),
      .tenant_credit_i   ('0),
      .tenant_debt_i     (tenant_debt_i),
      .disp_valid_i      (disp_valid_i),
      .disp_i            (disp_i),
      .disp_stale_i      (disp_stale_i),
      .disp_ready_o      (disp_ready_o),
      .busy_o            (busy_o),
      .rm_req_o          (rm_req_o),
      .rm_gnt_i          (rm_gnt_i),
      .rm_rsp_i          (rm_rsp_i),
      .fetch_valid_o     (fetch_valid_o),
      .fetch_req_o       (fetch_req_o),
      .fetch_ready_i     (fetch_ready_i),
      .fetch_rsp_valid_i (fetch_rsp_valid_i),
      .fetch_rsp_i       (fetch_rsp_i),
      .rel_valid_o       (rel_valid_o),
      .rel_block_o       (rel_block_o),
      .rel_ready_i       (rel_ready_i),
      .rpt_valid_o       (rpt_valid_o),
      .rpt_o             (rpt_o),
      .rpt_take_i        (rpt_take_i),
      .fstate_valid_o    (fstate_valid_o),
      .fstate_o          (fstate_o),
      .fstate_ready_i    (fstate_ready_i),
      .charge_valid_o    (charge_valid_o),
      .charge_o          (charge_o),
      .charge_ready_i    (charge_ready_i),
      .malformed_valid_o (malformed_valid_o),
      .malformed_tenant_o(malformed_tenant_o)
  );

  // ERRORS
  int errors;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0d] FAILED: %s", cycle, text);
  endfunction

  // KNOBS
  int                        deny_pct = 30;
  int                        fetch_ready_pct = 70;
  int                        fetch_latency = 12;
  int                        take_pct = 70;
  int                        ready_pct = 70;

  // RULE MEMORY MODEL
  rule_mem                   mem;
  logic    [CandPerLane-1:0] gnt_q1;
  logic    [CandPerLane-1:0] gnt_q2;
  rm_rsp_t                   rsp_pipe             [5];
  logic    [     NumCtx-1:0] offered_prev;
  longint                    rm_grants;
  longint                    rm_grants_of         [Cfg.NumTenants];

  assign rm_gnt_i = gnt_q2;
  assign rm_rsp_i = rsp_pipe[4];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q1 <= '0;
      gnt_q2 <= '0;
      offered_prev <= '0;
      foreach (rsp_pipe[i]) rsp_pipe[i] <= '0;
    end else begin
      int pick;
      logic [NumCtx-1:0] offered_now;
      rm_rsp_t rsp;
      pick = -1;
      offered_now = '0;
      for (int k = 0; k < CandPerLane; k++) begin
        if (rm_req_o[k].valid) begin
          int ctx;
          ctx = rm_req_o[k].ctx;
          if (offered_now[ctx]) fail($sformatf("context %0d offered twice in a cycle", ctx));
          if (offered_prev[ctx]) fail($sformatf("context %0d offered in consecutive cycles", ctx));
          offered_now[ctx] = 1'b1;
          for (int j = 0; j < k; j++) begin
            if (rm_req_o[j].valid &&
                (HalfW'(rm_req_o[j].base + rm_req_o[j].line) ==
                 HalfW'(rm_req_o[k].base + rm_req_o[k].line)))
              fail("two candidates on one bank half");
          end
          if (pick < 0 && $urandom_range(99) >= deny_pct) pick = k;
        end
      end
      offered_prev <= offered_now;
      gnt_q1 <= (pick >= 0) ? CandPerLane'(1 << pick) : '0;
      gnt_q2 <= gnt_q1;
      rsp = '0;
      if (pick >= 0) begin
        int unsigned abs_line;
        abs_line  = int'(rm_req_o[pick].base) + int'(rm_req_o[pick].line);
        rsp.valid = 1'b1;
        rsp.ctx   = rm_req_o[pick].ctx;
        rsp.err   = (rm_req_o[pick].line >= rm_req_o[pick].limit) || (abs_line >= (1 << LineW));
        rsp.data  = rsp.err ? '0 : mem.line[abs_line];
        rm_grants++;
        rm_grants_of[TenIdxW'(rm_req_o[pick].tenant)]++;
      end
      rsp_pipe[0] <= rsp;
      for (int i = 1; i < 5; i++) rsp_pipe[i] <= rsp_pipe[i-1];
    end
  end

  // SEGMENT BUFFER MODEL
  byte unsigned seg_mem    [Cfg.NumBlocks]                         [64];
  int           blk_refs   [Cfg.NumBlocks];  // releases still owed
  int           next_block;

  typedef struct {
    int         due;
    fetch_rsp_t rsp;
  } fetch_pend_t;

  fetch_pend_t fetch_pend[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ready_i <= 1'b0;
      fetch_rsp_valid_i <= 1'b0;
      fetch_rsp_i <= '0;
      rel_ready_i <= 1'b0;
      fetch_pend.delete();
    end else begin
      fetch_ready_i <= ($urandom_range(99) < fetch_ready_pct);
      rel_ready_i   <= ($urandom_range(99) < ready_pct);
      if (fetch_valid_o && fetch_ready_i) begin
        fetch_pend_t entry;
        int block;
        block = int'(fetch_req_o.chunk[ChunkW-1:1]);
        if (blk_refs[block] <= 0) fail($sformatf("fetch from block %0d not held", block));
        entry.due = cycle + 2 + $urandom_range(fetch_latency);
        entry.rsp.ctx = fetch_req_o.ctx;
        entry.rsp.sel = fetch_req_o.sel;
        for (int i = 0; i < 32; i++)
        entry.rsp.data[8*i+:8] = seg_mem[block][32*fetch_req_o.chunk[0]+i];
        fetch_pend.push_back(entry);
      end
      if (rel_valid_o && rel_ready_i) begin
        if (blk_refs[rel_block_o] <= 0)
          fail($sformatf("block %0d released too often", rel_block_o));
        blk_refs[rel_block_o]--;
      end
      fetch_rsp_valid_i <= 1'b0;
      if (fetch_pend.size() > 0) begin
        int start;
        start = $urandom_range(fetch_pend.size() - 1);
        for (int n = 0; n < fetch_pend.size(); n++) begin
          int i;
          i = (start + n) % fetch_pend.size();
          if (fetch_pend[i].due <= cycle) begin
            fetch_rsp_valid_i <= 1'b1;
            fetch_rsp_i <= fetch_pend[i].rsp;
            fetch_pend.delete(i);
            break;
          end
        end
      end
    end
  end

  // COLLECTORS
  lane_rpt_t got_rpt[int][$];  // by record
  lane_rpt_t got_marker[int];
  fstate_t got_fstate[int];
  int reads_of[int];  // by tenant
  int malformed_of[int];
  int frees;
  int max_busy;
  int full_cycles;  // cycles with every context busy
  int full_reads;
  int full_root_passes;
  int path_passes;  // passes along a chain, without a read
  bit saw_full;
  logic take_en;
  lane_rpt_t take_rpt;  // offer of the cycle before, which rpt_take_i answers
  int rpt_count_of[int];  // by tenant, entries taken
  int reset_drops;  // entries whose take met their tenant's reset pulse
  bit trace;

  // DIRECTED RESET PULSE
  // The bench fires a tenant's reset pulse in the cycle the lane holds a
  // chosen entry of the aimed record, either as a take arriving (aim_take)
  // or as an offer the take would answer, and records what the pulse met.
  int aim_tenant;  // -1 when no pulse is aimed
  int aim_rec;
  int aim_after;  // entries of the record queued before the pulse may fire
  bit aim_take;
  bit aim_fired;
  int aim_cycle;  // cycle of the pulse
  int aim_queued;  // entries of the record queued before the pulse
  lane_rpt_t aim_lost[$];  // entries whose take met the pulse
  int aim_offers[2];  // entries of the tenant on offer in the pulse cycle and the next
  int aim_refused[2];  // of those, offers the take would have answered without the reset
  bit aim_pulse_on;
  int aim_hold_left;  // cycles of post-reset hold still to drive

  // The take is registered, answers the offer of the cycle before and never
  // takes the lane in two cycles running. An entry whose take meets its
  // tenant's reset pulse is not queued by the report path, so it is not
  // counted as a report here. Entries of a tenant are refused in its pulse
  // cycle and the cycle after, as the report path's post-reset hold does,
  // because the lane offers on a stale view of the reset for one cycle.
  logic [Cfg.NumTenants-1:0] reset_seen_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_en <= 1'b0;
      reset_seen_q <= '0;
      rpt_take_i <= 1'b0;
      fstate_ready_i <= 1'b0;
      charge_ready_i <= 1'b0;
    end else begin
      take_en <= ($urandom_range(99) < take_pct);
      reset_seen_q <= tenant_reset_i;
      rpt_take_i <= rpt_valid_o && take_en && !rpt_take_i
                    && ((rpt_o.kind == RptMarker) || !(tenant_reset_i[TenIdxW'(rpt_o.tenant)]
                                                       || reset_seen_q[TenIdxW'(rpt_o.tenant)]));
      take_rpt <= rpt_o;
      fstate_ready_i <= ($urandom_range(99) < ready_pct);
      charge_ready_i <= ($urandom_range(99) < ready_pct);
      if (trace) begin
        if (rpt_take_i)
          $display(
              "[%0d] report kind %0d rec %0d rule %0d offset %0d",
              cycle,
              take_rpt.kind,
              take_rpt.rec,
              take_rpt.rule,
              take_rpt.offset
          );
        if (charge_valid_o && charge_ready_i)
          $display(
              "[%0d] charge tenant %0d reads %0d free %0d",
              cycle,
              charge_o.tenant,
              charge_o.reads,
              charge_o.ctx_free
          );
        if (disp_valid_i && disp_ready_o)
          $display("[%0d] dispatch rec %0d", cycle, disp_i.piece.rec);
      end
      if (aim_fired && (cycle == aim_cycle || cycle == aim_cycle + 1)) begin
        int k;
        k = cycle - aim_cycle;
        if (rpt_take_i && (k == 0) && (take_rpt.kind == RptEntry)
            && (int'(take_rpt.tenant) == aim_tenant))
          aim_lost.push_back(take_rpt);
        if (rpt_valid_o && (rpt_o.kind == RptEntry) && (int'(rpt_o.tenant) == aim_tenant)) begin
          aim_offers[k]++;
          if (take_en && !rpt_take_i) aim_refused[k]++;
        end
      end
      if (rpt_take_i) begin
        int rec;
        rec = take_rpt.rec;
        if (got_marker.exists(rec)) fail($sformatf("record %0d: report after its marker", rec));
        if (take_rpt.kind == RptMarker) got_marker[rec] = take_rpt;
        else if (tenant_reset_i[TenIdxW'(take_rpt.tenant)]) reset_drops++;
        else begin
          got_rpt[rec].push_back(take_rpt);
          if (!rpt_count_of.exists(take_rpt.tenant)) rpt_count_of[take_rpt.tenant] = 0;
          rpt_count_of[take_rpt.tenant]++;
        end
      end
      if (fstate_valid_o && fstate_ready_i) begin
        if (got_fstate.exists(fstate_o.rec))
          fail($sformatf("record %0d: two final states", fstate_o.rec));
        got_fstate[fstate_o.rec] = fstate_o;
      end
      if (charge_valid_o && charge_ready_i) begin
        if (!reads_of.exists(charge_o.tenant)) reads_of[charge_o.tenant] = 0;
        reads_of[charge_o.tenant] += charge_o.reads;
        if (charge_o.ctx_free) frees++;
      end
      if (malformed_valid_o) begin
        if (!malformed_of.exists(malformed_tenant_o)) malformed_of[malformed_tenant_o] = 0;
        malformed_of[malformed_tenant_o]++;
      end
      if (int'(busy_o) > max_busy) max_busy = busy_o;
      if (int'(busy_o) == NumCtx) begin
        full_cycles++;
        if (rm_rsp_i.valid) full_reads++;
        if (u_dut.r1_q.valid && u_dut.r1_q.inject) full_root_passes++;
      end
      if (u_dut.r1_q.valid && u_dut.u_step.path_pass) path_passes++;
      if (int'(busy_o) == NumCtx && !disp_ready_o) saw_full = 1;
      if (int'(busy_o) == NumCtx && disp_ready_o) fail("dispatch ready with every context busy");
    end
  end

  // The pulse and the post-reset hold are driven on the falling edge, so the
  // lane sees them at the next rising edge together with this cycle's take.
  always @(negedge clk_i) begin
    if (aim_pulse_on) begin
      tenant_reset_i[aim_tenant] = 1'b0;
      tenant_held_i[aim_tenant] = 1'b1;
      tenant_wait_i[aim_tenant] = 1'b1;
      aim_pulse_on = 1'b0;
    end else if (aim_hold_left > 0) begin
      aim_hold_left--;
      if (aim_hold_left == 0) begin
        tenant_held_i[aim_tenant] = 1'b0;
        tenant_wait_i[aim_tenant] = 1'b0;
      end
    end else if (rst_ni && (aim_tenant >= 0) && !aim_fired) begin
      int queued;
      bit hit;
      queued = got_rpt.exists(aim_rec) ? got_rpt[aim_rec].size() : 0;
      if (aim_take)
        hit = rpt_take_i && (take_rpt.kind == RptEntry) && (int'(take_rpt.rec) == aim_rec);
      else
        hit = !rpt_take_i && take_en && rpt_valid_o && (rpt_o.kind == RptEntry)
              && (int'(rpt_o.rec) == aim_rec);
      if (hit && (queued >= aim_after)) begin
        tenant_reset_i[aim_tenant] = 1'b1;
        aim_fired = 1'b1;
        aim_cycle = cycle;
        aim_queued = queued;
        aim_pulse_on = 1'b1;
        aim_hold_left = 20;
      end
    end
  end

  // PIECES
  typedef struct {
    dispatch_t disp;
    match_t    expect_m[$];
    int        fin_line;
    int        fin_pos;
    int        fin_depth;
    bit        malformed;
    int        reads;
    bit        stop;         // tenant stopped at dispatch
    bit        drops_all;    // truncate mode, held throughout
    bit        partial;      // truncate mode, held now and then
    bit        stop_mid;     // tenant stopped while the piece runs
    bit        stale;        // dispatched with the generation of before a tenant reset
    bit        reset_mid;    // tenant reset while the piece runs
  } job_t;

  job_t jobs[$];
  int next_rec;

  // Writes a segment into fresh blocks and returns its block numbers.
  function automatic void put_segment(bytes_t text, ref int blocks[$]);
    int n_blk = (text.size() + 63) / 64;
    blocks = {};
    for (int b = 0; b < n_blk; b++) begin
      blocks.push_back(next_block);
      for (int i = 0; i < 64; i++)
      seg_mem[next_block][i] = (64 * b + i < text.size()) ? text[64*b+i] : 8'h00;
      next_block = (next_block + 1) % Cfg.NumBlocks;
    end
  endfunction

  function automatic job_t make_job(int tenant, int flow, int seq, bytes_t text, int blocks[$],
                                    int first, int last, int own, ac_state_t start, bit final_st,
                                    int seg_off, int base, int limit, bit trunc);
    job_t job;
    ref_walk walker;
    int first_blk = first / 64;
    int last_blk = (last + 63) / 64;
    job.disp = '0;
    job.disp.piece.tenant = tenant_t'(tenant);
    job.disp.piece.flow = flow_t'(flow);
    job.disp.piece.rec = rec_t'(next_rec++);
    job.disp.piece.seq = seq_t'(seq);
    job.disp.piece.kind = PieceScan;
    job.disp.piece.final_st = final_st;
    job.disp.piece.first = len_t'(first);
    job.disp.piece.last = len_t'(last);
    job.disp.piece.own = len_t'(own);
    job.disp.piece.n_blocks = 4'(last_blk - first_blk);
    for (int b = first_blk; b < last_blk; b++)
    job.disp.piece.blocks[b-first_blk] = block_t'(blocks[b]);
    job.disp.piece.seg_off = off_t'(seg_off);
    job.disp.piece.start = start;
    job.disp.base = line_t'(base);
    job.disp.limit = line_t'(limit);
    job.disp.trunc = trunc;
    walker = new(mem, base, limit);
    walker.walk(start, text, first, last, own);
    job.expect_m = walker.found;
    job.fin_line = walker.fin_line;
    job.fin_pos = walker.fin_pos;
    job.fin_depth = walker.fin_depth;
    job.malformed = walker.malformed;
    job.reads = walker.reads;
    return job;
  endfunction

  // Dispatches every job, waits for every context to come free.
  task automatic run_jobs(int first_job, int limit_cycles);
    int start = cycle;
    int want = frees + (jobs.size() - first_job);
    for (int j = first_job; j < jobs.size(); j++) begin
      for (int b = 0; b < jobs[j].disp.piece.n_blocks; b++)
      blk_refs[jobs[j].disp.piece.blocks[b]]++;
      // drive on the falling edge, the handshake happens on the next rising edge with ready
      @(negedge clk_i);
      disp_valid_i = 1'b1;
      disp_i = jobs[j].disp;
      disp_stale_i = jobs[j].stale;
      while (!disp_ready_o) @(negedge clk_i);
      @(negedge clk_i);
      disp_valid_i = 1'b0;
      disp_stale_i = 1'b0;
    end
    while (frees < want && cycle - start < limit_cycles) @(posedge clk_i);
    if (frees < want) begin
      fail($sformatf("timeout: %0d of %0d contexts freed", frees, want));
      for (int c = 0; c < NumCtx; c++)
      $display(
          "  context %0d: phase %0d step %0d pos %0d list %0d outwalk %0d byte_ok %0d",
          c,
          u_dut.u_ctx.phase_q[c],
          u_dut.step_q[c],
          u_dut.pos_q[c],
          u_dut.list_q[c],
          u_dut.u_outwalk.phase_q[c],
          u_dut.byte_ok[c]
      );
    end
    repeat (20) @(posedge clk_i);
  endtask

  // CHECKS
  function automatic void check_jobs(int first_job);
    for (int j = first_job; j < jobs.size(); j++) begin
      job_t job = jobs[j];
      int rec = job.disp.piece.rec;
      int n_exp = job.expect_m.size();
      int n_got = got_rpt.exists(rec) ? got_rpt[rec].size() : 0;
      status_e want_status = (job.malformed || job.stop || job.stop_mid) ? StImageErr : StOk;
      if (job.stop) n_exp = 0;

      // reports
      if (job.drops_all || job.stale) begin
        if (n_got != 0)
          fail($sformatf("rec %0d: %0d reports while every one is dropped", rec, n_got));
      end else if (job.reset_mid) begin
        if (n_got > n_exp) fail($sformatf("rec %0d: %0d reports, reference %0d", rec, n_got, n_exp));
        for (int i = 0; i < n_got && i < n_exp; i++)
        if (got_rpt[rec][i].rule != RuleW'(job.expect_m[i].rule) ||
              got_rpt[rec][i].offset != off_t'(job.disp.piece.seg_off + job.expect_m[i].e))
          fail($sformatf("rec %0d: report %0d before the tenant reset differs", rec, i));
      end else if (job.stop_mid) begin
        if (n_got >= n_exp) fail($sformatf("rec %0d: stopped piece ran to its end", rec));
        for (int i = 0; i < n_got && i < n_exp; i++)
        if (got_rpt[rec][i].rule != RuleW'(job.expect_m[i].rule) ||
              got_rpt[rec][i].offset != off_t'(job.disp.piece.seg_off + job.expect_m[i].e))
          fail($sformatf("rec %0d: report %0d of a stopped piece differs", rec, i));
      end else if (job.partial) begin
        int k = 0;
        for (int i = 0; i < n_got; i++) begin
          while (k < n_exp && !(got_rpt[rec][i].rule == RuleW'(job.expect_m[k].rule) &&
                 got_rpt[rec][i].offset == off_t'(job.disp.piece.seg_off + job.expect_m[k].e)))
          k++;
          if (k == n_exp) begin
            fail($sformatf("rec %0d: report %0d is no subsequence of the reference", rec, i));
            break;
          end
          k++;
        end
      end else begin
        if (n_got != n_exp)
          fail($sformatf("rec %0d: %0d reports, reference %0d", rec, n_got, n_exp));
        for (int i = 0; i < n_got && i < n_exp; i++) begin
          lane_rpt_t r = got_rpt[rec][i];
          if (r.rule != RuleW'(job.expect_m[i].rule) ||
              r.offset != off_t'(job.disp.piece.seg_off + job.expect_m[i].e))
            fail($sformatf(
                 "rec %0d report %0d: rule %0d offset %0d, reference rule %0d offset %0d",
                 rec,
                 i,
                 r.rule,
                 r.offset,
                 job.expect_m[i].rule,
                 job.disp.piece.seg_off + job.expect_m[i].e
                 ));
        end
      end
      for (int i = 0; i < n_got; i++) begin
        lane_rpt_t r = got_rpt[rec][i];
        if (r.tenant != job.disp.piece.tenant || r.flow != job.disp.piece.flow ||
            r.seq != job.disp.piece.seq || r.kind != RptEntry)
          fail($sformatf("rec %0d report %0d: wrong tenant, flow, seq or kind", rec, i));
      end

      // marker
      if (!got_marker.exists(rec)) fail($sformatf("rec %0d: no marker", rec));
      else begin
        lane_rpt_t m = got_marker[rec];
        if (m.status != want_status)
          fail($sformatf("rec %0d: marker status %0d, want %0d", rec, m.status, want_status));
        if (int'(m.n_reports) != n_got)
          fail($sformatf("rec %0d: marker counts %0d reports, %0d seen", rec, m.n_reports, n_got));
        if ((job.drops_all || job.stale) && int'(m.n_drops) != n_exp)
          fail($sformatf("rec %0d: %0d drops, reference %0d", rec, m.n_drops, n_exp));
        if ((job.partial || job.reset_mid) && int'(m.n_drops) + n_got != n_exp)
          fail($sformatf(
               "rec %0d: %0d drops and %0d reports, reference %0d", rec, m.n_drops, n_got, n_exp));
        if (!job.drops_all && !job.partial && !job.stale && !job.reset_mid && m.n_drops != 0)
          fail($sformatf("rec %0d: %0d drops outside truncate mode", rec, m.n_drops));
        if ((job.stale || (job.reset_mid && !job.disp.trunc)) && m.trunc)
          fail($sformatf("rec %0d: FlagTrunc for reports dropped after a tenant reset", rec));
      end

      // final state
      if (job.disp.piece.final_st) begin
        if (!got_fstate.exists(rec)) fail($sformatf("rec %0d: no final state", rec));
        else begin
          fstate_t f = got_fstate[rec];
          if (f.ok != (want_status == StOk))
            fail($sformatf("rec %0d: final state ok=%0d", rec, f.ok));
          if (f.ok && (int'(f.state.line) != job.fin_line || int'(f.state.pos) != job.fin_pos ||
                       int'(f.state.depth) != job.fin_depth))
            fail($sformatf(
                 "rec %0d: final state line %0d pos %0d depth %0d, reference %0d %0d %0d",
                 rec,
                 f.state.line,
                 f.state.pos,
                 f.state.depth,
                 job.fin_line,
                 job.fin_pos,
                 job.fin_depth
                 ));
        end
      end else if (got_fstate.exists(rec)) begin
        fail($sformatf("rec %0d: final state from a piece without final_st", rec));
      end
    end
    foreach (blk_refs[b])
    if (blk_refs[b] != 0) fail($sformatf("block %0d: %0d releases missing", b, blk_refs[b]));
    if (fetch_pend.size() != 0) fail("fetch responses left over");
    if (busy_o != 0) fail("contexts still busy");
  endfunction

  // Sum of reference reads per tenant over clean jobs
  function automatic void check_reads(int first_job, int tenant, int reads_start);
    int want = 0;
    for (int j = first_job; j < jobs.size(); j++)
    if (int'(jobs[j].disp.piece.tenant) == tenant) want += jobs[j].reads;
    if (reads_of[tenant] - reads_start != want)
      fail($sformatf(
           "tenant %0d: %0d reads charged, reference %0d",
           tenant,
           reads_of[tenant] - reads_start,
           want
           ));
  endfunction

  function automatic void check_naive(image_builder image, job_t job, bytes_t text);
    match_t found[$];
    image.naive(text, job.disp.piece.first, job.disp.piece.last, job.disp.piece.own, found);
    if (found.size() != job.expect_m.size()) begin
      fail($sformatf(
           "reference walk %0d matches, naive search %0d", job.expect_m.size(), found.size()));
      return;
    end
    foreach (found[i])
    if (found[i].rule != job.expect_m[i].rule || found[i].e != job.expect_m[i].e)
      fail($sformatf("reference walk and naive search differ at %0d", i));
  endfunction

  function automatic bit has_rule(match_t found[$], int unsigned rule);
    foreach (found[i]) if (found[i].rule == rule) return 1;
    return 0;
  endfunction

  function automatic bytes_t str_bytes(string text);
    bytes_t out;
    foreach (text[k]) out.push_back(text[k]);
    return out;
  endfunction

  function automatic bytes_t random_text(int n, string alphabet);
    bytes_t out;
    for (int i = 0; i < n; i++) out.push_back(alphabet[$urandom_range(alphabet.len()-1)]);
    return out;
  endfunction

  function automatic int reads_before(int tenant);
    return reads_of.exists(tenant) ? reads_of[tenant] : 0;
  endfunction

  // Single scan piece from the root over the whole text
  function automatic void add_whole(image_builder image, int tenant, bytes_t text, int base,
                                    bit naive_check, bit trunc = 0);
    int   blocks[$];
    job_t job;
    put_segment(text, blocks);
    job = make_job(
        tenant,
        100 + tenant,
        next_rec,
        text,
        blocks,
        0,
        text.size(),
        0,
        RootState,
        1,
        32'hFFFF_FFF0 + next_rec,
        base,
        image.n_lines,
        trunc
    );
    if (naive_check) check_naive(image, job, text);
    jobs.push_back(job);
  endfunction

  // SCENARIOS
  task automatic t_single();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(1);
    image.add_str("abc", 7);
    image.build(mem, 100);
    add_whole(image, 1, str_bytes("xxabcxxabcab"), 100, 1);
    if (jobs[first_job].expect_m.size() != 2) fail("single: reference expects two matches");
    run_jobs(first_job, 20000);
    check_jobs(first_job);
    check_reads(first_job, 1, reads_start);
  endtask

  // Two scan pieces of a 700-byte segment, then a second segment from the saved state
  task automatic t_owned();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(2);
    bytes_t text = random_text(700, "abcd");
    bytes_t second = random_text(90, "abcd");
    bytes_t stream;
    int blocks[$];
    int blocks2[$];
    match_t found[$];
    ac_state_t saved;
    int n_union;
    image.add_str("abca", 1);
    image.add_str("bcd", 2);
    image.add_str("dd", 3);
    image.add_str("abcdabcd", 4);
    image.add_str("cab", 5);
    image.add_str("wxyz", 9);
    image.add_str("yzq", 10);
    image.build(mem, 300);
    // one match ends on the last byte of piece 0, one on the first owned byte of piece 1
    text[508] = "w";
    text[509] = "x";
    text[510] = "y";
    text[511] = "z";
    text[512] = "q";
    put_segment(text, blocks);
    jobs.push_back(make_job(
                   2, 7, 1, text, blocks, 0, 512, 0, RootState, 0, 1000, 300, image.n_lines, 0));
    jobs.push_back(
        make_job(2, 7, 1, text, blocks, 449, 700, 512, RootState, 1, 1000, 300, image.n_lines, 0));
    if (!has_rule(
            jobs[first_job].expect_m, 9
        ) || has_rule(
            jobs[first_job+1].expect_m, 9
        ) || has_rule(
            jobs[first_job].expect_m, 10
        ) || !has_rule(
            jobs[first_job+1].expect_m, 10
        ))
      fail("owned: boundary matches not where the ownership rule puts them");
    image.naive(text, 0, 700, 0, found);
    n_union = jobs[first_job].expect_m.size() + jobs[first_job+1].expect_m.size();
    if (n_union != found.size())
      fail($sformatf("owned: pieces expect %0d, naive %0d", n_union, found.size()));
    saved.line  = line_t'(jobs[first_job+1].fin_line);
    saved.depth = DepthW'(jobs[first_job+1].fin_depth);
    saved.pos   = PosW'(jobs[first_job+1].fin_pos);
    if (saved.line == line_t'(RootLine)) fail("owned: second segment would start at the root");
    put_segment(second, blocks2);
    jobs.push_back(make_job(
                   2, 7, 2, second, blocks2, 0, 90, 0, saved, 1, 1700, 300, image.n_lines, 0));
    stream = text;
    foreach (second[i]) stream.push_back(second[i]);
    image.naive(stream, 0, 790, 700, found);
    if (found.size() != jobs[first_job+2].expect_m.size())
      fail("owned: saved-state piece differs from a naive search over both segments");
    run_jobs(first_job, 40000);
    check_jobs(first_job);
    check_reads(first_job, 2, reads_start);
  endtask

  task automatic t_failure();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(3);
    image.add_str("abcd", 1);
    image.add_str("bcx", 2);
    image.add_str("cxy", 3);
    image.add_str("qrs", 4);
    image.add_str("xyz", 5);
    image.build(mem, 500);
    // failure to a non-root node: abc -x-> bc, then bcx -y-> cx
    add_whole(image, 3, str_bytes("zabcxyq"), 500, 1);
    // failure to the root resolved in the same pass: qr -x-> root child x
    add_whole(image, 3, str_bytes("qrxyzqrs"), 500, 1);
    run_jobs(first_job, 20000);
    check_jobs(first_job);
    check_reads(first_job, 3, reads_start);
    if (jobs[first_job+1].reads != 1 + 8) fail("failure: reference should read once per byte here");
  endtask

  task automatic t_deep();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(4);
    bytes_t long_pattern;
    bytes_t text;
    bytes_t run;
    for (int i = 0; i < 64; i++) long_pattern.push_back(8'h20 + i);
    image.add(long_pattern, 11);
    for (int i = 0; i < 64; i++) run.push_back(8'h61);
    image.add(run, 12);
    image.build(mem, 700);
    // depth 63, then a byte with no root child falls back to the root
    for (int i = 0; i < 63; i++) text.push_back(long_pattern[i]);
    text.push_back(8'hF0);
    foreach (long_pattern[i]) text.push_back(long_pattern[i]);
    for (int i = 0; i < 70; i++) text.push_back(8'h61);
    add_whole(image, 4, text, 700, 1);
    run_jobs(first_job, 40000);
    check_jobs(first_job);
    check_reads(first_job, 4, reads_start);
    if (jobs[first_job].expect_m.size() != 8) fail("deep: reference expects eight matches");
  endtask

  task automatic t_lists();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(5);
    for (int i = 0; i < 5; i++) image.add_str("hello", 10 + i);
    image.add_str("lo", 20);
    for (int i = 0; i < 20; i++) image.add_str("world", 100 + i);
    for (int i = 0; i < 3; i++) image.add_str("ld", 200 + i);
    image.add_str("d", 300);
    image.build(mem, 900);
    add_whole(image, 5, str_bytes("hello world, hello lord"), 900, 1);
    run_jobs(first_job, 40000);
    check_jobs(first_job);
    check_reads(first_job, 5, reads_start);
  endtask

  // Corrupt images of tenant 6 beside a clean image of tenant 1
  task automatic t_malformed();
    image_builder clean = new();
    image_builder deeper = new();
    image_builder looped = new();
    image_builder bad_cont = new();
    int first_job = jobs.size();
    int reads_start = reads_before(1);
    int mal_before = malformed_of.exists(6) ? malformed_of[6] : 0;
    bitmap_node_t node;
    list_line_t ll;
    int at;
    clean.add_str("abc", 1);
    clean.add_str("bca", 2);
    clean.build(mem, 1200);
    deeper.add_str("abcd", 1);
    deeper.add_str("bce", 2);
    deeper.build(mem, 1300);
    node = bitmap_node_t'(mem.line[1300+deeper.line_of("bc")]);
    node.fail = line_t'(deeper.line_of("abcd"));
    mem.line[1300+deeper.line_of("bc")] = node;
    for (int i = 0; i < 9; i++) looped.add_str("he", 40 + i);
    looped.build(mem, 1400);
    at = looped.list_of("he") + 1;
    ll = list_line_t'(mem.line[1400+at]);
    ll.next_vld = 1'b1;
    ll.next = line_t'(at);
    mem.line[1400+at] = ll;

    for (int i = 0; i < 20; i++) bad_cont.add_str("xy", 60 + i);
    bad_cont.build(mem, 1450);
    at = bad_cont.list_of("xy") + 2;
    ll = list_line_t'(mem.line[1450+at]);
    ll.cont = 6'd1;
    mem.line[1450+at] = ll;

    add_whole(clean, 1, random_text(300, "abc"), 1200, 1);
    add_whole(deeper, 6, str_bytes("xxabcxyy"), 1300, 0);
    add_whole(clean, 1, random_text(200, "abc"), 1200, 1);
    add_whole(looped, 6, str_bytes("the hex"), 1400, 0);
    add_whole(bad_cont, 6, str_bytes("axyb"), 1450, 0);
    add_whole(clean, 1, random_text(250, "abc"), 1200, 1);
    if (!jobs[first_job+1].malformed || !jobs[first_job+3].malformed || !jobs[first_job+4].malformed)
      fail("malformed: reference finds the corrupt images clean");
    run_jobs(first_job, 60000);
    check_jobs(first_job);
    check_reads(first_job, 1, reads_start);
    if ((malformed_of.exists(6) ? malformed_of[6] : 0) - mal_before != 3)
      fail("malformed: expected three malformed pulses for tenant 6");
    if (malformed_of.exists(1)) fail("malformed: pulse for the clean tenant");

    // tenant 6 stopped: its next piece ends at once with no pulse
    first_job = jobs.size();
    tenant_stop_i[6] = 1'b1;
    add_whole(clean, 6, random_text(100, "abc"), 1200, 0);
    jobs[first_job].stop = 1;
    run_jobs(first_job, 20000);
    check_jobs(first_job);
    tenant_stop_i[6] = 1'b0;

    // tenant 6 stopped while its piece runs: it ends at its next step
    first_job = jobs.size();
    add_whole(clean, 6, random_text(575, "abc"), 1200, 0);
    jobs[first_job].stop_mid = 1;
    fork
      run_jobs(first_job, 20000);
      begin
        repeat (400) @(posedge clk_i);
        tenant_stop_i[6] = 1'b1;
      end
    join
    check_jobs(first_job);
    tenant_stop_i[6] = 1'b0;
    if ((malformed_of.exists(6) ? malformed_of[6] : 0) - mal_before != 3)
      fail("malformed: pulse for a stopped tenant");
  endtask

  // 400-byte pieces of tenants 1 and 3 on one image of ab, ba and a
  task automatic two_tenant_pieces(int pieces1, int pieces3);
    image_builder image = new();
    image.add_str("ab", 1);
    image.add_str("ba", 2);
    image.add_str("a", 3);
    image.build(mem, 1500);
    for (int i = 0; i < pieces1; i++) add_whole(image, 1, random_text(400, "ab"), 1500, 0);
    for (int i = 0; i < pieces3; i++) add_whole(image, 3, random_text(400, "ab"), 1500, 0);
  endtask

  // Tenant 1 held in stall mode for a while, tenant 3 keeps reporting.
  // Tenant 1 takes at most half the contexts, because a held tenant keeps
  // its own and tenant 3 needs some left.
  task automatic t_stall();
    int first_job = jobs.size();
    int count1;
    int count3;
    two_tenant_pieces((NumCtx >= 8) ? 4 : NumCtx / 2, 4);
    fork
      run_jobs(first_job, 200000);
      begin
        repeat (300) @(posedge clk_i);
        tenant_held_i[1] = 1'b1;
        repeat (200) @(posedge clk_i);
        count1 = rpt_count_of.exists(1) ? rpt_count_of[1] : 0;
        count3 = rpt_count_of.exists(3) ? rpt_count_of[3] : 0;
        repeat (600) @(posedge clk_i);
        if (rpt_count_of[1] != count1)
          fail($sformatf("stall: %0d reports of a held tenant", rpt_count_of[1] - count1));
        if (rpt_count_of[3] == count3) fail("stall: the other tenant stopped reporting");
        tenant_held_i[1] = 1'b0;
      end
    join
    check_jobs(first_job);
  endtask

  // Tenant 1 in debt hold for a while, tenant 3 keeps reading. Each takes
  // at most half the contexts, so both run at once. The hold
  // reaches the offers two cycles after the input, and an offer is granted
  // two cycles later.
  task automatic t_debt();
    int first_job = jobs.size();
    longint grants1;
    longint grants3;
    int pieces = (NumCtx >= 8) ? 4 : NumCtx / 2;
    two_tenant_pieces(pieces, pieces);
    fork
      run_jobs(first_job, 200000);
      begin
        repeat (300) @(posedge clk_i);
        tenant_debt_i[1] = 1'b1;
        repeat (5) @(posedge clk_i);
        grants1 = rm_grants_of[1];
        grants3 = rm_grants_of[3];
        repeat (600) @(posedge clk_i);
        if (rm_grants_of[1] != grants1)
          fail($sformatf("debt: %0d reads of a tenant in debt hold", rm_grants_of[1] - grants1));
        if (rm_grants_of[3] == grants3) fail("debt: the other tenant stopped reading");
        tenant_debt_i[1] = 1'b0;
        repeat (100) @(posedge clk_i);
        if (rm_grants_of[1] == grants1) fail("debt: no read after the hold was released");
      end
    join
    check_jobs(first_job);
  endtask

  // Truncate mode: tenant 2 held throughout, tenant 4 held now and then
  task automatic t_trunc();
    image_builder image = new();
    int first_job = jobs.size();
    bit done;
    image.add_str("ab", 1);
    image.add_str("b", 2);
    for (int i = 0; i < 12; i++) image.add_str("aab", 50 + i);
    image.build(mem, 1600);
    for (int i = 0; i < 3; i++) begin
      add_whole(image, 2, random_text(300, "ab"), 1600, 0, 1);
      jobs[jobs.size()-1].drops_all = 1;
      add_whole(image, 4, random_text(300, "ab"), 1600, 0, 1);
      jobs[jobs.size()-1].partial = 1;
      add_whole(image, 3, random_text(300, "ab"), 1600, 0, 0);
    end
    tenant_held_i[2] = 1'b1;
    done = 0;
    fork
      begin
        run_jobs(first_job, 200000);
        done = 1;
      end
      while (!done) begin
        repeat ($urandom_range(40, 5)) @(posedge clk_i);
        tenant_held_i[4] = ~tenant_held_i[4];
      end
    join
    tenant_held_i[2] = 1'b0;
    tenant_held_i[4] = 1'b0;
    check_jobs(first_job);
  endtask

  // Pieces of before a tenant reset: tenant 5 dispatched with an old
  // generation, tenants 6 (stall mode, held) and 7 (truncate mode) reset
  // while their pieces run, tenant 3 beside them unaffected
  task automatic t_stale();
    image_builder image = new();
    int first_job = jobs.size();
    int second_job;
    int got_before;
    int dropped_before;
    int got_total;
    int dropped_total;
    int third_job;
    int count2;
    image.add_str("ab", 1);
    image.add_str("b", 2);
    for (int i = 0; i < 12; i++) image.add_str("aab", 60 + i);
    image.build(mem, 1700);
    for (int i = 0; i < 3; i++) begin
      add_whole(image, 5, random_text(300, "ab"), 1700, 0, i % 2);
      jobs[jobs.size()-1].stale = 1;
      add_whole(image, 3, random_text(300, "ab"), 1700, 0);
    end
    run_jobs(first_job, 200000);
    check_jobs(first_job);

    // Every piece of the reset must be running when it comes, because a
    // piece of held tenant 6 dispatched after it is not stale and stalls.
    second_job = jobs.size();
    for (int i = 0; i < ((NumCtx >= 9) ? 3 : NumCtx / 3); i++) begin
      add_whole(image, 6, random_text(400, "ab"), 1700, 0, 0);
      jobs[jobs.size()-1].reset_mid = 1;
      add_whole(image, 7, random_text(400, "ab"), 1700, 0, 1);
      jobs[jobs.size()-1].reset_mid = 1;
      add_whole(image, 3, random_text(400, "ab"), 1700, 0);
    end
    dropped_before = reset_drops;
    fork
      run_jobs(second_job, 200000);
      begin
        repeat (150) @(posedge clk_i);
        tenant_held_i[6] = 1'b1;
        repeat (100) @(negedge clk_i);
        tenant_reset_i[6] = 1'b1;
        tenant_reset_i[7] = 1'b1;
        @(negedge clk_i);
        tenant_reset_i[6] = 1'b0;
        tenant_reset_i[7] = 1'b0;
      end
    join
    tenant_held_i[6] = 1'b0;
    check_jobs(second_job);

    // the reset must have met reports on both sides
    got_total = 0;
    dropped_total = 0;
    for (int j = second_job; j < jobs.size(); j++) begin
      int rec = jobs[j].disp.piece.rec;
      if (jobs[j].reset_mid && got_marker.exists(rec)) begin
        got_total += got_rpt.exists(rec) ? got_rpt[rec].size() : 0;
        dropped_total += int'(got_marker[rec].n_drops);
      end
    end
    $display("stale: %0d reports before the tenant reset, %0d dropped, %0d takes met the pulse",
             got_total, dropped_total, reset_drops - dropped_before);
    if (got_total == 0 || dropped_total == 0)
      fail("stale: the tenant reset did not fall inside the pieces' reports");

    // a truncating tenant under the post-reset hold waits and drops nothing
    third_job = jobs.size();
    for (int i = 0; i < 3; i++) add_whole(image, 2, random_text(300, "ab"), 1700, 0, 1);
    tenant_held_i[2] = 1'b1;
    tenant_wait_i[2] = 1'b1;
    count2 = rpt_count_of.exists(2) ? rpt_count_of[2] : 0;
    fork
      run_jobs(third_job, 200000);
      begin
        repeat (600) @(posedge clk_i);
        if ((rpt_count_of.exists(2) ? rpt_count_of[2] : 0) != count2)
          fail("stale: a report taken during the post-reset hold");
        tenant_held_i[2] = 1'b0;
        tenant_wait_i[2] = 1'b0;
      end
    join
    check_jobs(third_job);
  endtask

  // A tenant's reset pulse fired in the cycle a take of an entry of its
  // running piece reaches the lane (take), or in a cycle the entry is on
  // offer and would be taken in the next (offer). The piece's reports
  // queued before the pulse are written and every other one is dropped,
  // the entry met by the pulse included. Tenant 3 runs beside it, or the
  // piece runs alone, so that an offer refused in the pulse cycle stands
  // again in the cycle after.
  task automatic t_reset_pulse(int tenant, bit take, bit trunc, bit beside);
    image_builder image = new();
    int first_job = jobs.size();
    int rec;
    int n_exp;
    int n_got;
    string mode;
    mode = "offer";
    if (take) mode = "take";
    image.add_str("a", 1);
    image.add_str("ab", 2);
    image.add_str("b", 3);
    image.build(mem, 1800);
    add_whole(image, tenant, random_text(300, "ab"), 1800, 0, trunc);
    jobs[first_job].reset_mid = 1;
    if (beside) add_whole(image, 3, random_text(300, "ab"), 1800, 0);
    rec = jobs[first_job].disp.piece.rec;
    n_exp = jobs[first_job].expect_m.size();
    aim_lost.delete();
    aim_offers = '{0, 0};
    aim_refused = '{0, 0};
    aim_fired = 1'b0;
    aim_rec = rec;
    aim_take = take;
    aim_after = $urandom_range(20, 3);
    if (n_exp < aim_after + 10) fail("reset pulse: too few reports in the aimed piece");
    aim_tenant = tenant;
    run_jobs(first_job, 200000);
    while (aim_pulse_on || (aim_hold_left > 0)) @(posedge clk_i);
    aim_tenant = -1;
    check_jobs(first_job);

    n_got = got_rpt.exists(rec) ? got_rpt[rec].size() : 0;
    $display(
        "reset pulse (%s, tenant %0d): pulse in cycle %0d after %0d of %0d entries, %0d takes met it, entries on offer %0d and %0d, refused %0d and %0d",
        mode, tenant, aim_cycle, aim_queued, n_exp, aim_lost.size(),
        aim_offers[0], aim_offers[1], aim_refused[0], aim_refused[1]);
    if (!aim_fired) begin
      fail("reset pulse: the aimed cycle was never reached");
      return;
    end
    if (take) begin
      if (aim_lost.size() != 1)
        fail($sformatf("reset pulse: %0d takes met the pulse, want 1", aim_lost.size()));
      else if (aim_lost[0].rule != RuleW'(jobs[first_job].expect_m[aim_queued].rule) ||
               aim_lost[0].offset != off_t'(jobs[first_job].disp.piece.seg_off
                                            + jobs[first_job].expect_m[aim_queued].e))
        fail("reset pulse: the entry met by the pulse is not the next reference report");
    end else begin
      if (aim_lost.size() != 0)
        fail($sformatf("reset pulse: %0d takes met the pulse, want 0", aim_lost.size()));
      if (aim_refused[0] != 1) fail("reset pulse: no entry refused in the pulse cycle");
      if (!beside && (aim_offers[1] != 1))
        fail("reset pulse: the refused entry did not stand again in the cycle after the pulse");
    end

    // written and dropped counts from the bench's own queue and the reference
    if (n_got != aim_queued)
      fail($sformatf("reset pulse: %0d entries queued, %0d before the pulse", n_got, aim_queued));
    if (got_marker.exists(rec)) begin
      if (int'(got_marker[rec].n_reports) != aim_queued ||
          int'(got_marker[rec].n_drops) != n_exp - aim_queued)
        fail($sformatf(
             "reset pulse: marker counts %0d written and %0d dropped, want %0d and %0d",
             got_marker[rec].n_reports,
             got_marker[rec].n_drops,
             aim_queued,
             n_exp - aim_queued
             ));
      if (got_marker[rec].trunc) fail("reset pulse: FlagTrunc for reports dropped by a reset");
    end
  endtask

  // More pieces than contexts, long enough that all are busy together
  task automatic t_busy();
    image_builder image = new();
    int first_job = jobs.size();
    int reads_start = reads_before(7);
    longint grants_start;
    int cycle_start;
    for (int i = 0; i < 24; i++) begin
      bytes_t pattern = random_text($urandom_range(6, 1), "abcd");
      image.add(pattern, 1000 + i);
    end
    image.build(mem, 2000);
    saw_full = 0;
    max_busy = 0;
    for (int i = 0; i < NumCtx + 4; i++) add_whole(image, 7, random_text(512, "abcd"), 2000, 1);
    grants_start = rm_grants;
    cycle_start  = cycle;
    run_jobs(first_job, 400000);
    $display(
        "busy: %0d reads in %0d cycles, %0d reads and %0d root passes in %0d cycles with every context busy",
        rm_grants - grants_start, cycle - cycle_start, full_reads, full_root_passes, full_cycles);
    check_jobs(first_job);
    check_reads(first_job, 7, reads_start);
    if (max_busy != NumCtx || !saw_full)
      fail($sformatf("busy: at most %0d contexts busy", max_busy));
  endtask

  // Scan pieces of one segment, piece 0 from state, which becomes the final state
  task automatic add_scan_pieces(image_builder image, int tenant, int flow, int seq, bytes_t text,
                                 int offset, int base, inout ac_state_t state);
    int n = text.size();
    int n_pieces = (n + 511) / 512;
    int blocks[$];
    put_segment(text, blocks);
    for (int p = 0; p < n_pieces; p++) begin
      int   first = (p == 0) ? 0 : 512 * p - 63;
      int   last = (512 * p + 512 < n) ? 512 * p + 512 : n;
      bit   final_st = (p == n_pieces - 1);
      job_t job;
      job = make_job(
          tenant,
          flow,
          seq,
          text,
          blocks,
          first,
          last,
          512 * p,
          (p == 0) ? state : RootState,
          final_st,
          offset,
          base,
          image.n_lines,
          0
      );
      if (p == 0 && state.line == line_t'(RootLine)) check_naive(image, job, text);
      if (final_st) begin
        state.line  = line_t'(job.fin_line);
        state.pos   = PosW'(job.fin_pos);
        state.depth = DepthW'(job.fin_depth);
      end
      jobs.push_back(job);
    end
  endtask

  // Random pattern sets on two images, pieces cut from random segments,
  // chained through saved states
  task automatic t_random();
    image_builder image[2];
    int base[2] = '{2600, 3400};
    int first_job = jobs.size();
    for (int k = 0; k < 2; k++) begin
      image[k] = new();
      for (int i = 0; i < 40; i++) begin
        bytes_t pattern = random_text($urandom_range(10, 1), "abcd");
        int n_ids = ($urandom_range(9) == 0) ? $urandom_range(30, 1) : 1;
        for (int r = 0; r < n_ids; r++) image[k].add(pattern, 5000 * (k + 1) + 40 * i + r);
      end
      image[k].build(mem, base[k]);
    end
    for (int f = 0; f < 8; f++) begin
      int k = f % 2;
      int tenant = 1 + (f % 3);
      ac_state_t state = RootState;
      int offset = $urandom();
      for (int seg = 0; seg < 3; seg++) begin
        int n = $urandom_range(700, 1);
        bytes_t text = random_text(n, "abcd");
        add_scan_pieces(image[k], tenant, 200 + f, seg, text, offset, base[k], state);
        offset += n;
      end
    end
    run_jobs(first_job, 400000);
    check_jobs(first_job);
  endtask

  // PATH-COMPRESSED NODES
  function automatic path_node_t path_at(int base, int line);
    return path_node_t'(mem.line[base+line]);
  endfunction

  function automatic bytes_t run_bytes(int first, int n);
    bytes_t out;
    for (int i = 0; i < n; i++) out.push_back(8'(first + i));
    return out;
  endfunction

  function automatic bytes_t cat(bytes_t a, bytes_t b);
    bytes_t out = a;
    foreach (b[i]) out.push_back(b[i]);
    return out;
  endfunction

  // Chains of 1, 2, 35, 36 and 37 states, walked whole and in part
  task automatic t_chains();
    image_builder image = new();
    int base = 4200;
    int first_job = jobs.size();
    int reads_start = reads_before(8);
    int passes_start = path_passes;
    int lengths[5] = '{2, 3, PathStates, PathStates + 1, PathStates + 2};
    bytes_t patterns[5];
    foreach (lengths[k]) begin
      patterns[k] = run_bytes(1 + 8'h30 * k, lengths[k]);
      patterns[k][0] = 8'(8'hF0 + k);
      image.add(patterns[k], 100 + k);
    end
    image.build(mem, base, 1);
    foreach (lengths[k]) begin
      int head = image.node_line[image.kids[0][patterns[k][0]]];
      int want = (lengths[k] - 1 > PathStates) ? PathStates : lengths[k] - 1;
      path_node_t path = path_at(base, head);
      if (path.kind != LinePath || int'(path.n) != want)
        fail($sformatf("chains: pattern %0d starts a path of %0d states, want %0d", k, path.n, want
             ));
    end
    begin
      int tail = image.node_of_bytes(patterns[4], PathStates + 1);
      if (image.node_pos[tail] != 0 || path_at(base, image.node_line[tail]).n != 1)
        fail($sformatf("chains: a chain of %0d states is not split after %0d", PathStates + 1,
                       PathStates));
    end
    foreach (patterns[k]) begin
      bytes_t text = cat(str_bytes("zz"), patterns[k]);
      add_whole(image, 8, text, base, 1);
      // every prefix, ending inside the chain
      for (int cut = 1; cut < lengths[k]; cut += (lengths[k] > 8) ? 7 : 1) begin
        bytes_t part;
        for (int i = 0; i < cut; i++) part.push_back(patterns[k][i]);
        add_whole(image, 8, cat(part, str_bytes("q")), base, 1);
        add_whole(image, 8, part, base, 1);
      end
      // a pattern twice, then overlapping with itself
      add_whole(image, 8, cat(cat(patterns[k], patterns[k]), str_bytes("x")), base, 1);
    end
    run_jobs(first_job, 200000);
    check_jobs(first_job);
    check_reads(first_job, 8, reads_start);
    if (path_passes == passes_start) fail("chains: no pass along a chain without a read");
  endtask

  // A mismatch at every state of chains whose failure codes are 0, 1 and 2
  task automatic t_fail_codes();
    image_builder code0 = new();
    image_builder code1 = new();
    image_builder code2 = new();
    int first_job = jobs.size();
    int reads_start = reads_before(9);
    string chain0 = "ABCDEFGHIJKL";
    string chain1 = "pqrstuvwxyz";
    string chain2 = "xabcdefghij";
    path_node_t probe;
    bit seen[3];
    code0.add_str(chain0, 1);
    code0.add_str("Z", 2);
    code0.build(mem, 4400, 1);
    code1.add_str(chain1, 1);
    for (int i = 1; i < chain1.len(); i++) code1.add_str(chain1.substr(i, i), 10 + i);
    code1.add_str("kpY", 3);
    code1.add_str("kc", 4);
    code1.build(mem, 4500, 1);
    code2.add_str(chain2, 1);
    code2.add_str("abcdefghijk", 2);
    code2.build(mem, 4600, 1);
    probe = path_at(4500, code1.line_of("kp"));
    if (!probe.fdepth1 || ref_walk::slot_of(probe, 0, 1) >= 0)
      fail("fail codes: s_0 of kp does not fail to depth 1");
    for (int k = 1; k <= chain0.len(); k++) begin
      add_whole(code0, 9, str_bytes({chain0.substr(0, k - 1), "Z"}), 4400, 1);
      add_whole(code0, 9, str_bytes({chain0.substr(0, k - 1), "y"}), 4400, 1);
      add_whole(code0, 9, str_bytes({chain0.substr(0, k - 1), "yy"}), 4400, 1);
      add_whole(code0, 9, str_bytes({chain0.substr(0, k - 1), "A"}), 4400, 1);
    end
    for (int k = 1; k <= chain1.len(); k++) begin
      add_whole(code1, 9, str_bytes({chain1.substr(0, k - 1), "Q"}), 4500, 1);
      add_whole(code1, 9, str_bytes({chain1.substr(0, k - 1), "z"}), 4500, 1);
      add_whole(code1, 9, str_bytes({chain1.substr(0, k - 1), "kpY"}), 4500, 1);
    end
    add_whole(code1, 9, str_bytes("kpZ"), 4500, 1);
    add_whole(code1, 9, str_bytes("kpqrs"), 4500, 1);
    for (int k = 1; k <= chain2.len(); k++) begin
      add_whole(code2, 9, str_bytes({chain2.substr(0, k - 1), "Q"}), 4600, 1);
      add_whole(code2, 9, str_bytes({chain2.substr(0, k - 1), "k"}), 4600, 1);
      add_whole(code2, 9, str_bytes({chain2.substr(0, k - 1), "xab"}), 4600, 1);
    end
    // every failure code occurs at a path state of these images
    foreach (code1.depth[n]) begin
      if (n != 0 && code1.kids[n].size() == 1) seen[code1.fail_code(n)] = 1;
    end
    foreach (code2.depth[n]) begin
      if (n != 0 && code2.kids[n].size() == 1) seen[code2.fail_code(n)] = 1;
    end
    if (!seen[0] || !seen[1] || !seen[2]) fail("fail codes: a code never occurs in a chain");
    run_jobs(first_job, 200000);
    check_jobs(first_job);
    check_reads(first_job, 9, reads_start);
  endtask

  // Outputs on the first, a middle and the last state of a chain, at every
  // alignment to the 32-byte chunks and with part of the bytes unowned
  task automatic t_path_outputs();
    image_builder image = new();
    int base = 4700;
    int first_job = jobs.size();
    int reads_start = reads_before(10);
    path_node_t path;
    image.add_str("klmnopqrst", 1);
    image.add_str("k", 2);
    image.add_str("klmno", 3);
    image.add_str("klmnopqrs", 4);
    for (int i = 0; i < 10; i++) image.add_str("klmno", 30 + i);
    image.build(mem, base, 1);
    path = path_at(base, image.line_of("k"));
    if (path.kind != LinePath || path.n != 9 || !path.out[0] || !path.out[4] || !path.out[8])
      fail("outputs: chain k to klmnopqrs is not one path node with outputs at 0, 4 and 8");
    for (int lead = 0; lead < 40; lead += 3) begin
      bytes_t text = cat(random_text(lead, "xy"), str_bytes("klmnopqrstklmnok"));
      int blocks[$];
      add_whole(image, 10, text, base, 1);
      put_segment(text, blocks);
      for (int own = lead; own < lead + 12; own += 2)
      jobs.push_back(
          make_job(
          10, 30, 1, text, blocks, 0, text.size(), own, RootState, 1, 5000, base, image.n_lines, 0
          ));
    end
    run_jobs(first_job, 200000);
    check_jobs(first_job);
    check_reads(first_job, 10, reads_start);
  endtask

  // A segment ending inside a chain and the next one resuming there
  task automatic t_path_resume();
    image_builder image = new();
    int base = 4800;
    int first_job = jobs.size();
    int reads_start = reads_before(11);
    bytes_t long_pattern = run_bytes(8'h21, 40);
    int n_mid = 0;
    image.add_str("klmnopqrst", 1);
    image.add_str("klmno", 3);
    image.add_str("mnopq", 5);
    image.add(long_pattern, 6);
    image.build(mem, base, 1);
    for (int cut = 1; cut < 40; cut++) begin
      bytes_t whole = cat(str_bytes("ab"), (cut % 2) ? long_pattern : str_bytes("klmnopqrstuv"));
      bytes_t first_seg;
      bytes_t second;
      int blocks[$];
      int blocks2[$];
      match_t found[$];
      ac_state_t saved;
      job_t job;
      if (cut >= whole.size()) continue;
      for (int i = 0; i < whole.size(); i++) begin
        if (i < cut) first_seg.push_back(whole[i]);
        else second.push_back(whole[i]);
      end
      put_segment(first_seg, blocks);
      job = make_job(
          11,
          40 + cut,
          1,
          first_seg,
          blocks,
          0,
          first_seg.size(),
          0,
          RootState,
          1,
          0,
          base,
          image.n_lines,
          0
      );
      jobs.push_back(job);
      saved.line  = line_t'(job.fin_line);
      saved.pos   = PosW'(job.fin_pos);
      saved.depth = DepthW'(job.fin_depth);
      if (job.fin_pos != 0) n_mid++;
      put_segment(second, blocks2);
      job = make_job(
          11,
          40 + cut,
          2,
          second,
          blocks2,
          0,
          second.size(),
          0,
          saved,
          1,
          cut,
          base,
          image.n_lines,
          0
      );
      jobs.push_back(job);
      image.naive(whole, 0, whole.size(), cut, found);
      if (found.size() != job.expect_m.size())
        fail($sformatf(
             "resume: cut %0d, resumed piece expects %0d, naive %0d",
             cut,
             job.expect_m.size(),
             found.size()
             ));
    end
    if (n_mid < 10) fail($sformatf("resume: only %0d segments end inside a chain", n_mid));
    run_jobs(first_job, 200000);
    check_jobs(first_job);
    check_reads(first_job, 11, reads_start);
  endtask

  // Every malformed case of a path node, tenant 6, beside a clean tenant 1
  task automatic t_path_malformed();
    image_builder clean = new();
    image_builder bad[10];
    int base[10];
    ac_state_t starts[10];
    int first_job = jobs.size();
    int reads_start = reads_before(1);
    int mal_before = malformed_of.exists(6) ? malformed_of[6] : 0;
    path_node_t probe;
    string names[10] = '{
        "n 0",
        "n 43",
        "undefined tag",
        "run past the last slot",
        "next out of region",
        "failure slot out of region",
        "next not one deeper",
        "failure not shallower",
        "implicit output without a root child",
        "start past the chain"
    };
    clean.add_str("klmnopq", 1);
    clean.add_str("mno", 2);
    clean.build(mem, 5000, 1);
    for (int k = 0; k < 10; k++) begin
      int at;
      path_node_t path;
      base[k] = 5100 + 60 * k;
      starts[k] = RootState;
      bad[k] = new();
      bad[k].add_str("klmnopq", 1);
      bad[k].add_str("mnz", 2);
      bad[k].add_str("xmnuvw", 3);
      bad[k].add_str("l", 4);
      bad[k].build(mem, base[k], 1);
      at   = bad[k].line_of("k");
      path = path_at(base[k], at);
      unique case (k)
        0: path.n = 0;
        1: path.n = 6'(PathStates + 1);
        2: path.slot[2].tag = slot_tag_e'(3'd6);
        3: begin
          path.slot[2].tag   = SlotIds2;
          path.slot[2].state = '0;
          path.out[0]        = 1'b1;
        end
        4: path.next = line_t'(bad[k].n_lines + 3);
        5: begin
          at = bad[k].line_of("xmnu");
          path = path_at(base[k], at);
          path.slot[ref_walk::slot_of(path, 2, 1)].value = RuleW'(bad[k].n_lines);
        end
        6: path.next = line_t'(bad[k].line_of("m"));
        7: begin
          // the failure slot of xmn leads to a line as deep as xmn
          at = bad[k].line_of("xmnu");
          path = path_at(base[k], at);
          path.slot[ref_walk::slot_of(path, 2, 1)].value = RuleW'(bad[k].line_of("mnz"));
        end
        8: begin
          // xmnu (s_3) gets an output from the depth-1 node of u, which is absent
          at = bad[k].line_of("xmnu");
          path = path_at(base[k], at);
          path.out[3] = 1'b1;
        end
        default: begin
          starts[k].line  = line_t'(at);
          starts[k].pos   = 6'(path.n);
          starts[k].depth = DepthW'(path.depth + path.n);
        end
      endcase
      mem.line[base[k]+at] = path;
    end
    probe = path_at(base[5], bad[5].line_of("xmnu"));
    if (ref_walk::slot_of(probe, 2, 1) < 0)
      fail("path malformed: xmnu does not fail by an explicit pointer");
    for (int k = 0; k < 10; k++) begin
      int blocks[$];
      bytes_t text = str_bytes("zklmnopqzxmnQxmnuQzz");
      put_segment(text, blocks);
      jobs.push_back(
          make_job(
          6, 60 + k, 1, text, blocks, 0, text.size(), 0, starts[k], 1, 0, base[k], bad[k].n_lines, 0
          ));
      if (!jobs[jobs.size()-1].malformed)
        fail($sformatf("path malformed: reference finds case '%s' clean", names[k]));
      add_whole(clean, 1, random_text(120, "klmnopq"), 5000, 1);
    end
    run_jobs(first_job, 100000);
    check_jobs(first_job);
    check_reads(first_job, 1, reads_start);
    if ((malformed_of.exists(6) ? malformed_of[6] : 0) - mal_before != 10)
      fail($sformatf(
           "path malformed: %0d pulses for tenant 6, want 10",
           (malformed_of.exists(
               6
           ) ? malformed_of[6] : 0) - mal_before
           ));
    if (malformed_of.exists(1)) fail("path malformed: pulse for the clean tenant");
  endtask

  // Random long patterns on path images, texts built from pattern pieces,
  // segments chained through saved states
  task automatic t_path_random();
    image_builder image[2];
    bytes_t pats[2][$];
    int base[2] = '{6000, 6900};
    int first_job = jobs.size();
    for (int k = 0; k < 2; k++) begin
      image[k] = new();
      if (k == 1) image[k].max_chain = $urandom_range(12, 2);
      for (int i = 0; i < 30; i++) begin
        bytes_t pattern = random_text($urandom_range(40, 1), "abcdef");
        int n_ids = ($urandom_range(9) == 0) ? $urandom_range(12, 1) : 1;
        pats[k].push_back(pattern);
        for (int r = 0; r < n_ids; r++) image[k].add(pattern, 7000 * (k + 1) + 40 * i + r);
      end
      image[k].build(mem, base[k], 1);
      if (image[k].n_lines > 880) fail("path random: image larger than its region");
    end
    for (int f = 0; f < 8; f++) begin
      int k = f % 2;
      int tenant = 1 + (f % 3);
      ac_state_t state = RootState;
      int offset = $urandom();
      for (int seg = 0; seg < 3; seg++) begin
        int n = $urandom_range(700, 1);
        bytes_t text;
        while (text.size() < n) begin
          bytes_t pattern = pats[k][$urandom_range(pats[k].size()-1)];
          int from = $urandom_range(pattern.size() - 1);
          if ($urandom_range(3) == 0)
            text = cat(text, random_text($urandom_range(5, 1), "abcdefg"));
          for (int i = ($urandom_range(1) ? 0 : from); i < pattern.size(); i++)
          text.push_back(pattern[i]);
        end
        while (text.size() > n) void'(text.pop_back());
        add_scan_pieces(image[k], tenant, 300 + f, seg, text, offset, base[k], state);
        offset += n;
      end
    end
    run_jobs(first_job, 400000);
    check_jobs(first_job);
  endtask

  // MAIN
  initial begin
    string name;
    // a falling reset edge before the first clock edge clears every flop
    rst_ni = 1'b1;
    #0.2 rst_ni = 1'b0;
    cycle = 0;
    errors = 0;
    frees = 0;
    next_block = 0;
    next_rec = 1;
    tenant_held_i = '0;
    tenant_debt_i = '0;
    foreach (rm_grants_of[t]) rm_grants_of[t] = 0;
    tenant_stop_i = '0;
    tenant_reset_i = '0;
    tenant_wait_i = '0;
    disp_valid_i = 1'b0;
    disp_i = '0;
    disp_stale_i = 1'b0;
    reset_drops = 0;
    aim_tenant = -1;
    aim_fired = 1'b0;
    aim_pulse_on = 1'b0;
    aim_hold_left = 0;
    fetch_rsp_valid_i = 1'b0;
    fetch_rsp_i = '0;
    mem = new();
    foreach (blk_refs[b]) blk_refs[b] = 0;
    if (!$value$plusargs("test=%s", name)) name = "all";
    trace = $test$plusargs("trace");
    if ($test$plusargs("fast")) begin
      deny_pct = 10;
      fetch_ready_pct = 100;
      fetch_latency = 3;
      take_pct = 100;
      ready_pct = 100;
    end
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk_i);

    if (name == "all" || name == "single") t_single();
    if (name == "all" || name == "owned") t_owned();
    if (name == "all" || name == "failure") t_failure();
    if (name == "all" || name == "deep") t_deep();
    if (name == "all" || name == "lists") t_lists();
    if (name == "all" || name == "malformed") t_malformed();
    if (name == "all" || name == "stall") t_stall();
    if (name == "all" || name == "debt") t_debt();
    if (name == "all" || name == "trunc") t_trunc();
    if (name == "all" || name == "stale") t_stale();
    if (name == "all" || name == "reset_pulse") begin
      t_reset_pulse(6, 1, 0, 1);
      t_reset_pulse(7, 1, 1, 1);
      t_reset_pulse(6, 0, 0, 0);
      t_reset_pulse(7, 0, 1, 1);
    end
    if (name == "all" || name == "busy") t_busy();
    if (name == "all" || name == "random") t_random();
    if (name == "all" || name == "chains") t_chains();
    if (name == "all" || name == "fail_codes") t_fail_codes();
    if (name == "all" || name == "path_outputs") t_path_outputs();
    if (name == "all" || name == "path_resume") t_path_resume();
    if (name == "all" || name == "path_malformed") t_path_malformed();
    if (name == "all" || name == "path_random") t_path_random();

    $display(
        "lanesmoke %s: %0d pieces, %0d grants, %0d passes along chains, %0d takes met a reset pulse, %0d cycles, %0d errors",
        name, jobs.size(), rm_grants, path_passes, reset_drops, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
