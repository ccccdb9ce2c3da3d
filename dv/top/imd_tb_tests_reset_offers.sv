  // REPORT OFFERS AT A TENANT RESET
  // Offers and takes between the lanes and the report path, per cycle, as
  // imd_tb_offer_probe sees them while probe_on is set. They only count the
  // resets that meet an offer and never decide a check.
  localparam int ProbeDepth = 256;
  bit        probe_on;
  longint    probe_cycle;
  bit [15:0] probe_offers[ProbeDepth][64];  // lanes offering an entry, per tenant
  bit [15:0] probe_takes[ProbeDepth][64];   // lanes whose entry of the cycle before is taken
  bit [63:0] probe_rebase[ProbeDepth];      // post-reset hold per tenant
  longint    probe_offer_cycles[64];        // cycles with an entry of the tenant on offer
  longint    probe_stray_takes;             // takes of a lane that offered nothing the cycle before

  // A stall-mode tenant and then a truncating one, each with outputs of four
  // reports on every lane, are reset many times while their reports are
  // collected. The delay from the moment reports flow to the reset command
  // grows by a few cycles at every reset. A stall-mode and a truncating
  // tenant send densely matching segments beside them all along, on at most
  // eight contexts each. Every other round starts only once the previous
  // round's pieces have ended, so that each lane holds pieces of the current
  // generation, and the rounds between start at once, so that the new
  // sequence numbers meet those in flight. The last beat of a round is
  // taken before its reset, because a segment that straddles the reset is
  // the case of test_reset_straddle_flow.
  class test_reset_offers extends imd_top_test;
    localparam int Step = 5;  // cycles added to the delay at every reset

    int victims[2] = '{0, 2};
    int bystanders[2] = '{1, 3};
    int rounds = 20;
    int segments = 8;  // per round, each on a flow of its own
    int next_flow[4] = '{1, 201, 401, 701};
    bit others_stop;
    int others_running;
    longint probe_offset;  // AXI cycle minus probe cycle

    // Resets whose pulse met entries of the tenant, per cycle around it
    int offered_before;
    int offered_at;
    int offered_after;
    int taken_into;     // an entry of the tenant in the take register during the pulse
    int lanes_at;       // lanes offering in the pulse cycle, summed
    int hold_late;      // post-reset hold not rising in the cycle after the pulse
    int spread;         // clean rounds with the tenant's pieces on every lane
    int met;            // new segments that take a number still in flight
    int topped_up;      // segments added to clean rounds to reach every lane

    function new(imd_env env);
      super.new(env);
      void'($value$plusargs("ROUNDS=%d", rounds));
    endfunction

    function int slot(longint axi_cycle);
      return int'((axi_cycle - probe_offset) % ProbeDepth);
    endfunction

    // Filler that matches nothing, with abcd every 4 to 12 bytes, which ends
    // the patterns d, cd, bcd and abcd at once
    function imd_segment sparse(int t, int flow, bit open, bit close, int len);
      imd_segment s = new(t, flow, open, close);
      int gap = rand_range(0, 12);
      for (int i = 0; i < len; i++) begin
        if (gap == 0 && i + 4 <= len) begin
          s.data.push_back("a");
          s.data.push_back("b");
          s.data.push_back("c");
          s.data.push_back("d");
          i += 3;
          gap = rand_range(4, 12);
        end else begin
          s.data.push_back(8'("e" + $urandom % 20));
          if (gap > 0) gap--;
        end
      end
      return s;
    endfunction

    // Segments of 200 to 600 bytes, two to a flow, from each bystander
    task others();
      foreach (bystanders[i]) begin
        automatic int t = bystanders[i];
        others_running++;
        fork
          begin
            int first = next_flow[t];
            for (int n = 0; !others_stop; n++) begin
              imd_segment s = env.make(t, first + n / 2 % 100, n % 2 == 0, n % 2 == 1, rand_range(200, 600), 4);
              env.send(s);
            end
            others_running--;
          end
        join_none
      end
    endtask

    function int other_records();
      int n = 0;
      foreach (bystanders[i]) n += env.sb.status_count[bystanders[i]][StOk];
      return n;
    endfunction

    task wait_records(int t, string what);
      int waited = 0;
      while (env.sb.expected[t].size() > 0 && waited++ < 60000) @(posedge env.vif.clk);
      if (env.sb.expected[t].size() > 0)
        tb_error($sformatf("reset offers: %0d records of tenant %0d never left %s", env.sb.expected[t].size(), t, what));
    endtask

    function void outstanding(int t, ref bit seqs[int]);
      seqs.delete();
      foreach (env.sb.expected[t][i]) seqs[env.sb.expected[t][i].seq] = 1;
    endfunction

    // Offers, takes and the post-reset hold around the pulse of the last reset
    function void count_pulse(int t, int n, int offset, bit clean);
      longint pulse = env.sb.reset_edges[t][$];
      bit [15:0] prior, at, next, taken;
      string kind = "";
      if (!clean) kind = " (overlapping)";
      if (env.axi.cycle - pulse > ProbeDepth - 8) begin
        tb_error($sformatf("reset offers: reset %0d of tenant %0d read %0d cycles after its pulse, past the probe history",
                           n, t, env.axi.cycle - pulse));
        return;
      end
      prior = probe_offers[slot(pulse - 1)][t];
      at = probe_offers[slot(pulse)][t];
      next = probe_offers[slot(pulse + 1)][t];
      taken = probe_takes[slot(pulse)][t];
      if (prior != 0) offered_before++;
      if (at != 0) offered_at++;
      if (next != 0) offered_after++;
      if (taken != 0) taken_into++;
      lanes_at += $countones(at);
      if (probe_rebase[slot(pulse)][t] || !probe_rebase[slot(pulse + 1)][t]) hold_late++;
      $display("[%0t] reset offers: tenant %0d reset %0d%s after %0d cycles, pulse in cycle %0d, lanes offering 0x%0x 0x%0x 0x%0x around it, taken 0x%0x, hold %0d%0d",
               $time, t, n, kind, offset, pulse, prior, at, next, taken,
               probe_rebase[slot(pulse)][t], probe_rebase[slot(pulse + 1)][t]);
    endfunction

    // One round: a segment on each of several flows, then the reset a swept
    // delay after the tenant holds contexts on every lane and has written a
    // report of the round
    task round(int t, int n);
      bit in_flight[int];
      bit clean = n % 2 == 0;
      int offset = n * Step;
      int head = env.sb.ring[t].head;
      int waited = 0;
      int most_lanes = 0;
      imd_segment s;

      if (clean) begin
        while (ctx_held[t] != 0 && waited++ < 40000) @(posedge env.vif.clk);
        if (ctx_held[t] != 0) tb_error($sformatf("reset offers: the pieces of tenant %0d of before reset %0d never ended", t, n));
      end
      outstanding(t, in_flight);
      for (int k = 0; k < segments; k++) begin
        s = sparse(t, next_flow[t]++, 1, 1, rand_range(200, 500));
        env.send(s);
        if (s.rec != null && in_flight.exists(s.rec.seq)) met++;
      end

      waited = 0;
      while ((s.rec == null || s.rec.last_beat == 0) && waited++ < 40000) @(posedge env.vif.clk);
      if (s.rec == null || s.rec.last_beat == 0)
        tb_error($sformatf("reset offers: round %0d of tenant %0d never sent its last segment", n, t));

      // Contexts of before the last reset count in lanes_held as well, so
      // an overlapping round waits for its first ring entry alone. Dispatch
      // goes to the least busy lane, so a lane that the other tenants keep
      // busier can miss the round's pieces. A clean round then adds four
      // segments at a time until the tenant holds contexts on every lane.
      for (int extra = 0; extra <= 3; extra++) begin
        if (extra > 0)
          for (int k = 0; k < 4; k++) begin
            s = sparse(t, next_flow[t]++, 1, 1, rand_range(200, 500));
            env.send(s);
            topped_up++;
          end
        waited = 0;
        while (((clean && lanes_held(t) < ImdCfg.NumLanes) || env.sb.ring[t].head == head) && waited++ < 2000) begin
          @(posedge env.vif.clk);
          if (lanes_held(t) > most_lanes) most_lanes = lanes_held(t);
        end
        if (lanes_held(t) == ImdCfg.NumLanes || !clean) break;
      end
      while (s.rec != null && s.rec.last_beat == 0) @(posedge env.vif.clk);
      if ((clean && lanes_held(t) < ImdCfg.NumLanes) || env.sb.ring[t].head == head) begin
        string lanes = "";
        for (int l = 0; l < ImdCfg.NumLanes; l++)
          lanes = {lanes, $sformatf(" %0d/%0d/%0d/%0d", ctx_lane_held[0][l], ctx_lane_held[1][l], ctx_lane_held[2][l], ctx_lane_held[3][l])};
        tb_error($sformatf("reset offers: tenant %0d holds contexts on %0d of %0d lanes (at most %0d) and wrote %0d entries in round %0d, contexts of tenants 0 to 3 per lane%s",
                           t, lanes_held(t), ImdCfg.NumLanes, most_lanes, env.sb.ring[t].head - head, n, lanes));
      end else if (clean) spread++;
      env.idle(offset);
      env.tenant_reset(t);
      count_pulse(t, n, offset, clean);
    endtask

    task victim(int t);
      int flagged = env.sb.reset_records[t];
      longint dropped = env.sb.reset_dropped[t];
      int others_before = other_records();
      longint first_cycle = env.axi.cycle;
      longint offer_cycles = probe_offer_cycles[t];
      string mode = "stall";
      imd_segment s;
      if (env.sb.ring[t].trunc) mode = "truncate";
      $display("[%0t] reset offers: %0d resets of tenant %0d in %s mode", $time, rounds, t, mode);
      for (int n = 0; n < rounds; n++) round(t, n);
      $display("[%0t] reset offers: tenant %0d had an entry on offer in %0d of %0d cycles", $time, t,
               probe_offer_cycles[t] - offer_cycles, env.axi.cycle - first_cycle);

      // A flow of after the last reset leaves whole
      s = sparse(t, next_flow[t]++, 1, 1, 600);
      env.send(s);
      wait_records(t, "after its last reset");
      if (s.rec != null && (s.rec.seen_flags[FlagResetBit] || s.rec.seen_dropped != 0))
        tb_error($sformatf("reset offers: tenant %0d's segment after its last reset left with flags 0x%02x and %0d of %0d reports dropped",
                           t, s.rec.seen_flags, s.rec.seen_dropped, s.rec.n_reports));
      $display("[%0t] reset offers: tenant %0d: %0d records with FlagReset, %0d reports they count as dropped, %0d records of the other tenants meanwhile",
               $time, t, env.sb.reset_records[t] - flagged, env.sb.reset_dropped[t] - dropped, other_records() - others_before);
      if (env.sb.reset_records[t] == flagged || env.sb.reset_dropped[t] == dropped)
        tb_error($sformatf("reset offers: the resets of tenant %0d met no report in flight", t));
      if (other_records() == others_before) tb_error("reset offers: no record of the other tenants left while the resets ran");
    endtask

    task body();
      imd_tenant_cfg c[4];
      int outputs;
      int waited = 0;
      bring_up();
      env.blk_shared = 16;
      env.piece_shared = 64;
      env.global_setup();
      env.watchdog_cycles = 100000;
      env.drain_delay_max = 40;
      outputs = fixed_set('{"d", "cd", "bcd", "abcd"}, 131);
      foreach (c[t]) begin
        c[t] = new();
        c[t].ctx_min = t % 2 == 0 ? 4 : 2;
        c[t].ctx_max = t % 2 == 0 ? 24 : 8;
        c[t].ring_log2 = 10;
        c[t].blk_floor = t % 2 == 0 ? 96 : 24;
        c[t].blk_cap = 120;
        c[t].piece_floor = t % 2 == 0 ? 40 : 16;
        c[t].rec_floor = t % 2 == 0 ? 24 : 16;
        c[t].piece_cap = 96;
      end
      c[2].trunc = 1;
      c[3].trunc = 1;
      tenant(0, outputs, c[0]);
      tenant(1, random_set(20, 71), c[1]);
      tenant(2, outputs, c[2]);
      tenant(3, random_set(20, 73), c[3]);

      // Probe cycles against AXI cycles, both counted at every edge
      probe_on = 1;
      @(negedge env.vif.clk);
      probe_offset = env.axi.cycle - probe_cycle;
      probe_stray_takes = 0;

      others();
      foreach (victims[i]) victim(victims[i]);
      others_stop = 1;
      while (others_running > 0 && waited++ < 40000) @(posedge env.vif.clk);
      env.wait_done();
      env.idle(100);
      probe_on = 0;

      $display("reset offers: %0d resets, entries of the tenant offered in the cycle before the pulse at %0d, in the pulse cycle at %0d (%0d lanes in all), in the cycle after at %0d, taken in the cycle before at %0d",
               2 * rounds, offered_before, offered_at, lanes_at, offered_after, taken_into);
      $display("reset offers: %0d of %0d clean rounds with pieces on every lane (%0d segments added for it), %0d new segments on numbers in flight, %0d entries of bursts taken at the reset edge, %0d takes without an offer",
               spread, 2 * ((rounds + 1) / 2), topped_up, met, env.sb.ambiguous_issue[0] + env.sb.ambiguous_issue[2], probe_stray_takes);
      if (offered_at == 0) tb_error("reset offers: no reset came in a cycle with an entry of its tenant on offer");
      if (met == 0) tb_error("reset offers: no new segment took a sequence number still in flight");
      if (hold_late != 0)
        tb_error($sformatf("reset offers: at %0d resets the probe saw the post-reset hold start elsewhere than in the cycle after the pulse, so its cycle numbers are not the AXI slave's",
                           hold_late));
      foreach (bystanders[i]) begin
        int t = bystanders[i];
        if (env.sb.reset_records[t] != 0) tb_error($sformatf("reset offers: tenant %0d has %0d records with FlagReset", t, env.sb.reset_records[t]));
      end
      if (env.sb.drops[1] != 0 || env.sb.reports_written[1] != env.sb.model_reports[1])
        tb_error($sformatf("reset offers: the stall-mode tenant 1 wrote %0d of %0d reports and dropped %0d", env.sb.reports_written[1],
                           env.sb.model_reports[1], env.sb.drops[1]));
      for (int t = 0; t < 4; t++) env.check_counters(t);
    endtask
  endclass

  // A SEGMENT THAT CONTINUES ITS FLOW ACROSS A TENANT RESET
  // The segment's first beat is taken before the reset and its last after
  // it, so it is numbered before the reset. The flow store takes its header
  // after its last beat, when the reset may already have closed its flow.
  // The first cases take the last beat long after the reset, on a flow that
  // the segment opens, on one opened by a segment whose record has left and
  // on one opened by a segment still in flight. The later cases hold the
  // last beat of a one-block segment and let it go so that it is taken in
  // each cycle around the boundary of the model, with the reset cycle in
  // each phase of the flow store's frame, on a flow opened before and on
  // one that the segment opens. Every case is followed by a segment
  // on the same flow without open and by one on a new flow, whose reports
  // must fill the ring from position 0.
  class test_reset_straddle_flow extends imd_top_test;
    localparam int Tenant = 0;
    localparam int Reach = 2;     // slack swept on each side of the boundary
    localparam int Attempts = 3;  // cases per slack and phase before the sweep gives up

    int next_flow = 10;
    int startup = 1;   // cycles from the start of the reset task to its first APB access
    int lead = 11;     // cycles from that access to the reset edge
    int settle = 2;    // cycles from the release delay to the taken last beat
    int cases;
    int refused;

    function new(imd_env env);
      super.new(env);
    endfunction

    // The stated outcome, which the model must give, and the record against
    // it. The scoreboard has already checked the split of the reports and
    // the reset flag by the rule.
    function void judge(imd_segment s, string what, output bit reopened);
      imd_record r = s.rec;
      bit late;
      int want;
      reopened = 0;
      cases++;
      if (r == null || r.seen_status < 0) begin
        tb_error($sformatf("straddle: %s left no record", what));
        return;
      end
      if (!r.late_known) begin
        tb_error($sformatf("straddle: %s, the record was never placed against the reset edge", what));
        return;
      end
      if (!r.alone) what = {what, " with other segments in flight"};
      $display("[%0t] straddle: %s, slack %0d: model status %0d with %0d reports, record status %0d flags 0x%02x with %0d written and %0d dropped",
               $time, what, r.slack, r.status, r.n_reports, r.seen_status, r.seen_flags, r.seen_written, r.seen_dropped);
      if (r.seen_status != r.status)
        tb_error($sformatf("straddle: %s, record status %0d, model %0d", what, r.seen_status, r.status));
      if (r.slack >= 0 && !r.alone) return;
      late = r.slack < 0;
      want = late && !s.open ? StNotOpen : StOk;
      if (r.status != want || (want != StOk && r.n_reports != 0))
        tb_error($sformatf("straddle: %s, the model gives status %0d with %0d reports, the rule %0d", what, r.status, r.n_reports, want));
      if (want != StOk) begin
        refused++;
        if (!r.seen_flags[FlagResetBit] || r.seen_written != 0 || r.seen_dropped != 0)
          tb_error($sformatf("straddle: %s, refused with flags 0x%02x, %0d written and %0d dropped, FlagReset and none expected",
                             what, r.seen_flags, r.seen_written, r.seen_dropped));
      end else if (r.seen_written + r.seen_dropped != r.n_reports) begin
        tb_error($sformatf("straddle: %s, %0d written and %0d dropped, model %0d", what, r.seen_written, r.seen_dropped, r.n_reports));
      end
      reopened = late && s.open && r.seen_status == StOk;
    endfunction

    // The reset has closed the flow, unless the flow store opened it again
    // for the late segment, and the reports of after the reset start at
    // ring position 0.
    task after_reset(int flow, bit reopened, string what);
      imd_segment more = env.make(Tenant, flow, 0, 0, 100, 4);
      imd_segment fresh = env.make(Tenant, next_flow++, 1, 1, 200, 4);
      int want = reopened ? StOk : StNotOpen;
      int written;
      logic [31:0] head;
      env.send(more);
      env.send(fresh);
      env.wait_tenant(Tenant);
      env.apb.read(env.apb.treg(Tenant, RegTRingHead), head);
      if (more.rec == null || fresh.rec == null) begin
        tb_error($sformatf("straddle: %s, no record for the segments after the reset", what));
        return;
      end
      if (more.rec.status != want || more.rec.seen_status != want)
        tb_error($sformatf("straddle: %s, the next segment on flow %0d has model status %0d and record status %0d, %0d expected",
                           what, flow, more.rec.status, more.rec.seen_status, want));
      if (fresh.rec.n_reports == 0 || (reopened && more.rec.n_reports == 0))
        tb_error($sformatf("straddle: %s, a segment after the reset has no report", what));
      written = fresh.rec.n_reports + (more.rec.status == StOk ? more.rec.n_reports : 0);
      if (fresh.rec.seen_flags[FlagResetBit] || more.rec.seen_flags[FlagResetBit] || fresh.rec.seen_written != fresh.rec.n_reports ||
          (more.rec.status == StOk && more.rec.seen_written != more.rec.n_reports) || env.sb.ring[Tenant].head != written ||
          head[15:0] != 16'(written))
        tb_error($sformatf("straddle: %s, after the reset %0d and %0d reports written with flags 0x%02x and 0x%02x, ring head %0d and RegTRingHead %0d, %0d expected",
                           what, more.rec.seen_written, fresh.rec.seen_written, more.rec.seen_flags, fresh.rec.seen_flags,
                           env.sb.ring[Tenant].head, head[15:0], written));
    endtask

    task straddle(int flow, bit opener_done, bit self_open);
      imd_segment opener, s;
      int waited = 0;
      longint edge_time;
      bit reopened;
      string opened = "by a segment still in flight";
      if (self_open) opened = "by the segment itself";
      if (opener_done) opened = "by a segment whose record had left";
      if (!self_open) begin
        opener = env.make(Tenant, flow, 1, 0, 600, 4);
        env.send(opener);
        if (opener_done) env.wait_tenant(Tenant);
      end
      s = env.make(Tenant, flow, self_open, 0, 1500, 4);
      env.seg.gap_pct = 60;
      env.send(s);
      while (!s.first_taken && waited++ < 20000) @(posedge env.vif.clk);
      env.tenant_reset(Tenant);
      edge_time = 10 * env.sb.reset_edges[Tenant][$] - 5;
      env.wait_tenant(Tenant);
      env.seg.gap_pct = 20;
      if (s.rec != null && s.rec.last_beat <= edge_time)
        tb_error($sformatf("straddle: the segment on flow %0d ended at %0t, before the reset edge at %0t", flow, s.rec.last_beat, edge_time));
      judge(s, $sformatf("flow %0d opened %s", flow, opened), reopened);
      after_reset(flow, reopened, $sformatf("flow %0d", flow));
    endtask

    // Lets the held last beat go so that the model gives it the wanted
    // slack. The reset edge is taken to follow the reset task's first APB
    // access (its read of RegIrqEnable) by the lead of the last case, and
    // the beat is released at a falling edge, so the driver sees it at the
    // next rising edge whatever the thread order.
    task release_late(imd_segment s, int slack, output longint trigger, output int delay);
      int waited = 0;
      longint target;
      apb_req_t req;
      do begin
        @(posedge env.vif.clk);
        req = env.vif.apb_req;
      end while (!(req.psel && req.penable && !req.pwrite && req.paddr == RegIrqEnable && env.vif.apb_rsp.pready) &&
                 waited++ < 2000);
      trigger = ($time + 5) / 10;
      if (waited > 2000) tb_error("straddle: the reset task never read RegIrqEnable");
      target = trigger + imd_model_late_slack(trigger - env.sb.run_from, s.data.size(),
                                              trigger + lead - env.sb.run_from) - slack;
      delay = int'(target - trigger) - settle;
      if (delay < 0) delay = 0;
      repeat (delay) @(posedge env.vif.clk);
      @(negedge env.vif.clk);
      s.held = 0;
    endtask

    // One case aimed at a slack and at a frame phase of the reset cycle.
    // Returns the key of the pair it landed on.
    task boundary(bit self_open, int slack, int phase, output string landed);
      imd_segment opener, s;
      int flow = next_flow++;
      int beats = 4;
      int delay;
      int reset_phase;
      int waited = 0;
      longint start;
      longint trigger;
      bit reopened;
      string what;
      landed = "";
      if (!self_open) begin
        opener = env.make(Tenant, flow, 1, 0, 300, 4);
        env.send(opener);
        env.wait_tenant(Tenant);
      end
      s = env.make(Tenant, flow, self_open, 0, 16 * beats, 4);
      s.hold_beat = beats - 2;
      s.held = 1;
      env.seg.gap_pct = 0;
      env.send(s);
      while ((s.rec == null || !s.first_taken) && waited++ < 20000) @(posedge env.vif.clk);
      env.idle(4 * beats);
      if (s.rec == null || s.rec.last_beat != 0) begin
        tb_error($sformatf("straddle: the held segment on flow %0d has no record or took its last beat early", flow));
        s.held = 0;
        return;
      end

      // Starting the reset task up to three cycles later moves the reset
      // cycle to the wanted phase.
      start = ($time + 5) / 10;
      env.idle(int'(((phase - start - startup - lead + env.sb.run_from) % 4 + 4) % 4));
      start = ($time + 5) / 10;
      fork
        env.tenant_reset(Tenant);
        release_late(s, slack, trigger, delay);
      join
      env.wait_tenant(Tenant);
      env.seg.gap_pct = 20;
      startup = int'(trigger - start);
      lead = int'(env.sb.reset_edges[Tenant][$] - trigger);
      settle = int'((s.rec.last_beat + 5) / 10 - trigger) - delay;
      reset_phase = int'((env.sb.reset_edges[Tenant][$] - env.sb.run_from) % 4);
      what = $sformatf("flow %0d opened before, reset in frame phase %0d, aimed at slack %0d", flow, reset_phase, slack);
      if (self_open) what = $sformatf("flow %0d opened by itself, reset in frame phase %0d, aimed at slack %0d", flow, reset_phase, slack);
      if (!s.rec.alone) tb_error($sformatf("straddle: %s, other segments were in flight at the last beat", what));
      judge(s, what, reopened);
      after_reset(flow, reopened, what);
      if (s.rec.late_known) landed = $sformatf("%0d/%0d", s.rec.slack, reset_phase);
    endtask

    // Cases from Reach - 1 cycles of slack down to -Reach, with the reset
    // cycle in each phase of the frame, because the boundary moves with
    // it. Every pair must be met.
    task sweep(bit self_open);
      bit met[string];
      string opened = "earlier";
      if (self_open) opened = "by itself";
      for (int phase = 0; phase < 4; phase++)
        for (int slack = Reach - 1; slack >= -Reach; slack--)
          for (int n = 0; n < Attempts && !met.exists($sformatf("%0d/%0d", slack, phase)); n++) begin
            string landed;
            boundary(self_open, slack, phase, landed);
            met[landed] = 1;
          end
      for (int phase = 0; phase < 4; phase++)
        for (int slack = Reach - 1; slack >= -Reach; slack--)
          if (!met.exists($sformatf("%0d/%0d", slack, phase)))
            tb_error($sformatf("straddle: no last beat of a segment on a flow opened %s landed on slack %0d with the reset in frame phase %0d",
                               opened, slack, phase));
    endtask

    task body();
      imd_tenant_cfg c = new();
      bring_up();
      set = fixed_set('{"ab", "ba", "cd", "dc"}, 91);
      c.ring_log2 = 10;
      c.blk_floor = 80;
      c.blk_cap = 120;
      tenant(Tenant, set, c);
      // Software reads no entry, so no tail write meets the reset task's
      // APB accesses. Every reset gives the ring back whole.
      env.sb.ring[Tenant].drain = 0;
      straddle(1, 0, 1);
      straddle(2, 1, 0);
      straddle(3, 0, 0);
      sweep(0);
      sweep(1);
      env.wait_done();
      $display("straddle: %0d straddling segments, %0d refused by the reset", cases, refused);
      if (refused == 0) tb_error("straddle: no straddling segment was refused");
      env.check_counters(Tenant);
    endtask
  endclass
