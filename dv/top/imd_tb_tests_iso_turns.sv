  // ISOLATION BESIDE LONG PIECES, TURN BY TURN
  // The tenants of test_isolation_long_feed fed in fixed turns. Turn n goes
  // to tenant n mod 4, and a turn that is not taken passes at once to the
  // next, so tenant 0 queues a segment on every fourth turn while it is
  // short of 128. Victims open each of their flows with their first segment
  // on it, inside the feed.
  class test_isolation_long_turns extends test_isolation_long_feed;
    localparam int AdvTurnFlowBase = 100;
    localparam int AdvTurnFlows = 4000;
    localparam int IdleCtxMax = 6;
    localparam int CountList = 2;    // kinds of imd_ref_set_count
    localparam int CountInline = 9;
    longint nobuf_start[64], nobuf_end[64];
    longint refused_start[64], refused_end[64];

    function new(imd_env env);
      super.new(env);
    endfunction

    // a to a^40 under six IDs each, with no ID inline, so that every
    // output reads its own list line first
    virtual function int long_pieces_set();
      int s = env.new_set();
      string a = "";
      void'(imd_ref_set_inline(s, 0));
      for (int k = 1; k <= AdvRuns; k++) begin
        a = {a, "a"};
        for (int i = 0; i < AdvIds; i++) env.add_pattern(s, a, 600000 + AdvIds * k + i);
      end
      env.build(s);
      if (imd_ref_set_count(s, CountList) != AdvRuns || imd_ref_set_count(s, CountInline) != 0)
        tb_error($sformatf("isolation: the adversary's image has %0d list lines and %0d inline IDs, %0d and 0 expected",
                           imd_ref_set_count(s, CountList), imd_ref_set_count(s, CountInline), AdvRuns));
      return s;
    endfunction

    // Context limits of the idle tenants, 0 to 6 with floors and caps left at 0
    task idle_contexts();
      for (int t = tenants_used; t < Tenants; t++)
        env.apb.write(env.apb.treg(t, RegTCtxLimits), {16'h0, 8'(IdleCtxMax), 8'h0});
    endtask

    function imd_segment turn_adversary_segment(int m);
      imd_segment s = new(adv, AdvTurnFlowBase + m % AdvTurnFlows, 1, 1);
      repeat (rand_range(200, 300)) s.data.push_back("a");
      return s;
    endfunction

    // Turns run within the cycle until three segments wait behind the one
    // on the stream.
    task turn_backlog();
      bit opened[int];
      int adv_sent = 0;
      int n = 0;
      while (!stop) begin
        while (env.seg.queue.num() < Waiting) begin
          int t = n % tenants_used;
          int flow = VictimFlows * t + (n / tenants_used) % VictimFlows;
          n++;
          if (t == adv) begin
            if (env.sb.expected[adv].size() < AdvInFlight) env.send(turn_adversary_segment(adv_sent++));
          end else if (takes_turn(t)) begin
            env.send(random_text(t, flow, !opened.exists(flow), rand_range(400, 1500)));
            opened[flow] = 1;
          end
        end
        @(posedge env.vif.clk);
      end
    endtask

    function void note_refusals(ref longint nobuf[64], ref longint refused[64]);
      for (int t = 0; t < tenants_used; t++) begin
        nobuf[t] = env.sb.status_count[t][StNoBuffer];
        refused[t] = env.sb.unrec[t];
      end
    endfunction

    task body();
      int window = 20000;
      int trace_every = 0;
      void'($value$plusargs("WINDOW=%d", window));
      void'($value$plusargs("TRACE=%d", trace_every));
      bench_up();
      env.watchdog_cycles = 400000;
      env.drain_delay_max = 200;
      env.axi.r_lat_min = 1;
      env.axi.r_lat_max = 8;
      setup_long();
      idle_contexts();
      setup_long_images();
      for (int t = 0; t < tenants_used; t++) begin
        env.sb.loose[t] = 1;
        imd_model_tenant(t, 1, 0, t == adv ? 2 * AdvInFlight : VictimFlows, 1 << 20, 1 << 20);
      end

      fork
        turn_backlog();
      join_none
      if (trace_every > 0) fork
        trace(trace_every);
      join_none
      env.idle(4000);
      sample(cyc_start, rm_start, cnt_start, bytes_start);
      note_refusals(nobuf_start, refused_start);
      env.idle(window);
      sample(cyc_end, rm_end, cnt_end, bytes_end);
      note_refusals(nobuf_end, refused_end);
      stop = 1;

      // Queued pieces of the adversary get contexts at once after the window.
      env.apb.write(env.apb.treg(adv, RegTCtxLimits), {16'h0, 8'd255, 8'd0});
      env.wait_done();
      env.idle(100);
      for (int t = 0; t < tenants_used; t++)
        $display("perf: tenant %0d in the window, %0d records with StNoBuffer, %0d refusals without a record",
                 t, nobuf_end[t] - nobuf_start[t], refused_end[t] - refused_start[t]);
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
