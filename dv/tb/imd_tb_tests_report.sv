  // TRUNCATION INSIDE LONG MATCH LISTS
  // Patterns a to a^24 give the state after k a's a list of min(k, 24)
  // IDs, longer than the free queue, so a hold can begin inside a list.
  class test_trunc_lists extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    function imd_segment runs(int t, int flow, bit open, int len);
      imd_segment s = new(t, flow, open, 0);
      for (int i = 0; i < len; i++) s.data.push_back($urandom % 100 < 94 ? "a" : "b");
      return s;
    endfunction

    // The truncating tenant's contexts run while its ring has no credit,
    // so its read counter reaches the model's walk of every segment sent.
    // The fifth segment follows the first on flow 1, so the last read
    // comes after about two segments' time, near 60,000 cycles.
    // The reads granted at the rule memory are kept per lane and context
    // as well, so a context that stops shows beside the model's pieces.
    task no_credit(int segments);
      longint base, value, granted;
      longint want = 0;
      int polls = 0;
      int ctx_base[256];
      imd_segment sent[$];
      env.sb.ring[0].drain = 0;
      env.apb.read_counter(0, CntReads, base);
      granted = rm_reads[0];
      ctx_base = rm_ctx_reads[0];
      for (int i = 0; i < segments; i++) begin
        imd_segment s = runs(0, 1 + i % 4, 0, 200);
        env.send(s);
        sent.push_back(s);
      end
      while (env.seg.pending() > 0 && polls++ < 20000) @(posedge env.vif.clk);
      if (env.seg.pending() > 0) begin
        tb_error($sformatf("trunc: %0d of %0d segments of tenant 0 not taken in 20,000 cycles with the ring out of credit; contexts held %0d",
                           env.seg.pending(), segments, ctx_held[0]));
        env.finish();
      end
      polls = 0;
      foreach (sent[i]) if (sent[i].rec != null) want += sent[i].rec.reads;
      do begin
        env.idle(500);
        env.apb.read_counter(0, CntReads, value);
      end while (value - base < want && ++polls < 400);
      $display("trunc: %0d reads counted and %0d granted of %0d with %0d segments sent and no credit", value - base,
               rm_reads[0] - granted, want, segments);
      if (value - base != want) begin
        foreach (sent[i])
          if (sent[i].rec != null)
            $display("trunc: segment %0d flow %0d seq %0d, the model reads %0d (%s)", i, sent[i].flow, sent[i].rec.seq,
                     sent[i].rec.reads, sent[i].rec.piece_reads);
        $display("trunc: tenant 0 holds %0d contexts and %0d pieces", ctx_held[0], env.piece_sent[0] - piece_returned[0]);
        for (int k = 0; k < 256; k++)
          if (rm_ctx_reads[0][k] != ctx_base[k])
            $display("trunc: lane %0d context %0d granted %0d reads", k / 16, k % 16, rm_ctx_reads[0][k] - ctx_base[k]);
        tb_error($sformatf("trunc: %0d node reads with the ring out of credit, the model's walk of the %0d segments sent reads %0d",
                           value - base, segments, want));
      end
      if (env.sb.ring[0].head - env.sb.ring[0].tail != env.sb.ring[0].size())
        tb_error("trunc: the ring never ran out of credit");
      env.sb.ring[0].drain = 1;
    endtask

    // The same one segment at a time, each from the end of the one before,
    // which gives the first segment whose reads fall short
    task no_credit_each(int segments);
      env.sb.ring[0].drain = 0;
      for (int i = 0; i < segments; i++) begin
        imd_segment s = runs(0, 1 + i % 4, 0, 200);
        longint granted = rm_reads[0];
        longint seen = 0;
        int still = 0;
        int waited = 0;
        env.send(s);
        while (env.seg.pending() > 0 && waited++ < 20000) @(posedge env.vif.clk);
        if (env.seg.pending() > 0) begin
          tb_error($sformatf("trunc: segment %0d of tenant 0 (flow %0d, seq %0d) not taken in 20,000 cycles with the ring out of credit; TREADY %0d, contexts held %0d, pieces held %0d, blocks held %0d",
                             i, s.flow, s.rec == null ? -1 : s.rec.seq, env.vif.seg_rsp.tready, ctx_held[0],
                             env.piece_sent[0] - piece_returned[0], env.blk_sent[0] - blk_returned[0]));
          env.finish();
        end
        while (s.rec != null && seen < s.rec.reads && still < 40) begin
          longint previous = seen;
          env.idle(50);
          seen = rm_reads[0] - granted;
          still = seen == previous ? still + 1 : 0;
        end
        if (s.rec == null) continue;
        $display("trunc: one at a time, segment %0d flow %0d seq %0d reads %0d, the model %0d (%s); contexts held %0d, pieces held %0d",
                 i, s.flow, s.rec.seq, seen, s.rec.reads, s.rec.piece_reads, ctx_held[0], env.piece_sent[0] - piece_returned[0]);
        if (seen != s.rec.reads) begin
          tb_error($sformatf("trunc: segment %0d of tenant 0 read %0d lines with the ring out of credit, the model's walk %0d",
                             s.rec.seq, seen, s.rec.reads));
          break;
        end
      end
      if (env.sb.ring[0].head - env.sb.ring[0].tail != env.sb.ring[0].size())
        tb_error("trunc: the ring never ran out of credit one segment at a time");
      env.sb.ring[0].drain = 1;
    endtask

    task body();
      imd_tenant_cfg c0 = new();
      imd_tenant_cfg c1 = new();
      string patterns[] = new[24];
      string a = "";
      bring_up();
      foreach (patterns[i]) begin
        a = {a, "a"};
        patterns[i] = a;
      end
      set = fixed_set(patterns, 301);
      env.watchdog_cycles = 100000;
      c0.trunc = 1;
      c0.ring_log2 = 4;
      c0.blk_floor = 48;
      c1.ring_log2 = 12;
      tenant(0, set, c0);
      tenant(1, set, c1);

      // slow software, so tenant 0's ring is full most of the time
      env.drain_delay_max = 600;
      fork
        for (int i = 0; i < 16; i++) env.send(runs(1, 10 + i % 4, i < 4, rand_range(20, 120)));
      join_none
      for (int i = 0; i < 40; i++) env.send(runs(0, 1 + i % 4, i < 4, rand_range(1, 200)));
      env.wait_done();
      env.idle(100);
      // A lone context of the tenant takes about 28,000 cycles for a
      // segment, and no record leaves without credit, so the watchdog
      // waits longer here.
      env.watchdog_cycles = 400000;
      no_credit_each(2);
      env.wait_done();
      env.idle(100);
      no_credit(5);
      env.wait_done();
      env.idle(100);
      env.watchdog_cycles = 100000;

      $display("trunc: tenant 0 %0d of %0d reports dropped, %0d lists cut inside; tenant 1 %0d reports written",
               env.sb.drops[0], env.sb.model_reports[0], env.sb.partial_lists[0], env.sb.reports_written[1]);
      if (env.sb.drops[0] == 0) tb_error("trunc: no report was dropped, truncation was never reached");
      if (env.sb.partial_lists[0] == 0) tb_error("trunc: no list was cut inside, every hold began between lists");
      if (env.sb.drops[1] != 0 || env.sb.reports_written[1] != env.sb.model_reports[1])
        tb_error($sformatf("trunc: the stalling tenant wrote %0d of %0d reports", env.sb.reports_written[1],
                           env.sb.model_reports[1]));
      for (int t = 0; t < 2; t++) env.check_counters(t);
    endtask
  endclass

  // TRUNCATION WHILE EVERY LANE OFFERS
  // The truncating tenant of top_trunc_lists on 16 flows, so that its
  // contexts on every lane are inside lists of up to 24 IDs when a hold
  // begins, beside a stalling tenant and a free tenant on the same lanes.
  class test_trunc_in_flight extends test_trunc_lists;
    longint spread_held;  // cycles held on a full ring with contexts on every lane

    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c[3];
      string patterns[] = new[24];
      string a = "";
      bit done;
      bring_up();
      foreach (patterns[i]) begin
        a = {a, "a"};
        patterns[i] = a;
      end
      set = fixed_set(patterns, 351);
      env.watchdog_cycles = 100000;
      foreach (c[t]) begin
        c[t] = new();
        c[t].ctx_min = 4;
        c[t].ctx_max = 20;
        c[t].blk_floor = 48;
        c[t].piece_floor = 32;
      end
      c[0].trunc = 1;
      c[0].ring_log2 = 4;
      c[1].ring_log2 = 12;
      tenant(0, set, c[0]);
      tenant(1, set, c[1]);
      tenant(2, random_set(20, 352), c[2]);
      env.drain_delay_max = 600;
      fork
        while (!done) begin
          imd_ring rg = env.sb.ring[0];
          @(posedge env.vif.clk);
          if (lanes_held(0) == ImdCfg.NumLanes && rg.head - rg.tail == rg.size()) spread_held++;
        end
      join_none
      fork
        for (int i = 0; i < 12; i++) env.send(runs(1, 20 + i % 4, i < 4, rand_range(20, 120)));
        for (int i = 0; i < 20; i++) env.send(env.make(2, 40 + i % 4, i < 4, 0, rand_range(1, 400)));
      join_none
      for (int i = 0; i < 32; i++) env.send(runs(0, 1 + i % 16, i < 16, rand_range(60, 200)));
      env.wait_done();
      env.idle(100);
      done = 1;

      $display("trunc: tenant 0 %0d of %0d reports dropped, %0d lists cut inside, %0d cycles held with contexts on every lane; tenant 1 %0d reports written",
               env.sb.drops[0], env.sb.model_reports[0], env.sb.partial_lists[0], spread_held, env.sb.reports_written[1]);
      if (env.sb.drops[0] == 0) tb_error("trunc: no report was dropped, truncation was never reached");
      if (env.sb.partial_lists[0] == 0) tb_error("trunc: no list was cut inside, every hold began between lists");
      if (spread_held == 0) tb_error("trunc: tenant 0 was never held with contexts on every lane");
      if (env.sb.drops[1] != 0 || env.sb.reports_written[1] != env.sb.model_reports[1])
        tb_error($sformatf("trunc: the stalling tenant wrote %0d of %0d reports", env.sb.reports_written[1],
                           env.sb.model_reports[1]));
      for (int t = 0; t < 3; t++) env.check_counters(t);
    endtask
  endclass

  // FAILED AND DISABLED RINGS BESIDE TENANTS WITHIN THEIR SHARES
  // Tenant 0's ring fails on its first burst and tenant 1's is disabled.
  // Both match four IDs on every byte, so their drops outrun the one
  // report per cycle of the report path unless the lanes drop them.
  class test_ring_fail extends imd_top_test;
    longint first_cycle;
    longint last_cycle;

    function new(imd_env env);
      super.new(env);
    endfunction

    task failing(int t, int segments);
      for (int i = 0; i < segments; i++) begin
        imd_segment s = new(t, 40 + 20 * t + i % 12, i < 12, 0);
        for (int j = 0; j < 512; j++) s.data.push_back("a");
        env.send(s);
      end
      env.wait_tenant(t);
      if (env.cycle > last_cycle) last_cycle = env.cycle;
    endtask

    task body();
      imd_tenant_cfg c[4];
      int others[2];
      longint drops;
      real rate;
      bring_up();
      set = fixed_set('{"a", "a", "a", "a"}, 401);
      others[0] = random_set(20, 402);
      others[1] = random_set(20, 403);
      env.blk_shared = 16;
      env.global_setup();
      foreach (c[t]) begin
        c[t] = new();
        if (t < 2) begin
          c[t].blk_floor = 96;
          c[t].ctx_max = 12;
        end
      end
      c[1].ring_en = 0;
      tenant(0, set, c[0]);
      tenant(1, set, c[1]);
      tenant(2, others[0], c[2]);
      tenant(3, others[1], c[3]);
      env.axi.wr_err_lo = env.sb.ring[0].base;
      env.axi.wr_err_hi = env.sb.ring[0].base + 16 * env.sb.ring[0].size();
      env.axi.wr_err_count = 1 << 30;

      first_cycle = env.cycle;
      fork
        for (int i = 0; i < 60; i++) env.send(env.make(2, 20 + i % 4, i < 4, 0, rand_range(1, 300)));
        for (int i = 0; i < 60; i++) env.send(env.make(3, 30 + i % 4, i < 4, 0, rand_range(1, 300)));
        failing(0, 40);
        failing(1, 40);
      join
      env.wait_done();
      env.idle(100);

      drops = env.sb.drops[0] + env.sb.drops[1];
      rate = real'(drops) / real'(last_cycle - first_cycle);
      $display("ring fail: %0d and %0d reports dropped by the failed and the disabled ring in %0d cycles, %0.2f per cycle",
               env.sb.drops[0], env.sb.drops[1], last_cycle - first_cycle, rate);
      if (!env.sb.ring[0].err) tb_error("ring fail: the injected ring write error was never used");
      for (int t = 0; t < 2; t++)
        if (env.sb.reports_written[t] != 0 || env.sb.drops[t] != env.sb.model_reports[t])
          tb_error($sformatf("ring fail: tenant %0d wrote %0d and dropped %0d reports, the model has %0d, all dropped",
                             t, env.sb.reports_written[t], env.sb.drops[t], env.sb.model_reports[t]));
      for (int t = 2; t < 4; t++)
        if (env.sb.drops[t] != 0 || env.sb.reports_written[t] != env.sb.model_reports[t])
          tb_error($sformatf("ring fail: tenant %0d wrote %0d of %0d reports", t, env.sb.reports_written[t],
                             env.sb.model_reports[t]));
      if (rate <= 1.0)
        tb_error($sformatf("ring fail: %0.2f dropped reports per cycle, not above the one report per cycle of the report path", rate));
      for (int t = 0; t < 4; t++) env.check_counters(t);
    endtask
  endclass

  // BRIDGE PIECES ONLY FOR MIGRATING SEGMENTS
  // Tenant 0 gets no context, so every piece record it takes stays in use
  // and the piece cap of 8 shows at admission what each segment took.
  class test_bridge_pieces extends imd_top_test;
    int set_new;

    function new(imd_env env);
      super.new(env);
    endfunction

    task dispatch(bit on);
      env.apb.write(env.apb.treg(0, RegTCtxLimits), on ? 32'h0802 : 32'h0);
      env.idle(20);
    endtask

    task seg(int flow, bit open, int len, bit refused = 0);
      env.send(env.make(0, flow, open, 0, len), refused ? StNoBuffer : StOk);
    endtask

    task body();
      imd_tenant_cfg c = new();
      bring_up();
      set = random_set(20, 411);
      set_new = random_set(20, 412);
      c.piece_floor = 8;
      c.piece_cap = 8;
      tenant(0, set, c);
      tenant(1, set);
      env.throttle = 0;
      for (int f = 1; f <= 3; f++) seg(f, 1, 20);
      env.wait_done();
      env.load(0, 1, set_new, alloc(env.set_lines[set_new]));
      env.activate(0, 1);

      // two migrating segments take 2 records each, the others 1
      dispatch(0);
      seg(1, 0, 100);
      seg(1, 0, 100);
      seg(4, 1, 100);
      seg(4, 0, 100);
      seg(4, 0, 100);
      seg(2, 0, 100);

      // Send the refused segment only once the flow store has judged flow 2's
      // header, because a later segment's piece records may pass its bridge
      // record. With ingress and the lanes idle that header is taken within
      // b + 6 cycles of its last beat.
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.idle(64);
      seg(4, 0, 100, 1);
      // within tenant 1's floors of records and pieces, so nothing of it is refused
      for (int i = 0; i < 12; i++) env.send(env.make(1, 10 + i % 3, i < 3, 0, rand_range(1, 200)));
      env.idle(2000);
      dispatch(1);
      env.wait_done();

      // at 7 of 8 records a migrating segment finds no record for its
      // bridge piece and stays on the old image
      dispatch(0);
      seg(5, 1, 600);
      seg(5, 0, 600);
      seg(6, 1, 600);
      seg(4, 0, 100);
      imd_model_bridge_grant(0, 0);
      seg(3, 0, 100);
      seg(3, 0, 100, 1);
      env.idle(2000);
      imd_model_bridge_grant(0, 1);
      dispatch(1);
      env.wait_done();

      // with records free again flow 3 migrates
      seg(3, 0, 100);
      env.wait_done();
      env.check_counters(0);
      small_caps();
      straddle();
      migrate_each(5, 8);
    endtask

    // Send one segment, wait for its record and compare the reads granted
    // to the tenant at the rule memory with the model's walk
    task one_read_check(imd_segment s, string what);
      longint granted = rm_reads[s.tenant];
      env.send(s);
      env.wait_tenant(s.tenant);
      env.idle(20);
      if (s.rec == null) return;
      $display("bridge: %s tenant %0d flow %0d seq %0d flags 0x%02x, %0d reads, the model %0d (%s)", what, s.tenant,
               s.flow, s.rec.seq, s.rec.flags, rm_reads[s.tenant] - granted, s.rec.reads, s.rec.piece_reads);
      if (rm_reads[s.tenant] - granted != s.rec.reads)
        tb_error($sformatf("bridge: %s tenant %0d seq %0d read %0d lines, the model's walk %0d (%s)", what, s.tenant,
                           s.rec.seq, rm_reads[s.tenant] - granted, s.rec.reads, s.rec.piece_reads));
    endtask

    function imd_segment filler(int t, int flow, bit open, int len);
      imd_segment s = new(t, flow, open, 0);
      for (int i = 0; i < len; i++) s.data.push_back(".");
      return s;
    endfunction

    function void place(imd_segment s, int at, string bytes);
      for (int i = 0; i < bytes.len(); i++) s.data[at + i] = bytes[i];
    endfunction

    // The model's reports of the segment just sent, against a list worked
    // out by hand from the migration rule
    function void expect_reports(imd_segment s, int rules[], int ends[]);
      int rule, offset;
      bit found[] = new[rules.size()];
      if (s.rec == null || s.rec.n_reports != rules.size())
        tb_error($sformatf("bridge: the model has %0d reports for tenant %0d flow %0d, %0d expected",
                           s.rec == null ? -1 : s.rec.n_reports, s.tenant, s.flow, rules.size()));
      if (s.rec == null) return;
      for (int i = 0; i < s.rec.n_reports; i++) begin
        bit hit = 0;
        imd_ref_report(i, rule, offset);
        foreach (rules[j])
          if (!found[j] && rules[j] == rule && s.rec.seg_off + ends[j] == offset) begin
            found[j] = 1;
            hit = 1;
            break;
          end
        if (!hit) tb_error($sformatf("bridge: the model reports rule %0d at segment byte %0d, not expected", rule, offset - s.rec.seg_off));
      end
      foreach (found[j])
        if (!found[j]) tb_error($sformatf("bridge: rule %0d at segment byte %0d missing from the model", rules[j], ends[j]));
    endfunction

    // Matches around byte 63 of a migrating segment. Bytes 0 to 62 report
    // from the old image with the flow's history, the later end offsets
    // from the new image scanned from byte 0.
    task straddle();
      int set_old = fixed_set('{"KLMNOP", "PQRS", "STUV"}, 431);
      int set_mig = fixed_set('{"LMNOPQ", "WXYZ", "STUVWXYZAB"}, 441);
      imd_segment s;
      tenant(4, set_old);
      s = filler(4, 50, 1, 30);
      place(s, 27, "KLM");
      env.send(s);
      env.send(filler(4, 51, 1, 10));
      env.wait_done();
      env.load(4, 1, set_mig, alloc(env.set_lines[set_mig]));
      env.activate(4, 1);

      // KLMNOP from the previous segment ends on byte 2 and is reported,
      // LMNOPQ of the new image ends on byte 3 and is not, as WXYZ on
      // byte 23. STUVWXYZAB starts on byte 59 and ends past 63.
      s = filler(4, 50, 0, 100);
      place(s, 0, "NOPQ");
      place(s, 10, "PQRS");
      place(s, 20, "WXYZ");
      place(s, 55, "PQRSSTUVWXYZAB");
      one_read_check(s, "straddle");
      expect_reports(s, '{431, 432, 432, 433, 442, 443}, '{2, 13, 58, 62, 66, 68});
      if (!s.rec.flags[FlagMigrate]) tb_error("bridge: the straddling segment did not migrate");

      // An old match ending on byte 64 is not reported, a new one from
      // byte 60 to 65 is
      s = filler(4, 51, 0, 100);
      place(s, 59, "KLMNOPQ");
      one_read_check(s, "straddle");
      expect_reports(s, '{441}, '{65});
      env.check_counters(4);
    endtask

    // Migrating segments of the random images, one at a time, each with
    // its reads against the model
    task migrate_each(int t, int count);
      tenant(t, set);
      for (int f = 0; f < count; f++) env.send(env.make(t, 60 + f, 1, 0, 20));
      env.wait_done();
      env.load(t, 1, set_new, alloc(env.set_lines[set_new]));
      env.activate(t, 1);
      for (int f = 0; f < count; f++) one_read_check(env.make(t, 60 + f, 0, 0, rand_range(64, 700)), "migrating");
      env.check_counters(t);
    endtask

    // Tenants with piece caps of 2 and 1 and a draining image send segments
    // of 64 bytes or more on their current epoch, two and one at a time.
    // Each takes one record, so none may be refused.
    task small_caps();
      for (int t = 2; t < 4; t++) begin
        imd_tenant_cfg c = new();
        c.piece_floor = 4 - t;
        c.piece_cap = 4 - t;
        tenant(t, set, c);
        env.send(env.make(t, 10 * t, 1, 0, 20));
        env.wait_done();
        env.load(t, 1, set_new, alloc(env.set_lines[set_new]));
        env.activate(t, 1);
      end
      for (int i = 0; i < 12; i++) begin
        env.send(env.make(2, 21 + i % 2, i < 2, 0, rand_range(64, 512)));
        if (i % 2) env.wait_tenant(2);
        env.send(env.make(3, 31, i == 0, 0, rand_range(64, 512)));
        env.wait_tenant(3);
      end
      env.wait_done();
      for (int t = 2; t < 4; t++) env.check_counters(t);
    endtask
  endclass

  // A RING ERROR AMONG INTERLEAVED SEGMENTS
  // Long B latency keeps several bursts outstanding when one fails, so
  // OKAY bursts follow the failed one. Every record's split into written
  // and dropped reports is checked against the entries seen.
  class test_ring_fail_mid extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      bring_up();
      set = fixed_set('{"a", "ab", "ba", "b"}, 421);
      env.axi.b_lat_min = 60;
      env.axi.b_lat_max = 200;
      c.ring_log2 = 10;
      tenant(0, set, c);
      tenant(1, random_set(20, 422));
      fork
        for (int i = 0; i < 40; i++) env.send(env.make(0, 1 + i % 4, i < 4, 0, rand_range(64, 400), 2));
        for (int i = 0; i < 30; i++) env.send(env.make(1, 10 + i % 3, i < 3, 0, rand_range(1, 300)));
        begin
          while (env.sb.ring[0].head < 200) @(posedge env.vif.clk);
          env.axi.wr_err_lo = env.sb.ring[0].base;
          env.axi.wr_err_hi = env.sb.ring[0].base + 16 * env.sb.ring[0].size();
          env.axi.wr_err_count = 1;
        end
      join
      env.wait_done();
      env.idle(100);
      if (!env.sb.ring[0].err) tb_error("ring fail: the injected ring write error was never used");
      if (env.sb.drops[0] == 0 || env.sb.reports_written[0] == 0)
        tb_error($sformatf("ring fail: %0d reports written and %0d dropped, the error came at the start or never",
                           env.sb.reports_written[0], env.sb.drops[0]));
      $display("ring fail: tenant 0 %0d written and %0d dropped of %0d, %0d bursts answered OKAY after the failed one",
               env.sb.reports_written[0], env.sb.drops[0], env.sb.model_reports[0], env.sb.ok_after_err[0]);
      if (env.sb.ok_after_err[0] == 0) tb_error("ring fail: no OKAY burst followed the failed one");
      for (int t = 0; t < 2; t++) env.check_counters(t);
    endtask
  endclass

  // LATENCY BESIDE A FAILED RING THAT MATCHES ON EVERY BYTE
  // The latency run with the matches adversary, whose ring fails on its
  // first burst. Its drops must outrun the report path's one per cycle.
  class test_latency_ring_fail extends test_perf;
    function new(imd_env env);
      super.new(env);
      mode = "latency";
      adversary = "matches";
    endfunction

    task body();
      longint start;
      real rate;
      int t = 7;
      longint base = RingHostBase + 64'(t) * 64'h10_0000;
      env.axi.wr_err_lo = base;
      env.axi.wr_err_hi = base + 16 * (64'(1) << 12);
      env.axi.wr_err_count = 1 << 30;
      start = env.cycle;
      super.body();
      if (adv != t) tb_error($sformatf("ring fail: the adversary is tenant %0d, the failing ring is tenant %0d's", adv, t));
      rate = real'(env.sb.drops[t]) / real'(env.cycle - start);
      $display("perf: failed ring, %0d reports dropped in %0d cycles, %0.2f per cycle; %0d reports written by the measured tenants",
               env.sb.drops[t], env.cycle - start, rate, sum_written(t));
      if (!env.sb.ring[t].err) tb_error("ring fail: the injected ring write error was never used");
      if (env.sb.reports_written[t] != 0 || env.sb.drops[t] != env.sb.model_reports[t])
        tb_error($sformatf("ring fail: the adversary wrote %0d and dropped %0d reports, the model has %0d, all dropped",
                           env.sb.reports_written[t], env.sb.drops[t], env.sb.model_reports[t]));
      for (int m = 0; m < t; m++)
        if (env.sb.drops[m] != 0) tb_error($sformatf("ring fail: measured tenant %0d dropped %0d reports", m, env.sb.drops[m]));
      if (rate <= 1.0)
        tb_error($sformatf("ring fail: %0.2f dropped reports per cycle, not above the one report per cycle of the report path", rate));
    endtask

    function longint sum_written(int adversary_tenant);
      longint total = 0;
      for (int m = 0; m < adversary_tenant; m++) total += env.sb.reports_written[m];
      return total;
    endfunction
  endclass

  // REPORTS DROPPED IN BULK BY A TENANT RESET
  // Tenant 0 in stall mode fills its 16-entry ring with segments A and B,
  // then queues the reports of C and D without credit. The queue holds
  // them below the hold level, so every piece has ended when the reset
  // comes, and the records of C and D must carry all their reports as
  // dropped. Tenant 1 runs beside it throughout.
  class test_tenant_reset_drops extends imd_top_test;
    // Members, not locals, because the thread of tenant 1 reads them
    bit other_done;
    bit other_stop;

    function new(imd_env env);
      super.new(env);
    endfunction

    // len bytes of b with count bytes of a spread among them
    function imd_segment hits(int flow, bit open, int count, int len);
      imd_segment s = new(0, flow, open, 0);
      for (int i = 0; i < len; i++) s.data.push_back("b");
      for (int i = 0; i < count; i++) s.data[i * len / count] = "a";
      return s;
    endfunction

    task send_checked(imd_segment s, int count);
      env.send(s);
      if (s.rec == null || s.rec.n_reports != count)
        tb_error($sformatf("tenant reset drops: the model has %0d reports on flow %0d, %0d bytes a were sent",
                           s.rec == null ? -1 : s.rec.n_reports, s.flow, count));
    endtask

    // Tenant 0's records out, apart from the segments that tenant 1 keeps
    // queued at the stream
    task wait0();
      int waited = 0;
      while (env.sb.expected[0].size() > 0 && waited++ < 50000) @(posedge env.vif.clk);
      if (env.sb.expected[0].size() > 0) tb_error("tenant reset drops: a record of tenant 0 never left");
    endtask

    task counters(output longint written, output longint dropped);
      env.idle(20);
      env.apb.read_counter(0, CntWritten, written);
      env.apb.read_counter(0, CntDropped, dropped);
    endtask

    task body();
      imd_tenant_cfg c = new();
      imd_segment a, b, cs, d, e;
      longint written0, dropped0, written1, dropped1;
      longint sb_written, sb_dropped;
      int waited = 0;
      longint reads;
      bring_up();
      set = fixed_set('{"a"}, 501);
      c.ring_log2 = 4;
      tenant(0, set, c);
      tenant(1, random_set(20, 502));
      env.sb.ring[0].drain = 0;

      // tenant 1 keeps sending until tenant 0 writes again after the reset
      fork
        begin
          for (int i = 0; i < 40 || !other_stop; i++) env.send(env.make(1, 10 + i % 3, i < 3, 0, rand_range(1, 300)));
          other_done = 1;
        end
      join_none

      // A and B write 16 entries and leave
      a = hits(1, 1, 10, 40);
      send_checked(a, 10);
      wait0();
      b = hits(1, 0, 6, 30);
      send_checked(b, 6);
      wait0();
      if (env.sb.ring[0].head != 16) tb_error($sformatf("tenant reset drops: %0d entries written, 16 expected", env.sb.ring[0].head));

      // C and D queue 20 reports without credit
      cs = hits(1, 0, 12, 48);
      send_checked(cs, 12);
      d = hits(2, 1, 8, 32);
      send_checked(d, 8);
      reads = a.rec.reads + b.rec.reads + cs.rec.reads + d.rec.reads;
      while ((rm_reads[0] < reads || ctx_held[0] != 0) && waited++ < 20000) @(posedge env.vif.clk);
      if (rm_reads[0] != reads || ctx_held[0] != 0)
        tb_error($sformatf("tenant reset drops: tenant 0 read %0d lines of the model's %0d and holds %0d contexts without credit",
                           rm_reads[0], reads, ctx_held[0]));
      env.idle(200);
      waited = 0;
      if (env.sb.expected[0].size() != 2) tb_error($sformatf("tenant reset drops: %0d records of tenant 0 out, C and D expected",
                                                             env.sb.expected[0].size()));
      counters(written0, dropped0);
      sb_written = env.sb.reports_written[0];
      sb_dropped = env.sb.drops[0];

      if (env.sb.expected[1].size() == 0) tb_error("tenant reset drops: tenant 1 has no segment in flight at the reset");
      env.tenant_reset(0);
      while (env.sb.expected[0].size() > 0 && waited++ < 20000) @(posedge env.vif.clk);
      if (env.sb.expected[0].size() > 0) tb_error("tenant reset drops: the records of C and D never left");
      env.sb.ring[0].drain = 1;

      check_dropped(cs, "C");
      check_dropped(d, "D");
      counters(written1, dropped1);
      $display("tenant reset drops: C %0d written %0d dropped, D %0d written %0d dropped; counters %0d written %0d dropped",
               cs.rec.seen_written, cs.rec.seen_dropped, d.rec.seen_written, d.rec.seen_dropped, written1 - written0,
               dropped1 - dropped0);
      if (written1 != written0 || dropped1 - dropped0 != 20)
        tb_error($sformatf("tenant reset drops: the counters moved by %0d written and %0d dropped, 0 and 20 expected",
                           written1 - written0, dropped1 - dropped0));
      if (env.sb.reports_written[0] != sb_written || env.sb.drops[0] - sb_dropped != 20)
        tb_error($sformatf("tenant reset drops: the records carry %0d written and %0d dropped, 0 and 20 expected",
                           env.sb.reports_written[0] - sb_written, env.sb.drops[0] - sb_dropped));

      // After the reset the tenant writes from head 0
      e = hits(5, 1, 5, 20);
      send_checked(e, 5);
      wait0();
      if (env.sb.ring[0].head != 5) tb_error($sformatf("tenant reset drops: %0d entries after the reset, 5 expected", env.sb.ring[0].head));
      other_stop = 1;
      while (!other_done) @(posedge env.vif.clk);
      env.wait_done();
      env.check_counters(1);

      // 41 reports entered the queue, 21 were written and 20 dropped
      counters(written1, dropped1);
      env.apb.read_counter(0, CntReports, sb_written);
      if (sb_written != 41 || written1 != 21 || dropped1 != 20)
        tb_error($sformatf("tenant reset drops: tenant 0 counted %0d reports entered, %0d written and %0d dropped, 41, 21 and 20 expected",
                           sb_written, written1, dropped1));
    endtask

    function void check_dropped(imd_segment s, string name);
      if (s.rec.seen_written != 0 || s.rec.seen_dropped != s.rec.n_reports)
        tb_error($sformatf("tenant reset drops: record of %s with %0d written and %0d dropped, 0 and %0d expected", name,
                           s.rec.seen_written, s.rec.seen_dropped, s.rec.n_reports));
      if (s.rec.seen_flags[FlagRingErr] || s.rec.seen_flags[FlagTrunc] || !s.rec.seen_flags[FlagResetBit])
        tb_error($sformatf("tenant reset drops: record of %s with flags 0x%02x, FlagReset and no ring error or truncation expected",
                           name, s.rec.seen_flags));
    endfunction
  endclass
