  // FLOORS WRITTEN WHILE UNITS ARE HELD
  // Tenant 0 holds four units of one kind while its floor of that kind is
  // raised, and after a block reset while it is lowered. Records are held
  // by a stopped completion stream. With +PIECES the kind is piece records,
  // which a piece holds until it gets a context. Each tenant then has one
  // context, which a first segment keeps, because software leaves the rings
  // full and the text reports eight IDs on every byte. The model charges the pool with
  // the units each tenant holds above its floor as the floor stands, so
  // tenant 1 must find the pool whole once the units are back, and short
  // by the units held above a lowered floor while they are held.
  class test_floor_change extends imd_top_test;
    localparam int Cap = 8;
    localparam int Held = 4;
    localparam int Settle = 50;  // cycles for a first beat's admission or a unit's return
    bit pieces = $test$plusargs("PIECES");
    string kind;
    longint counted[2];  // piece records returned and given back to the model
    bit blocked[2];      // the tenant's one context is held on its full ring

    function new(imd_env env);
      super.new(env);
      kind = pieces ? "piece records" : "records";
    endfunction

    task limits(int t, int floor);
      logic [31:0] value = {5'h0, 11'(Cap), 5'h0, 11'(floor)};
      if (pieces) begin
        env.apb.write(env.apb.treg(t, RegTPieceLimits), value);
        imd_model_piece_limits(t, floor, Cap);
      end else begin
        env.apb.write(env.apb.treg(t, RegTRecLimits), value);
        imd_model_tenant(t, 1, 0, default_cfg().flow_max, floor, Cap);
      end
    endtask

    // A block reset, which restarts the counters too, then tenants 0 and 1
    // on the same set with floors floor0 and 0 and caps of Cap
    task start(int floor0, int shared);
      env.reset_assert();
      env.reset_release();
      next_base = 0;
      for (int t = 0; t < 2; t++) begin
        rm_reads[t] = 0;
        env.loads_ok[t] = 0;
        env.loads_err[t] = 0;
        counted[t] = piece_returned[t];
        blocked[t] = 0;
      end
      if (pieces) env.piece_shared = shared;
      else env.rec_shared = shared;
      env.wait_init();
      env.global_setup();
      if (pieces) imd_model_pieces(1, shared);
      for (int t = 0; t < 2; t++) begin
        imd_tenant_cfg c = new();
        c.ring_log2 = 4;
        c.ctx_min = 1;
        c.ctx_max = 1;
        if (pieces) begin
          c.piece_floor = t == 0 ? floor0 : 0;
          c.piece_cap = Cap;
        end else begin
          c.rec_floor = t == 0 ? floor0 : 0;
          c.rec_cap = Cap;
        end
        tenant(t, set, c);
        if (pieces) imd_model_piece_limits(t, c.piece_floor, Cap);
      end
      hold(1);
    endtask

    task hold(bit on);
      if (pieces) for (int t = 0; t < 2; t++) env.sb.ring[t].drain = !on;
      else env.cpl.ready_pct = on ? 0 : 100;
    endtask

    function imd_segment run_of_a(int t, int flow, int len);
      imd_segment s = new(t, flow, 1, 1);
      repeat (len) s.data.push_back("a");
      return s;
    endfunction

    // A segment of 120 reports takes the tenant's one context and stays on
    // it, and its piece record comes back when the context is given
    task block(int t);
      int waited = 0;
      env.send(run_of_a(t, 7 + t, 15));
      while (piece_returned[t] == counted[t] && waited++ < 5000) @(posedge env.vif.clk);
      env.idle(Settle);
      if (piece_returned[t] != counted[t] + 1)
        tb_error($sformatf("floor change: tenant %0d returned %0d piece records for one segment", t,
                           piece_returned[t] - counted[t]));
      imd_model_piece_return(t, int'(piece_returned[t] - counted[t]));
      counted[t] = piece_returned[t];
      blocked[t] = 1;
    endtask

    // Short segments of "a" that open and close one flow, given to the
    // model and queued at once. Returns once every segment has been
    // admitted, with the number that the model gives the kind's units.
    task burst(int t, int flow, int count, output int granted);
      imd_segment sent[$];
      granted = 0;
      if (pieces && !blocked[t]) block(t);
      for (int i = 0; i < count; i++) begin
        imd_segment s = run_of_a(t, flow, rand_range(1, 15));
        env.send(s);
        sent.push_back(s);
      end
      while (env.seg.pending() > 0) @(posedge env.vif.clk);
      env.idle(Settle);
      foreach (sent[i]) granted += sent[i].rec != null && (!pieces || sent[i].rec.status == StOk);
    endtask

    // Units released until every record has left, and the piece records
    // the design returned given back to the model. A record that the model
    // expects and the design never sends ends the direction.
    task release_units(string step, output bit ok);
      int waited = 0;
      hold(0);
      while ((env.seg.pending() > 0 || env.sb.pending > 0) && waited++ < 20000) @(posedge env.vif.clk);
      ok = env.sb.pending == 0;
      if (!ok)
        tb_error($sformatf("floor change, %s: %0d records of tenant 0 and %0d of tenant 1 that the model expects never came",
                           step, env.sb.expected[0].size(), env.sb.expected[1].size()));
      env.idle(Settle);
      if (pieces) begin
        for (int t = 0; t < 2; t++) begin
          imd_model_piece_return(t, int'(piece_returned[t] - counted[t]));
          counted[t] = piece_returned[t];
          blocked[t] = 0;
        end
      end
      hold(1);
    endtask

    function void expect_count(string step, int granted, int expected);
      if (granted != expected)
        tb_error($sformatf("floor change, %s: the model grants %0d %s, the rule of the pool %0d", step, granted, kind,
                           expected));
    endfunction

    // Tenant 0 takes four units and must still hold them all when its
    // floor is written, or the test does not test the floor change
    task take_four(string step);
      int granted;
      burst(0, 5, Held, granted);
      expect_count(step, granted, Held);
      if (pieces && piece_returned[0] != counted[0])
        tb_error($sformatf("floor change, %s: %0d piece records came back while the context was held", step,
                           piece_returned[0] - counted[0]));
    endtask

    // One unit from the floor and three from the pool of 3. The floor goes
    // to 6 while they are held, so they return below it.
    task raised();
      int granted;
      bit ok;
      start(1, 3);
      take_four("raised floor, tenant 0");
      limits(0, 6);
      release_units("raised floor, tenant 0", ok);
      if (!ok) return;
      limits(0, 1);
      burst(1, 6, 5, granted);
      expect_count("raised floor, tenant 1", granted, 3);
      release_units("raised floor, tenant 1", ok);
      if (!ok) return;

      // Two records refused come in the unrec field of tenant 1's next one
      if (!pieces) begin
        burst(1, 6, 1, granted);
        release_units("raised floor, unrec", ok);
        if (!ok) return;
      end
      env.check_counters(0);
      env.check_counters(1);
    endtask

    // Four units from a floor of 4, which then goes to 0. While they are
    // held they fill four of the pool's 6, so tenant 1 gets two.
    task lowered();
      int granted;
      bit ok;
      start(Held, 6);
      take_four("lowered floor, tenant 0");
      limits(0, 0);
      burst(1, 6, 5, granted);
      expect_count("lowered floor, tenant 1 beside held units", granted, 2);
      release_units("lowered floor, units held above the floor", ok);
      if (!ok) return;

      // The pool is whole again: six of seven
      burst(1, 6, 7, granted);
      expect_count("lowered floor, tenant 1 on the whole pool", granted, 6);
      release_units("lowered floor, tenant 1", ok);
      if (!ok) return;
      if (!pieces) begin
        burst(1, 6, 1, granted);
        release_units("lowered floor, unrec", ok);
        if (!ok) return;
      end
      env.check_counters(0);
      env.check_counters(1);
    endtask

    // Each direction starts from a block reset, so a pool that one of them
    // leaves short does not reach the other
    task body();
      string ids[] = new[8];
      foreach (ids[i]) ids[i] = "a";
      set = fixed_set(ids, 901);
      env.throttle = 0;
      raised();
      lowered();
      hold(0);
      if (env.sb.pending > 0) env.finish();
    endtask
  endclass
