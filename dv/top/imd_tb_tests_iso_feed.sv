  // ISOLATION BESIDE LONG PIECES, ONE FEED AT THE STREAM
  // The tenants, images and checks of test_isolation_long, with caps at the
  // whole total and rings of 16,384 entries. One thread feeds the stream
  // for all four tenants, so the adversary's segments queue with theirs.
  class test_isolation_long_feed extends test_isolation_long;
    localparam int Waiting = 3;    // segments queued at the stream
    localparam int Chances = 512;  // a tenant takes a turn with quantum / Chances

    function new(imd_env env);
      super.new(env);
      ring_log2 = 14;
      whole_caps = 1;
    endfunction

    // A turn goes to the adversary while it has fewer than AdvInFlight
    // segments in flight. Otherwise a tenant of 1 to 3 is drawn and takes
    // the turn with a probability of its quantum over 512, so every tenant
    // is offered more than its share. A turn not taken waits a cycle.
    task stream_backlog();
      int sent[64];
      int adv_sent = 0;
      while (!stop) begin
        int t;
        if (env.seg.queue.num() >= Waiting) begin
          @(posedge env.vif.clk);
          continue;
        end
        if (env.sb.expected[adv].size() < AdvInFlight) begin
          env.send(adversary_segment(adv_sent++));
          continue;
        end
        t = rand_range(1, tenants_used - 1);
        if ($urandom % Chances >= weight[t]) begin
          @(posedge env.vif.clk);
          continue;
        end
        env.send(random_text(t, 64 * t + sent[t] % VictimFlows, 0, rand_range(400, 1500)));
        sent[t]++;
      end
    endtask

    virtual task feed();
      fork
        stream_backlog();
      join_none
    endtask
  endclass
