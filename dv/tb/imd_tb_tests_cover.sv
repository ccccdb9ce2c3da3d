  // BLOCK RESET WHILE SEGMENTS STREAM AND BURSTS ARE OUTSTANDING
  class test_block_reset extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task traffic(int segments);
      for (int i = 0; i < segments; i++)
        env.send(env.make(i % 3, 16 * (i % 3) + 1 + i % 4, i < 12, 0, rand_range(1, 900)));
    endtask

    task body();
      logic [31:0] data;
      int waited = 0;
      check_reset_ports = 1;
      bring_up();
      set = random_set(24, 61);
      for (int t = 0; t < 3; t++) tenant(t, set);
      env.axi.b_lat_min = 20;
      env.axi.b_lat_max = 120;

      // Every segment is queued at once, so refusals for lack of room depend
      // on timing and are accepted without a prediction.
      env.throttle = 0;
      for (int t = 0; t < 3; t++) env.sb.loose[t] = 1;
      traffic(60);

      // Reset lands once ring bursts are outstanding and beats still stream
      while (!(env.axi.wr_out > 0 && env.seg.pending() > 0) && waited++ < 20000) @(posedge env.vif.clk);
      if (env.seg.pending() == 0) tb_error("block reset: the stream went idle before the reset");
      env.axi.stale_b = 1;
      env.axi.stale_r = 1;
      env.reset_assert();
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;
      env.send(env.make(0, 1, 1, 0, 20));
      fork
        env.reset_release(4);
        begin
          while (!release_next) @(posedge env.vif.clk);
          env.apb.read(RegStatus, data);
          if (data[0]) tb_error("block reset: RegStatus shows initialization done in the first cycle");
        end
      join

      // The first segment meets the reset values, so it is refused with a record
      next_base = 0;
      env.wait_init();
      env.global_setup();
      env.idle(200);
      if (env.axi.stale_b || env.axi.stale_r) tb_error("block reset: stale B or R response never taken");
      env.throttle = 1;
      for (int t = 0; t < 3; t++) env.sb.loose[t] = 0;
      for (int t = 0; t < 3; t++) tenant(t, set);
      traffic(30);
    endtask
  endclass

  // TENANT RESET WHILE ITS PIECES RUN ON EVERY LANE
  // Tenants 0 to 2 scan long segments that match about one byte in four.
  // Tenant 0 is reset twice, first while its reports flow into a ring with
  // credit, then while it is held on a full ring with its contexts stopped.
  // Tenant 2 truncates and is reset on a full ring. Each reset comes with
  // the tenant's pieces on every lane, and the tenant's next segments take
  // the sequence numbers of segments still in flight. The first reset ends
  // with a segment, an APB read, a B response and a ready completion sink
  // in the first cycle after irq_o rises.
  class test_tenant_reset extends imd_top_test;
    int next_flow[4] = '{1, 1, 1, 1};
    int senders;     // threads still sending
    int sending[4];  // the same per tenant
    bit in_send[4];  // a thread inside env.send, which may wait for budget
    bit hold[4];     // threads wait before their next segment
    bit stop[4];     // and end there
    bit sparse[4];   // text with a four-report output every 40 bytes or so
    imd_segment last_sent[4];
    int len_lo = 1000;
    int len_hi = 1500;

    function new(imd_env env);
      super.new(env);
    endfunction

    function imd_segment long_segment(int t, bit open);
      imd_segment s = env.make(t, 100 * t + next_flow[t], open, 0, rand_range(len_lo, len_hi), 4);
      string word = "abcd";
      if (sparse[t])
        foreach (s.data[i]) s.data[i] = i % 40 < 36 || i + 4 > s.data.size() ? 8'("e" + $urandom % 20) : word[i % 40 - 36];
      if (!open) next_flow[t]++;
      return s;
    endfunction

    // Flows of two segments each, sent from a thread of their own
    task burst_of(int t, int flows);
      senders++;
      sending[t]++;
      stop[t] = 0;
      fork
        begin
          for (int i = 0; i < 2 * flows; i++) begin
            imd_segment s = long_segment(t, i % 2 == 0);
            // The budget is waited for here rather than in env.send, because
            // a tenant held on a full ring frees none of it before its reset
            // and the reset waits for the sender to leave env.send.
            while ((hold[t] || env.budget_waits(s)) && !stop[t]) @(posedge env.vif.clk);
            if (stop[t]) break;
            in_send[t] = 1;
            last_sent[t] = s;
            env.send(s);
            in_send[t] = 0;
          end
          senders--;
          sending[t]--;
        end
      join_none
    endtask

    task wait_senders();
      while (senders > 0) @(posedge env.vif.clk);
    endtask

    // Present the oldest waiting B response now, ahead of its due cycle,
    // because the slave would only present it at its next edge. The B
    // fields are changed at the falling edge, once the slave's outputs for
    // the cycle have landed, so the other channels keep them.
    task present_b();
      axi_rsp_t rsp;
      @(negedge env.vif.clk);
      rsp = env.vif.axi_rsp;
      if (env.axi.b_q.size() == 0) begin
        tb_error("tenant reset: no write burst waits for its B response");
        return;
      end
      rsp.b_valid = 1'b1;
      rsp.b.id = AxiIdRing;
      rsp.b.resp = env.axi.b_q[0].err ? 2'b10 : 2'b00;
      env.vif.axi_rsp = rsp;
      $display("[%0t] tenant reset: B response presented early for the burst at 0x%0x of %0d beats, AW raised in cycle %0d, all W beats taken %0d cycles ago, drawn B cycle %0d",
               $time, env.axi.b_q[0].addr, env.axi.b_q[0].beats, env.axi.b_q[0].aw_cycle,
               env.axi.cycle - env.axi.b_q[0].w_cycle, env.axi.b_due[0]);
    endtask

    // Wait until the tenant holds a context on every lane, with its ring
    // full when asked, and the first beat of its every segment is taken.
    // The tenant's sender is held back for that and ends there, so that no
    // segment of it is sent while the reset runs. The first reset also
    // waits for the other senders and an empty stream.
    task wait_spread(int t, bit full, int lanes = ImdCfg.NumLanes, bit alone = 0);
      int waited = 0;
      imd_ring rg = env.sb.ring[t];
      while (waited < 60000) begin
        while ((lanes_held(t) < lanes || (full && rg.head - rg.tail < rg.size())) && waited++ < 60000)
          @(posedge env.vif.clk);
        hold[t] = 1;
        while (in_send[t]) @(posedge env.vif.clk);
        while (((last_sent[t] != null && !last_sent[t].first_taken) ||
                (alone && (senders > sending[t] || env.seg.pending() > 0))) && waited++ < 60000)
          @(posedge env.vif.clk);
        if (lanes_held(t) >= lanes && (!full || rg.head - rg.tail == rg.size())) break;
        hold[t] = 0;
        @(posedge env.vif.clk);
      end
      stop[t] = 1;
      hold[t] = 0;
      if (lanes_held(t) < lanes || (full && rg.head - rg.tail < rg.size()))
        tb_error($sformatf("tenant reset: tenant %0d holds contexts on %0d of %0d lanes, ring %0d of %0d full, when the reset comes",
                           t, lanes_held(t), ImdCfg.NumLanes, rg.head - rg.tail, rg.size()));
    endtask

    // Sequence numbers of the tenant's records still out
    function void outstanding(int t, ref bit seqs[int]);
      seqs.delete();
      foreach (env.sb.expected[t][i]) seqs[env.sb.expected[t][i].seq] = 1;
    endfunction

    // The new segments' numbers restart at 0 and meet those in flight. A
    // truncating tenant's first one has a few reports against a ring with
    // credit, so the hold of the reset must not drop them.
    task after_reset(int t, bit in_flight[int], imd_segment first = null);
      int met = 0;
      int seqs[$];
      bit opened = 0;
      imd_segment few = null;
      if (first == null && env.sb.ring[t].trunc) begin
        few = env.text(t, 100 * t + 80 + env.sb.resets[t], 1, 0, "xxabxxbaxxcdxxdcxx");
        first = few;
        env.send(few);
      end
      if (first != null && first.rec != null) seqs.push_back(first.rec.seq);
      for (int i = 0; i < 4; i++) begin
        imd_segment s = long_segment(t, i % 2 == 0);
        env.send(s);
        if (s.rec != null) seqs.push_back(s.rec.seq);
      end

      // short segments up to the last number in flight
      foreach (in_flight[q])
        while (seqs.size() > 0 && seqs[$] < q) begin
          imd_segment s = env.make(t, 100 * t + 70, !opened, 0, rand_range(1, 200), 4);
          opened = 1;
          env.send(s);
          if (s.rec == null) break;
          seqs.push_back(s.rec.seq);
        end
      if (seqs.size() == 0 || seqs[0] != 0) tb_error($sformatf("tenant reset: tenant %0d's first segment after the reset has seq %0d, not 0",
                                                              t, seqs.size() ? seqs[0] : -1));
      foreach (seqs[i]) if (in_flight.exists(seqs[i])) met++;
      $display("tenant reset: tenant %0d had %0d records out at the reset, %0d of its next %0d segments take their numbers",
               t, in_flight.size(), met, seqs.size());
      if (met == 0) tb_error($sformatf("tenant reset: no new segment of tenant %0d meets a sequence number in flight", t));
      if (few != null) begin
        env.wait_tenant(t);
        if (few.rec != null && (few.rec.seen_dropped != 0 || few.rec.seen_flags[FlagTrunc]))
          tb_error($sformatf("tenant reset: tenant %0d's first segment after the reset dropped %0d of %0d reports with flags 0x%02x, with its ring empty",
                             t, few.rec.seen_dropped, few.rec.n_reports, few.rec.seen_flags));
      end
    endtask

    // A segment whose first beat is taken before the reset and its last
    // after it is a segment of before the reset in every respect
    task straddle(int t);
      imd_segment s = long_segment(t, 1);
      int flagged = env.sb.reset_records[t];
      bit in_flight[int];
      int waited = 0;
      env.wait_done();
      $display("[%0t] tenant reset: a segment of tenant %0d straddling the reset", $time, t);
      s.data = {s.data, s.data};
      s.data = s.data[0:1999];
      env.seg.gap_pct = 60;
      env.send(s);
      while (!s.first_taken && waited++ < 20000) @(posedge env.vif.clk);
      outstanding(t, in_flight);
      env.tenant_reset(t);
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.seg.gap_pct = 20;
      // The edge is counted in AXI cycles, whose edge n comes at 10 n - 5
      if (s.rec != null && s.rec.last_beat <= 10 * env.sb.reset_edges[t][$] - 5)
        tb_error($sformatf("tenant reset: the straddling segment's last beat came at %0t, before the reset edge in cycle %0d",
                           s.rec.last_beat, env.sb.reset_edges[t][$]));
      after_reset(t, in_flight);
      env.wait_done();
      if (s.rec != null && !s.rec.seen_flags[FlagResetBit])
        tb_error($sformatf("tenant reset: the segment of tenant %0d whose beats straddle the reset left without FlagReset", t));
      $display("tenant reset: straddling segment of %0d bytes, %0d reports, record with %0d written and %0d dropped", s.data.size(),
               s.rec == null ? -1 : s.rec.n_reports, s.rec == null ? -1 : s.rec.seen_written,
               s.rec == null ? -1 : s.rec.seen_dropped);
    endtask

    function void report_phase(int t, string what, int flagged_before, longint dropped_before);
      int flagged = env.sb.reset_records[t] - flagged_before;
      longint dropped = env.sb.reset_dropped[t] - dropped_before;
      $display("[%0t] tenant reset: %s, tenant %0d: %0d records with FlagReset, %0d reports they count as dropped", $time,
               what, t, flagged, dropped);
      $fflush();
      if (flagged == 0 || dropped == 0)
        tb_error($sformatf("tenant reset: %s left %0d records with FlagReset and %0d reports dropped, the reset met no report in flight",
                           what, flagged, dropped));
    endfunction

    // Reset of tenant t, whose end is where irq_o rises, and the accesses
    // of the first cycle after it
    task reset_at_end(int t, output imd_segment first);
      logic [31:0] data;
      first = env.make(t, 100 * t + 90, 1, 0, 48, 2);
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.cpl.ready_pct = 100;
      env.apb.write(RegIrqStatus, 32'hF);
      env.apb.write(RegIrqEnable, 32'h1);
      if (env.sb.reset_begin(t) != CmdOk) tb_error($sformatf("tenant reset: the model refuses the reset of tenant %0d", t));
      env.apb.write(RegCmd, {15'h0, 1'b0, 2'h0, 6'(t), 5'h0, CmdReset});
      env.wait_reset_edge(t);

      // The tenant's older segments still hold blocks and records, so the
      // first one after the reset is sent past the testbench's own budget.
      // It fits in the shared pools.
      env.throttle = 0;
      fork
        if (!$test$plusargs("NO_EARLY_B")) present_b();
        env.send(first);
        env.apb.read(RegCmdStatus, data);
      join
      env.throttle = 1;
      if (data[0] || data[7:4] != CmdOk) tb_error($sformatf("tenant reset: RegCmdStatus 0x%0x when irq_o rose", data));
      env.apb.write(RegIrqStatus, 32'h1);
      env.apb.write(RegIrqEnable, 32'h0);
      env.apb.write(env.apb.treg(t, RegTRingTail), 0);
      env.seg.gap_pct = 20;
      env.seg.seg_gap_max = 4;
      env.cpl.ready_pct = 70;
    endtask

    // Tenant 3 sends a burst at once when it has one report queued, so its
    // queue and bursts are mostly empty, and its contexts sit inside outputs
    // of four reports. It is reset six times at random points.
    task quiet_resets();
      imd_tenant_cfg c = new();
      bit in_flight[int];
      int quiet = fixed_set('{"d", "cd", "bcd", "abcd"}, 131);
      int flagged = env.sb.reset_records[3];
      longint dropped = env.sb.reset_dropped[3];
      c.rpt_quantum = 1;
      c.ring_log2 = 10;
      c.ctx_min = 4;
      c.ctx_max = 16;
      c.blk_floor = 32;
      c.piece_floor = 32;
      sparse[3] = 1;
      tenant(3, quiet, c);
      $display("[%0t] tenant reset: six resets of tenant 3 with its queue mostly idle", $time);
      for (int n = 0; n < 6; n++) begin
        burst_of(3, 2);
        env.idle(rand_range(300, 1500));
        wait_spread(3, 0, 2);
        env.idle(rand_range(0, 40));
        outstanding(3, in_flight);
        env.tenant_reset(3);
      end
      after_reset(3, in_flight);
      wait_senders();
      env.wait_done();
      report_phase(3, "six resets with the queue mostly idle", flagged, dropped);
    endtask

    // A ring error on tenant 1 with slow B responses, so that bursts issued
    // before the failed one's response are still out at the reset. Those
    // answered after the reset edge count by their own response.
    task error_then_reset();
      bit in_flight[int];
      bit edge_b = 0;
      int flagged = env.sb.reset_records[1];
      longint dropped = env.sb.reset_dropped[1];
      int waited = 0;
      int late_before = env.sb.written_after_edge[1];
      $display("[%0t] tenant reset: a ring error of tenant 1, then its reset", $time);
      env.axi.b_lat_min = 150;
      env.axi.b_lat_max = 300;
      burst_of(1, 3);
      wait_spread(1, 0, 1);
      env.axi.wr_err_lo = env.sb.ring[1].base;
      env.axi.wr_err_hi = env.sb.ring[1].base + 16 * env.sb.ring[1].size();
      env.axi.wr_err_count = 1;
      while (!env.sb.ring[1].err && waited++ < 40000) @(posedge env.vif.clk);
      if (!env.sb.ring[1].err) tb_error("tenant reset: the injected ring error of tenant 1 was never used");
      outstanding(1, in_flight);
      env.b_at_reset_edge = 1;
      env.tenant_reset(1);
      env.b_at_reset_edge = 0;
      // A burst of the failed ring answered OKAY in the reset edge's cycle
      // came before the reset, so its reports count as dropped.
      foreach (env.axi.b_cycles[i]) if (env.axi.b_cycles[i] == env.sb.reset_edges[1][$]) edge_b = 1;
      if (!edge_b)
        tb_error($sformatf("tenant reset: no B response in the cycle of tenant 1's reset edge (%0d), %0d cycles after the command write",
                           env.sb.reset_edges[1][$], env.reset_lead));
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;
      after_reset(1, in_flight);
      wait_senders();
      env.wait_done();
      report_phase(1, "a ring error, then a reset with bursts out", flagged, dropped);
      $display("tenant reset: tenant 1 had %0d entries answered OKAY after the reset edge, counted written",
               env.sb.written_after_edge[1] - late_before);
      if (env.sb.written_after_edge[1] == late_before)
        tb_error("tenant reset: no burst of tenant 1 issued before the reset was answered OKAY after it");
    endtask

    task body();
      imd_tenant_cfg c[3];
      bit in_flight[int];
      imd_segment first;
      int flagged;
      longint dropped;
      bring_up();
      env.blk_shared = 32;
      env.piece_shared = 96;
      env.global_setup();
      set = fixed_set('{"ab", "ba", "cd", "dc", "bcd", "abcd"}, 91);
      env.watchdog_cycles = 100000;
      foreach (c[t]) begin
        c[t] = new();
        c[t].ctx_min = 4;
        c[t].ctx_max = 24;
        c[t].blk_floor = t == 1 ? 32 : 80;
        c[t].blk_cap = 200;
        c[t].piece_floor = t == 0 ? 48 : 32;
        c[t].piece_cap = 200;
        c[t].ring_log2 = t == 0 ? 6 : 10;
      end
      c[2].trunc = 1;
      c[2].ring_log2 = 4;
      tenant(0, set, c[0]);
      tenant(1, random_set(20, 62), c[1]);
      tenant(2, set, c[2]);

      // Tenant 0's reports flow when the reset comes, and other tenants'
      // B responses wait, so one can be presented in the first cycle after
      burst_of(1, 1);
      burst_of(2, 1);
      burst_of(0, 6);
      wait_spread(0, 0, ImdCfg.NumLanes, 1);
      env.axi.b_lat_min = 300;
      env.axi.b_lat_max = 600;
      env.idle(200);
      outstanding(0, in_flight);
      if (env.sb.ring[0].head == 0) tb_error("tenant reset: tenant 0 wrote no report before the reset");
      flagged = env.sb.reset_records[0];
      dropped = env.sb.reset_dropped[0];
      reset_at_end(0, first);
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;
      after_reset(0, in_flight, first);
      wait_senders();
      env.wait_done();
      report_phase(0, "reports flowing", flagged, dropped);

      // Tenant 0 held on a full ring, its contexts stopped at their outputs.
      // Shorter segments put more pieces in flight within the budgets.
      len_lo = 520;
      len_hi = 1000;
      env.sb.ring[0].drain = 0;
      burst_of(1, 2);
      burst_of(0, 8);
      wait_spread(0, 1, ImdCfg.NumLanes - 1);
      env.idle(300);
      outstanding(0, in_flight);
      flagged = env.sb.reset_records[0];
      dropped = env.sb.reset_dropped[0];
      env.tenant_reset(0);
      env.sb.ring[0].drain = 1;
      after_reset(0, in_flight);
      wait_senders();
      env.wait_done();
      report_phase(0, "held on a full ring", flagged, dropped);

      // Tenant 2 truncates on a full ring
      env.sb.ring[2].drain = 0;
      burst_of(1, 2);
      burst_of(2, 8);
      wait_spread(2, 1, ImdCfg.NumLanes - 1);
      env.idle(300);
      outstanding(2, in_flight);
      flagged = env.sb.reset_records[2];
      dropped = env.sb.reset_dropped[2];
      env.tenant_reset(2);
      env.sb.ring[2].drain = 1;
      after_reset(2, in_flight);
      wait_senders();
      env.wait_done();
      report_phase(2, "truncating on a full ring", flagged, dropped);
      len_lo = 1000;
      len_hi = 1500;
      quiet_resets();
      straddle(3);
      error_then_reset();
      env.idle(100);
      for (int t = 0; t < 4; t++) env.check_counters(t);
    endtask
  endclass

  // RING POSITION AND HEAD COUNTER WRAP
  // Over 65,536 reports on one tenant, so the 16-bit head passes zero once
  // and a 32,768-entry ring wraps twice.
  class test_head_wrap extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      imd_segment s;
      bring_up();
      set = env.new_set();
      env.add_pattern(set, "a", 95);
      env.build(set);
      c.ring_log2 = 15;
      tenant(0, set, c);
      env.drain_delay_max = 60;
      for (int i = 0; i < 46; i++) begin
        s = env.make(0, 1, i == 0, i == 45, 1500, 1);
        env.send(s);
      end
      env.wait_done();
      if (env.sb.ring[0].head < 65536) tb_error($sformatf("head wrap: %0d reports written", env.sb.ring[0].head));
    endtask
  endclass

  // IMAGE COMMANDS WITH BOTH SLOTS LIVE
  class test_two_live extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task traffic(int count);
      for (int i = 0; i < count; i++) env.send(env.make(i % 2, 16 * (i % 2) + 1 + i % 3, 0, 0, rand_range(1, 400)));
    endtask

    task body();
      int other;
      int base1;
      bring_up();
      set = random_set(20, 71);
      other = random_set(16, 72);
      tenant(0, set);
      tenant(1, other);
      for (int f = 1; f <= 3; f++) begin
        env.send(env.make(0, f, 1, 0, 40));
        env.send(env.make(1, 16 + f, 1, 0, 40));
      end

      // slot 1 ready beside active slot 0
      base1 = alloc(env.set_lines[other]);
      env.load(0, 1, other, base1);
      traffic(10);
      quiet_port();
      env.load(0, 1, set, alloc(env.set_lines[set]));
      traffic(10);
      quiet_port();
      env.attach(0, 1, 1, 0);
      traffic(10);
      env.wait_tenant(0);
      env.tenant_reset(0);
      for (int f = 1; f <= 3; f++) env.send(env.make(0, f, 1, 0, 40));
      traffic(10);
      quiet_port();
      env.activate(0, 1);
      traffic(10);

      // slot 0 drains to free, is loaded again and drained while slot 1 is active
      quiet_port();
      env.drain(0, 0);
      wait_slot_free(0, 0, "two live");
      env.load(0, 0, set, alloc(env.set_lines[set]));
      traffic(10);
      quiet_port();
      env.drain(0, 0);
      traffic(10);
    endtask
  endclass

  // REFUSALS AND COMMAND RESULTS THAT NO OTHER TEST MAKES
  class test_refusals extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      imd_segment s;
      int result;
      int lines;
      bring_up();
      set = random_set(16, 81);
      lines = env.set_lines[set];
      c.flow_max = 2;

      // Blocks for a whole segment of MaxSegBytes, so its length is refused
      // before its blocks run out
      c.blk_floor = 100;
      c.blk_cap = 200;

      // enabled without an image
      env.tenant_setup(0, c);
      env.send(env.make(0, 1, 1, 0, 40));
      env.wait_done();
      env.load(0, 0, set, alloc(lines));
      env.activate(0, 0);

      // a third open over a flow maximum of two
      for (int f = 1; f <= 3; f++) env.send(env.make(0, f, 1, 0, 40));

      // a segment past the maximum length, and an unpacked last beat
      env.send(env.make(0, 5, 1, 0, SegLimit + 16));
      s = env.make(0, 6, 1, 0, 40);
      s.bad_keep = 1;
      env.send(s);
      env.wait_done();

      // a load one line shorter than the image fails its header check
      env.load(0, 1, set, alloc(lines), lines - 1);

      // an unknown op, and a tenant out of range
      env.command(32'h7, result);
      if (result != CmdBadOp) tb_error($sformatf("refusals: unknown op gave result %0d", result));
      if (Tenants < 64) begin
        env.command({15'h0, 1'b0, 2'h0, 6'(Tenants), 5'h0, CmdDrain}, result);
        if (result != CmdBadOp) tb_error($sformatf("refusals: tenant %0d gave result %0d", Tenants, result));
      end
      env.send(env.make(0, 1, 0, 1, 40));
    endtask
  endclass

  // STALLED RING AND A FLOOD OF SHORT SEGMENTS OF THE SAME TENANT
  class test_stall_flood extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int others = Tenants < 8 ? Tenants - 1 : 7;
      bring_up();
      set = fixed_set('{"a"}, 241);
      c.ring_log2 = 4;
      c.rec_floor = 2;
      c.rec_cap = 6;
      tenant(0, set, c);
      for (int t = 1; t <= others; t++) tenant(t, random_set(15, 240 + t));

      // Tenant 0 stalls on a full ring with its records held, so its
      // refusals are not predicted and the model gets no record limit.
      env.sb.loose[0] = 1;
      imd_model_tenant(0, 1, 0, c.flow_max, 1 << 20, 1 << 20);
      env.sb.ring[0].drain = 0;
      for (int i = 0; i < 2; i++) env.send(env.make(0, 1 + i, 1, 0, 300, 1));

      // zero-length and match-free segments of tenant 0 among the others
      for (int i = 0; i < 240; i++) begin
        int t = 1 + i % others;
        if (i % 2 == 0) env.send(env.make(0, 3 + i % 5, i < 10, 0, 0));
        else env.send(env.text(0, 3 + i % 5, i < 10, 0, i % 4 == 1 ? "b" : "bcdbcdbcdbcdbcdbcd"));
        env.send(env.make(t, 20 + t, i < others, 0, rand_range(1, 400)));
      end
      for (int t = 1; t <= others; t++) env.wait_tenant(t);
      if (env.sb.expected[0].size() == 0) tb_error("stall_flood: tenant 0 completed with a full ring");

      // The next records of tenant 0 carry the count of segments refused
      // without one, so short segments follow until all are accounted for.
      env.sb.ring[0].drain = 1;
      for (int tries = 0; tries < 20 && env.sb.expected[0].size() > 0; tries++) begin
        env.send(env.make(0, 60, 1, 1, 10, 2));
        for (int i = 0; i < 20000 && env.sb.expected[0].size() > 0; i++) @(posedge env.vif.clk);
      end
      env.wait_done();
      if (env.sb.loose_refused[0] == 0) tb_error("stall_flood: tenant 0 was never refused, its record cap was not reached");
      $display("stall_flood: tenant 0 refused %0d times while held", env.sb.loose_refused[0]);
      for (int t = 1; t <= others; t++) env.check_counters(t);
    endtask
  endclass
