  // ISOLATION BESIDE LONG PIECES, ONE FEED AT THE STREAM
  // The tenants, images and checks of test_isolation_long, with caps at the
  // whole total and rings of 16,384 entries. One thread feeds the stream
  // for all four tenants, so the adversary's segments queue with theirs.
  // Plusargs choose among other readings of the same feed, and the defaults
  // give the one described in the test list.
  class test_isolation_long_feed extends test_isolation_long;
    localparam int Waiting = 3;    // segments queued at the stream
    localparam int Chances = 512;  // a tenant takes a turn with quantum / Chances
    string count_waiting = "queued";  // queued, or also the one on the stream (all)
    string count_flight = "records";  // records, or only after the first beat is taken (stream)
    string miss = "wait";             // a turn not taken waits a cycle, or is drawn again (again)
    string pick = "random";           // one of 1 to 3 drawn, each in order (order) or in turn (rotate)
    string victim_flows = "turn";     // flows in turn, or drawn at random (random)
    bit turn_per_cycle;               // at most one segment enters the queue per cycle
    bit idle_reset;                   // idle tenants keep their reset limits but a context minimum of 0
    imd_segment adv_queued[$];

    function new(imd_env env);
      super.new(env);
      ring_log2 = 14;
      whole_caps = 1;
      void'($value$plusargs("FEED_WAITING=%s", count_waiting));
      void'($value$plusargs("FEED_FLIGHT=%s", count_flight));
      void'($value$plusargs("FEED_MISS=%s", miss));
      void'($value$plusargs("FEED_PICK=%s", pick));
      void'($value$plusargs("FEED_FLOWS=%s", victim_flows));
      turn_per_cycle = $test$plusargs("FEED_TURN_CYCLE");
      idle_reset = $test$plusargs("IDLE_RESET");
      if (!(count_waiting inside {"queued", "all"}) || !(count_flight inside {"records", "stream"}) ||
          !(miss inside {"wait", "again"}) || !(pick inside {"random", "order", "rotate"}) ||
          !(victim_flows inside {"turn", "random"}))
        $fatal(1, "isolation: unknown feed plusarg value (waiting %s, in flight %s, miss %s, pick %s, flows %s)",
               count_waiting, count_flight, miss, pick, victim_flows);
    endfunction

    function int waiting_now();
      return count_waiting == "all" ? env.seg.pending() : env.seg.queue.num();
    endfunction

    // Segments of the adversary that the stream has not yet begun to take
    // are left out of its count under FEED_FLIGHT=stream.
    function int adversary_in_flight();
      while (adv_queued.size() > 0 && adv_queued[0].first_taken) void'(adv_queued.pop_front());
      return env.sb.expected[adv].size() - (count_flight == "stream" ? adv_queued.size() : 0);
    endfunction

    function bit takes_turn(int t);
      return $urandom % Chances < weight[t];
    endfunction

    // The victim that takes the turn, or 0 when none takes it
    function int draw_victim(ref int next);
      int t;
      if (pick == "order") begin
        for (t = 1; t < tenants_used; t++) if (takes_turn(t)) return t;
        return 0;
      end
      if (pick == "rotate") begin
        t = next;
        next = next % (tenants_used - 1) + 1;
      end else begin
        t = rand_range(1, tenants_used - 1);
      end
      return takes_turn(t) ? t : 0;
    endfunction

    // A turn goes to the adversary while it has fewer than AdvInFlight
    // segments in flight. Otherwise a tenant of 1 to 3 takes the turn with a
    // probability of its quantum over 512, so every tenant is offered more
    // than its share.
    task stream_backlog();
      int sent[64];
      int adv_sent = 0;
      int next = 1;
      while (!stop) begin
        int t;
        int flow;
        if (waiting_now() >= Waiting) begin
          @(posedge env.vif.clk);
          continue;
        end
        if (adversary_in_flight() < AdvInFlight) begin
          imd_segment s = adversary_segment(adv_sent++);
          adv_queued.push_back(s);
          env.send(s);
          if (turn_per_cycle) @(posedge env.vif.clk);
          continue;
        end
        t = draw_victim(next);
        if (t == 0) begin
          if (miss != "again") @(posedge env.vif.clk);
          continue;
        end
        flow = victim_flows == "random" ? rand_range(0, VictimFlows - 1) : sent[t] % VictimFlows;
        env.send(random_text(t, 64 * t + flow, 0, rand_range(400, 1500)));
        sent[t]++;
        if (turn_per_cycle) @(posedge env.vif.clk);
      end
    endtask

    // Reset values of the idle tenants' limits from the interface's register
    // table, with the context minimum written to 0, and the model's record
    // limits with them
    task idle_limits();
      int fair[3] = '{ImdCfg.NumBlocks / Tenants, ImdCfg.NumRecords / Tenants, ImdCfg.NumPieces / Tenants};
      int totals[3] = '{ImdCfg.NumBlocks, ImdCfg.NumRecords, ImdCfg.NumPieces};
      logic [15:0] regs[3] = '{RegTBlkLimits, RegTRecLimits, RegTPieceLimits};
      int ctx_fair = ImdCfg.NumLanes * ImdCfg.NumCtx / Tenants;
      for (int t = tenants_used; t < Tenants; t++) begin
        env.apb.write(env.apb.treg(t, RegTCtxLimits), {16'h0, 8'(2 * ctx_fair), 8'h0});
        foreach (regs[k]) env.apb.write(env.apb.treg(t, 7'(regs[k])), {5'h0, 11'(totals[k]), 5'h0, 11'(fair[k] / 4)});
        imd_model_tenant(t, 0, 0, 0, fair[1] / 4, totals[1]);
      end
    endtask

    virtual task feed();
      $display("perf: feed waiting %s, in flight %s, miss %s, pick %s, flows %s, one turn per cycle %0d, idle tenants at reset limits %0d",
               count_waiting, count_flight, miss, pick, victim_flows, turn_per_cycle, idle_reset);
      if (idle_reset) idle_limits();
      fork
        stream_backlog();
      join_none
    endtask
  endclass
