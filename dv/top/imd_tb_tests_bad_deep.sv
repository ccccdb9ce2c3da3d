  import "DPI-C" function int imd_ref_set_lines(int set);

  // BITMAP NODE DEEPER THAN 64
  // Tenants 0 and 1 each hold a 64-byte pattern whose depth-64 bitmap node
  // gains a child on one byte, a bitmap node of depth 65. The goto into it
  // is exactly one deeper, so only the depth limit stops the tenant. Each
  // runs the sequence of test_malformed while tenant 2's traffic completes.
  class test_bad_deep_bitmap extends test_malformed;
    localparam int BadDeepBitmap = 32;  // kind number of the image builder
    localparam int Bystander = 2;
    localparam int BystanderSegments = 80;
    localparam int StoppedRecords = 3;  // the trigger and two refused segments

    int bystander_sent;

    function new(imd_env env);
      super.new(env);
    endfunction

    // Short patterns and one of 64 bytes over the same letters
    function int deep_set(int t);
      int first_rule;
      int s;
      sets_made++;
      first_rule = 1000 * sets_made;
      s = env.pattern_set(30, 1, max_len, alphabet, first_rule, 100 + t);
      for (int i = 0; i < 64; i++) imd_ref_stage(i, "a" + $urandom % alphabet);
      if (imd_ref_set_add(s, 64, first_rule + 30) != 0) tb_error("pattern set: builder refused the 64-byte pattern");
      env.build(s);
      return s;
    endfunction

    task deep_tenant(int t);
      int s = deep_set(t);
      imd_segment trig = corrupt(s, BadDeepBitmap, 3 + t, t);
      if (trig.data.size() != 65) begin
        tb_error($sformatf("deep bitmap: trigger of %0d bytes, expected 65", trig.data.size()));
        return;
      end

      // The region takes the appended line
      env.set_lines[s] = imd_ref_set_lines(s);
      tenant(t, s);

      // bytes outside the pattern alphabet stay at the root
      env.send(env.text(t, 1, 1, 0, "########"));
      env.wait_tenant(t);
      trig.open = 0;
      env.send(trig);
      if (trig.rec == null || trig.rec.status != StImageErr)
        tb_error($sformatf("model: trigger of tenant %0d not predicted StImageErr", t));
      env.wait_tenant(t);
      if (!imd_model_stopped(t)) tb_error($sformatf("model: trigger did not reach the damage of tenant %0d", t));
      env.send(env.text(t, 1, 0, 0, "####"));
      env.send(env.text(t, 4, 1, 0, "####"));
      env.wait_tenant(t);
      if (env.sb.status_count[t][StImageErr] != StoppedRecords)
        tb_error($sformatf("deep bitmap: tenant %0d left %0d records with StImageErr, expected %0d", t,
                           env.sb.status_count[t][StImageErr], StoppedRecords));

      // a tenant reset clears the stop
      env.tenant_reset(t);
      env.send(env.text(t, 5, 1, 1, "######"));
    endtask

    task body();
      bring_up();
      set = random_set(30, 9);
      tenant(Bystander, set);
      fork
        for (int i = 0; i < BystanderSegments; i++) begin
          env.send(env.make(Bystander, 9 + i % 4, i < 4, 0, rand_range(1, 300)));
          bystander_sent++;
        end
      join_none
      deep_tenant(0);
      deep_tenant(1);

      // tenant 2 scanned every segment, with exact reports
      while (bystander_sent < BystanderSegments) @(posedge env.vif.clk);
      env.wait_done();
      if (env.sb.status_count[Bystander][StOk] != BystanderSegments || env.sb.inexact[Bystander] ||
          env.sb.reports_written[Bystander] == 0)
        tb_error($sformatf("deep bitmap: tenant %0d left %0d of %0d records with StOk, %0d reports, inexact %0d",
                           Bystander, env.sb.status_count[Bystander][StOk], BystanderSegments,
                           env.sb.reports_written[Bystander], env.sb.inexact[Bystander]));
      env.check_counters(Bystander);
    endtask
  endclass
