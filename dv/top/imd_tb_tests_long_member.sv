  // MEMBERS PAST 16,383 BYTES
  // A refused member moves its flow's offset by its whole length, so the
  // reports of the next member sit after all of its bytes. The record's
  // length field saturates at 65,535.
  class test_long_member extends imd_top_test;
    localparam int Flow = 9;
    localparam int Patterns = 30;
    localparam int Member = 320;
    localparam int Planted = 6;
    localparam int LongLens[2] = '{18955, 65600};

    string patterns[];
    longint offset;

    function new(imd_env env);
      super.new(env);
    endfunction

    function string letters(int len);
      string text = "";
      for (int i = 0; i < len; i++) text = {text, string'(8'("a" + $urandom % 26))};
      return text;
    endfunction

    // Random letters with six patterns of the image placed in them
    function imd_segment matching();
      imd_segment s = env.make(0, Flow, 0, 0, Member, 26);
      for (int k = 0; k < Planted; k++) begin
        string p = patterns[$urandom % Patterns];
        int at = 10 + 50 * k + $urandom % (40 - p.len());
        for (int i = 0; i < p.len(); i++) s.data[at + i] = p[i];
      end
      return s;
    endfunction

    // The model's outcome against the stimulus
    task member(imd_segment s, bit refused);
      int len = s.data.size();
      int field = len > 65535 ? 65535 : len;
      env.send(s);
      env.wait_done();
      if (s.rec == null) begin
        tb_error($sformatf("long member: no record predicted for %0d bytes", len));
        return;
      end
      $display("long member: %0d bytes at flow offset %0d, status %0d, length field %0d, %0d reports", len, offset,
               s.rec.status, s.rec.len, s.rec.n_reports);
      if (s.rec.len != field || (s.rec.status != StOk) != refused)
        tb_error($sformatf("long member: model gives %0d bytes length field %0d and status %0d, stimulus gives length field %0d and %s",
                           len, s.rec.len, s.rec.status, field, refused ? "a refusal" : "StOk"));

      // a refused member has no offset in the model's outcome
      if (!refused && (s.rec.seg_off != int'(32'(offset)) || s.rec.n_reports == 0))
        tb_error($sformatf("long member: model places %0d bytes at offset %0d with %0d reports, stimulus gives offset %0d and at least one report",
                           len, s.rec.seg_off, s.rec.n_reports, offset));
      offset += len;
    endtask

    task body();
      imd_tenant_cfg c = new();
      imd_segment s;
      env.blk_shared = 0;
      bring_up();
      for (int t = 1; t < Tenants; t++) env.apb.write(env.apb.treg(t, RegTBlkLimits), 0);
      patterns = new[Patterns];
      foreach (patterns[i]) patterns[i] = letters(rand_range(2, 8));
      set = fixed_set(patterns, 700);
      c.blk_floor = ImdCfg.NumBlocks;
      c.blk_cap = ImdCfg.NumBlocks;
      tenant(0, set, c);

      s = env.make(0, Flow, 1, 0, rand_range(1, 700), 26);
      member(s, 0);
      foreach (LongLens[k]) begin
        member(env.make(0, Flow, 0, 0, LongLens[k], 26), 1);
        member(matching(), 0);
      end
      env.idle(20);
      env.check_counters(0);
    endtask
  endclass
