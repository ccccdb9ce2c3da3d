  // LEGAL ENCODINGS THE BUILDER NEVER WRITES
  // Tenant k runs on an image given odd encoding k of the image builder at
  // every site of its kind: high bits in the slots that hold a line, out
  // bits and chain bytes past the states of a path line, inline IDs and a
  // list pointer under out clear, an empty list line at the end of each
  // pattern's list, and cont above 0 on lone list lines with next_vld clear.
  // Each image must report exactly what its patterns match.
  class test_image_odd_fields extends imd_top_test;
    localparam int OddFirst = 40;  // kind numbers of the image builder
    localparam int OddKinds = 5;
    localparam int Segments = 240;

    imd_segment trig[OddKinds];
    int sent[OddKinds];

    function new(imd_env env);
      super.new(env);
    endfunction

    // Random text with the trigger placed in it
    function imd_segment carrier(int t, int flow, bit open, bit close);
      imd_segment s = env.make(t, flow, open, close, rand_range(trig[t].data.size(), chance(10) ? 1300 : 600));
      int at = rand_range(0, s.data.size() - trig[t].data.size());
      foreach (trig[t].data[i]) s.data[at + i] = trig[t].data[i];
      return s;
    endfunction

    task body();
      int sets[OddKinds];
      bit open[int];
      bring_up();
      for (int t = 0; t < OddKinds; t++) begin
        sets[t] = random_set(40, 70 + t);
        trig[t] = corrupt(sets[t], OddFirst + t, 5 + t, t);
        trig[t].flow = 16 * t;
        env.set_lines[sets[t]] = imd_ref_set_lines(sets[t]);
        tenant(t, sets[t]);
      end

      // each trigger alone on a fresh flow
      for (int t = 0; t < OddKinds; t++) begin
        env.send(trig[t]);
        sent[t]++;
      end
      env.wait_done();
      for (int t = 0; t < OddKinds; t++)
        if (trig[t].rec == null || trig[t].rec.status != StOk)
          tb_error($sformatf("odd fields: trigger of tenant %0d not predicted StOk", t));

      // triggers inside text, across segments and pieces, and random text
      for (int i = 0; i < Segments; i++) begin
        int t = $urandom % OddKinds;
        int flow = 16 * t + 1 + $urandom % 4;
        bit o = !open.exists(flow);
        bit c = !o && chance(10);
        if (chance(40)) env.send(carrier(t, flow, o, c));
        else env.send(env.make(t, flow, o, c, rand_range(1, chance(10) ? 1300 : 400)));
        sent[t]++;
        if (c) open.delete(flow);
        else open[flow] = 1;
      end
      env.wait_done();

      for (int t = 0; t < OddKinds; t++) begin
        if (env.sb.status_count[t][StOk] != sent[t] || env.sb.inexact[t] || env.sb.reports_written[t] == 0)
          tb_error($sformatf("odd fields: tenant %0d left %0d of %0d records with StOk, %0d reports, inexact %0d", t,
                             env.sb.status_count[t][StOk], sent[t], env.sb.reports_written[t], env.sb.inexact[t]));
        env.check_counters(t);
      end
    endtask
  endclass
