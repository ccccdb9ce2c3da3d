  // PERFORMANCE BENCH WITHOUT THE BACKLOG OF TEST_PERF
  // The ports and software of the performance tests, for tests that feed
  // their tenants their own way
  virtual class test_perf_bench extends test_perf;
    function new(imd_env env);
      super.new(env);
    endfunction

    task bench_up();
      bring_up();
      env.axi.aw_ready_pct = 100;
      env.axi.w_ready_pct = 100;
      env.axi.ar_ready_pct = 100;
      env.axi.b_lat_max = 4;
      env.axi.r_lat_max = 10;
      env.axi.r_gap_pct = 0;
      env.cpl.ready_pct = 100;
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.drain_delay_max = 40;
      env.watchdog_cycles = 200000;
    endtask
  endclass

  // ISOLATION BESIDE AN ADVERSARY WITH LONG PIECES
  // Tenant 0 matches a to a^40 under six IDs each on runs of a, so every
  // byte reads about 40 list lines and one piece holds its context for
  // tens of thousands of cycles. Its ring is disabled, so its contexts never
  // wait on the report path. Tenants 1 to 3 offer random bytes in
  // proportion to their weights and beyond what they are served, so they
  // take refusals that the model does not predict.
  class test_isolation_long extends test_perf_bench;
    localparam int AdvInFlight = 128;
    localparam int AdvFlowBase = 1024;
    localparam int AdvRuns = 40;
    localparam int AdvIds = 6;
    localparam int VictimFlows = 4;
    longint offered[64];
    int ring_log2 = 12;
    bit whole_caps;               // caps at the whole total instead of the floor plus the pool

    function new(imd_env env);
      super.new(env);
      mode = "isolation";
      adversary = "long_pieces";
      tenants_used = 4;
      adv = 0;
    endfunction

    // Every run but the longest is a dictionary suffix of the next, so the
    // builder keeps its IDs in list lines, and a^40 holds its own inline.
    virtual function int long_pieces_set();
      int s = env.new_set();
      string a = "";
      for (int k = 1; k <= AdvRuns; k++) begin
        a = {a, "a"};
        for (int i = 0; i < AdvIds; i++) env.add_pattern(s, a, 600000 + AdvIds * k + i);
      end
      env.build(s);
      if (imd_ref_set_count(s, 2) != AdvRuns - 1)
        tb_error($sformatf("isolation: the adversary's image has %0d list lines, %0d expected", imd_ref_set_count(s, 2),
                           AdvRuns - 1));
      return s;
    endfunction

    // Floors of three quarters of each kind split by weight, a quarter in
    // the pools, caps at the floor plus the pool, and contexts at half and
    // twice the weighted share. The settings of the idle tenants come from
    // setup_tenants.
    task setup_long();
      int totals[3] = '{ImdCfg.NumBlocks, ImdCfg.NumRecords, ImdCfg.NumPieces};
      int pools[3];
      int sum = 0;
      int pool_ctx = ImdCfg.NumLanes * ImdCfg.NumCtx;
      setup_tenants();
      foreach (pools[k]) pools[k] = totals[k] / 4;
      for (int t = 0; t < tenants_used; t++) begin
        weight[t] = !unequal ? 256 : t == 1 ? 512 : t == 3 ? 128 : 256;
        sum += weight[t];
      end
      for (int t = 0; t < tenants_used; t++) begin
        imd_tenant_cfg c = new();
        int floors[3];
        foreach (floors[k]) floors[k] = (totals[k] - pools[k]) * weight[t] / sum;
        c.read_quantum = weight[t];
        c.ctx_min = pool_ctx * weight[t] / (2 * sum);
        c.ctx_max = 2 * pool_ctx * weight[t] / sum;
        if (c.ctx_max > 255) c.ctx_max = 255;
        c.blk_floor = floors[0];
        c.blk_cap = whole_caps ? totals[0] : floors[0] + pools[0];
        c.rec_floor = floors[1];
        c.rec_cap = whole_caps ? totals[1] : floors[1] + pools[1];
        c.piece_floor = floors[2];
        c.piece_cap = whole_caps ? totals[2] : floors[2] + pools[2];
        c.flow_max = t == adv ? 2 * AdvInFlight : VictimFlows;
        c.ring_log2 = ring_log2;
        c.ring_en = t != adv;
        env.tenant_setup(t, c);
        $display("perf: tenant %0d weight %0d contexts %0d to %0d, floors %0d, %0d and %0d", t, weight[t], c.ctx_min,
                 c.ctx_max, floors[0], floors[1], floors[2]);
      end
      env.blk_shared = pools[0];
      env.rec_shared = pools[1];
      env.piece_shared = pools[2];
      env.global_setup();
    endtask

    // One 300-pattern image for tenants 1 to 3, loaded once and attached
    // twice, and random bytes on it without the filter of test_perf
    task setup_long_images();
      env.paths = 1;
      big = big_set(100000, 300);
      single_byte = '{default: 0};
      adv_set = long_pieces_set();
      env.load(adv, 0, adv_set, alloc(env.set_lines[adv_set]));
      env.activate(adv, 0);
      env.load(1, 0, big, alloc(env.set_lines[big]));
      env.activate(1, 0);
      for (int t = 2; t < tenants_used; t++) begin
        env.attach(t, 0, 1, 0);
        env.activate(t, 0);
      end
    endtask

    // Each segment of the adversary opens and closes a flow of its own.
    function imd_segment adversary_segment(int n);
      imd_segment s = new(adv, AdvFlowBase + n % (ImdCfg.NumFlows - AdvFlowBase), 1, 1);
      repeat (rand_range(200, 300)) s.data.push_back("a");
      return s;
    endfunction

    // A new segment of the adversary follows whenever a record leaves.
    task adversary_backlog();
      for (int n = 0; !stop; n++) begin
        while (env.sb.expected[adv].size() >= AdvInFlight && !stop) @(posedge env.vif.clk);
        if (stop) break;
        env.send(adversary_segment(n));
      end
    endtask

    // The tenant furthest behind its weight in bytes offered goes next,
    // whenever fewer than two segments wait at the stream.
    task victim_backlog();
      int sent[64];
      while (!stop) begin
        int t = 1;
        int len = rand_range(400, 1500);
        if (env.seg.queue.num() >= 2) begin
          @(posedge env.vif.clk);
          continue;
        end
        for (int u = 2; u < tenants_used; u++) if (offered[u] * weight[t] < offered[t] * weight[u]) t = u;
        env.send(random_text(t, 64 * t + sent[t] % VictimFlows, 0, len));
        offered[t] += len;
        sent[t]++;
      end
    endtask

    virtual task feed();
      fork
        adversary_backlog();
        victim_backlog();
      join_none
    endtask

    task body();
      int window = 20000;
      int trace_every = 0;
      void'($value$plusargs("WINDOW=%d", window));
      void'($value$plusargs("TRACE=%d", trace_every));
      bench_up();
      env.watchdog_cycles = 400000;
      setup_long();
      setup_long_images();

      // Flows are opened while nothing else runs, so no open is refused.
      for (int t = 1; t < tenants_used; t++)
        for (int f = 0; f < VictimFlows; f++) env.send(random_text(t, 64 * t + f, 1, rand_range(400, 1500)));
      env.wait_done();
      for (int t = 0; t < tenants_used; t++) begin
        env.sb.loose[t] = 1;
        imd_model_tenant(t, 1, 0, t == adv ? 2 * AdvInFlight : VictimFlows, 1 << 20, 1 << 20);
      end

      feed();
      if (trace_every > 0) fork
        trace(trace_every);
      join_none
      env.idle(4000);
      sample(cyc_start, rm_start, cnt_start, bytes_start);
      env.idle(window);
      sample(cyc_end, rm_end, cnt_end, bytes_end);
      stop = 1;

      // The adversary's pieces queued behind its maximum would run in a
      // second wave of tens of thousands of cycles, so they get contexts at
      // once after the window.
      env.apb.write(env.apb.treg(adv, RegTCtxLimits), {16'h0, 8'd255, 8'd0});
      env.wait_done();
      env.idle(100);
      $display("perf: refusals of tenants 0 to 3: %0d, %0d, %0d and %0d, members after them checked from the root %0d, %0d and %0d",
               env.sb.loose_refused[0], env.sb.loose_refused[1], env.sb.loose_refused[2], env.sb.loose_refused[3],
               env.sb.root_checked[1], env.sb.root_checked[2], env.sb.root_checked[3]);
      for (int t = 1; t < tenants_used; t++)
        if (env.sb.root_checked[t] == 0 && env.sb.loose_refused[t] > 0)
          tb_error($sformatf("isolation: tenant %0d was refused, but no later member was checked from the root", t));
      for (int t = 0; t < tenants_used; t++) env.check_counters(t);
      report_isolation();
    endtask
  endclass
