  // THROUGHPUT ON UNFILTERED RANDOM TEXT
  // The tenants and the image of top_throughput, with every byte value in
  // the text, so the one-byte patterns match about one byte in eight and
  // the report path can bound the scan. Four flows per tenant and rings of
  // 32,768 entries.
  class test_throughput_random extends test_perf_bench;
    longint rpt_start[64], rpt_end[64];

    function new(imd_env env);
      super.new(env);
      mode = "throughput";
      max_len = 1500;
      flows_per_tenant = 4;
    endfunction

    task sample_reports(ref longint cnt[64]);
      for (int t = 0; t < tenants_used; t++) env.apb.read_counter(t, CntReports, cnt[t]);
    endtask

    task body();
      int window = 12000;
      longint reads = 0;
      longint granted = 0;
      longint reports = 0;
      int one_byte = 0;
      real cycles;
      void'($value$plusargs("WINDOW=%d", window));
      bench_up();
      setup_tenants();
      for (int t = 0; t < tenants_used; t++) begin
        env.apb.write(env.apb.treg(t, RegTRingSize), 15);
        imd_model_ring(t, 15);
        env.sb.ring[t].log2 = 15;
      end
      setup_images();
      foreach (single_byte[b]) one_byte += single_byte[b];
      single_byte = '{default: 0};
      env.held_by_release = 1;

      for (int t = 0; t < tenants_used; t++) begin
        automatic int tt = t;
        fork
          backlog(tt);
        join_none
      end
      env.idle(4000);
      sample(cyc_start, rm_start, cnt_start, bytes_start);
      sample_reports(rpt_start);
      env.idle(window);
      sample(cyc_end, rm_end, cnt_end, bytes_end);
      sample_reports(rpt_end);
      stop = 1;
      env.wait_done();
      env.idle(100);
      for (int t = 0; t < tenants_used; t++) env.check_counters(t);

      for (int t = 0; t < tenants_used; t++) begin
        reads += cnt_end[t] - cnt_start[t];
        granted += rm_end[t] - rm_start[t];
        reports += rpt_end[t] - rpt_start[t];
      end
      cycles = real'(cyc_end - cyc_start);
      $display("perf: %0d tenants on random text, %0d byte values that are whole patterns, segments of %0d to %0d bytes on %0d flows each, %0.2f node reads per cycle by the read counters (target 14), %0.2f granted, %0.3f reports per cycle, %0.2f bytes per cycle",
               tenants_used, one_byte, min_len, max_len, flows_per_tenant, real'(reads) / cycles,
               real'(granted) / cycles, real'(reports) / cycles, real'(bytes_end - bytes_start) / cycles);
      if (real'(reads) / cycles < 14.0)
        tb_error($sformatf("throughput: %0.2f node reads per cycle on random text, target 14", real'(reads) / cycles));
    endtask
  endclass
