// Rule-memory bench: lane model on every crossbar port, load writes and measurements.
module tb_rulemem;
  import imd_pkg::*;
  import rm_tb_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int NumLanes = Cfg.NumLanes;
  localparam int NumHalves = 2 * Cfg.NumBanks;
  localparam real MinReads = 14.0;  // node reads per cycle, full size
  localparam real MinShare = 0.9;  // isolation share of the specification

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  rm_req_t                   req      [NumLanes] [CandPerLane];
  logic    [CandPerLane-1:0] gnt      [NumLanes];
  rm_rsp_t                   rsp      [NumLanes];
  logic                      wr_valid;
  rm_wr_t                    wr;
  logic                      wr_ready;

  imd_rulemem #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .req_i     (req),
      .gnt_o     (gnt),
      .rsp_o     (rsp),
      .wr_valid_i(wr_valid),
      .wr_i      (wr),
      .wr_ready_o(wr_ready)
  );

  rm_env env;
  int    window;
  int    starve_lanes = 3;

  always @(posedge clk) begin
    now <= now + 1;
  end

  // CYCLE STEP
  always @(negedge clk) begin
    if (rst_n && (env != null)) begin
      for (int l = 0; l < NumLanes; l++) begin
        env.gnt[l] = gnt[l];
        env.rsp[l] = rsp[l];
      end
      env.wr_ready = wr_ready;
      env.step();
      for (int l = 0; l < NumLanes; l++) begin
        for (int c = 0; c < CandPerLane; c++) begin
          req[l][c] = env.req[l][c];
        end
      end
      wr_valid = env.wr_valid;
      wr       = env.wr;
    end
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic measure(int cycles);
    env.measuring = 1'b0;
    run_cycles(200);
    env.clear_stats();
    env.measuring = 1'b1;
    run_cycles(cycles);
    env.measuring = 1'b0;
  endtask

  task automatic drain();
    env.set_tenants(1);
    run_cycles(40);
  endtask

  // A starved write port must fail the test, not hang it.
  task automatic wait_loads();
    int limit;
    limit = env.loads.size() * (WriteGap + 1) + 100;
    while ((env.loads.size() > 0) && (limit > 0)) begin
      run_cycles(1);
      limit--;
    end
    if (env.loads.size() > 0) begin
      env.fail($sformatf("%0d load writes still waiting", env.loads.size()));
      env.loads.delete();
    end
  endtask

  // PHASES
  task automatic load_all();
    for (int i = 0; i < env.mem_lines; i++) begin
      env.queue_load(i);
    end
    // every context idle while the memory is filled
    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < NumCtx; c++) begin
        env.ctxs[l][c].ready_at = 64'h7fff_ffff_ffff;
      end
    end
    wait_loads();
    run_cycles(30);
    $display("load: %0d lines written, longest wr_ready wait %0d cycles, issue delay %0d cycles",
             env.writes_done, env.max_write_wait, env.max_write_delay);
    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < NumCtx; c++) begin
        env.ctxs[l][c].ready_at = now;
      end
    end
  endtask

  task automatic uniform_throughput();
    real low;
    real high;
    real pair_low;
    real pair_high;
    real reads;
    env.mode = TrafficUniform;
    env.set_tenants(1);
    measure(window);
    reads = env.rate(env.reads_total);
    env.lane_spread(-1, low, high);
    env.pair_spread(pair_low, pair_high);
    $display("uniform: %0d lanes, %0d halves, %0d cycles: %.2f node reads per cycle", NumLanes,
             NumHalves, env.window_cycles, reads);
    $display("uniform: lane share %.3f to %.3f of the mean, lane-half pairs %.3f to %.3f", low,
             high, pair_low, pair_high);
    if ((NumLanes == 16) && (reads < MinReads)) begin
      env.fail($sformatf("%.2f node reads per cycle, below %.1f", reads, MinReads));
    end
    if ((low < 0.95) || (high > 1.05)) begin
      env.fail("lane shares on uniform traffic are uneven");
    end
    if ((pair_low < 0.7) || (pair_high > 1.3)) begin
      env.fail("lane shares of some half are uneven");
    end
  endtask

  task automatic region_check();
    env.mode = TrafficRegion;
    env.set_tenants(1);
    measure(window / 4);
    $display("region: %0d reads in region, %0d refused with err", env.reads_total, env.err_rsps);
    if ((env.err_rsps == 0) || (env.reads_total == 0)) begin
      env.fail("region phase made no refused or no accepted read");
    end
    drain();
  endtask

  task automatic one_half_with_loads();
    real low;
    real high;
    env.mode = TrafficOneHalf;
    env.target_half = NumHalves / 2 + 1;
    env.set_tenants(1);
    for (int i = 0; i < window / 20; i++) begin
      env.queue_load(($urandom_range(Rows / 2, Rows - 1)) * NumHalves + env.target_half);
    end
    env.max_write_wait  = 0;
    env.max_write_delay = 0;
    measure(window / 2);
    env.lane_spread(env.target_half, low, high);
    $display("one half: %.3f reads per cycle on half %0d, lane share %.3f to %.3f", env.rate(
             env.reads_total), env.target_half, low, high);
    wait_loads();
    run_cycles(30);
    $display("one half: longest wr_ready wait %0d cycles (bound %0d), issue delay %0d (bound %0d)",
             env.max_write_wait, WriteGap, env.max_write_delay, WriteDelay);
    if ((low < 0.9) || (high > 1.1)) begin
      env.fail("lanes do not share the half evenly");
    end
    if ((env.max_write_wait > WriteGap) || (env.max_write_delay > WriteDelay)) begin
      env.fail("load write waited past its bound");
    end
    if (env.max_write_wait < WriteGap - 3) begin
      env.fail("load writes never had to wait for the half, the phase tests nothing");
    end
    drain();
  endtask

  task automatic hot_line(int tenants);
    real base_rate[4];
    real hot_rate [4];
    env.mode = TrafficUniform;
    env.hot_tenant = 0;
    env.set_tenants(tenants);
    measure(window / 2);
    for (int t = 0; t < tenants; t++) begin
      base_rate[t] = env.rate(env.reads_tenant[t]);
    end
    env.mode = TrafficHot;
    env.set_tenants(tenants);
    measure(window / 2);
    for (int t = 0; t < tenants; t++) begin
      hot_rate[t] = env.rate(env.reads_tenant[t]);
    end
    $display("hot line, %0d tenants: tenant A %.2f reads per cycle (%.2f all random)", tenants,
             hot_rate[0], base_rate[0]);
    for (int t = 1; t < tenants; t++) begin
      real share;
      share = hot_rate[t] / base_rate[t];
      $display(
          "hot line, %0d tenants: tenant %0d %.2f reads per cycle (%.2f all random), %.1f%% of all reads, ratio %.3f",
          tenants, t, hot_rate[t], base_rate[t], 100.0 * hot_rate[t] / env.rate(env.reads_total),
          share);
      if (share < MinShare) begin
        env.fail($sformatf("tenant %0d keeps %.3f of its reads next to a hot line", t, share));
      end
    end
    env.mode = TrafficUniform;
    env.hot_tenant = -1;
    drain();
  endtask

  // The schedule under which a half's pointer never moves: lane 0 wins
  // half 0 in the first iteration but takes half 1, and the second iteration
  // serves lane 1 ahead of lane 2 in every cycle. Every lane of the schedule
  // must be granted, and the watchdog fails a context that waits past the
  // grant bound.
  task automatic starvation(int cycles);
    env.mode = TrafficStarve;
    env.set_tenants(1);
    measure(cycles);
    for (int l = 0; l < env.starve_lanes; l++) begin
      $display("starvation: lane %0d %0d grants, longest wait of candidate 0 %0d cycles (bound %0d)",
               l, env.lane_grants[l], env.max_grant_wait[l], env.grant_bound());
      if (env.lane_grants[l] == 0) begin
        env.fail($sformatf("lane %0d never granted in %0d cycles", l, cycles));
      end
    end
    env.mode = TrafficUniform;
    drain();
  endtask

  // TEST
  initial begin
    string test;
    if (!$value$plusargs("window=%d", window)) begin
      window = 20000;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "all";
    end
    void'($value$plusargs("starve_lanes=%d", starve_lanes));
    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < CandPerLane; c++) begin
        req[l][c] = '0;
      end
    end
    wr_valid = 1'b0;
    wr       = '0;
    env      = new(NumLanes, Cfg.NumBanks);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    load_all();
    if (test == "starve") begin
      env.starve_lanes = starve_lanes;
      starvation(window);
    end else begin
      uniform_throughput();
      region_check();
      one_half_with_loads();
      hot_line(2);
      hot_line(4);
      // read everything once more, the lines written under load included
      uniform_throughput();
    end

    $display("responses checked: %0d, errors: %0d", env.rsps_checked, env.errors);
    if (env.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
