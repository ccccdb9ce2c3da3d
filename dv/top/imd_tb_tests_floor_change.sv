  // RECORD FLOORS WRITTEN WHILE RECORDS ARE HELD
  // With the completion stream stopped, tenant 0 holds four records while
  // its record floor is raised, and after a block reset while it is
  // lowered. The model charges the pool with the records each tenant holds
  // above its floor as the floor stands, so tenant 1 must find the pool
  // whole once the records have left, and short by the records held above
  // a lowered floor while they are held.
  class test_floor_change extends imd_top_test;
    localparam int Cap = 8;
    localparam int Held = 4;
    localparam int Settle = 50;  // cycles for a first beat's admission or a record's return

    function new(imd_env env);
      super.new(env);
    endfunction

    task rec_limits(int t, int floor);
      env.apb.write(env.apb.treg(t, RegTRecLimits), {5'h0, 11'(Cap), 5'h0, 11'(floor)});
      imd_model_tenant(t, 1, 0, default_cfg().flow_max, floor, Cap);
    endtask

    // A block reset, which restarts the counters too, then tenants 0 and 1
    // on the same set with record floors floor0 and 0 and caps of Cap
    task start(int floor0, int shared);
      imd_tenant_cfg c = new();
      env.reset_assert();
      env.reset_release();
      next_base = 0;
      for (int t = 0; t < 2; t++) begin
        rm_reads[t] = 0;
        env.loads_ok[t] = 0;
        env.loads_err[t] = 0;
      end
      env.rec_shared = shared;
      env.wait_init();
      env.global_setup();
      c.rec_floor = floor0;
      c.rec_cap = Cap;
      tenant(0, set, c);
      c = new();
      c.rec_floor = 0;
      c.rec_cap = Cap;
      tenant(1, set, c);
    endtask

    // Short segments that open and close one flow, given to the model and
    // queued at once. Returns once every first beat has been admitted, with
    // the number that the model gives a record.
    task burst(int t, int flow, int count, output int recorded);
      imd_segment sent[$];
      recorded = 0;
      for (int i = 0; i < count; i++) begin
        imd_segment s = env.make(t, flow, 1, 1, rand_range(1, 15));
        env.send(s);
        sent.push_back(s);
      end
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.idle(Settle);
      foreach (sent[i]) recorded += sent[i].rec != null;
    endtask

    // Completion stream released until every record has left. A record
    // that the model expects and the design never sends ends the direction.
    task release_records(string step, output bit ok);
      int waited = 0;
      env.cpl.ready_pct = 100;
      while ((env.seg.pending() > 0 || env.sb.pending > 0) && waited++ < 5000) @(posedge env.vif.clk);
      ok = env.sb.pending == 0;
      if (!ok)
        tb_error($sformatf("floor change, %s: %0d records of tenant 0 and %0d of tenant 1 that the model expects never came",
                           step, env.sb.expected[0].size(), env.sb.expected[1].size()));
      env.idle(Settle);
      env.cpl.ready_pct = 0;
    endtask

    function void expect_count(string step, int recorded, int expected);
      if (recorded != expected)
        tb_error($sformatf("floor change, %s: the model gives %0d records, the rule of the pool %0d", step, recorded,
                           expected));
    endfunction

    // One record from the floor and three from the pool of 3. The floor
    // goes to 6 while they are held, so they return below it.
    task raised();
      int recorded;
      bit ok;
      start(1, 3);
      burst(0, 5, Held, recorded);
      expect_count("raised floor, tenant 0", recorded, Held);
      rec_limits(0, 6);
      release_records("raised floor, tenant 0", ok);
      if (!ok) return;
      rec_limits(0, 1);
      burst(1, 6, 5, recorded);
      expect_count("raised floor, tenant 1", recorded, 3);
      release_records("raised floor, tenant 1", ok);
      if (!ok) return;

      // The two refusals come in the unrec field of tenant 1's next record
      burst(1, 6, 1, recorded);
      release_records("raised floor, unrec", ok);
      if (!ok) return;
      env.check_counters(0);
      env.check_counters(1);
    endtask

    // Four records from a floor of 4, which then goes to 0. While they are
    // held they fill four of the pool's 6, so tenant 1 gets two.
    task lowered();
      int recorded;
      bit ok;
      start(Held, 6);
      burst(0, 5, Held, recorded);
      expect_count("lowered floor, tenant 0", recorded, Held);
      rec_limits(0, 0);
      burst(1, 6, 5, recorded);
      expect_count("lowered floor, tenant 1 beside held records", recorded, 2);
      release_records("lowered floor, records held above the floor", ok);
      if (!ok) return;

      // The pool is whole again: six of seven, then the refusal in unrec
      burst(1, 6, 7, recorded);
      expect_count("lowered floor, tenant 1 on the whole pool", recorded, 6);
      release_records("lowered floor, tenant 1", ok);
      if (!ok) return;
      burst(1, 6, 1, recorded);
      release_records("lowered floor, unrec", ok);
      if (!ok) return;
      env.check_counters(0);
      env.check_counters(1);
    endtask

    // Each direction starts from a block reset, so a pool that one of them
    // leaves short does not reach the other
    task body();
      set = random_set(10, 91);
      env.throttle = 0;
      env.cpl.ready_pct = 0;
      raised();
      lowered();
      env.cpl.ready_pct = 100;
      if (env.sb.pending > 0) env.finish();
    endtask
  endclass
