  // REPORT SHARES OF TENANTS THAT SHARE EVERY LANE
  // Three stall-mode tenants match four IDs inline on every byte, each
  // with up to 24 segments on flows of their own, so every lane holds
  // contexts of all three and every context offers four reports per byte.
  // Software returns ring credit every 20 to 60 cycles, so no queue reaches
  // the hold level and the report quanta alone divide the report path.
  class test_report_share extends imd_top_test;
    localparam int Active = 3;
    localparam int InFlight = 24;
    localparam int FlowsEach = 256;
    int quantum[Active] = '{32, 16, 8};
    bit stop;
    longint cyc_start, cyc_end;
    longint cnt_start[Active], cnt_end[Active];
    longint spread;  // window cycles with contexts of every tenant on every lane

    function new(imd_env env);
      super.new(env);
    endfunction

    task backlog(int t);
      for (int n = 0; !stop; n++) begin
        imd_segment s = new(t, FlowsEach * t + n % FlowsEach, 1, 1);
        while (env.sb.expected[t].size() >= InFlight && !stop) @(posedge env.vif.clk);
        if (stop) break;
        repeat (rand_range(256, 512)) s.data.push_back("a");
        env.send(s);
      end
    endtask

    task watch_lanes();
      while (!stop) begin
        bit all = 1;
        @(posedge env.vif.clk);
        for (int t = 0; t < Active; t++) if (lanes_held(t) != ImdCfg.NumLanes) all = 0;
        spread += all;
      end
    endtask

    task sample(ref longint cyc, ref longint cnt[Active]);
      cyc = env.cycle;
      for (int t = 0; t < Active; t++) env.apb.read_counter(t, CntReports, cnt[t]);
    endtask

    task body();
      int window = 20000;
      int sum = 0;
      longint total = 0;
      real worst = 1.0e9;
      void'($value$plusargs("WINDOW=%d", window));
      bring_up();
      env.axi.aw_ready_pct = 100;
      env.axi.w_ready_pct = 100;
      env.axi.b_lat_max = 4;
      env.cpl.ready_pct = 100;
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.drain_delay_max = 60;
      set = fixed_set('{"a", "a", "a", "a"}, 701);
      if (imd_ref_set_count(set, 2) != 0) tb_error("report share: the IDs of a are not all inline");

      // Floors of a quarter of each kind, a quarter in the pools, and
      // nothing for the idle tenants
      for (int t = Active; t < Tenants; t++) begin
        env.apb.write(env.apb.treg(t, RegTCtxLimits), 0);
        env.apb.write(env.apb.treg(t, RegTBlkLimits), 0);
        env.apb.write(env.apb.treg(t, RegTRecLimits), 0);
        env.apb.write(env.apb.treg(t, RegTPieceLimits), 0);
        imd_model_tenant(t, 0, 0, 0, 0, 0);
      end
      env.blk_shared = ImdCfg.NumBlocks / 4;
      env.rec_shared = ImdCfg.NumRecords / 4;
      env.piece_shared = ImdCfg.NumPieces / 4;
      env.global_setup();
      for (int t = 0; t < Active; t++) begin
        imd_tenant_cfg c = new();
        c.rpt_quantum = quantum[t];
        c.ctx_min = 8;
        c.ctx_max = 16;
        c.blk_floor = ImdCfg.NumBlocks / 4;
        c.blk_cap = ImdCfg.NumBlocks / 2;
        c.rec_floor = ImdCfg.NumRecords / 4;
        c.rec_cap = ImdCfg.NumRecords / 2;
        c.piece_floor = ImdCfg.NumPieces / 4;
        c.piece_cap = ImdCfg.NumPieces / 2;
        c.ring_log2 = 15;
        tenant(t, set, c);
        sum += quantum[t];
      end
      env.held_by_release = 1;

      for (int t = 0; t < Active; t++) begin
        automatic int tt = t;
        fork
          backlog(tt);
        join_none
      end
      env.idle(6000);
      sample(cyc_start, cnt_start);
      fork
        watch_lanes();
      join_none
      env.idle(window);
      sample(cyc_end, cnt_end);
      stop = 1;

      for (int t = 0; t < Active; t++) total += cnt_end[t] - cnt_start[t];
      for (int t = 0; t < Active; t++) begin
        real share = real'(total) * real'(quantum[t]) / real'(sum);
        real ratio = real'(cnt_end[t] - cnt_start[t]) / share;
        $display("report share: tenant %0d quantum %0d reports %0d share %0.0f ratio %0.3f", t, quantum[t],
                 cnt_end[t] - cnt_start[t], share, ratio);
        if (ratio < worst) worst = ratio;
      end
      $display("report share: lowest share %0.1f%% (target 90%%), %0.3f reports per cycle, every tenant on every lane in %0.1f%% of the cycles",
               100.0 * worst, real'(total) / real'(cyc_end - cyc_start), 100.0 * real'(spread) / real'(cyc_end - cyc_start));
      if (worst < 0.9) tb_error($sformatf("report share: a tenant got %0.1f%% of its weighted share of reports", 100.0 * worst));

      env.wait_done();
      env.idle(100);
      for (int t = 0; t < Active; t++) env.check_counters(t);
    endtask
  endclass
