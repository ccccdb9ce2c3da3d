  // GENERATION WRAP
  // Tenant A is reset 127 times beside tenant B's traffic, so its
  // generation is 127. A segment of A numbered there sends its first beat
  // and then holds TVALID low. A is reset again until a reset is refused,
  // which the model places at the move from 255 to 0, the 129th reset after
  // the segment. Once the held beats are released, the segment's record
  // leaves and a retried reset goes through. HELD_GEN moves the segment to
  // another generation of the first half, so at 0 the refused reset is the
  // one that would give the segment's own generation back.
  class test_reset_gen_wrap extends imd_top_test;
    localparam int A = 0;
    localparam int B = 1;
    localparam int Wrap = 256;  // the generation range

    bit b_stop;
    bit b_done;
    int b_flow;

    function new(imd_env env);
      super.new(env);
    endfunction

    task b_sender();
      fork
        begin
          while (!b_stop) begin
            env.send(env.make(B, 200 + b_flow % 4, b_flow < 4, 0, rand_range(40, 400)));
            b_flow++;
          end
          b_done = 1;
        end
      join_none
    endtask

    // A reset of A with the model's result, which the task compares
    task reset_a(output int result);
      env.tenant_reset_result(A, 1, result);
    endtask

    function int generation();
      return env.sb.resets[A] % Wrap;
    endfunction

    // A segment of A whose reports the ring takes at once, because no
    // reset since the last tail write holds it
    task whole_segment(int flow, string what, int seq);
      imd_segment s = env.make(A, flow, 1, 1, 160);
      int waited = 0;
      env.send(s);
      while (s.rec != null && s.rec.seen_flags < 0 && waited++ < 20000) @(posedge env.vif.clk);
      if (s.rec == null || s.rec.seen_flags < 0) begin
        tb_error($sformatf("gen wrap: %s, the segment of tenant %0d left no record", what, A));
        return;
      end
      $display("[%0t] gen wrap: %s, seq %0d, %0d reports, %0d written", $time, what, s.rec.seq, s.rec.n_reports,
               s.rec.seen_written);
      if (s.rec.n_reports == 0) tb_error($sformatf("gen wrap: %s, the segment has no report", what));
      if (s.rec.seq != seq) tb_error($sformatf("gen wrap: %s, the model numbers the segment %0d, %0d expected", what, s.rec.seq, seq));
      if (s.rec.seen_written != s.rec.n_reports || s.rec.seen_flags[FlagResetBit])
        tb_error($sformatf("gen wrap: %s, %0d of %0d reports written, flags 0x%02x", what, s.rec.seen_written,
                           s.rec.n_reports, s.rec.seen_flags));
    endtask

    task body();
      imd_segment held;
      imd_segment b_late[$];
      int result;
      int admitted_at;
      int held_gen = Wrap / 2 - 1;
      int refused_after = -1;
      logic [31:0] head_before, head_after;
      int waited = 0;
      void'($value$plusargs("HELD_GEN=%d", held_gen));
      if (held_gen < 0 || held_gen >= Wrap / 2) tb_error($sformatf("gen wrap: HELD_GEN %0d outside the first half", held_gen));
      bring_up();
      set = random_set(16, 811, 4, 4, 2);
      env.watchdog_cycles = 200000;
      tenant(A, set);
      tenant(B, set);

      // UP TO THE HELD GENERATION
      // A's own segments run between the first resets, each with its
      // first beat taken before the next reset.
      b_sender();
      for (int i = 0; i < held_gen; i++) begin
        if (i % 8 == 0) begin
          imd_segment s = env.make(A, 10 + i / 8, 1, 1, rand_range(100, 600));
          env.send(s);
          while (!s.first_taken) @(posedge env.vif.clk);
        end
        reset_a(result);
        if (result != CmdOk) tb_error($sformatf("gen wrap: reset %0d of tenant %0d ended with %0d", i + 1, A, result));
      end
      if (generation() != held_gen) tb_error($sformatf("gen wrap: generation %0d, %0d expected", generation(), held_gen));
      b_stop = 1;
      while (!b_done) @(posedge env.vif.clk);

      // HELD SEGMENT
      // B's last segments are long enough to run while A is reset.
      for (int i = 0; i < 4; i++) begin
        imd_segment s = env.make(B, 220 + i, 1, 1, rand_range(900, 1500));
        env.send(s);
        b_late.push_back(s);
      end
      held = env.make(A, 40, 1, 1, 320);
      held.hold_beat = 0;
      held.held = 1;
      env.send(held);
      while (!held.first_taken && waited++ < 20000) @(posedge env.vif.clk);
      if (!held.first_taken) tb_error("gen wrap: the first beat of the held segment was never taken");
      admitted_at = generation();
      env.idle(20);
      $display("[%0t] gen wrap: segment seq %0d of tenant %0d held at generation %0d, in flight %0d and %0d", $time,
               held.rec == null ? -1 : held.rec.seq, A, admitted_at, imd_model_in_flight(A, 0), imd_model_in_flight(A, 1));
      if (held.rec == null || held.rec.rgen != admitted_at)
        tb_error($sformatf("gen wrap: the model stamps the held segment with generation %0d, %0d expected",
                           held.rec == null ? -1 : held.rec.rgen, admitted_at));

      // RESETS UNTIL ONE IS REFUSED
      for (int k = 1; k <= Wrap && refused_after < 0; k++) begin
        bit last = generation() == Wrap - 1;
        if (last) env.apb.read(env.apb.treg(A, RegTRingHead), head_before);
        reset_a(result);
        if (result == CmdResetBusy || env.sb.reset_refused[A] != 0) refused_after = k;
        if (last) env.apb.read(env.apb.treg(A, RegTRingHead), head_after);
      end
      $display("[%0t] gen wrap: reset %0d after the held segment refused, generation %0d", $time, refused_after,
               generation());
      // From generation 127, the move from 255 to 0 is the 129th reset, and
      // from 0 it is the 256th
      if (refused_after != Wrap - admitted_at)
        tb_error($sformatf("gen wrap: reset %0d after the held segment was refused, the model refuses reset %0d", refused_after,
                           Wrap - admitted_at));
      if (env.sb.reset_refused[A] != 1)
        tb_error($sformatf("gen wrap: the model refused %0d resets, 1 expected", env.sb.reset_refused[A]));
      if (generation() != Wrap - 1) tb_error($sformatf("gen wrap: generation %0d after the refusal, 255 expected", generation()));
      if (head_before != head_after || head_after[15:0] != 0)
        tb_error($sformatf("gen wrap: RegTRingHead 0x%0x before the refused reset, 0x%0x after it", head_before, head_after));
      foreach (b_late[i])
        if (b_late[i].rec != null && b_late[i].rec.seen_flags < 0)
          $display("gen wrap: segment seq %0d of tenant %0d still out at the refusal", b_late[i].rec.seq, B);

      // RELEASE
      held.held = 0;
      waited = 0;
      while (held.rec != null && held.rec.seen_flags < 0 && waited++ < 20000) @(posedge env.vif.clk);
      if (held.rec != null) begin
        $display("[%0t] gen wrap: held segment left with status %0d flags 0x%02x, %0d reports, %0d written, %0d dropped", $time,
                 held.rec.status, held.rec.seen_flags, held.rec.n_reports, held.rec.seen_written, held.rec.seen_dropped);
        if (held.rec.seen_flags < 0) tb_error("gen wrap: the held segment's record never left");
        else if (!held.rec.seen_flags[FlagResetBit] || held.rec.seen_written != 0 ||
                 held.rec.seen_dropped != held.rec.n_reports || held.rec.n_reports == 0)
          tb_error($sformatf("gen wrap: held segment's record with flags 0x%02x, %0d written and %0d dropped of the model's %0d",
                             held.rec.seen_flags, held.rec.seen_written, held.rec.seen_dropped, held.rec.n_reports));
      end
      if (imd_model_in_flight(A, 0) != 0 || imd_model_in_flight(A, 1) != 0)
        tb_error($sformatf("gen wrap: the model counts %0d and %0d segments of tenant %0d in flight", imd_model_in_flight(A, 0),
                           imd_model_in_flight(A, 1), A));

      // NOTHING CHANGED
      // Sequence numbers go on from the last reset that took effect, and the
      // ring takes reports without another tail write.
      whole_segment(41, "after the refusal", 0);

      // RETRY
      reset_a(result);
      if (result != CmdOk) tb_error($sformatf("gen wrap: the retried reset ended with %0d", result));
      if (generation() != 0) tb_error($sformatf("gen wrap: generation %0d after the retry, 0 expected", generation()));
      whole_segment(42, "after the retry", 0);

      b_stop = 0;
      b_done = 0;
      b_sender();
      env.idle(2000);
      b_stop = 1;
      while (!b_done) @(posedge env.vif.clk);
      env.wait_done();
      env.idle(100);
      if (env.sb.reset_records[B] != 0) tb_error($sformatf("gen wrap: %0d records of tenant %0d with FlagReset", env.sb.reset_records[B], B));
      env.check_counters(B);
    endtask
  endclass

  // RING HELD AFTER A TENANT RESET
  // A stall-mode tenant and a truncating one each have ring entries that
  // software has not read and tail 0, so their rings would have credit
  // after a reset. Both are reset without a tail write and then send
  // matching segments. No entry may be written to either ring until
  // software writes the tail, and the entries of before the reset stay.
  class test_reset_tail_hold extends imd_top_test;
    localparam int Stall = 0;
    localparam int Trunc = 1;
    localparam int Other = 2;
    localparam int QueueDepth = 32;  // RptQueueDepth of both configurations
    localparam int HoldUsed = QueueDepth - 4;  // held while fewer than five entries are free
    localparam int Unread = 12;

    bit watch[2];
    int aw_held[2];  // ring bursts raised while the ring was held
    bit other_stop;
    bit other_done;
    imd_segment after[2][$];
    longint reads_sent[2];

    function new(imd_env env);
      super.new(env);
    endfunction

    // Address handshakes of ring bursts of the two tenants
    task aw_monitor();
      fork
        forever begin
          @(posedge env.vif.clk);
          if (env.vif.axi_req.aw_valid && env.vif.axi_rsp.aw_ready)
            for (int t = 0; t < 2; t++)
              if (watch[t] && env.sb.ring_of(env.vif.axi_req.aw.addr) == t) begin
                aw_held[t]++;
                tb_error($sformatf("tail hold: ring burst of tenant %0d at 0x%0x before software wrote the tail", t,
                                   env.vif.axi_req.aw.addr));
              end
        end
      join_none
    endtask

    // The model's reads of every segment sent, against the tenant's grants
    task send_counted(imd_segment s);
      env.send(s);
      if (s.rec != null) reads_sent[s.tenant] += s.rec.reads;
    endtask

    task send_after(int t, imd_segment s);
      send_counted(s);
      after[t].push_back(s);
    endtask

    task wait_until_pieces_end(int t, string what);
      int waited = 0;
      while ((rm_reads[t] < reads_sent[t] || ctx_held[t] != 0) && waited++ < 40000) @(posedge env.vif.clk);
      if (rm_reads[t] != reads_sent[t] || ctx_held[t] != 0)
        tb_error($sformatf("tail hold: %s, tenant %0d read %0d of the model's %0d lines and holds %0d contexts", what, t,
                           rm_reads[t], reads_sent[t], ctx_held[t]));
    endtask

    function int reports_after(int t);
      int n = 0;
      foreach (after[t][i]) if (after[t][i].rec != null) n += after[t][i].rec.n_reports;
      return n;
    endfunction

    task body();
      imd_tenant_cfg c[2];
      bit [127:0] kept[2][Unread];
      int waited;
      int written[2];
      int dropped[2];
      int trunc_flagged;
      imd_segment few;
      bring_up();
      set = fixed_set('{"ab", "ba", "cd", "dc", "bcd", "abcd"}, 901);
      env.watchdog_cycles = 100000;
      // Records wait for the ring's credit, so the budget counts the blocks
      // and pieces that the design returns.
      env.held_by_release = 1;
      env.blk_shared = 32;
      env.piece_shared = 96;
      env.global_setup();
      foreach (c[t]) begin
        c[t] = new();
        c[t].ring_log2 = 6;
        c[t].ctx_min = 4;
        c[t].ctx_max = 12;
        c[t].blk_floor = 80;
        c[t].blk_cap = 200;
        c[t].piece_floor = 48;
        c[t].piece_cap = 200;
      end
      c[Trunc].trunc = 1;
      tenant(Stall, set, c[Stall]);
      tenant(Trunc, set, c[Trunc]);
      tenant(Other, random_set(20, 903, 12, 4, 4));
      aw_monitor();
      fork
        begin
          for (int i = 0; !other_stop; i++) env.send(env.make(Other, 300 + i % 3, i < 3, 0, rand_range(1, 300)));
          other_done = 1;
        end
      join_none

      // UNREAD ENTRIES
      // Software stops reading, so the tail stays at 0 below the head.
      for (int t = 0; t < 2; t++) env.sb.ring[t].drain = 0;
      for (int t = 0; t < 2; t++) begin
        int n = 0;
        while (env.sb.ring[t].head < Unread) begin
          send_counted(env.make(t, 20 + n % 4, n < 4, 0, 40));
          n++;
          waited = 0;
          while (env.sb.expected[t].size() > 0 && waited++ < 20000) @(posedge env.vif.clk);
        end
        env.idle(50);
        for (int i = 0; i < Unread; i++) imd_ref_host_read(env.sb.ring[t].base + 16 * i, kept[t][i]);
        $display("[%0t] tail hold: tenant %0d with %0d unread entries and tail %0d", $time, t, env.sb.ring[t].head,
                 env.sb.ring[t].tail);
        if (env.sb.ring[t].tail != 0 || env.sb.ring[t].head >= env.sb.ring[t].size())
          tb_error($sformatf("tail hold: tenant %0d head %0d tail %0d, a full ring gives no credit anyway", t,
                             env.sb.ring[t].head, env.sb.ring[t].tail));
      end

      // RESETS WITHOUT A TAIL WRITE
      for (int t = 0; t < 2; t++) begin
        env.tenant_reset(t, 0);
        watch[t] = 1;
        if (!imd_model_ring_held(t) || imd_model_ring_credit(t, 0) != 0)
          tb_error($sformatf("tail hold: the model gives tenant %0d credit %0d after its reset", t, imd_model_ring_credit(t, 0)));
      end

      // SEGMENTS WHILE HELD
      // The truncating tenant's first segment has four reports, which its
      // emptied queue takes whole.
      few = env.text(Trunc, 150, 1, 0, "xxabxxbaxxcdxxdcxx");
      send_after(Trunc, few);
      if (few.rec == null || few.rec.n_reports != 4)
        tb_error($sformatf("tail hold: the model has %0d reports in the first segment, 4 expected",
                           few.rec == null ? -1 : few.rec.n_reports));
      wait_until_pieces_end(Trunc, "first segment while held");
      for (int i = 0; i < 6; i++) begin
        send_after(Stall, env.make(Stall, 50 + i / 2, i % 2 == 0, 0, rand_range(150, 300), 4));
        send_after(Trunc, env.make(Trunc, 151 + i / 2, i % 2 == 0, 0, rand_range(150, 300), 4));
      end
      wait_until_pieces_end(Trunc, "segments while held");
      env.idle(2000);
      for (int t = 0; t < 2; t++) begin
        int left = 0;
        foreach (after[t][i]) if (after[t][i].rec != null && after[t][i].rec.n_reports > 0 && after[t][i].rec.seen_flags >= 0) left++;
        $display("[%0t] tail hold: tenant %0d, %0d reports of %0d segments while held, %0d records with reports left, head %0d",
                 $time, t, reports_after(t), after[t].size(), left, env.sb.ring[t].head);
        if (env.sb.ring[t].head != 0) tb_error($sformatf("tail hold: tenant %0d wrote %0d entries while held", t, env.sb.ring[t].head));
        if (left != 0) tb_error($sformatf("tail hold: %0d records of tenant %0d with reports left while held", left, t));
        for (int i = 0; i < Unread; i++) begin
          bit [127:0] now;
          imd_ref_host_read(env.sb.ring[t].base + 16 * i, now);
          if (now != kept[t][i]) tb_error($sformatf("tail hold: tenant %0d ring entry %0d of before the reset overwritten", t, i));
        end
      end
      if (reports_after(Stall) == 0) tb_error("tail hold: no report of the stall-mode tenant waits");
      if (reports_after(Trunc) <= QueueDepth)
        tb_error($sformatf("tail hold: %0d reports of tenant %0d, too few to fill its queue", reports_after(Trunc), Trunc));

      // TAIL WRITTEN
      for (int t = 0; t < 2; t++) begin
        watch[t] = 0;
        env.apb.write(env.apb.treg(t, RegTRingTail), 0);
        env.sb.ring[t].tail = 0;
        env.sb.ring[t].drain = 1;
      end
      other_stop = 1;
      while (!other_done) @(posedge env.vif.clk);
      env.wait_done();
      env.idle(100);

      // COUNTS
      for (int t = 0; t < 2; t++) begin
        written[t] = 0;
        dropped[t] = 0;
        foreach (after[t][i]) begin
          imd_record r = after[t][i].rec;
          if (r == null) continue;
          written[t] += r.seen_written;
          dropped[t] += r.seen_dropped;
          if (t == Trunc && r.seen_flags >= 0 && r.seen_flags[FlagTrunc]) trunc_flagged++;
        end
        $display("tail hold: tenant %0d, %0d reports after the reset, %0d written and %0d dropped, head %0d", t,
                 reports_after(t), written[t], dropped[t], env.sb.ring[t].head);
        if (env.sb.ring[t].head != written[t])
          tb_error($sformatf("tail hold: tenant %0d head %0d, its records count %0d written", t, env.sb.ring[t].head, written[t]));
      end
      if (written[Stall] != reports_after(Stall) || dropped[Stall] != 0)
        tb_error($sformatf("tail hold: stall-mode tenant %0d wrote %0d and dropped %0d of %0d reports", Stall, written[Stall],
                           dropped[Stall], reports_after(Stall)));
      // Every piece had ended before the tail write, so the written reports
      // are those the queue held, from the hold level to its depth.
      if (written[Trunc] < HoldUsed || written[Trunc] > QueueDepth ||
          written[Trunc] + dropped[Trunc] != reports_after(Trunc))
        tb_error($sformatf("tail hold: truncating tenant %0d wrote %0d and dropped %0d of %0d reports, the queue held %0d to %0d",
                           Trunc, written[Trunc], dropped[Trunc], reports_after(Trunc), HoldUsed, QueueDepth));
      if (trunc_flagged == 0) tb_error($sformatf("tail hold: no record of tenant %0d with FlagTrunc", Trunc));
      if (few.rec != null && (few.rec.seen_dropped != 0 || few.rec.seen_flags[FlagTrunc]))
        tb_error($sformatf("tail hold: the first segment of tenant %0d dropped %0d of 4 reports, flags 0x%02x", Trunc,
                           few.rec.seen_dropped, few.rec.seen_flags));
      for (int t = 0; t < 3; t++) env.check_counters(t);
    endtask
  endclass
