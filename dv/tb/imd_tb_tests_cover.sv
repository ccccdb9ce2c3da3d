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

  // TENANT RESET WHILE ITS REPORTS WAIT ON A FULL RING
  // Tenant 0 stalls on a full ring that software leaves alone, tenant 1
  // keeps write bursts waiting on slow B responses, and the reset of tenant 0
  // ends with a segment, an APB read, a B response and a ready completion
  // sink in the first cycle after irq_o rises. Tenant 0 has no burst in
  // flight, so no entry lands after its head returns to zero.
  class test_tenant_reset extends imd_top_test;
    imd_segment sent[$];  // every segment of tenant 0

    function new(imd_env env);
      super.new(env);
    endfunction

    task send0(imd_segment s);
      env.send(s);
      sent.push_back(s);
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

    task reset_at_end(int t);
      logic [31:0] data;
      imd_segment s = env.make(t, 9, 1, 0, 48, 2);

      // Reports still queued at the reset are dropped, so the records in
      // flight keep only the sum of written and dropped reports, checked at
      // the end. Their heads count from before the reset, so their head
      // check is skipped.
      foreach (env.sb.expected[t][i]) begin
        env.sb.expected[t][i].exact = 0;
        env.sb.expected[t][i].skip_head = 1;
      end
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.cpl.ready_pct = 100;
      env.apb.write(RegIrqStatus, 32'hF);
      env.apb.write(RegIrqEnable, 32'h1);
      imd_model_reset_tenant(t);
      env.apb.write(RegCmd, {15'h0, 1'b0, 2'h0, 6'(t), 5'h0, CmdReset});
      // The inner fork keeps disable fork away from the environment's own
      // threads, which are children of this process as well.
      fork
        begin
          fork
            @(posedge env.vif.irq);
            begin
              env.idle(20000);
              tb_error("tenant reset: irq_o never rose on the command-done cause");
              env.finish();
            end
          join_any
          disable fork;
        end
      join
      env.sb.ring[t].head = 0;
      env.sb.ring[t].tail = 0;

      // first cycle after the end
      fork
        if (!$test$plusargs("NO_EARLY_B")) present_b();
        send0(s);
        env.apb.read(RegCmdStatus, data);
      join
      if (data[0] || data[7:4] != CmdOk) tb_error($sformatf("tenant reset: RegCmdStatus 0x%0x when irq_o rose", data));
      env.apb.write(RegIrqStatus, 32'h1);
      env.apb.write(RegIrqEnable, 32'h0);
      env.apb.write(env.apb.treg(t, RegTRingTail), 0);
      env.seg.gap_pct = 20;
      env.seg.seg_gap_max = 4;
      env.cpl.ready_pct = 70;
    endtask

    task body();
      imd_tenant_cfg c = new();
      int other;
      int waited = 0;
      int model_total = 0;
      bring_up();
      set = env.new_set();
      env.add_pattern(set, "a", 91);
      env.add_pattern(set, "ab", 92);
      env.build(set);
      other = random_set(20, 62);
      c.ring_log2 = 4;
      tenant(0, set, c);
      tenant(1, other);

      // Pieces in flight at the reset still write their later reports, with
      // the sequence numbers of before the reset. Sixteen segments ahead keep
      // those numbers apart from the eleven that follow the reset.
      for (int i = 0; i < 16; i++) send0(env.make(0, 2, i == 0, 0, 8, 2));
      env.wait_done();
      env.sb.ring[0].drain = 0;

      // tenant 0 fills its ring and holds the rest of its reports
      for (int i = 0; i < 4; i++) send0(env.make(0, 1, i == 0, 0, 120, 2));
      while (env.sb.ring[0].head < 16 && waited++ < 20000) @(posedge env.vif.clk);
      env.idle(300);
      if (env.sb.expected[0].size() == 0) tb_error("tenant reset: tenant 0 has no segment in flight");
      else if (env.sb.expected[0][0].seq < 11)
        tb_error($sformatf("tenant reset: seq %0d in flight at the reset would meet the numbers after it", env.sb.expected[0][0].seq));

      // tenant 1 writes reports whose B responses wait
      env.axi.b_lat_min = 300;
      env.axi.b_lat_max = 600;
      for (int i = 0; i < 12; i++) env.send(env.make(1, 18 + i % 3, i < 3, 0, rand_range(300, 600)));
      waited = 0;
      while ((env.axi.b_q.size() == 0 || env.seg.pending() > 0) && waited++ < 20000) @(posedge env.vif.clk);

      reset_at_end(0);

      // tenant 0 drains its ring from head 0 once its earlier records left
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;
      env.sb.ring[0].drain = 1;
      waited = 0;
      while (env.sb.expected[0].size() > 0 && env.sb.expected[0][0] != sent[$].rec && waited++ < 50000)
        @(posedge env.vif.clk);
      for (int i = 0; i < 20; i++) begin
        imd_segment s = env.make(i % 2, 9 + 16 * (i % 2), i == 1, 0, rand_range(1, 300));
        if (i % 2 == 0) send0(s);
        else env.send(s);
      end
      env.wait_done();
      foreach (sent[i]) if (sent[i].rec != null) model_total += sent[i].rec.n_reports;
      if (env.sb.reports_written[0] + env.sb.drops[0] != model_total)
        tb_error($sformatf("tenant reset: tenant 0 wrote %0d and dropped %0d reports, model %0d",
                           env.sb.reports_written[0], env.sb.drops[0], model_total));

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
