  // COUNTS PAST 2^16
  // Eight inline IDs on "a" and one segment of 9,216 bytes of "a" make
  // 73,728 reports, every one dropped by the disabled ring. The record and
  // RegCntDropped must count them all, in stall mode and with +TRUNC in
  // truncate mode.
  class test_count_exact extends imd_top_test;
    localparam int Len = 9216;
    localparam int Ids = 8;

    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      imd_tenant_cfg c = new();
      imd_segment s;
      string patterns[] = new[Ids];
      longint dropped[2];
      longint written[2];
      env.blk_shared = 32;
      bring_up();
      foreach (patterns[i]) patterns[i] = "a";
      set = fixed_set(patterns, 801);
      c.trunc = $test$plusargs("TRUNC");
      c.ring_en = 0;
      c.blk_floor = Len / 64;
      c.blk_cap = Len / 64;
      c.piece_floor = 24;
      tenant(0, set, c);
      env.apb.read_counter(0, CntDropped, dropped[0]);
      env.apb.read_counter(0, CntWritten, written[0]);

      s = new(0, 1, 1, 1);
      repeat (Len) s.data.push_back("a");
      env.send(s);
      env.wait_done();
      env.idle(10);
      env.apb.read_counter(0, CntDropped, dropped[1]);
      env.apb.read_counter(0, CntWritten, written[1]);

      // model against the stimulus, then the design against the model
      if (s.rec == null || s.rec.status != StOk || s.rec.n_reports != Len * Ids) begin
        tb_error($sformatf("count exact: model predicts %0d reports, the stimulus makes %0d", s.rec == null ? -1 :
                           s.rec.n_reports, Len * Ids));
        return;
      end
      $display("count exact: record %0d written and %0d dropped, RegCntDropped up by %0d and RegCntWritten by %0d, model %0d dropped",
               s.rec.seen_written, s.rec.seen_dropped, dropped[1] - dropped[0], written[1] - written[0], s.rec.n_reports);
      if (s.rec.seen_written != 0 || s.rec.seen_dropped != s.rec.n_reports)
        tb_error($sformatf("count exact: record gives %0d written and %0d dropped, model 0 and %0d", s.rec.seen_written,
                           s.rec.seen_dropped, s.rec.n_reports));
      if (dropped[1] - dropped[0] != s.rec.n_reports || written[1] != written[0])
        tb_error($sformatf("count exact: RegCntDropped up by %0d and RegCntWritten by %0d, model %0d and 0",
                           dropped[1] - dropped[0], written[1] - written[0], s.rec.n_reports));
      env.check_counters(0);
    endtask
  endclass
