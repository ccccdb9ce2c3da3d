  // STREAM RATE WHILE AN IMAGE DRAINS
  // Tenant 0 activates a second image while flow 9 stays pinned to the
  // first, so its old slot drains throughout. After flows 3 and 5 have
  // migrated, TVALID is high in every cycle with 64-byte segments of tenant 0
  // alone on flows 3 and 5, then of tenants 0 and 1 in turn on flows 3 to 6.
  // Each segment of the draining tenant may take six cycles, four for the
  // flow store and two for the ask of its bridge record, and every other
  // segment four.
  class test_stream_drain extends test_stream_rate;
    localparam int DrainSegments = 60;
    localparam int DrainCycles = 6;
    localparam int PinnedFlow = 9;

    function new(imd_env env);
      super.new(env);
    endfunction

    task phase_drain(bit both);
      string kind = both ? "tenants 0 and 1 in turn" : "tenant 0 alone";
      int draining = both ? DrainSegments / 2 : DrainSegments;
      int bound = DrainCycles * draining + 4 * (DrainSegments - draining);
      longint span;
      arm(4 * DrainSegments);
      for (int i = 0; i < DrainSegments; i++) begin
        int flow = both ? 3 + i % 4 : 3 + 2 * (i % 2);
        env.send(env.make(flow % 2 == 0, flow, 0, 0, 64, Alphabet));
      end
      env.wait_done();
      if (window_missed($sformatf("stream drain, %s", kind))) return;

      // Cycles with TVALID high, from the first beat offered to the last taken
      span = last_take - first_valid + 1;
      $display("stream drain: %0d segments of 64 bytes of %s in %0d cycles, %0.2f cycles per segment (at most %0.2f), TREADY low in %0d cycles",
               DrainSegments, kind, span, real'(span) / DrainSegments, real'(bound) / DrainSegments,
               ready_low + first_take - first_valid);
      if (valid_low != 0) tb_error($sformatf("stream drain: TVALID low in %0d cycles of %s", valid_low, kind));
      if (span > bound)
        tb_error($sformatf("stream drain: %0d segments of 64 bytes of %s took %0d cycles, expected at most %0d with %0d of a draining tenant",
                           DrainSegments, kind, span, bound, draining));
    endtask

    task body();
      int image_new;
      imd_segment seg;

      // Flows open on the first image
      open_flows();
      env.send(env.make(0, PinnedFlow, 1, 0, 16, Alphabet));
      env.wait_done();
      image_new = random_set(20, 72, 8, Alphabet, 3);
      load_new(0, 1, image_new);
      env.activate(0, 1);

      // Flows 3 and 5 migrate, flow 9 sends nothing more
      for (int f = 3; f <= 5; f += 2) begin
        seg = env.make(0, f, 0, 0, 64, Alphabet);
        env.send(seg);
        if (seg.rec == null || !seg.rec.flags[FlagMigrate])
          tb_error($sformatf("stream drain: the model does not migrate flow %0d", f));
      end
      env.wait_done();
      check_slot(0, 0, SlotDraining, "stream drain");

      phase_drain(0);
      phase_drain(1);
      check_slot(0, 0, SlotDraining, "stream drain");
      check_slot(0, 1, SlotActive, "stream drain");
      env.idle(20);
      env.check_counters(0);
      env.check_counters(1);
    endtask
  endclass
