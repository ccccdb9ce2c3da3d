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
    task no_credit(int segments);
      longint base, value;
      longint want = 0;
      int polls = 0;
      imd_segment sent[$];
      env.sb.ring[0].drain = 0;
      env.apb.read_counter(0, CntReads, base);
      for (int i = 0; i < segments; i++) begin
        imd_segment s = runs(0, 1 + i % 4, 0, 200);
        env.send(s);
        sent.push_back(s);
      end
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      foreach (sent[i]) if (sent[i].rec != null) want += sent[i].rec.reads;
      do begin
        env.idle(500);
        env.apb.read_counter(0, CntReads, value);
      end while (value - base < want && ++polls < 80);
      if (value - base != want)
        tb_error($sformatf("trunc: %0d node reads with the ring out of credit, the model's walk of the %0d segments sent reads %0d",
                           value - base, segments, want));
      if (env.sb.ring[0].head - env.sb.ring[0].tail != env.sb.ring[0].size())
        tb_error("trunc: the ring never ran out of credit");
      $display("trunc: %0d reads of %0d with %0d segments sent and no credit", value - base, want, segments);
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
      no_credit(5);
      env.wait_done();
      env.idle(100);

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
