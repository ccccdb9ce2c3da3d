package imd_tb_tests_pkg;
  import imd_pkg::*;
  import imd_tb_pkg::*;

  // Test base with a default pattern set and tenant layout
  virtual class imd_top_test extends imd_test;
    int set;
    int next_base;
    int sets_made;

    function new(imd_env env);
      super.new(env);
    endfunction

    // Rule-memory regions are handed out in order
    function int alloc(int lines);
      int base = next_base;
      next_base += lines;
      if (next_base > RmLines) tb_error("test: rule memory exhausted");
      return base;
    endfunction

    // Random patterns over a small alphabet, so that random text matches often
    function int random_set(int count, int seed, int max_len = 12, int alphabet = 4, int min_len = 1);
      int s;
      sets_made++;
      s = env.pattern_set(count, min_len, max_len, alphabet, 1000 * sets_made, seed);
      env.build(s);
      return s;
    endfunction

    task tenant(int t, int s, imd_tenant_cfg c = null, int slot = 0);
      if (c == null) c = new();
      env.tenant_setup(t, c);
      env.load(t, slot, s, alloc(env.set_lines[s]));
      env.activate(t, slot);
    endtask
  endclass

  // SINGLE TENANT, SINGLE FLOW
  class test_single extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      bring_up();
      set = random_set(20, 1);
      tenant(0, set);
      env.send(env.make(0, 5, 1, 0, 40));
      for (int i = 0; i < 12; i++) env.send(env.make(0, 5, 0, i == 11, rand_range(1, 160)));
    endtask
  endclass

  // MANY TENANTS AND FLOWS INTERLEAVED
  class test_interleave extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int sets[8];
      bit open[int];
      bring_up();
      for (int t = 0; t < Tenants && t < 8; t++) begin
        sets[t] = random_set(16 + 4 * t, 10 + t);
        tenant(t, sets[t]);
      end
      for (int i = 0; i < 200; i++) begin
        int t = $urandom % (Tenants < 8 ? Tenants : 8);
        int flow = 16 * t + $urandom % 6;
        bit o = !open.exists(flow);
        bit c = !o && chance(8);
        env.send(env.make(t, flow, o, c, rand_range(0, 300)));
        if (c) open.delete(flow);
        else open[flow] = 1;
      end
    endtask
  endclass

  // MATCHES ACROSS SEGMENT BOUNDARIES
  class test_span extends imd_top_test;
    string tail = "plit";

    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      bring_up();
      set = imd_ref_set_new();
      env.add_pattern(set, "split", 11);
      env.add_pattern(set, "threeparts", 12);
      env.add_pattern(set, "lit", 13);
      env.add_pattern(set, "arts", 14);
      env.build(set);
      tenant(0, set);

      // two segments
      env.send(env.text(0, 1, 1, 0, "xxxxxxxxspl"));
      env.send(env.text(0, 1, 0, 0, "itxxxx"));

      // three segments, the middle one inside the pattern
      env.send(env.text(0, 2, 1, 0, "yythr"));
      env.send(env.text(0, 2, 0, 0, "eepa"));
      env.send(env.text(0, 2, 0, 1, "rtsyy"));

      // one byte per segment
      env.send(env.text(0, 3, 1, 0, "s"));
      for (int i = 0; i < 4; i++) env.send(env.text(0, 3, 0, i == 3, tail.substr(i, i)));
    endtask
  endclass

  // FALL BACK FROM DEPTH 63 TO THE ROOT, AND A 64-BYTE MATCH
  class test_deep extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      string deep = "";
      bring_up();
      for (int i = 0; i < 64; i++) deep = {deep, string'(8'("a" + (i * 7) % 23))};
      set = imd_ref_set_new();
      env.add_pattern(set, deep, 21);
      env.add_pattern(set, deep.substr(40, 63), 22);
      env.add_pattern(set, "zz", 23);
      env.build(set);
      tenant(0, set);

      // 63 bytes deep, then a byte that no state continues with
      env.send(env.text(0, 1, 1, 0, {"zz", deep.substr(0, 62)}));
      env.send(env.text(0, 1, 0, 0, "#zz"));

      // the full 64-byte pattern across two segments, then again inside one
      env.send(env.text(0, 1, 0, 0, deep.substr(0, 30)));
      env.send(env.text(0, 1, 0, 0, {deep.substr(31, 63), "#", deep, "#"}));
      env.send(env.text(0, 1, 0, 1, {deep.substr(0, 62), "@"}));
    endtask
  endclass

  // REFUSAL MIDWAY AND THE GAP AFTER IT
  class test_gap extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      imd_segment s;
      int gap_wait;
      bring_up();
      set = imd_ref_set_new();
      env.add_pattern(set, "a", 31);
      env.add_pattern(set, "mnop", 32);
      env.add_pattern(set, "qqm", 33);
      env.build(set);

      // One context, a 16-entry ring that software does not drain, and
      // twelve blocks with no share of the pool.
      c.ctx_min = 1;
      c.ctx_max = 1;
      c.ring_log2 = 4;
      c.blk_floor = 12;
      c.blk_cap = 12;
      tenant(0, set, c);
      env.throttle = 0;
      env.sb.ring[0].drain = 0;

      // S1 holds the context on a full ring, S2 waits with eight blocks
      env.send(env.make(0, 1, 1, 0, 64, 1));
      s = env.make(0, 2, 1, 0, 510, 1);
      foreach (s.data[i]) s.data[i] = "q";
      s.data.push_back("m");
      s.data.push_back("n");
      env.send(s);
      env.idle(3000);

      // S3 needs five blocks where at most four are left
      s = env.make(0, 2, 0, 0, 320, 1);
      foreach (s.data[i]) s.data[i] = "x";
      env.send(s, StNoBuffer);

      // The refused blocks are freed at once, so S4 may follow straight on.
      // top_gap_settled waits here to separate the gap from that timing.
      if ($value$plusargs("GAP_WAIT=%d", gap_wait)) env.idle(gap_wait);

      // S4 starts from the root, so "mnop" across the gap is not reported
      env.send(env.text(0, 2, 0, 0, "opqqmnop"));
      env.idle(2000);
      env.sb.ring[0].drain = 1;
      env.send(env.text(0, 2, 0, 1, "qqmnopa"));
    endtask
  endclass

  // ZERO-LENGTH OPEN AND CLOSE
  class test_zero_len extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      logic [31:0] data;
      bring_up();
      set = imd_ref_set_new();
      env.add_pattern(set, "abcd", 41);
      env.add_pattern(set, "bc", 42);
      env.build(set);
      tenant(0, set);
      env.send(env.text(0, 7, 1, 0, ""));
      env.send(env.text(0, 7, 0, 0, "xab"));
      env.send(env.text(0, 7, 0, 0, ""));
      env.send(env.text(0, 7, 0, 0, "cdab"));
      env.send(env.text(0, 7, 0, 1, ""));
      env.send(env.text(0, 7, 0, 0, "cd"));        // refused, not open
      env.send(env.text(0, 7, 1, 1, ""));           // open and close at once
      env.send(env.text(0, 8, 1, 1, "abcd"));

      // a tenant outside the configuration is only counted
      env.send(env.text(Tenants, 9, 1, 1, "abcd"));
      env.send(env.text(0, 9, 1, 1, "abcd"));
      env.wait_done();
      env.apb.read(RegBadTenant, data);
      if (data != 1) tb_error($sformatf("RegBadTenant %0d, expected 1", data));
    endtask
  endclass

  // CLOSE AND RE-OPEN WITH SEGMENTS IN FLIGHT
  class test_reopen extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      bring_up();
      set = random_set(30, 5);
      tenant(0, set);
      tenant(1, set);
      for (int round = 0; round < 6; round++) begin
        env.send(env.make(0, 3, 1, 0, rand_range(100, 512)));
        env.send(env.make(0, 3, 0, 0, rand_range(100, 512)));
        env.send(env.make(0, 3, 0, round % 2, rand_range(1, 512)));
        env.send(env.make(0, 3, 1, 0, rand_range(1, 512)));   // re-open, the old final state is discarded
        env.send(env.make(0, 3, 0, 1, rand_range(0, 64)));
        env.send(env.make(1, 3, 0, 0, 20));                   // another tenant on a closed flow
      end
    endtask
  endclass

  // STALL MODE, FULL RING DRAINED LATER
  class test_stall extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int set1;
      bring_up();
      set = imd_ref_set_new();
      env.add_pattern(set, "a", 51);
      env.add_pattern(set, "aa", 52);
      env.build(set);
      set1 = random_set(20, 7);
      c.ring_log2 = 4;
      tenant(0, set, c);
      tenant(1, set1);
      env.sb.ring[0].drain = 0;
      for (int i = 0; i < 4; i++) env.send(env.make(0, 1, i == 0, 0, 100, 2));
      for (int i = 0; i < 30; i++) env.send(env.make(1, 2 + i % 3, i < 3, 0, rand_range(1, 200)));

      // the other tenant completes while tenant 0 waits for credits
      env.wait_tenant(1);
      env.idle(5000);
      if (env.sb.ring[0].head != 16) tb_error($sformatf("stall: %0d entries written to a 16-entry ring", env.sb.ring[0].head));
      if (env.sb.expected[0].size() != 4) tb_error("stall: tenant 0 completed with a full ring");
      env.sb.ring[0].drain = 1;
    endtask
  endclass

  // MALFORMED IMAGE STOPS ONLY ITS TENANT
  class test_malformed extends imd_top_test;
    int kind_a = BadKind;
    int kind_b = BadFailDeeper;

    function new(imd_env env);
      super.new(env);
    endfunction

    task corrupt_tenant(int t, int kind);
      int s = random_set(30, 100 + t);
      int n = imd_ref_set_corrupt(s, kind, 3 + t);
      imd_segment trig;
      if (n < 0) begin
        tb_error($sformatf("corrupt image kind %0d could not be built", kind));
        return;
      end
      trig = new(t, 1, 1, 0);
      for (int i = 0; i < n; i++) trig.data.push_back(8'(imd_ref_stage_get(i)));
      tenant(t, s);

      // bytes outside the pattern alphabet stay at the root
      env.send(env.text(t, 1, 1, 0, "########"));
      env.wait_tenant(t);
      trig.open = 0;
      env.send(trig);
      env.wait_tenant(t);
      if (!imd_model_stopped(t)) tb_error($sformatf("model: trigger did not reach the damage of tenant %0d", t));
      env.send(env.text(t, 1, 0, 0, "####"));
      env.send(env.text(t, 4, 1, 0, "####"));
      env.wait_tenant(t);

      // a tenant reset clears the stop
      env.tenant_reset(t);
      env.send(env.text(t, 5, 1, 1, "######"));
    endtask

    task body();
      bring_up();
      set = random_set(30, 9);
      tenant(2, set);
      fork
        for (int i = 0; i < 80; i++) env.send(env.make(2, 9 + i % 4, i < 4, 0, rand_range(1, 300)));
      join_none
      corrupt_tenant(0, kind_a);
      corrupt_tenant(1, kind_b);
    endtask
  endclass

  // FAILURE-POINTER AND SUFFIX-LINK LOOPS
  class test_loops extends test_malformed;
    function new(imd_env env);
      super.new(env);
      kind_a = BadFailLoop;
      kind_b = BadSuffixLoop;
    endfunction
  endclass

  // AXI ERRORS ON A RING WRITE AND AN IMAGE READ
  class test_axi_err extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int set1;
      int base;
      bring_up();
      set = imd_ref_set_new();
      env.add_pattern(set, "ab", 61);
      env.add_pattern(set, "b", 62);
      env.build(set);
      set1 = random_set(25, 13);
      tenant(0, set);
      tenant(1, set1);

      // ring write error on tenant 0 after its first records
      for (int i = 0; i < 4; i++) env.send(env.make(0, 1, i == 0, 0, 100, 3));
      env.wait_tenant(0);
      env.axi.wr_err_lo = env.sb.ring[0].base;
      env.axi.wr_err_hi = env.sb.ring[0].base + 16 * env.sb.ring[0].size();
      env.axi.wr_err_count = 1;
      for (int i = 0; i < 20; i++) begin
        env.send(env.make(0, 1, 0, 0, 100, 3));
        env.send(env.make(1, 2, i == 0, 0, rand_range(1, 300)));
      end
      env.wait_done();
      if (!env.sb.ring[0].err) tb_error("axi: the injected ring write error was never used");

      // image read error on tenant 1's second slot, tenant 1 keeps slot 0
      base = alloc(env.set_lines[set]);
      env.load(1, 1, set, base, 0, 1);
      for (int i = 0; i < 10; i++) env.send(env.make(1, 2, 0, 0, rand_range(1, 300)));
      env.wait_done();
      env.load(1, 1, set, base);
      env.activate(1, 1);
      env.send(env.make(1, 3, 1, 1, 200, 3));
    endtask
  endclass

  // RECORDS OVER THE CAP
  class test_rec_cap extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      bring_up();
      set = random_set(10, 17);
      c.rec_floor = 2;
      c.rec_cap = 4;
      tenant(0, set, c);
      tenant(1, set);

      // completions held, so records stay in use
      env.throttle = 0;
      env.cpl.ready_pct = 0;
      for (int i = 0; i < 7; i++) env.send(env.make(0, 10 + i, 1, 1, 30));
      for (int i = 0; i < 5; i++) env.send(env.make(1, 30 + i, 1, 1, 30));
      env.idle(4000);
      env.cpl.ready_pct = 60;
      env.wait_done();
      env.send(env.make(0, 20, 1, 1, 30));
    endtask
  endclass

  // LOAD COMMANDS AND REGION OVERLAP
  class test_overlap extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int set1;
      int lines0, lines1;
      logic [31:0] data;
      bring_up();
      set = random_set(20, 19);
      set1 = random_set(20, 23);
      lines0 = env.set_lines[set];
      lines1 = env.set_lines[set1];
      tenant(0, set);
      env.tenant_setup(1, c);
      env.load(1, 0, set1, 3);                                 // overlaps tenant 0's active slot
      env.load(0, 1, set1, lines0 - 1);                        // overlaps its own active slot
      env.load(0, 0, set1, lines0);                            // slot busy
      env.load(1, 0, set1, RmLines - lines1 + 1, lines1);      // runs past the rule memory
      env.load(1, 0, set1, lines0, -1);                        // zero length
      env.activate(1, 0);                                      // nothing ready
      env.send(env.make(1, 4, 1, 0, 50));                      // no image
      env.wait_done();
      env.load(1, 0, set1, lines0);
      env.load(1, 1, set1, lines0 + lines1 - 1);               // overlaps a ready slot
      env.activate(1, 0);

      // register map refusals
      env.apb.write(RegId, 0, 1);
      env.apb.write(16'h0FFC, 0, 1);
      env.apb.write(env.apb.treg(Tenants, RegTCtrl), 1, 1);
      env.apb.write(env.apb.treg(0, RegTRingHead), 1, 1);
      env.apb.read(RegCfg0, data);
      if (data != {8'(ImdCfg.NumCtx), 8'(Tenants), 8'(ImdCfg.NumBanks), 8'(ImdCfg.NumLanes)})
        tb_error($sformatf("RegCfg0 0x%08x", data));
      env.apb.read(env.apb.treg(1, RegTSlot0), data);
      if (data[2:0] != SlotActive) tb_error($sformatf("tenant 1 slot 0 state %0d, expected active", data[2:0]));
      env.apb.read(env.apb.treg(1, RegTSlotRegion0), data);
      if (data != {3'h0, 13'(lines1), 3'h0, 13'(lines0)}) tb_error($sformatf("tenant 1 slot 0 region 0x%08x", data));

      for (int i = 0; i < 20; i++) begin
        env.send(env.make(0, 1, i == 0, 0, rand_range(1, 300)));
        env.send(env.make(1, 2, i == 0, 0, rand_range(1, 300)));
      end
    endtask
  endclass

  // SLOW B RESPONSES, REPORTS IN FLIGHT AT COMPLETION
  class test_slow_b extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      bring_up();
      env.axi.b_lat_min = 100;
      env.axi.b_lat_max = 400;
      set = random_set(20, 29);
      tenant(0, set);
      tenant(1, set);
      for (int i = 0; i < 40; i++) env.send(env.make(i % 2, 1 + i % 4, i < 4, 0, rand_range(100, 512)));
    endtask
  endclass

  // RESET IN MID-TRAFFIC
  class test_reset extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      logic [31:0] data;
      check_reset_ports = 1;
      bring_up();
      set = random_set(20, 31);
      tenant(0, set);
      tenant(1, set);
      for (int i = 0; i < 40; i++) env.send(env.make(i % 2, 1 + i % 4, i < 4, 0, rand_range(1, 400)));
      env.idle(1500);

      // Every port acts in the first cycle after release: a segment, an APB
      // read, stale B and R responses and a ready completion sink.
      env.axi.stale_b = 1;
      env.axi.stale_r = 1;
      env.reset_assert();
      env.send(env.make(0, 1, 1, 0, 20));
      fork
        env.reset_release();
        begin
          while (!release_next) @(posedge env.vif.clk);
          env.apb.read(RegId, data);
          if (data != 32'h494D_4431) tb_error($sformatf("reset: RegId 0x%08x in the first cycle after reset", data));
        end
      join
      if (env.vif.seg_rsp.tready) tb_error("reset: TREADY high before initialization ends");

      // The first segment meets the reset values, so it is refused with a record.
      next_base = 0;
      env.wait_init();
      env.global_setup();
      env.idle(200);
      if (env.axi.stale_b || env.axi.stale_r) tb_error("reset: stale B or R response never taken");
      tenant(0, set);
      tenant(1, set);
      for (int i = 0; i < 40; i++) env.send(env.make(i % 2, 1 + i % 4, i < 2, 0, rand_range(1, 400)));
    endtask
  endclass

  // 1,500-BYTE SEGMENT, FINAL PIECE RULES
  class test_long extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_segment s;
      string deep = "";
      bring_up();
      for (int i = 0; i < 64; i++) deep = {deep, string'(8'("A" + i % 26))};
      set = env.pattern_set(30, 1, 12, 4, 1, 37);
      env.add_pattern(set, deep, 900);
      env.build(set);
      tenant(0, set);
      env.send(env.make(0, 1, 1, 0, 100));
      env.send(env.make(0, 1, 0, 0, 1500));
      env.send(env.make(0, 1, 0, 0, 100));

      // 64-byte matches ending on the last byte of piece 0 and on the
      // first owned byte of piece 1, the latter starting the piece's bytes
      for (int k = 0; k < 2; k++) begin
        s = env.make(0, 1, 0, k, 1500);
        for (int i = 0; i < 64; i++) s.data[448 + k + i] = deep[i];
        env.send(s);
      end
    endtask
  endclass

  // RANDOM TRAFFIC
  class test_random extends imd_top_test;
    int segments = 400;
    int tenants_used = 8;

    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int sets[64];
      int tlist[$];
      bit open[int];
      bring_up();
      env.axi.aw_ready_pct = rand_range(30, 100);
      env.axi.w_ready_pct = rand_range(30, 100);
      env.axi.ar_ready_pct = rand_range(30, 100);
      env.cpl.ready_pct = rand_range(30, 100);
      env.seg.gap_pct = rand_range(0, 40);
      for (int i = 0; i < tenants_used && i < Tenants; i++) begin
        imd_tenant_cfg c = new();
        int t = Tenants <= tenants_used ? i : (i * Tenants) / tenants_used;
        c.trunc = i == 1;
        c.ring_log2 = i < 2 ? 4 : 6;
        sets[t] = random_set(rand_range(5, 30), $urandom, rand_range(2, 16), rand_range(3, 6), 2);
        tenant(t, sets[t], c);
        tlist.push_back(t);
      end
      for (int i = 0; i < segments; i++) begin
        int t = tlist[$urandom % tlist.size()];
        int owner = chance(3) ? tlist[$urandom % tlist.size()] : t;  // now and then a flow of another tenant
        int flow = (owner * 37 + $urandom % 8) % ImdCfg.NumFlows;
        bit o = !open.exists(flow) || chance(3);
        bit c = chance(6);
        int len = chance(10) ? 0 : rand_range(1, chance(30) ? 512 : 120);
        if (chance(2)) o = 0;
        env.send(env.make(t, flow, o, c, len, rand_range(4, 8)));
        if (c) open.delete(flow);
        else if (o) open[flow] = 1;
      end
    endtask
  endclass

  // FULL-SIZE SMOKE
  class test_full_smoke extends test_random;
    function new(imd_env env);
      super.new(env);
      segments = 150;
      tenants_used = 4;
    endfunction
  endclass

  task automatic run_test(virtual imd_tb_if vif);
    string name;
    imd_env env;
    imd_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "single";
    env = new(vif);
    case (name)
      "single": begin test_single t = new(env); test = t; end
      "interleave": begin test_interleave t = new(env); test = t; end
      "span": begin test_span t = new(env); test = t; end
      "deep": begin test_deep t = new(env); test = t; end
      "gap": begin test_gap t = new(env); test = t; end
      "zero_len": begin test_zero_len t = new(env); test = t; end
      "reopen": begin test_reopen t = new(env); test = t; end
      "stall": begin test_stall t = new(env); test = t; end
      "malformed": begin test_malformed t = new(env); test = t; end
      "loops": begin test_loops t = new(env); test = t; end
      "axi_err": begin test_axi_err t = new(env); test = t; end
      "rec_cap": begin test_rec_cap t = new(env); test = t; end
      "overlap": begin test_overlap t = new(env); test = t; end
      "slow_b": begin test_slow_b t = new(env); test = t; end
      "reset": begin test_reset t = new(env); test = t; end
      "long": begin test_long t = new(env); test = t; end
      "random": begin test_random t = new(env); test = t; end
      "full_smoke": begin test_full_smoke t = new(env); test = t; end
      default: begin
        $display("unknown test %s", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    $display("test %s", name);
    test.run();
  endtask
endpackage
