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

    // Damage a built set and return the bytes that reach the damage, as a
    // segment that opens flow 1 of tenant t
    function imd_segment corrupt(int s, int kind, int seed, int t);
      int n = imd_ref_set_corrupt(s, kind, seed);
      imd_segment trig = new(t, 1, 1, 0);
      imd_tb_cover_pkg::note_corrupt(t, kind == BadFailLoop);
      if (n <= 0) tb_error($sformatf("corrupt image kind %0d could not be built", kind));
      for (int i = 0; i < n; i++) trig.data.push_back(8'(imd_ref_stage_get(i)));
      return trig;
    endfunction

    // A set of the given patterns, rule IDs counting up from first_rule
    function int fixed_set(string patterns[], int first_rule);
      int s = env.new_set();
      foreach (patterns[i]) env.add_pattern(s, patterns[i], first_rule + i);
      env.build(s);
      return s;
    endfunction

    function imd_tenant_cfg default_cfg();
      imd_tenant_cfg c = new();
      return c;
    endfunction

    task tenant(int t, int s, imd_tenant_cfg c = null, int slot = 0);
      if (c == null) c = new();
      env.tenant_setup(t, c);
      env.load(t, slot, s, alloc(env.set_lines[s]));
      env.activate(t, slot);
    endtask

    task load_new(int t, int slot, int s);
      env.load(t, slot, s, alloc(env.set_lines[s]));
    endtask

    task check_slot(int t, int slot, int state, string what);
      logic [31:0] data;
      env.apb.read(env.apb.treg(t, slot ? RegTSlot1 : RegTSlot0), data);
      if (int'(data[2:0]) != state)
        tb_error($sformatf("%s: tenant %0d slot %0d state %0d, expected %0d", what, t, slot, data[2:0], state));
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
      set = env.new_set();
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
      set = env.new_set();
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
      set = env.new_set();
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

      // S3 needs five blocks where at most four are left, so beat 16,
      // which starts its fifth block, is refused
      s = env.make(0, 2, 0, 0, 320, 1);
      foreach (s.data[i]) s.data[i] = "x";
      env.send(s, StNoBuffer, 16);

      // S3's four blocks are back in the allotment at most 24 + 4 x
      // (NumLanes + 1) cycles after its last beat, and S4 follows at that
      // bound. top_gap_settled waits longer to separate the gap from it.
      gap_wait = 24 + 4 * (ImdCfg.NumLanes + 1);
      void'($value$plusargs("GAP_WAIT=%d", gap_wait));
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.idle(gap_wait);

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
      set = env.new_set();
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
      set = env.new_set();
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
    int max_len = 12;
    int alphabet = 4;

    function new(imd_env env);
      super.new(env);
    endfunction

    task corrupt_tenant(int t, int kind);
      int s = random_set(30, 100 + t, max_len, alphabet);
      imd_segment trig = corrupt(s, kind, 3 + t, t);
      if (trig.data.size() == 0) return;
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

  // LOOPS THROUGH THE EXPLICIT FAILURE POINTERS OF PATH NODES
  class test_path_loops extends test_malformed;
    function new(imd_env env);
      super.new(env);
      kind_a = BadPathLoop;
      kind_b = BadFailLoop;
      max_len = 40;
      alphabet = 12;
      env.paths = 1;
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
      set = env.new_set();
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

  // PERFORMANCE AT FULL SIZE
  // Every tenant keeps a backlog inside floors sized by its weight, so no
  // refusal depends on timing and each tenant asks for at least its share.
  class test_perf extends imd_top_test;
    string mode = "throughput";   // throughput, isolation, latency
    string adversary = "none";    // none, reads, matches
    bit unequal;
    int tenants_used = 16;
    int adv = -1;
    int weight[64];
    bit single_byte[256];         // byte values that are whole patterns
    int big;
    int adv_set;
    bit stop;
    int min_len = 256;
    int max_len = 512;
    int flows_per_tenant = 32;    // at weight 256, in proportion to the weight
    int flows[64];
    int min_pct = 50;             // context minimum in percent of the weighted share
    bit own_images;
    imd_segment measured[$];
    longint cyc_start, cyc_end;
    longint rm_start[64], rm_end[64];
    longint bytes_start, bytes_end;
    longint cnt_start[64], cnt_end[64];

    function new(imd_env env);
      super.new(env);
      void'($value$plusargs("PERF=%s", mode));
      void'($value$plusargs("ADVERSARY=%s", adversary));
      unequal = $test$plusargs("UNEQUAL");
    endfunction

    // Patterns of 1 to 64 random bytes
    function int big_set(int first_rule, int count);
      int s = env.new_set();
      $display("perf: building %0d patterns of 1 to 64 bytes", count);
      for (int i = 0; i < count; i++) begin
        int len = rand_range(1, 64);
        for (int j = 0; j < len; j++) imd_ref_stage(j, $urandom % 256);
        if (len == 1) single_byte[imd_ref_stage_get(0)] = 1;
        if (imd_ref_set_add(s, len, first_rule + i) != 0) tb_error("pattern set: builder refused a pattern");
      end
      env.build(s);
      return s;
    endfunction

    // Patterns a^k b make a failure chain 63 deep on the hot lines of the
    // chain. Four IDs on "a" make four reports on every byte of "aaa...".
    function int adversary_set();
      int s = env.new_set();
      if (adversary == "reads") begin
        string a = "a";
        for (int k = 1; k < 64; k++) begin
          env.add_pattern(s, {a, "b"}, 500000 + k);
          a = {a, "a"};
        end
      end else begin
        for (int i = 0; i < 4; i++) env.add_pattern(s, "a", 500000 + i);
      end
      env.build(s);
      return s;
    endfunction

    // Random bytes except the single-byte patterns, so that reports stay
    // under one per cycle.
    function imd_segment random_text(int t, int flow, bit open, int len);
      imd_segment seg = new(t, flow, open, 0);
      for (int i = 0; i < len; i++) begin
        byte unsigned b;
        do b = 8'($urandom); while (single_byte[b]);
        seg.data.push_back(b);
      end
      return seg;
    endfunction

    function imd_segment adversary_text(int t, int flow, bit open, int len);
      imd_segment seg = new(t, flow, open, 0);
      for (int i = 0; i < len; i++)
        seg.data.push_back(adversary == "reads" && i % 64 == 63 ? "c" : "a");
      return seg;
    endfunction

    // Floors of blocks, records and pieces in proportion to the weight,
    // caps at the floors, and nothing for the tenants left idle. The context
    // maximum is twice the weighted share of the whole pool, so the active
    // tenants can fill every lane. The minimum is half the share, so that
    // the minimums add up to well below the pool as software must keep them.
    task setup_tenants();
      int units = 0;
      int used = 0;
      for (int t = 0; t < tenants_used; t++) begin
        weight[t] = unequal && t % 2 && t != adv ? 512 : 256;
        units += weight[t] / 256;
      end
      for (int t = tenants_used; t < Tenants; t++) begin
        env.apb.write(env.apb.treg(t, RegTCtxLimits), 0);
        env.apb.write(env.apb.treg(t, RegTBlkLimits), 0);
        env.apb.write(env.apb.treg(t, RegTRecLimits), 0);
        env.apb.write(env.apb.treg(t, RegTPieceLimits), 0);
        imd_model_tenant(t, 0, 0, 0, 0, 0);
      end
      for (int t = 0; t < tenants_used; t++) begin
        imd_tenant_cfg c = new();
        int w = weight[t] / 256;
        int share = (ImdCfg.NumBlocks - 64) * w / units;
        c.read_quantum = weight[t];
        c.ctx_max = 2 * ImdCfg.NumLanes * ImdCfg.NumCtx * w / units;
        if (c.ctx_max > 255) c.ctx_max = 255;
        c.ctx_min = ImdCfg.NumLanes * ImdCfg.NumCtx * w * min_pct / (100 * units);
        c.blk_floor = share;
        c.blk_cap = share;
        c.rec_floor = share;
        c.rec_cap = share;
        c.piece_floor = share;
        c.piece_cap = share;
        flows[t] = flows_per_tenant * w > 64 ? 64 : flows_per_tenant * w;
        c.ring_log2 = 12;
        c.flow_max = flows[t];
        used += share;
        env.tenant_setup(t, c);
      end
      env.blk_shared = ImdCfg.NumBlocks - used;
      env.rec_shared = ImdCfg.NumRecords - used;
      env.piece_shared = ImdCfg.NumPieces - used;
      env.global_setup();
    endtask

    // Throughput and isolation run on one 2,000-pattern image with path
    // nodes, loaded by tenant 0 and attached by the others, because two such
    // images exceed the rule memory. Random text makes about one read per
    // byte on it. Latency gives every tenant its own copy of a 300-pattern
    // image, on which about a third of the bytes step at the cached root
    // without a read, so the lanes' one step per cycle then bounds the load
    // of the rule memory near 11 reads per cycle.
    task setup_images();
      bit shared = mode != "latency" && !own_images;
      env.paths = 1;
      big = big_set(100000, shared ? 2000 : 300);
      if (adversary != "none") adv_set = adversary_set();
      for (int t = 0; t < tenants_used; t++) begin
        if (t == adv) env.load(t, 0, adv_set, alloc(env.set_lines[adv_set]));
        else if (t == 0 || !shared) env.load(t, 0, big, alloc(env.set_lines[big]));
        else env.attach(t, 0, 0, 0);
        env.activate(t, 0);
      end
    endtask

    // One backlog per tenant, on its own flows in turn. Segments of one flow
    // are scanned one after another, so the flow count bounds the contexts
    // a tenant can use, and a heavier tenant gets more flows.
    task backlog(int t);
      for (int n = 0; !stop; n++) begin
        int flow = t * 64 + n % flows[t];
        bit open = n < flows[t];
        int len = rand_range(min_len, max_len);
        env.send(t == adv ? adversary_text(t, flow, open, len) : random_text(t, flow, open, len));
      end
    endtask

    // A counter read includes every read three cycles before its setup
    // phase, so the port count is taken next to each read.
    task sample(ref longint cyc, ref longint rm[64], ref longint cnt[64], ref longint bytes);
      cyc = env.cycle;
      bytes = 0;
      for (int t = 0; t < tenants_used; t++) if (t != adv) bytes += env.seg.tenant_bytes[t];
      for (int t = 0; t < tenants_used; t++) begin
        rm[t] = rm_reads[t];
        env.apb.read_counter(t, CntReads, cnt[t]);
      end
    endtask

    task report_throughput();
      longint total = 0;
      real rate;
      for (int t = 0; t < tenants_used; t++) total += rm_end[t] - rm_start[t];
      rate = real'(total) / real'(cyc_end - cyc_start);
      $display("perf: %0d tenants, segments of %0d to %0d bytes on %0d flows each, %0d reads in %0d cycles, %0.2f node reads per cycle (target 14), %0.2f bytes per cycle",
               tenants_used, min_len, max_len, flows_per_tenant, total, cyc_end - cyc_start, rate,
               real'(bytes_end - bytes_start) / real'(cyc_end - cyc_start));
      if (rate < 14.0) tb_error($sformatf("throughput: %0.2f node reads per cycle, target 14", rate));
    endtask

    // Each tenant but the adversary gets 90% of total x weight / sum of
    // weights, from the design's read counters. The lanes charge reads in
    // messages that can reach the counters well after the grants, so the
    // grants at the rule-memory ports give a second figure over the same
    // window, which must meet the target as well, and the two counts agree
    // exactly once traffic has stopped.
    function real lowest_share(ref longint first[64], ref longint last[64], input string source);
      real total = 0.0;
      real weights = 0.0;
      real worst = 1.0e9;
      for (int t = 0; t < tenants_used; t++) begin
        total += real'(last[t] - first[t]);
        weights += real'(weight[t]);
      end
      for (int t = 0; t < tenants_used; t++) begin
        real share = total * real'(weight[t]) / weights;
        real ratio = real'(last[t] - first[t]) / share;
        $display("perf: %s, tenant %0d weight %0d reads %0d share %0.0f ratio %0.3f%s", source, t, weight[t],
                 last[t] - first[t], share, ratio, t == adv ? " (adversary)" : "");
        if (t != adv && ratio < worst) worst = ratio;
      end
      return worst;
    endfunction

    task report_isolation();
      real by_counter = lowest_share(cnt_start, cnt_end, "read counters");
      real by_port = lowest_share(rm_start, rm_end, "granted reads");
      longint total = 0;
      for (int t = 0; t < tenants_used; t++) total += rm_end[t] - rm_start[t];
      $display("perf: adversary %s, %s weights, lowest share %0.1f%% by the read counters, %0.1f%% by the granted reads (target 90%%), %0.2f reads per cycle, %0.2f bytes per cycle beside the adversary",
               adversary, unequal ? "unequal" : "equal", 100.0 * by_counter, 100.0 * by_port,
               real'(total) / real'(cyc_end - cyc_start), real'(bytes_end - bytes_start) / real'(cyc_end - cyc_start));
      if (by_counter < 0.9) tb_error($sformatf("isolation: a tenant got %0.1f%% of its weighted share", 100.0 * by_counter));
      if (by_port < 0.9) tb_error($sformatf("isolation: a tenant was granted %0.1f%% of its weighted share", 100.0 * by_port));
    endtask

    // Load over time, one line per interval and one per tenant
    task trace(int every);
      longint reads_last[64], bytes_last[64], throttle_last[64];
      longint busy_last = ctx_busy_sum;
      for (int t = 0; t < tenants_used; t++) begin
        reads_last[t] = rm_reads[t];
        bytes_last[t] = env.seg.tenant_bytes[t];
        throttle_last[t] = env.throttle_cycles[t];
      end
      while (!stop) begin
        longint reads = 0;
        longint bytes = 0;
        env.idle(every);
        for (int t = 0; t < tenants_used; t++) begin
          reads += rm_reads[t] - reads_last[t];
          bytes += env.seg.tenant_bytes[t] - bytes_last[t];
        end
        $display("trace: cycle %0d, %0.2f reads per cycle, %0.2f bytes per cycle, %0.1f contexts busy", env.cycle,
                 real'(reads) / every, real'(bytes) / every, real'(ctx_busy_sum - busy_last) / every);
        for (int t = 0; t < tenants_used; t++) begin
          $display("trace:   tenant %0d reads %0d bytes %0d contexts %0d blocks %0d pieces %0d records %0d held back %0d cycles",
                   t, rm_reads[t] - reads_last[t], env.seg.tenant_bytes[t] - bytes_last[t], ctx_held[t],
                   env.blocks_held(t), env.pieces_held(t), env.sb.out_records[t], env.throttle_cycles[t] - throttle_last[t]);
          reads_last[t] = rm_reads[t];
          bytes_last[t] = env.seg.tenant_bytes[t];
          throttle_last[t] = env.throttle_cycles[t];
        end
        busy_last = ctx_busy_sum;
      end
    endtask

    task run_backlog(int warmup, int window);
      for (int t = 0; t < tenants_used; t++) begin
        automatic int tt = t;
        fork
          backlog(tt);
        join_none
      end
      env.idle(warmup);
      sample(cyc_start, rm_start, cnt_start, bytes_start);
      env.idle(window);
      sample(cyc_end, rm_end, cnt_end, bytes_end);
      stop = 1;
    endtask

    // 1,500-byte segments paced to 70% of 16 bytes per cycle over the
    // measured tenants, beside an adversary at full rate if one is set
    // Segments are due on a fixed schedule from the first one, so a wait
    // for budget is caught up and the load stays at 70%.
    task run_latency(int segments);
      real gap = 1500.0 / (0.7 * 16.0);
      int measured_tenants = adv >= 0 ? tenants_used - 1 : tenants_used;
      longint first = env.cycle;
      if (adv >= 0) fork
        backlog(adv);
      join_none
      for (int n = 0; n < segments; n++) begin
        int t = n % measured_tenants;
        int k = n / measured_tenants;
        int flow = t * 64 + k % flows_per_tenant;
        imd_segment seg = random_text(t, flow, k < flows_per_tenant, 1500);
        longint due = first + longint'(gap * real'(n + 1));
        if (n == segments / 10) sample(cyc_start, rm_start, cnt_start, bytes_start);
        env.send(seg);
        if (n >= segments / 10) measured.push_back(seg);
        while (env.cycle < due) @(posedge env.vif.clk);
      end
      sample(cyc_end, rm_end, cnt_end, bytes_end);
      stop = 1;
    endtask

    task report_latency();
      longint lat[$];
      int p99;
      real load;
      foreach (measured[i]) begin
        imd_record r = measured[i].rec;
        if (r == null || r.status != StOk) tb_error("latency: a measured segment was not scanned");
        else lat.push_back((r.done - r.last_beat) / 10);
      end
      lat.sort();
      if (lat.size() < 1000) tb_error($sformatf("latency: %0d samples, at least 1,000 needed", lat.size()));
      if (lat.size() == 0) return;
      p99 = (lat.size() * 99 + 99) / 100 - 1;
      load = real'(bytes_end - bytes_start) / real'(cyc_end - cyc_start) / 16.0;
      $display("perf: adversary %s, %0d segments of 1,500 bytes, measured tenants at %0.1f%% load, 99th percentile %0d cycles (target 8,000), %0d samples above it, median %0d, max %0d",
               adversary, lat.size(), 100.0 * load, lat[p99], lat.size() - 1 - p99, lat[lat.size() / 2], lat[$]);
      if (lat[p99] > 8000) tb_error($sformatf("latency: 99th percentile %0d cycles, target 8,000", lat[p99]));
      if (lat.size() - 1 - p99 < 10) tb_error("latency: fewer than ten samples above the 99th percentile");
      if (load < 0.69) tb_error($sformatf("latency: the load reached %0.1f%%, not 70%%", 100.0 * load));
    endtask

    task body();
      int window = 20000;
      int segments = 1250;
      int trace_every = 0;
      void'($value$plusargs("TRACE=%d", trace_every));
      void'($value$plusargs("WINDOW=%d", window));
      void'($value$plusargs("SEGMENTS=%d", segments));
      if (mode == "isolation") tenants_used = 8;
      if (mode == "throughput") max_len = 1500;
      void'($value$plusargs("SEG_MIN=%d", min_len));
      void'($value$plusargs("SEG_MAX=%d", max_len));
      void'($value$plusargs("FLOWS=%d", flows_per_tenant));
      void'($value$plusargs("MIN_PCT=%d", min_pct));
      own_images = $test$plusargs("OWN_IMAGES");
      if (flows_per_tenant < 1 || flows_per_tenant > 64) tb_error("perf: FLOWS must be 1 to 64");
      // Latency uses seven measured tenants, and the floors of an eighth
      // only when it is the adversary.
      if (mode == "latency") begin
        tenants_used = adversary != "none" ? 8 : 7;
        min_len = 1500;
        max_len = 1500;
      end
      if (adversary != "none") adv = tenants_used - 1;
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
      setup_tenants();
      setup_images();
      // Blocks and pieces count as held until the design returns them, so
      // a tenant is held back only when its floors are really in use.
      env.held_by_release = !$test$plusargs("HOLD_TO_RECORD");
      if (trace_every > 0) fork
        trace(trace_every);
      join_none
      if (mode == "latency") run_latency(segments);
      else run_backlog(4000, window);
      env.wait_done();
      env.idle(100);
      for (int t = 0; t < tenants_used; t++) env.check_counters(t);
      if (mode == "throughput") report_throughput();
      else if (mode == "isolation") report_isolation();
      else report_latency();
    endtask
  endclass

  // IMAGE UPDATE
  virtual class imd_update_test extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    // A drained slot is freed after a pass of the flow store's sweep, so
    // the state is polled up to a bound that covers several passes.
    task wait_slot_free(int t, int slot, string what);
      logic [31:0] data;
      for (int i = 0; i < 4000; i++) begin
        env.apb.read(env.apb.treg(t, slot ? RegTSlot1 : RegTSlot0), data);
        if (data[2:0] == SlotFree) return;
        env.idle(20);
      end
      tb_error($sformatf("%s: tenant %0d slot %0d not free after 100,000 cycles, state %0d", what, t, slot, data[2:0]));
    endtask

    // Slot-freed cause raised, then cleared by a write of one
    task check_slot_irq(string what);
      logic [31:0] data;
      env.apb.read(RegIrqStatus, data);
      if (!data[IrqSlotFree]) tb_error($sformatf("%s: RegIrqStatus 0x%0x without the slot-freed cause", what, data));
      env.apb.write(RegIrqStatus, 32'(1) << IrqSlotFree);
    endtask

    // Segments already sent have reached the flow store before a command
    // that changes which image they take.
    task quiet_port();
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.idle(100);
    endtask
  endclass

  // SWAP WHILE A FLOW IS MID-PATTERN
  class test_swap extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int set_new;
      imd_segment seg;
      string fill = "efgh";
      bring_up();
      set = fixed_set('{"abcdefgh", "gh", "mnop"}, 71);
      set_new = fixed_set('{"abcdefgh", "gh", "mnop", "xyz"}, 81);
      tenant(0, set);
      env.sb.ring[0].drain = 1;

      // Flows 1 to 3 stop inside "abcdefgh", flow 4 closes on the old image
      for (int f = 1; f <= 4; f++) env.send(env.text(0, f, 1, 0, "xxabcd"));
      env.wait_done();
      load_new(0, 1, set_new);
      env.activate(0, 1);

      // A short segment stays on the old image. Segments of 64 bytes and
      // more migrate: the bridge piece finishes "abcdefgh" on the old image
      // below end offset 63, and later matches come from the new image.
      env.send(env.text(0, 1, 0, 0, "efgh"));
      seg = env.text(0, 2, 0, 0, {"efghxyzmnop", {47{"#"}}, "abcdefgh", {34{"z"}}});
      env.send(seg);
      seg = env.make(0, 3, 0, 0, 60, 8);
      for (int i = 0; i < 4; i++) seg.data[i] = byte'(fill[i]);
      env.send(seg);
      seg = env.make(0, 3, 0, 1, 1500, 8);
      env.send(seg);
      env.send(env.text(0, 4, 0, 1, "efgh"));
      env.send(env.make(0, 1, 0, 1, 300, 8));
      env.send(env.make(0, 2, 0, 1, 80, 8));
      env.wait_done();
      env.idle(200);
      wait_slot_free(0, 0, "swap");
      check_slot(0, 1, SlotActive, "swap");
      check_slot_irq("swap");
    endtask
  endclass

  // S1: 1,500-BYTE MIGRATING SEGMENT RIGHT AFTER ACTIVATION
  class test_bridge_block extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int set_new, set_other;
      bring_up();
      set = random_set(40, 51, 16, 4);
      set_new = random_set(40, 52, 16, 4);
      set_other = random_set(20, 53);
      tenant(0, set);
      tenant(1, set_other);
      env.send(env.make(0, 1, 1, 0, 1500));
      env.wait_done();

      // the flow's previous segment is still scanning at the swap
      env.send(env.make(0, 1, 0, 0, 1500));
      quiet_port();
      load_new(0, 1, set_new);
      env.activate(0, 1);
      env.send(env.make(0, 1, 0, 0, 1500));
      env.send(env.make(0, 1, 0, 1, 1500));

      // the other tenant's segments would take block 0 if it were freed early
      for (int i = 0; i < 40; i++) env.send(env.make(1, 2 + i % 4, i < 4, 0, rand_range(64, 400)));
      env.wait_done();
      env.idle(200);
      wait_slot_free(0, 0, "bridge block");
    endtask
  endclass

  // S4: THE BRIDGE PIECE HOLDS THE OLD SLOT
  class test_bridge_slot extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int set_new, set_other, old_base;
      imd_segment seg;
      bring_up();
      set = fixed_set('{"qrst"}, 91);
      set_new = fixed_set('{"a", "zzz"}, 92);
      set_other = random_set(10, 62);
      c.ring_log2 = 4;
      old_base = next_base;
      tenant(0, set, c);
      env.tenant_setup(1, c);

      // The last flow on the old slot stops inside "qrst"
      env.send(env.text(0, 1, 1, 0, "qr"));
      env.wait_done();
      load_new(0, 1, set_new);
      env.activate(0, 1);

      // Another flow on the new image fills the ring and the queue, so the
      // tenant is held, and the migrating segment's bridge piece stalls on
      // its report of "qrst".
      env.sb.ring[0].drain = 0;
      env.send(env.make(0, 2, 1, 1, 60, 1));
      env.idle(2000);
      seg = env.text(0, 1, 0, 1, "st");
      while (seg.data.size() < 200) seg.data.push_back("#");
      env.send(seg);
      env.idle(3000);
      check_slot(0, 0, SlotDraining, "bridge slot");

      // A load into the old region is refused while the bridge piece waits
      env.load(1, 0, set_other, old_base);
      env.sb.ring[0].drain = 1;
      env.wait_done();
      env.idle(200);
      wait_slot_free(0, 0, "bridge slot");
      check_slot_irq("bridge slot");
      env.load(1, 0, set_other, old_base);
      env.activate(1, 0);
      env.send(env.make(1, 3, 1, 1, 300));
    endtask
  endclass

  // MANY FLOWS ON THE OLD EPOCH UNDER RANDOM TRAFFIC
  class test_epoch_random extends imd_update_test;
    int swaps = 3;

    function new(imd_env env);
      super.new(env);
    endfunction

    task traffic(int t, int segments, ref bit open[int]);
      for (int i = 0; i < segments; i++) begin
        int flow = t * 100 + $urandom % 24;
        bit o = !open.exists(flow);
        bit c = !o && chance(4);
        env.send(env.make(t, flow, o, c, chance(50) ? rand_range(1, 63) : rand_range(64, 700)));
        if (c) open.delete(flow);
        else open[flow] = 1;
      end
    endtask

    task body();
      int sets[2];
      int bases[2];
      int other;
      bit open0[int];
      bit open1[int];
      bring_up();
      sets[0] = random_set(30, 71, 10, 4);
      sets[1] = random_set(30, 72, 10, 4);
      other = random_set(20, 73);
      bases[0] = alloc(env.set_lines[sets[0]]);
      bases[1] = alloc(env.set_lines[sets[1]]);
      env.tenant_setup(0, default_cfg());
      env.load(0, 0, sets[0], bases[0]);
      env.activate(0, 0);
      tenant(1, other);
      fork
        traffic(1, 40 * swaps, open1);
      join_none
      for (int n = 0; n < swaps; n++) begin
        int slot = (n + 1) % 2;
        traffic(0, 40, open0);

        // Flows left on the slot before last are drained off it, so the
        // slot is free for the next load. Tenant 0's segments are still
        // scanning when the new image activates.
        if (n > 0) begin
          quiet_port();
          env.drain(0, slot);
          env.wait_tenant(0);
          wait_slot_free(0, slot, "epoch random");
        end
        env.load(0, slot, sets[slot], bases[slot]);
        traffic(0, 10, open0);
        quiet_port();
        env.activate(0, slot);
      end
      traffic(0, 40, open0);
    endtask
  endclass

  // FOUR TENANTS ATTACHED TO ONE IMAGE, ONE OF THEM SWAPPED
  class test_attach extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int set_new, base;
      bring_up();
      set = random_set(30, 81, 12, 4);
      set_new = random_set(30, 82, 12, 4);
      tenant(0, set);
      for (int t = 1; t < 4; t++) begin
        env.tenant_setup(t, default_cfg());
        env.attach(t, 0, 0, 0);
        env.activate(t, 0);
      end

      // refusals: a busy slot, a source that is not ready, and a load over
      // the shared region
      env.attach(1, 0, 0, 0);
      env.attach(1, 1, 0, 1);
      env.load(4, 0, set_new, 2);
      for (int i = 0; i < 80; i++) begin
        int t = i % 4;
        env.send(env.make(t, 10 * t + i % 3, i < 12, 0, rand_range(1, 600)));
      end

      // tenant 2 moves to its own image, the others keep the shared one
      load_new(2, 1, set_new);
      env.activate(2, 1);
      for (int i = 0; i < 80; i++) begin
        int t = i % 4;
        env.send(env.make(t, 10 * t + i % 3, 0, i >= 68, rand_range(1, 600)));
      end
      env.wait_done();
      env.idle(200);
      wait_slot_free(2, 0, "attach");
      check_slot(0, 0, SlotActive, "attach");
    endtask
  endclass

  // DRAIN WITH IDLE FLOWS
  class test_drain extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int set_new;
      bring_up();
      set = fixed_set('{"split", "it"}, 101);
      set_new = fixed_set('{"split", "it"}, 111);
      tenant(0, set);
      for (int f = 1; f <= 6; f++) env.send(env.text(0, f, 1, 0, "xxspl"));
      env.wait_done();
      load_new(0, 1, set_new);
      env.activate(0, 1);

      // six idle flows keep the old slot draining until the drain command
      env.idle(200);
      check_slot(0, 0, SlotDraining, "drain");
      env.apb.write(RegIrqEnable, 32'(1) << IrqSlotFree);
      if (env.vif.irq) tb_error("drain: irq_o high before the slot is freed");
      env.drain(0, 0);
      env.idle(200);
      wait_slot_free(0, 0, "drain");
      if (!env.vif.irq) tb_error("drain: irq_o low with the slot-freed cause enabled");
      check_slot_irq("drain");
      env.idle(2);
      if (env.vif.irq) tb_error("drain: irq_o high after the cause was cleared");
      env.apb.write(RegIrqEnable, 0);

      // each flow restarts from the root on the new image, with a gap
      for (int f = 1; f <= 6; f++) env.send(env.text(0, f, 0, f % 2, f < 4 ? "itxxsplit" : "it"));
      for (int f = 1; f <= 6; f += 2) env.send(env.make(0, f, 0, 1, 100));
    endtask
  endclass

  // EPOCH NUMBERS WRAPPING
  // On the narrow build the epoch field has two bits, so ten swaps wrap it
  // twice while idle flows still hold old epochs.
  class test_epoch_wrap extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int sets[2];
      int bases[2];
      bring_up();
      sets[0] = fixed_set('{"wrap", "ra"}, 121);
      sets[1] = fixed_set('{"wrap", "ap"}, 131);
      bases[0] = alloc(env.set_lines[sets[0]]);
      bases[1] = alloc(env.set_lines[sets[1]]);
      env.tenant_setup(0, default_cfg());
      env.load(0, 0, sets[0], bases[0]);
      env.activate(0, 0);
      for (int n = 0; n < 10; n++) begin
        int slot = (n + 1) % 2;
        // flow n stays idle inside "wrap" on this epoch
        env.send(env.text(0, 10 + n, 1, 0, "xxwr"));
        env.wait_done();
        env.load(0, slot, sets[slot], bases[slot]);
        env.activate(0, slot);
        env.drain(0, 1 - slot);
        env.wait_done();
        env.idle(50);
        wait_slot_free(0, 1 - slot, "epoch wrap");
      end

      // every idle flow restarts from the root, none sees its old state
      for (int n = 0; n < 10; n++) env.send(env.text(0, 10 + n, 0, 1, "apxxwrap"));
    endtask
  endclass

  // MIGRATION ONTO A STOPPED TENANT, A RESET AND A MALFORMED OLD IMAGE
  class test_migrate_err extends imd_update_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      int bad, good, other, n;
      imd_segment trig, seg;
      bring_up();
      bad = random_set(30, 141);
      trig = corrupt(bad, BadKind, 5, 0);
      n = trig.data.size();
      if (n == 0) return;
      good = random_set(30, 142);
      other = random_set(20, 143);
      tenant(0, bad);
      tenant(1, other);
      fork
        for (int i = 0; i < 60; i++) env.send(env.make(1, 20 + i % 4, i < 4, 0, rand_range(1, 400)));
      join_none

      // Flow 1 stops one byte short of the damage. Its migrating segment
      // reaches it in the bridge piece on the old image and stops the tenant.
      env.send(env.text(0, 1, 1, 0, "########"));
      env.send(env.text(0, 2, 1, 0, "########"));
      seg = new(0, 1, 0, 0);
      for (int i = 0; i + 1 < n; i++) seg.data.push_back(trig.data[i]);
      if (seg.data.size() > 0) env.send(seg);
      env.wait_tenant(0);
      if (imd_model_stopped(0)) tb_error("model: the damage was reached before the swap");
      load_new(0, 1, good);
      env.activate(0, 1);
      seg = new(0, 1, 0, 0);
      seg.data.push_back(trig.data[n - 1]);
      while (seg.data.size() < 100) seg.data.push_back("#");
      env.send(seg);
      env.wait_tenant(0);
      if (!imd_model_stopped(0)) tb_error("model: the bridge piece did not reach the damage");
      env.send(env.make(0, 2, 0, 0, 200));

      // a tenant reset restarts every flow on the new image
      env.wait_tenant(0);
      env.tenant_reset(0);
      env.send(env.make(0, 1, 1, 0, 200));
      env.send(env.make(0, 2, 1, 1, 200));
      env.send(env.make(0, 1, 0, 1, 100));
    endtask
  endclass

  // TRUNCATE MODE, EXACT DROP COUNTS
  class test_trunc extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int others[3];
      bring_up();
      set = fixed_set('{"a", "ab", "bba"}, 201);
      c.trunc = 1;
      c.ring_log2 = 4;
      tenant(0, set, c);
      for (int t = 1; t < 4; t++) begin
        others[t - 1] = random_set(20, 210 + t);
        tenant(t, others[t - 1]);
      end

      // slow software, so the ring is full most of the time
      env.drain_delay_max = 1500;
      fork
        for (int i = 0; i < 90; i++) env.send(env.make(1 + i % 3, 10 + i % 6, i < 6, 0, rand_range(1, 300)));
      join_none
      for (int i = 0; i < 120; i++) env.send(env.make(0, 1 + i % 4, i < 4, 0, rand_range(1, 400), 2));
      env.wait_done();
      env.idle(100);
      if (env.sb.drops[0] == 0) tb_error("trunc: no report was dropped, truncation was never reached");
      $display("trunc: %0d of %0d reports dropped", env.sb.drops[0], env.sb.model_reports[0]);
      for (int t = 0; t < 4; t++) env.check_counters(t);
    endtask
  endclass

  // STALL ON A FULL RING BESIDE TENANTS THAT KEEP RUNNING
  class test_stall_many extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      bring_up();
      set = fixed_set('{"a"}, 221);
      c.ring_log2 = 4;
      tenant(0, set, c);
      for (int t = 1; t < Tenants && t < 8; t++) tenant(t, random_set(15, 220 + t));
      env.sb.ring[0].drain = 0;
      for (int i = 0; i < 4; i++) env.send(env.make(0, 1 + i % 2, i < 2, 0, 300, 1));
      for (int i = 0; i < 140; i++) begin
        int t = 1 + i % (Tenants < 8 ? Tenants - 1 : 7);
        env.send(env.make(t, 20 + t, i < 7, 0, rand_range(1, 400)));
      end
      for (int t = 1; t < Tenants && t < 8; t++) env.wait_tenant(t);
      env.idle(3000);
      if (env.sb.ring[0].head != 16) tb_error($sformatf("stall: %0d entries written to a 16-entry ring", env.sb.ring[0].head));
      if (env.sb.expected[0].size() == 0) tb_error("stall: tenant 0 completed with a full ring");
      if (env.sb.drops[0] != 0) tb_error("stall: reports dropped in stall mode");
      env.sb.ring[0].drain = 1;
    endtask
  endclass

  // A HELD TENANT ON EVERY LANE BESIDE A FREE ONE
  // Tenant 0 matches on every byte and is held on a 16-entry ring that
  // software leaves alone, with stopped contexts on every lane. Tenant 1
  // sends the same segments twice on new flows, first alone and then beside
  // the held tenant. Each record of the second run must leave within twice
  // the slowest of the first plus 1,000 cycles, and so must the run.
  class test_stall_shared extends imd_top_test;
    imd_segment proto[$];

    function new(imd_env env);
      super.new(env);
    endfunction

    // One run of tenant 1's segments on flows from first_flow, with its
    // slowest record after the last beat and its length, in cycles
    task run_free(int first_flow, output longint worst, output longint span);
      imd_segment sent[$];
      longint start = env.cycle;
      foreach (proto[i]) begin
        imd_segment s = new(1, first_flow + i % 6, i < 6, 0);
        s.data = proto[i].data;
        env.send(s);
        sent.push_back(s);
      end
      env.wait_tenant(1);
      span = env.cycle - start;
      worst = 0;
      foreach (sent[i])
        if (sent[i].rec != null && (sent[i].rec.done - sent[i].rec.last_beat) / 10 > worst)
          worst = (sent[i].rec.done - sent[i].rec.last_beat) / 10;
    endtask

    task body();
      imd_tenant_cfg c[2];
      longint worst_alone, span_alone, worst_shared, span_shared;
      int waited = 0;
      int free_set;
      bring_up();
      set = fixed_set('{"a"}, 231);
      free_set = fixed_set('{"ab", "ba", "cd", "dc"}, 232);
      foreach (c[t]) begin
        c[t] = new();
        c[t].ctx_min = 4;
        c[t].ctx_max = 24;
        c[t].blk_floor = 80;
        c[t].blk_cap = 160;
        c[t].piece_floor = 48;
        c[t].piece_cap = 96;
      end
      c[0].ring_log2 = 4;
      c[1].ring_log2 = 12;
      tenant(0, set, c[0]);
      tenant(1, free_set, c[1]);
      for (int i = 0; i < 24; i++) proto.push_back(env.make(1, 0, 0, 0, rand_range(200, 600), 4));
      run_free(10, worst_alone, span_alone);

      // tenant 0 stops on every lane
      env.sb.ring[0].drain = 0;
      for (int i = 0; i < 8; i++) env.send(env.make(0, 1 + i, 1, 0, 600, 1));
      while ((lanes_held(0) < ImdCfg.NumLanes || env.sb.ring[0].head < 16 || env.seg.pending() > 0) && waited++ < 40000)
        @(posedge env.vif.clk);
      env.idle(500);
      if (lanes_held(0) < ImdCfg.NumLanes || env.sb.ring[0].head != 16)
        tb_error($sformatf("stall shared: tenant 0 holds contexts on %0d of %0d lanes with %0d of 16 entries written",
                           lanes_held(0), ImdCfg.NumLanes, env.sb.ring[0].head));
      run_free(20, worst_shared, span_shared);
      $display("stall shared: tenant 1 alone, slowest record %0d cycles, run %0d cycles; beside the held tenant on %0d lanes, %0d and %0d",
               worst_alone, span_alone, lanes_held(0), worst_shared, span_shared);
      if (worst_shared > 2 * worst_alone + 1000 || span_shared > 2 * span_alone + 1000)
        tb_error($sformatf("stall shared: tenant 1's slowest record took %0d cycles and its run %0d beside the held tenant, bound %0d and %0d",
                           worst_shared, span_shared, 2 * worst_alone + 1000, 2 * span_alone + 1000));
      if (env.sb.ring[0].head != 16 || env.sb.expected[0].size() == 0)
        tb_error("stall shared: tenant 0 was not held throughout");
      env.sb.ring[0].drain = 1;
      env.wait_done();
      if (env.sb.drops[0] != 0 || env.sb.drops[1] != 0) tb_error("stall shared: reports dropped in stall mode");
      for (int t = 0; t < 2; t++) env.check_counters(t);
    endtask
  endclass

  // ONE TENANT OVERLOADS BLOCKS AND RECORDS, THE OTHERS STAY IN THEIR FLOORS
  class test_overload extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int set1;
      bring_up();
      set = fixed_set('{"a"}, 231);
      set1 = random_set(20, 232);
      c.ring_log2 = 4;
      c.rec_floor = 4;
      c.blk_floor = 8;
      c.piece_floor = 4;
      tenant(0, set, c);
      for (int t = 1; t < Tenants && t < 8; t++) tenant(t, set1);

      // Tenant 0 waits on a full ring in stall mode, so its blocks and
      // records stay taken. Its refusals are not predicted, the others'
      // records must all be StOk.
      env.sb.loose[0] = 1;
      imd_model_tenant(0, 1, 0, c.flow_max, 1 << 20, 1 << 20);
      env.sb.ring[0].drain = 0;
      fork
        for (int i = 0; i < 150; i++) env.send(env.make(0, 1 + i % 50, 1, 1, rand_range(64, 3000), 2));
      join_none
      for (int i = 0; i < 210; i++) begin
        int t = 1 + i % (Tenants < 8 ? Tenants - 1 : 7);
        env.send(env.make(t, 100 + t, i < 7, 0, rand_range(1, 500)));
      end
      for (int t = 1; t < Tenants && t < 8; t++) env.wait_tenant(t);

      // A record of tenant 0 carries the count of its segments refused
      // without one, so short segments follow until every segment is
      // accounted for.
      env.sb.ring[0].drain = 1;
      for (int tries = 0; tries < 20 && env.sb.expected[0].size() > 0; tries++) begin
        env.send(env.make(0, 60, 1, 1, 10, 2));
        for (int i = 0; i < 20000 && env.sb.expected[0].size() > 0; i++) @(posedge env.vif.clk);
      end
      env.wait_done();
      if (env.sb.loose_refused[0] == 0) tb_error("overload: tenant 0 was never refused, the overload was not reached");
      $display("overload: tenant 0 refused %0d times", env.sb.loose_refused[0]);
      for (int t = 1; t < Tenants && t < 8; t++) env.check_counters(t);
    endtask
  endclass

  // CHAINS OF SINGLE-CHILD STATES
  // The builder puts these in path-compressed nodes: a 64-byte chain with
  // outputs on its first, a middle and its last state, failures of each code,
  // mismatches at every position and pieces ending inside the chain.
  class test_path extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      string chain = "";
      imd_segment seg;
      env.paths = 1;
      bring_up();
      for (int i = 0; i < 64; i++) chain = {chain, string'(8'("!" + i))};
      set = env.new_set();
      env.add_pattern(set, chain, 301);
      env.add_pattern(set, chain.substr(0, 0), 302);
      env.add_pattern(set, chain.substr(0, 35), 303);
      env.add_pattern(set, chain.substr(0, 36), 304);
      env.add_pattern(set, chain.substr(20, 45), 305);   // explicit failure targets
      env.add_pattern(set, chain.substr(40, 40), 306);   // a depth-1 failure target
      env.add_pattern(set, chain.substr(50, 52), 307);
      env.build(set);
      tenant(0, set);

      // a mismatch at every position of the chain
      for (int i = 0; i < 64; i++) begin
        seg = env.text(0, 1 + i % 8, i < 8, 0, {chain.substr(0, i), "~"});
        env.send(seg);
      end

      // the chain across three segments, pieces ending inside it
      env.send(env.text(0, 20, 1, 0, {"~~", chain.substr(0, 9)}));
      env.send(env.text(0, 20, 0, 0, chain.substr(10, 40)));
      env.send(env.text(0, 20, 0, 0, {chain.substr(41, 63), chain.substr(0, 30)}));
      env.send(env.text(0, 20, 0, 1, {chain.substr(31, 63), "~"}));

      // 63 bytes deep and a byte no state continues with
      env.send(env.text(0, 21, 1, 0, {chain.substr(0, 62), "~", chain.substr(40, 40)}));

      // the full chain ending on the first owned byte of scan piece 1
      seg = env.make(0, 22, 1, 1, 1500, 4);
      for (int i = 0; i < 64; i++) seg.data[449 + i] = chain[i];
      env.send(seg);
      seg = env.make(0, 23, 1, 1, 1500, 4);
      for (int i = 0; i < 64; i++) seg.data[448 + i] = chain[i];
      env.send(seg);
      for (int i = 0; i < 40; i++) begin
        seg = env.make(0, 30 + i % 4, i < 4, 0, rand_range(1, 600), 4);
        for (int j = 0; j < seg.data.size(); j++) if (chance(50)) seg.data[j] = chain[$urandom % 64];
        env.send(seg);
      end
    endtask
  endclass

  // PER-TENANT COUNTERS AFTER REFUSALS, TRUNCATION, RING AND IMAGE ERRORS
  class test_counters extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      int bad;
      imd_segment trig;
      bring_up();
      set = random_set(25, 401, 8, 3);
      for (int t = 0; t < 3; t++) tenant(t, set);
      c.trunc = 1;
      c.ring_log2 = 4;
      tenant(3, set, c);
      bad = random_set(25, 402, 8, 3);
      trig = corrupt(bad, BadKind, 7, 4);
      tenant(4, bad);
      env.drain_delay_max = 1000;

      env.axi.wr_err_lo = env.sb.ring[2].base;
      env.axi.wr_err_hi = env.sb.ring[2].base + 16 * env.sb.ring[2].size();
      env.axi.wr_err_count = 1;
      // The model stops tenant 4 as the trigger is sent, so its next segment
      // must not be admitted before a lane has found the damage.
      if (trig.data.size() > 0) begin
        env.send(trig);
        env.wait_tenant(4);
      end
      for (int i = 0; i < 300; i++) begin
        int t = $urandom % 5;
        int flow = 50 * t + $urandom % 5;
        imd_segment seg = env.make(t, flow, i < 25 || chance(5), chance(5), chance(3) ? 9300 : rand_range(0, 300), 3);
        seg.bad_keep = seg.data.size() > 0 && chance(3);
        env.send(seg);
      end
      env.wait_done();
      env.idle(100);
      for (int t = 0; t < 5; t++) env.check_counters(t);
      if (!env.sb.ring[2].err) tb_error("counters: the ring error was never injected");
      if (!imd_model_stopped(4)) tb_error("counters: the malformed image was never reached");
    endtask
  endclass

  // INTERRUPT CAUSES
  // Each cause is raised by its event, seen on irq_o only while enabled,
  // and cleared by writing one.
  class test_irq extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task expect_cause(int cause, string what);
      logic [31:0] status;
      env.idle(4);
      env.apb.read(RegIrqStatus, status);
      if (!status[cause]) tb_error($sformatf("irq: %s did not raise cause %0d, status 0x%0x", what, cause, status));
      if (env.vif.irq) tb_error($sformatf("irq: irq_o high with every cause masked after %s", what));
      env.apb.write(RegIrqEnable, 32'(1) << cause);
      env.idle(2);
      if (!env.vif.irq) tb_error($sformatf("irq: irq_o low with cause %0d enabled after %s", cause, what));
      env.apb.write(RegIrqStatus, 32'(1) << cause);
      env.idle(2);
      env.apb.read(RegIrqStatus, status);
      if (status[cause]) tb_error($sformatf("irq: cause %0d still set after its write of one", cause));
      if (env.vif.irq) tb_error($sformatf("irq: irq_o high after cause %0d was cleared", cause));
      env.apb.write(RegIrqEnable, 0);
      env.apb.write(RegIrqStatus, 32'hF);
    endtask

    task body();
      int bad, set1;
      logic [31:0] status;
      imd_segment trig;
      bring_up();
      env.apb.read(RegIrqStatus, status);
      if (status != 0) tb_error($sformatf("irq: RegIrqStatus 0x%0x after reset", status));
      set = random_set(20, 501);
      set1 = random_set(20, 502);

      // command done
      tenant(0, set);
      expect_cause(IrqCmdDone, "a load");

      // tenant stopped
      bad = random_set(25, 503);
      trig = corrupt(bad, BadFailDeeper, 9, 1);
      tenant(1, bad);
      env.apb.write(RegIrqStatus, 32'hF);
      env.send(trig);
      env.wait_done();
      expect_cause(IrqStopped, "a malformed image");

      // ring error
      env.axi.wr_err_lo = env.sb.ring[0].base;
      env.axi.wr_err_hi = env.sb.ring[0].base + 16 * env.sb.ring[0].size();
      env.axi.wr_err_count = 1;
      for (int i = 0; i < 20 && !env.sb.ring[0].err; i++) begin
        env.send(env.make(0, 2, i == 0, 0, 200, 4));
        env.wait_done();
      end
      expect_cause(IrqRingErr, "a ring write error");

      // slot freed: the old slot has no pinned flow when the new one activates
      env.load(2, 0, set, alloc(env.set_lines[set]));
      env.activate(2, 0);
      env.load(2, 1, set1, alloc(env.set_lines[set1]));
      env.apb.write(RegIrqStatus, 32'hF);
      env.activate(2, 1);
      expect_cause(IrqSlotFree, "an activate");
    endtask
  endclass

`include "imd_tb_tests_cover.sv"
`include "dv/tb/imd_tb_tests_report.sv"
`include "imd_tb_tests_image.sv"
`include "imd_tb_tests_tail.sv"
`include "dv/top/imd_tb_tests_reset_offers.sv"
`include "dv/top/imd_tb_tests_reset_hold.sv"
`include "dv/top/imd_tb_tests_bad_deep.sv"
`include "dv/top/imd_tb_tests_odd_fields.sv"
`include "dv/top/imd_tb_tests_stream.sv"
`include "dv/top/imd_tb_tests_stream_mixed.sv"
`include "dv/top/imd_tb_tests_stream_drain.sv"
`include "dv/top/imd_tb_tests_long_member.sv"
`include "dv/top/imd_tb_tests_count_exact.sv"
`include "dv/top/imd_tb_tests_iso_long.sv"
`include "dv/top/imd_tb_tests_iso_feed.sv"
`include "dv/top/imd_tb_tests_iso_turns.sv"
`include "dv/top/imd_tb_tests_report_share.sv"
`include "dv/top/imd_tb_tests_throughput_random.sv"
`include "dv/top/imd_tb_tests_floor_change.sv"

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
      "path_loops": begin test_path_loops t = new(env); test = t; end
      "axi_err": begin test_axi_err t = new(env); test = t; end
      "rec_cap": begin test_rec_cap t = new(env); test = t; end
      "overlap": begin test_overlap t = new(env); test = t; end
      "slow_b": begin test_slow_b t = new(env); test = t; end
      "reset": begin test_reset t = new(env); test = t; end
      "long": begin test_long t = new(env); test = t; end
      "random": begin test_random t = new(env); test = t; end
      "full_smoke": begin test_full_smoke t = new(env); test = t; end
      "perf": begin test_perf t = new(env); test = t; end
      "swap": begin test_swap t = new(env); test = t; end
      "bridge_block": begin test_bridge_block t = new(env); test = t; end
      "bridge_slot": begin test_bridge_slot t = new(env); test = t; end
      "epoch_random": begin test_epoch_random t = new(env); test = t; end
      "attach": begin test_attach t = new(env); test = t; end
      "drain": begin test_drain t = new(env); test = t; end
      "epoch_wrap": begin test_epoch_wrap t = new(env); test = t; end
      "migrate_err": begin test_migrate_err t = new(env); test = t; end
      "trunc": begin test_trunc t = new(env); test = t; end
      "stall_many": begin test_stall_many t = new(env); test = t; end
      "stall_shared": begin test_stall_shared t = new(env); test = t; end
      "overload": begin test_overload t = new(env); test = t; end
      "path": begin test_path t = new(env); test = t; end
      "counters": begin test_counters t = new(env); test = t; end
      "irq": begin test_irq t = new(env); test = t; end
      "block_reset": begin test_block_reset t = new(env); test = t; end
      "tenant_reset": begin test_tenant_reset t = new(env); test = t; end
      "tenant_reset_drops": begin test_tenant_reset_drops t = new(env); test = t; end
      "reset_old_tail": begin test_reset_old_tail t = new(env); test = t; end
      "reset_offers": begin test_reset_offers t = new(env); test = t; end
      "reset_straddle_flow": begin test_reset_straddle_flow t = new(env); test = t; end
      "reset_gen_wrap": begin test_reset_gen_wrap t = new(env); test = t; end
      "reset_tail_hold": begin test_reset_tail_hold t = new(env); test = t; end
      "head_wrap": begin test_head_wrap t = new(env); test = t; end
      "two_live": begin test_two_live t = new(env); test = t; end
      "refusals": begin test_refusals t = new(env); test = t; end
      "stall_flood": begin test_stall_flood t = new(env); test = t; end
      "trunc_lists": begin test_trunc_lists t = new(env); test = t; end
      "trunc_in_flight": begin test_trunc_in_flight t = new(env); test = t; end
      "ring_fail": begin test_ring_fail t = new(env); test = t; end
      "ring_fail_mid": begin test_ring_fail_mid t = new(env); test = t; end
      "bridge_pieces": begin test_bridge_pieces t = new(env); test = t; end
      "latency_ring_fail": begin test_latency_ring_fail t = new(env); test = t; end
      "bad_tag": begin test_bad_slot t = new(env, BadPathTag); test = t; end
      "bad_run": begin test_bad_slot t = new(env, BadPathRun); test = t; end
      "bad_slot_deeper": begin test_bad_slot t = new(env, BadSlotDeeper); test = t; end
      "bad_slot_range": begin test_bad_slot t = new(env, BadSlotRange); test = t; end
      "bad_slot_kind": begin test_bad_slot t = new(env, BadSlotKind); test = t; end
      "bad_deep_bitmap": begin test_bad_deep_bitmap t = new(env); test = t; end
      "image_odd_fields": begin test_image_odd_fields t = new(env); test = t; end
      "stream_rate": begin test_stream_rate t = new(env); test = t; end
      "stream_mixed": begin test_stream_mixed t = new(env); test = t; end
      "stream_drain": begin test_stream_drain t = new(env); test = t; end
      "long_member": begin test_long_member t = new(env); test = t; end
      "count_exact": begin test_count_exact t = new(env); test = t; end
      "isolation_long": begin test_isolation_long t = new(env); test = t; end
      "isolation_long_feed": begin test_isolation_long_feed t = new(env); test = t; end
      "isolation_long_turns": begin test_isolation_long_turns t = new(env); test = t; end
      "report_share": begin test_report_share t = new(env); test = t; end
      "throughput_random": begin test_throughput_random t = new(env); test = t; end
      "floor_change": begin test_floor_change t = new(env); test = t; end
      "two_images": begin test_two_images t = new(env); test = t; end
      "byte_reads": begin test_byte_reads t = new(env); test = t; end
      "overlap_image": begin test_overlap_image t = new(env); test = t; end
      "span_image": begin test_span_image t = new(env); test = t; end
      "deep_image": begin test_deep_image t = new(env); test = t; end
      "swap_image": begin test_swap_image t = new(env); test = t; end
      "path_loops_image": begin test_path_loops_image t = new(env); test = t; end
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
