  // TENANT RESET WITH THE OLD TAIL IN PLACE
  // A stall-mode tenant on a full 64-entry ring and a truncating tenant with
  // ring bursts out are reset with reports in flight. Software leaves the
  // tail of before the reset in place, so neither ring has credit, while
  // both tenants send segments that match. Tail 0 is written only after the
  // truncating tenant's pieces have ended.
  class test_reset_old_tail extends imd_top_test;
    localparam int Stall = 0;
    localparam int Trunc = 1;
    localparam int Other = 2;
    localparam int QueueDepth = 32;  // RptQueueDepth of both configurations
    localparam int HoldUsed = QueueDepth - 4;  // held while fewer than five entries are free

    int next_flow[2] = '{1, 1};
    bit hold[2];
    bit stop[2];
    bit in_send[2];
    imd_segment last_sent[2];
    imd_segment after[2][$];  // segments of after the reset
    longint reads_sent[2];  // the model's reads of every segment sent
    bit other_stop;
    bit other_done;

    function new(imd_env env);
      super.new(env);
    endfunction

    task send_counted(imd_segment s);
      env.send(s);
      if (s.rec != null) reads_sent[s.tenant] += s.rec.reads;
    endtask

    // Flows of two segments of 520 to 800 bytes each
    task sender(int t, int count);
      fork
        begin
          for (int i = 0; i < count; i++) begin
            imd_segment s = env.make(t, 100 * t + next_flow[t], i % 2 == 0, 0, rand_range(520, 800), 4);
            if (i % 2 == 1) next_flow[t]++;
            while ((hold[t] || env.budget_waits(s)) && !stop[t]) @(posedge env.vif.clk);
            if (stop[t]) break;
            in_send[t] = 1;
            last_sent[t] = s;
            send_counted(s);
            in_send[t] = 0;
          end
        end
      join_none
    endtask

    // No segment of the tenant is sent from here on, and the first beat of
    // every one sent has been taken, so each is of before the reset.
    task quiesce(int t);
      int waited = 0;
      hold[t] = 1;
      while (in_send[t]) @(posedge env.vif.clk);
      stop[t] = 1;
      while (last_sent[t] != null && !last_sent[t].first_taken && waited++ < 20000) @(posedge env.vif.clk);
      if (last_sent[t] != null && !last_sent[t].first_taken)
        tb_error($sformatf("old tail: the last segment of tenant %0d never started", t));
    endtask

    // A ring burst of the tenant waits for a B response that is due late
    // enough to come after the reset edge
    function bit burst_out(int t, int margin);
      foreach (env.axi.b_q[i])
        if (env.sb.ring_of(env.axi.b_q[i].addr) == t && env.axi.b_due[i] > env.axi.cycle + margin) return 1;
      return 0;
    endfunction

    task wait_until_pieces_end(int t, string what);
      int waited = 0;
      while ((rm_reads[t] < reads_sent[t] || ctx_held[t] != 0) && waited++ < 40000) @(posedge env.vif.clk);
      if (rm_reads[t] != reads_sent[t] || ctx_held[t] != 0)
        tb_error($sformatf("old tail: %s, tenant %0d read %0d lines of the model's %0d and holds %0d contexts", what, t,
                           rm_reads[t], reads_sent[t], ctx_held[t]));
    endtask

    function int other_records();
      int n = 0;
      for (int st = 0; st < 10; st++) n += env.sb.status_count[Other][st];
      return n;
    endfunction

    task send_after(int t, imd_segment s);
      send_counted(s);
      after[t].push_back(s);
    endtask

    task body();
      imd_tenant_cfg c[2];
      int old_tail[2];
      int flagged[2];
      longint reset_drops[2];
      int late_written;
      int waited = 0;
      int other_before;
      int total[2];
      int written[2];
      int dropped[2];
      imd_segment few;
      bring_up();
      // A record of before a reset can wait for the new ring's credit, so
      // the budget counts the blocks and pieces that the design returns.
      env.held_by_release = 1;
      env.blk_shared = 32;
      env.piece_shared = 96;
      env.global_setup();
      set = fixed_set('{"ab", "ba", "cd", "dc", "bcd", "abcd"}, 701);
      env.watchdog_cycles = 100000;
      foreach (c[t]) begin
        c[t] = new();
        c[t].ctx_min = 4;
        c[t].ctx_max = 12;
        c[t].blk_floor = 80;
        c[t].blk_cap = 200;
        c[t].piece_floor = 48;
        c[t].piece_cap = 200;
      end
      c[Stall].ring_log2 = 6;
      c[Trunc].trunc = 1;
      c[Trunc].ring_log2 = 10;
      tenant(Stall, set, c[Stall]);
      tenant(Trunc, set, c[Trunc]);
      tenant(Other, random_set(20, 703, 12, 4, 4));

      // the other tenant runs throughout
      fork
        begin
          for (int i = 0; !other_stop; i++) env.send(env.make(Other, 200 + i % 3, i < 3, 0, rand_range(1, 300)));
          other_done = 1;
        end
      join_none

      // TAILS MOVE OFF ZERO
      for (int t = 0; t < 2; t++)
        for (int i = 0; i < 2; i++) send_counted(env.make(t, 100 * t + 90, i == 0, 0, rand_range(100, 300), 4));
      for (int t = 0; t < 2; t++) begin
        imd_ring rg = env.sb.ring[t];
        while ((env.sb.expected[t].size() > 0 || rg.head == 0 || rg.tail != rg.head) && waited++ < 40000)
          @(posedge env.vif.clk);
        rg.drain = 0;
      end
      env.idle(50);
      foreach (old_tail[t]) begin
        imd_ring rg = env.sb.ring[t];
        old_tail[t] = rg.tail;
        // head 0 against the old tail must give no credit
        if (rg.tail == 0 || ((0 - rg.tail) & 32'hFFFF) < rg.size())
          tb_error($sformatf("old tail: tenant %0d tail %0d would give the new ring credit", t, rg.tail));
      end

      // REPORTS IN FLIGHT
      // B responses come late, so the truncating tenant has bursts out at
      // its reset while the stall-mode tenant fills its ring.
      env.axi.b_lat_min = 300;
      env.axi.b_lat_max = 600;
      sender(Stall, 6);
      sender(Trunc, 6);
      waited = 0;
      while ((env.sb.ring[Stall].head - old_tail[Stall] < 64 || lanes_held(Stall) < ImdCfg.NumLanes - 1) &&
             waited++ < 60000)
        @(posedge env.vif.clk);
      quiesce(Stall);
      env.idle(200);
      if (env.sb.ring[Stall].head - old_tail[Stall] != 64 || lanes_held(Stall) == 0)
        tb_error($sformatf("old tail: tenant %0d has %0d of 64 entries unread and contexts on %0d lanes at its reset",
                           Stall, env.sb.ring[Stall].head - old_tail[Stall], lanes_held(Stall)));
      foreach (flagged[t]) begin
        flagged[t] = env.sb.reset_records[t];
        reset_drops[t] = env.sb.reset_dropped[t];
      end
      $display("[%0t] old tail: tenant %0d reset with head %0d and tail %0d", $time, Stall, env.sb.ring[Stall].head,
               old_tail[Stall]);
      other_before = other_records();
      env.tenant_reset(Stall, 0);

      waited = 0;
      while (!(burst_out(Trunc, 150) && lanes_held(Trunc) >= 2) && waited++ < 20000) @(posedge env.vif.clk);
      quiesce(Trunc);
      if (!burst_out(Trunc, 100)) tb_error($sformatf("old tail: tenant %0d has no ring burst out at its reset", Trunc));
      late_written = env.sb.written_after_edge[Trunc];
      $display("[%0t] old tail: tenant %0d reset with head %0d and tail %0d", $time, Trunc, env.sb.ring[Trunc].head,
               old_tail[Trunc]);
      env.tenant_reset(Trunc, 0);
      env.axi.b_lat_min = 1;
      env.axi.b_lat_max = 20;

      // NO CREDIT
      // The truncating tenant's first segment has four reports. The queue
      // was emptied by the reset, so none of them may be dropped.
      few = env.text(Trunc, 150, 1, 0, "xxabxxbaxxcdxxdcxx");
      send_after(Trunc, few);
      if (few.rec == null || few.rec.n_reports != 4)
        tb_error($sformatf("old tail: the model has %0d reports in the first segment, 4 expected",
                           few.rec == null ? -1 : few.rec.n_reports));
      wait_until_pieces_end(Trunc, "first segment after the reset");
      for (int i = 0; i < 4; i++) begin
        send_after(Stall, env.make(Stall, 50 + i / 2, i % 2 == 0, 0, rand_range(150, 300), 4));
        send_after(Trunc, env.make(Trunc, 151 + i / 2, i % 2 == 0, 0, rand_range(150, 300), 4));
      end
      wait_until_pieces_end(Trunc, "segments after the reset");
      env.idle(2000);
      for (int t = 0; t < 2; t++) begin
        total[t] = 0;
        foreach (after[t][i]) if (after[t][i].rec != null) total[t] += after[t][i].rec.n_reports;
        if (env.sb.ring[t].head != 0)
          tb_error($sformatf("old tail: tenant %0d wrote %0d entries with its tail of before the reset", t, env.sb.ring[t].head));
      end
      foreach (after[Stall][i])
        if (after[Stall][i].rec != null && after[Stall][i].rec.n_reports > 0 && after[Stall][i].rec.seen_written >= 0)
          tb_error($sformatf("old tail: a record of tenant %0d with %0d reports left before its ring had credit", Stall,
                             after[Stall][i].rec.n_reports));
      if (total[Trunc] <= QueueDepth)
        tb_error($sformatf("old tail: tenant %0d found %0d reports after the reset, too few to fill its queue", Trunc,
                           total[Trunc]));
      if (other_records() == other_before)
        tb_error($sformatf("old tail: no record of tenant %0d left while the other two had no credit", Other));
      $display("[%0t] old tail: %0d records of tenant %0d left from the first reset to the tail write", $time,
               other_records() - other_before, Other);

      // TAIL WRITTEN
      for (int t = 0; t < 2; t++) begin
        int old_out = 0;
        foreach (env.sb.expected[t][i]) if (env.sb.expected[t][i].resets != env.sb.resets[t]) old_out++;
        $display("[%0t] old tail: tenant %0d writes tail 0 with %0d records of before the reset and %0d of after it out",
                 $time, t, old_out, env.sb.expected[t].size() - old_out);
        env.apb.write(env.apb.treg(t, RegTRingTail), 0);
        env.sb.ring[t].tail = 0;
        env.sb.credit_from[t] = env.axi.cycle;
        env.sb.ring[t].drain = 1;
      end
      for (int t = 0; t < 2; t++) begin
        waited = 0;
        while (env.sb.expected[t].size() > 0 && waited++ < 40000) @(posedge env.vif.clk);
        if (env.sb.expected[t].size() > 0)
          tb_error($sformatf("old tail: %0d records of tenant %0d never left after the tail write", env.sb.expected[t].size(), t));
      end
      other_stop = 1;
      while (!other_done) @(posedge env.vif.clk);
      env.wait_done();
      env.idle(100);

      // COUNTS AFTER THE RESET
      for (int t = 0; t < 2; t++) begin
        written[t] = 0;
        dropped[t] = 0;
        foreach (after[t][i]) begin
          imd_record r = after[t][i].rec;
          if (r == null) continue;
          written[t] += r.seen_written;
          dropped[t] += r.seen_dropped;
        end
        $display("old tail: tenant %0d, %0d reports after the reset, %0d written and %0d dropped", t, total[t], written[t],
                 dropped[t]);
        if (env.sb.ring[t].head != written[t])
          tb_error($sformatf("old tail: tenant %0d head %0d after the reset, its records count %0d written", t,
                             env.sb.ring[t].head, written[t]));
      end
      if (written[Stall] != total[Stall] || dropped[Stall] != 0)
        tb_error($sformatf("old tail: stall-mode tenant %0d wrote %0d and dropped %0d of %0d reports", Stall, written[Stall],
                           dropped[Stall], total[Stall]));
      // Nothing left the queue before the tail write, and every piece had
      // ended by then, so the written reports are those queued. The hold
      // comes at HoldUsed entries, and the queue never overflows.
      if (written[Trunc] < HoldUsed || written[Trunc] > QueueDepth)
        tb_error($sformatf("old tail: truncating tenant %0d wrote %0d of %0d reports, the queue held %0d to %0d at the tail write",
                           Trunc, written[Trunc], total[Trunc], HoldUsed, QueueDepth));
      if (few.rec != null && (few.rec.seen_dropped != 0 || few.rec.seen_flags[FlagTrunc]))
        tb_error($sformatf("old tail: the first segment of tenant %0d after the reset dropped %0d of 4 reports, flags 0x%02x",
                           Trunc, few.rec.seen_dropped, few.rec.seen_flags));
      foreach (flagged[t]) begin
        $display("old tail: tenant %0d, %0d records with FlagReset, %0d reports they count as dropped", t,
                 env.sb.reset_records[t] - flagged[t], env.sb.reset_dropped[t] - reset_drops[t]);
        if (env.sb.reset_records[t] == flagged[t] || env.sb.reset_dropped[t] == reset_drops[t])
          tb_error($sformatf("old tail: the reset of tenant %0d met no report in flight", t));
      end
      $display("old tail: tenant %0d had %0d entries answered OKAY after its reset edge", Trunc,
               env.sb.written_after_edge[Trunc] - late_written);
      if (env.sb.written_after_edge[Trunc] == late_written)
        tb_error($sformatf("old tail: no burst of tenant %0d issued before its reset was answered OKAY after it", Trunc));
      // Entries of bursts of before the reset whose AWVALID rose after its
      // edge, which only the old ring's next position tells apart
      for (int t = 0; t < 2; t++) begin
        int late = 0;
        longint reset_at = env.sb.reset_edges[t][$];
        foreach (env.sb.seq_old[k])
          if (int'(k[21:16]) == t)
            foreach (env.sb.seq_old[k][i]) if (env.sb.seq_old[k][i].aw_valid > reset_at) late++;
        $display("old tail: tenant %0d, %0d entries of before the reset raised after its edge", t, late);
      end
      for (int t = 0; t < 3; t++) env.check_counters(t);
    endtask
  endclass
