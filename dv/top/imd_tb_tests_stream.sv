  // STREAM RATE
  // Tenants 0 and 1 alternate on flows 3, 4, 5 and 6 with TVALID high in
  // every cycle, first in segments of 64 bytes and then in one-beat segments
  // of 0 to 16 bytes. Segments of 64 bytes must take exactly four cycles
  // each with TREADY high throughout. One-beat segments must come one every
  // four cycles, and only the first and the last segment may each lose a
  // cycle to where they fall in the flow store's frame.
  class test_stream_rate extends imd_top_test;
    localparam int Segments = 80;
    localparam int Pool = 16;
    localparam int Alphabet = 8;

    longint cycle;
    int beats_wanted;
    int beats_taken;
    longint first_valid;
    longint first_take;
    longint last_take;
    int valid_low;
    int ready_low;

    function new(imd_env env);
      super.new(env);
    endfunction

    // Handshakes of the measured window
    task watch();
      forever begin
        @(posedge env.vif.clk);
        cycle++;
        if (beats_taken == beats_wanted || !env.vif.rst_n) continue;
        if (first_valid == 0 && env.vif.seg_req.tvalid) first_valid = cycle;
        if (env.vif.seg_req.tvalid && env.vif.seg_rsp.tready) begin
          if (beats_taken == 0) first_take = cycle;
          beats_taken++;
          if (beats_taken == beats_wanted) last_take = cycle;
        end else if (beats_taken > 0) begin
          if (!env.vif.seg_req.tvalid) valid_low++;
          if (!env.vif.seg_rsp.tready) ready_low++;
        end
      end
    endtask

    // Counts of the next window
    function void arm(int beats);
      valid_low = 0;
      ready_low = 0;
      beats_taken = 0;
      first_valid = 0;
      beats_wanted = beats;
    endfunction

    // Every beat of the window seen once its sends have ended
    function bit window_missed(string what);
      if (beats_taken == beats_wanted) return 0;
      tb_error($sformatf("%s: %0d of %0d beats seen", what, beats_taken, beats_wanted));
      return 1;
    endfunction

    // The floors hold every segment of a phase, so no send waits on its
    // budget and the driver keeps TVALID high.
    task setup();
      imd_tenant_cfg c = new();
      int floor = (ImdCfg.NumBlocks - Pool) / 2;
      env.blk_shared = Pool;
      env.rec_shared = Pool;
      env.piece_shared = Pool;
      bring_up();
      for (int t = 2; t < Tenants; t++) begin
        env.apb.write(env.apb.treg(t, RegTBlkLimits), 0);
        env.apb.write(env.apb.treg(t, RegTRecLimits), 0);
        env.apb.write(env.apb.treg(t, RegTPieceLimits), 0);
        imd_model_tenant(t, 0, 0, 0, 0, 0);
      end
      c.blk_floor = floor;
      c.blk_cap = floor;
      c.rec_floor = floor;
      c.rec_cap = floor;
      c.piece_floor = floor;
      c.piece_cap = floor;
      c.ring_log2 = 10;
      set = random_set(20, 71, 8, Alphabet, 3);
      tenant(0, set, c);
      tenant(1, set, c);
      env.seg.gap_pct = 0;
      env.seg.seg_gap_max = 0;
      env.cpl.ready_pct = 100;
    endtask

    task phase(bit full_beats);
      string kind = full_beats ? "64-byte" : "one-beat";
      longint span;
      arm(full_beats ? 4 * Segments : Segments);
      for (int i = 0; i < Segments; i++)
        env.send(env.make(i % 2, 3 + i % 4, 0, 0, full_beats ? 64 : rand_range(0, 16), Alphabet));
      env.wait_done();
      if (window_missed($sformatf("stream rate, %s segments", kind))) return;

      span = last_take - first_take + 1;
      $display("stream rate: %0d %s segments in %0d cycles, %0.2f cycles per segment, TREADY low in %0d cycles",
               Segments, kind, span, real'(span) / Segments, ready_low);
      if (valid_low != 0) tb_error($sformatf("stream rate: TVALID low in %0d cycles of the %s window", valid_low, kind));
      if (full_beats && (span != 4 * Segments || ready_low != 0))
        tb_error($sformatf("stream rate: %0d segments of 64 bytes took %0d cycles with TREADY low in %0d, expected %0d cycles with TREADY high throughout",
                           Segments, span, ready_low, 4 * Segments));
      if (!full_beats && span > 4 * (Segments - 1) + 3)
        tb_error($sformatf("stream rate: %0d one-beat segments took %0d cycles, expected at most %0d at one per four cycles",
                           Segments, span, 4 * (Segments - 1) + 3));
    endtask

    // Flows 3 and 5 of tenant 0 and 4 and 6 of tenant 1 opened, with the
    // window's watch running
    task open_flows();
      beats_wanted = 0;
      setup();
      fork
        watch();
      join_none
      for (int f = 3; f <= 6; f++) env.send(env.make(f % 2 == 0, f, 1, 0, 16, Alphabet));
    endtask

    task body();
      open_flows();
      env.wait_done();
      phase(1);
      phase(0);
      env.idle(20);
      env.check_counters(0);
      env.check_counters(1);
    endtask
  endclass
