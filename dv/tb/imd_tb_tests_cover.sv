  // BLOCK RESET WHILE SEGMENTS STREAM AND BURSTS ARE OUTSTANDING
  class test_block_reset extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    task traffic(int segments);
      for (int i = 0; i < segments; i++)
        env.send(env.make(i % 3, 1 + i % 4, i < 12, 0, rand_range(1, 900)));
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
      for (int t = 0; t < 3; t++) tenant(t, set);
      traffic(30);
    endtask
  endclass

  // TENANT RESET WHILE ITS REPORTS WAIT ON A FULL RING
  // Tenant 0 stalls on a full ring that software leaves alone, tenant 1
  // keeps writing reports with its B responses held back, and the reset of
  // tenant 0 ends with a segment, an APB read, a B response and a ready
  // completion sink in the first cycle after irq_o rises.
  class test_tenant_reset extends imd_top_test;
    function new(imd_env env);
      super.new(env);
    endfunction

    // Present the oldest held B response now, as the slave would at its next edge
    task present_b();
      axi_rsp_t rsp = env.vif.axi_rsp;
      if (env.axi.b_q.size() == 0) begin
        tb_error("tenant reset: no write burst waits for its B response");
        return;
      end
      rsp.b_valid = 1'b1;
      rsp.b.id = AxiIdRing;
      rsp.b.resp = env.axi.b_q[0].err ? 2'b10 : 2'b00;
      env.vif.axi_rsp <= rsp;
    endtask

    task reset_at_end(int t);
      logic [31:0] data;
      imd_segment s = env.make(t, 9, 1, 0, 48, 2);
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.cpl.ready_pct = 100;
      env.apb.write(RegIrqEnable, 32'h1);
      imd_model_reset_tenant(t);
      env.apb.write(RegCmd, {15'h0, 1'b0, 2'h0, 6'(t), 5'h0, CmdReset});
      @(posedge env.vif.irq);
      fork
        present_b();
        env.send(s);
        env.apb.read(RegCmdStatus, data);
      join
      if (data[0] || data[7:4] != CmdOk) tb_error($sformatf("tenant reset: RegCmdStatus 0x%0x when irq_o rose", data));
      env.apb.write(RegIrqStatus, 32'h1);
      env.apb.write(RegIrqEnable, 32'h0);
      env.sb.ring[t].head = 0;
      env.sb.ring[t].tail = 0;
      env.sb.ring[t].err = 0;
      env.apb.write(env.apb.treg(t, RegTRingTail), 0);
      env.seg.gap_pct = 20;
      env.seg.seg_gap_max = 4;
      env.cpl.ready_pct = 70;
    endtask

    task body();
      imd_tenant_cfg c = new();
      int other;
      int waited = 0;
      bring_up();
      set = env.new_set();
      env.add_pattern(set, "a", 91);
      env.add_pattern(set, "ab", 92);
      env.build(set);
      other = random_set(20, 62);
      c.ring_log2 = 4;
      tenant(0, set, c);
      tenant(1, other);
      tenant(2, other);
      env.sb.ring[0].drain = 0;

      // tenant 0 fills its ring and holds the rest of its reports
      for (int i = 0; i < 4; i++) env.send(env.make(0, 1, i == 0, 0, 120, 2));
      while (env.sb.ring[0].head < 16 && waited++ < 20000) @(posedge env.vif.clk);
      env.idle(300);
      if (env.sb.expected[0].size() == 0) tb_error("tenant reset: tenant 0 has no segment in flight");

      // tenant 1 writes reports whose B responses wait
      env.axi.b_lat_min = 1000000;
      env.axi.b_lat_max = 1000000;
      for (int i = 0; i < 12; i++) env.send(env.make(1, 2 + i % 3, i < 3, 0, rand_range(100, 300)));
      waited = 0;
      while ((env.axi.b_q.size() == 0 || env.seg.pending() > 0) && waited++ < 20000) @(posedge env.vif.clk);

      reset_at_end(0);

      // B responses flow again, tenant 0 drains its ring from head 0
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;
      foreach (env.axi.b_due[i]) env.axi.b_due[i] = env.cycle + 1;
      env.sb.ring[0].drain = 1;
      for (int i = 0; i < 20; i++) env.send(env.make(i % 3, 9 + 2 * (i % 3), 0, 0, rand_range(1, 300)));
      env.wait_done();

      // a second reset of tenant 2 alone while its segments are in flight
      for (int i = 0; i < 16; i++) env.send(env.make(2, 20 + i % 4, i < 4, 0, rand_range(200, 600)));
      while (env.seg.pending() > 8) @(posedge env.vif.clk);
      env.tenant_reset(2);
      for (int i = 0; i < 8; i++) env.send(env.make(2, 30 + i % 2, i < 2, 0, rand_range(1, 300)));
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
      for (int i = 0; i < count; i++) env.send(env.make(i % 2, 1 + i % 3, 0, 0, rand_range(1, 400)));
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
        env.send(env.make(1, f, 1, 0, 40));
      end

      // slot 1 ready beside active slot 0
      base1 = alloc(env.set_lines[other]);
      env.load(0, 1, other, base1);
      traffic(10);
      env.load(0, 1, set, alloc(env.set_lines[set]));
      traffic(10);
      env.attach(0, 1, 1, 0);
      traffic(10);
      env.tenant_reset(0);
      for (int f = 1; f <= 3; f++) env.send(env.make(0, f, 1, 0, 40));
      traffic(10);
      env.activate(0, 1);
      traffic(10);

      // slot 0 drains to free, is loaded again and drained while slot 1 is active
      env.drain(0, 0);
      wait_slot_free(0, 0, "two live");
      env.load(0, 0, set, alloc(env.set_lines[set]));
      traffic(10);
      env.drain(0, 0);
      traffic(10);
    endtask
  endclass
