// Lane model, load driver and scoreboard of the rule-memory bench.
package rm_tb_pkg;
  import imd_pkg::*;

  localparam int MaxLanes = 16;
  localparam int MaxHalves = 32;
  localparam int NumCtx = 12;
  localparam int NumCand = CandPerLane;
  localparam int Rows = 256;
  localparam int LoopCycles = 8;  // offer of a granted context to its next offer
  localparam int GrantDelay = 2;
  localparam int OfferDelay = 1;  // lane request register, denial seen to the next offer
  localparam int PriorityCycles = 8;  // cycles a lane keeps the crossbar's priority
  localparam int OfferGap = 4;  // longest spacing of a waiting oldest context's offers
  localparam int RspDelay = 5;
  localparam int WriteGap = 19;  // longest wr_ready_o low time, see the notes
  localparam int WriteDelay = 19;  // take to the write's MEM cycle

  typedef logic [LineBits-1:0] line_data_t;

  // RAM accesses seen at the bank pins, pushed by the bound monitors
  typedef struct {
    longint cycle;
    int     half;
    int     row;
    bit     we;
  } ram_access_t;

  longint now = 0;
  ram_access_t ram_log[$];

  typedef enum int {
    TrafficUniform,
    TrafficRegion,
    TrafficOneHalf,
    TrafficHot,
    TrafficStarve
  } traffic_e;

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int w = 0; w < LineBits / 32; w++) begin
      data[w*32+:32] = $urandom();
    end
    return data;
  endfunction

  // CONTEXT OF THE LANE MODEL
  class rm_ctx;
    int     tenant;
    longint ready_at;  // earliest offer
    longint age;  // cycle it became ready, oldest offered first
    bit     offered;
    line_t  line;
    line_t  base;
    line_t  limit;
  endclass

  typedef struct {
    longint     due;
    int         ctx;
    bit         err;
    line_data_t data;
  } rsp_exp_t;

  typedef struct {
    line_t      line;
    line_data_t data;
  } load_t;

  typedef struct {
    line_t  line;
    longint taken;
  } write_exp_t;

  // ENVIRONMENT
  class rm_env;
    int                       num_lanes;
    int                       num_halves;
    int                       mem_lines;
    int                       errors;

    // DUT ports, copied by the top module
    rm_req_t                  req                        [MaxLanes] [  NumCand];
    logic       [NumCand-1:0] gnt                        [MaxLanes];
    rm_rsp_t                  rsp                        [MaxLanes];
    logic                     wr_valid;
    rm_wr_t                   wr;
    logic                     wr_ready;

    // lane model
    rm_ctx                    ctxs                       [MaxLanes] [   NumCtx];
    int                       offer_ctx                  [       4] [ MaxLanes] [NumCand];
    bit                       offer_vld                  [       4] [ MaxLanes] [NumCand];
    rm_req_t                  offer_req                  [       4] [ MaxLanes] [NumCand];
    longint                   offer_when                 [       4];

    // traffic
    traffic_e                 mode;
    int                       tenants;
    int                       hot_tenant;  // -1 for none
    line_t                    hot_line;
    int                       target_half;
    int                       starve_lanes;

    // reference and expectations
    line_data_t               ref_mem                    [      ];
    rsp_exp_t                 exp_rsp                    [MaxLanes] [        $];
    int                       exp_read[longint];
    write_exp_t               exp_write                  [       $];

    // load driver
    load_t                    loads                      [       $];
    longint                   present_since;
    int                       max_write_wait;
    int                       max_write_delay;
    int                       writes_done;

    // statistics
    bit                       measuring;
    longint                   window_cycles;
    longint                   reads_total;
    longint                   reads_tenant               [       4];
    longint                   lane_half                  [MaxLanes] [MaxHalves];
    longint                   err_rsps;
    longint                   rsps_checked;

    // grant bound of candidate 0: first and last offer of the current run
    longint                   run_first                  [MaxLanes] [   NumCtx];
    longint                   run_last                   [MaxLanes] [   NumCtx];
    longint                   max_grant_wait             [MaxLanes];
    longint                   lane_grants                [MaxLanes];

    function new(int lanes, int banks);
      num_lanes       = lanes;
      num_halves      = 2 * banks;
      mem_lines       = num_halves * Rows;
      ref_mem         = new[mem_lines];
      errors          = 0;
      mode            = TrafficUniform;
      tenants         = 1;
      hot_tenant      = -1;
      hot_line        = line_t'(RootLine);
      target_half     = 0;
      starve_lanes    = 3;
      max_write_wait  = 0;
      max_write_delay = 0;
      writes_done     = 0;
      present_since   = -1;
      for (int l = 0; l < MaxLanes; l++) begin
        for (int c = 0; c < NumCtx; c++) begin
          ctxs[l][c]          = new();
          ctxs[l][c].ready_at = 0;
          ctxs[l][c].age      = 0;
          ctxs[l][c].offered  = 1'b0;
          run_first[l][c]     = -1;
          run_last[l][c]      = -1;
        end
        for (int c = 0; c < NumCand; c++) begin
          req[l][c] = '0;
        end
      end
      for (int s = 0; s < 4; s++) begin
        offer_when[s] = -100;
        for (int l = 0; l < MaxLanes; l++) begin
          for (int c = 0; c < NumCand; c++) begin
            offer_vld[s][l][c] = 1'b0;
          end
        end
      end
      wr_valid = 1'b0;
      wr       = '0;
      clear_stats();
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) begin
        $display("FAILED: cycle %0d: %s", now, msg);
      end
    endfunction

    function void clear_stats();
      window_cycles = 0;
      reads_total   = 0;
      err_rsps      = 0;
      for (int t = 0; t < 4; t++) begin
        reads_tenant[t] = 0;
      end
      for (int l = 0; l < MaxLanes; l++) begin
        max_grant_wait[l] = 0;
        lane_grants[l]    = 0;
        for (int h = 0; h < MaxHalves; h++) begin
          lane_half[l][h] = 0;
        end
      end
    endfunction

    // A context offered as candidate 0 at least once in every OfferGap
    // cycles is granted within PriorityCycles x NumLanes + 3 cycles of the
    // first of those offers.
    function int grant_bound();
      return PriorityCycles * num_lanes + 3;
    endfunction

    // TRAFFIC
    function void set_tenants(int count);
      tenants = count;
      for (int l = 0; l < num_lanes; l++) begin
        for (int c = 0; c < NumCtx; c++) begin
          ctxs[l][c].tenant = c / (NumCtx / count);
          new_request(ctxs[l][c], l, c);
        end
      end
    endfunction

    // Starvation schedule: lane 0 offers half 1 ahead of half 0, and lanes 1
    // and up offer half 0 only. Contexts 0 to 8 of lane 0 read half 1, so one
    // of them is ready in every cycle, and contexts 9 to 11 keep an offer on
    // half 0 in every cycle across their denials.
    function int starve_half(int lane, int ctx_idx);
      return ((lane == 0) && (ctx_idx < LoopCycles)) ? 1 : 0;
    endfunction

    function void new_request(rm_ctx ctx, int lane, int ctx_idx);
      ctx.base  = '0;
      ctx.limit = line_t'(max_limit());
      if ((mode == TrafficHot) && (ctx.tenant == hot_tenant)) begin
        ctx.line = hot_line;
      end else if (mode == TrafficStarve) begin
        ctx.line = line_t'($urandom_range(0, Rows - 1) * num_halves + starve_half(lane, ctx_idx));
      end else if (mode == TrafficOneHalf) begin
        // rows 0 to 127, the upper rows take the load writes
        ctx.line = line_t'($urandom_range(0, Rows / 2 - 1) * num_halves + target_half);
      end else if (mode == TrafficRegion) begin
        ctx.base = line_t'($urandom_range(0, mem_lines - 1));
        if ($urandom_range(0, 15) == 0) begin
          // region may run past the memory, so the sum can wrap
          ctx.limit = line_t'($urandom_range(1, 8191));
        end else begin
          ctx.limit = line_t'($urandom_range(1, mem_lines - int'(ctx.base)));
        end
        if ($urandom_range(0, 7) == 0) begin
          ctx.line = line_t'($urandom_range(int'(ctx.limit), 8191));
        end else begin
          ctx.line = line_t'($urandom_range(0, int'(ctx.limit) - 1));
        end
      end else begin
        ctx.line = line_t'($urandom_range(0, max_limit() - 1));
      end
    endfunction

    // The limit field holds at most 8,191 lines, one short of the full memory.
    function int max_limit();
      return (mem_lines < (1 << LineW)) ? mem_lines : (1 << LineW) - 1;
    endfunction

    function int abs_half(rm_ctx ctx);
      return (int'(ctx.base) + int'(ctx.line)) % num_halves;
    endfunction

    function int req_half(rm_req_t r);
      return (int'(r.base) + int'(r.line)) % num_halves;
    endfunction

    function bit in_region(rm_req_t r);
      return (r.line < r.limit) && ((int'(r.base) + int'(r.line)) < mem_lines);
    endfunction

    // ONE CYCLE
    // Called once per cycle after the outputs of the cycle have settled.
    function void step();
      check_ram_log();
      take_grants();
      watch_grant_wait();
      check_responses();
      drive_loads();
      make_offers();
      if (measuring) begin
        window_cycles++;
      end
    endfunction

    function void take_grants();
      int slot;
      slot = int'((now - GrantDelay) % 4);
      if (offer_when[slot] != now - GrantDelay) begin
        for (int l = 0; l < num_lanes; l++) begin
          if (gnt[l] != '0) begin
            fail($sformatf("lane %0d granted without an offer", l));
          end
        end
        return;
      end
      for (int l = 0; l < num_lanes; l++) begin
        if ($countones(gnt[l]) > 1) begin
          fail($sformatf("lane %0d has %0d grants", l, $countones(gnt[l])));
        end
        for (int c = 0; c < NumCand; c++) begin
          rm_ctx ctx;
          if (!offer_vld[slot][l][c]) begin
            if (gnt[l][c]) begin
              fail($sformatf("lane %0d candidate %0d granted but not offered", l, c));
            end
            continue;
          end
          ctx = ctxs[l][offer_ctx[slot][l][c]];
          ctx.offered = 1'b0;
          ctx.ready_at = now + OfferDelay;
          if (gnt[l][c]) begin
            rsp_exp_t e;
            rm_req_t  r;
            bit       ok;
            int       abs_line;
            check_grant_wait(l, offer_ctx[slot][l][c]);
            r        = offer_req[slot][l][c];
            ok       = in_region(r);
            abs_line = int'(r.base) + int'(r.line);
            e.due    = now - GrantDelay + RspDelay;
            e.ctx    = offer_ctx[slot][l][c];
            e.err    = !ok;
            e.data   = ok ? ref_mem[abs_line] : '0;
            exp_rsp[l].push_back(e);
            if (ok) begin
              longint key;
              key = now * 64 + req_half(r);
              if (exp_read.exists(key)) begin
                fail($sformatf("two reads on half %0d", req_half(r)));
              end
              exp_read[key] = abs_line / num_halves;
            end
            if (measuring) begin
              if (ok) begin
                reads_total++;
                reads_tenant[int'(r.tenant)]++;
              end else begin
                err_rsps++;
              end
              lane_half[l][req_half(r)]++;
            end
            ctx.ready_at = now - GrantDelay + LoopCycles;
            ctx.age      = ctx.ready_at;
            new_request(ctx, l, offer_ctx[slot][l][c]);
          end
        end
      end
    endfunction

    function void check_grant_wait(int lane, int ctx_idx);
      longint waited;
      lane_grants[lane]++;
      if (run_first[lane][ctx_idx] < 0) begin
        return;
      end
      waited = now - GrantDelay - run_first[lane][ctx_idx];
      if (waited > max_grant_wait[lane]) begin
        max_grant_wait[lane] = waited;
      end
      run_first[lane][ctx_idx] = -1;
    endfunction

    // Watchdog of the grant bound, so that a starved context fails the test
    // at the bound instead of hanging it.
    function void watch_grant_wait();
      for (int l = 0; l < num_lanes; l++) begin
        for (int c = 0; c < NumCtx; c++) begin
          if ((run_first[l][c] >= 0) && (now - GrantDelay - run_first[l][c] > grant_bound())) begin
            fail($sformatf("lane %0d ctx %0d offered first as candidate 0 in cycle %0d, no grant after %0d cycles",
                           l, c, run_first[l][c], grant_bound()));
            run_first[l][c] = -1;
          end
        end
      end
    endfunction

    function void check_responses();
      for (int l = 0; l < num_lanes; l++) begin
        bit expect_now;
        expect_now = (exp_rsp[l].size() > 0) && (exp_rsp[l][0].due == now);
        if ((exp_rsp[l].size() > 0) && (exp_rsp[l][0].due < now)) begin
          fail($sformatf("lane %0d response due in cycle %0d missing", l, exp_rsp[l][0].due));
          void'(exp_rsp[l].pop_front());
        end
        if (rsp[l].valid && !expect_now) begin
          fail($sformatf("lane %0d unexpected response, ctx %0d", l, rsp[l].ctx));
        end else if (!rsp[l].valid && expect_now) begin
          fail($sformatf("lane %0d response for ctx %0d missing", l, exp_rsp[l][0].ctx));
          void'(exp_rsp[l].pop_front());
        end else if (expect_now) begin
          rsp_exp_t e;
          e = exp_rsp[l].pop_front();
          rsps_checked++;
          if (int'(rsp[l].ctx) != e.ctx) begin
            fail($sformatf("lane %0d response ctx %0d, expected %0d", l, rsp[l].ctx, e.ctx));
          end
          if (rsp[l].err != e.err) begin
            fail($sformatf("lane %0d ctx %0d err %0b, expected %0b", l, e.ctx, rsp[l].err, e.err));
          end
          if (rsp[l].data != e.data) begin
            fail($sformatf("lane %0d ctx %0d data mismatch", l, e.ctx));
          end
        end
      end
    endfunction

    // Every RAM access at the bank pins must be one that the bench expects.
    function void check_ram_log();
      longint key;
      while ((ram_log.size() > 0) && (ram_log[0].cycle < now)) begin
        ram_access_t a;
        a = ram_log.pop_front();
        if (a.we) begin
          write_exp_t w;
          int delay;
          if (exp_write.size() == 0) begin
            fail($sformatf("unexpected write on half %0d row %0d", a.half, a.row));
            continue;
          end
          w = exp_write.pop_front();
          if ((int'(w.line) % num_halves != a.half) || (int'(w.line) / num_halves != a.row)) begin
            fail($sformatf("write of line %0d seen on half %0d row %0d", w.line, a.half, a.row));
          end
          delay = int'(a.cycle - w.taken);
          if (delay > max_write_delay) begin
            max_write_delay = delay;
          end
          writes_done++;
        end else begin
          key = a.cycle * 64 + a.half;
          if (!exp_read.exists(key)) begin
            fail($sformatf("unexpected read on half %0d row %0d", a.half, a.row));
          end else begin
            if (exp_read[key] != a.row) begin
              fail($sformatf(
                   "read on half %0d row %0d, expected row %0d", a.half, a.row, exp_read[key]));
            end
            exp_read.delete(key);
          end
        end
      end
      if (exp_read.first(key)) begin
        do begin
          if (key / 64 >= now) begin
            break;
          end
          fail($sformatf("read on half %0d in cycle %0d missing", key % 64, key / 64));
          exp_read.delete(key);
        end while (exp_read.first(
            key
        ));
      end
    endfunction

    // LOAD DRIVER
    function void drive_loads();
      wr_valid = 1'b0;
      if (loads.size() == 0) begin
        return;
      end
      if (present_since < 0) begin
        present_since = now;
      end
      wr_valid = 1'b1;
      wr.line  = loads[0].line;
      wr.data  = loads[0].data;
      // wr_ready_o is a register output, so the take is known now
      if (wr_ready) begin
        int wait_cycles;
        write_exp_t w;
        wait_cycles = int'(now - present_since);
        if (wait_cycles > max_write_wait) begin
          max_write_wait = wait_cycles;
        end
        w.line  = wr.line;
        w.taken = now;
        exp_write.push_back(w);
        ref_mem[wr.line] = wr.data;
        void'(loads.pop_front());
        present_since = -1;
      end
    endfunction

    function void queue_load(int line);
      load_t ld;
      ld.line = line_t'(line);
      ld.data = random_line_data();
      loads.push_back(ld);
    endfunction

    // LANE MODEL OFFERS
    // Up to four ready contexts, oldest first, at most one per half.
    function void make_offers();
      int slot;
      slot = int'(now % 4);
      offer_when[slot] = now;
      for (int l = 0; l < MaxLanes; l++) begin
        for (int c = 0; c < NumCand; c++) begin
          offer_vld[slot][l][c] = 1'b0;
          req[l][c] = '0;
        end
      end
      for (int l = 0; l < num_lanes; l++) begin
        int order[$];
        bit used[MaxHalves];
        int taken;
        if ((mode == TrafficStarve) && (l >= starve_lanes)) begin
          continue;
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (!ctxs[l][c].offered && (ctxs[l][c].ready_at <= now)) begin
            order.push_back(c);
          end
        end
        for (int i = 1; i < order.size(); i++) begin
          int j;
          int v;
          v = order[i];
          j = i - 1;
          while ((j >= 0) && later(l, order[j], v)) begin
            order[j+1] = order[j];
            j--;
          end
          order[j+1] = v;
        end
        for (int h = 0; h < MaxHalves; h++) begin
          used[h] = 1'b0;
        end
        taken = 0;
        foreach (order[i]) begin
          rm_ctx ctx;
          ctx = ctxs[l][order[i]];
          if (taken == NumCand) begin
            break;
          end
          if (used[abs_half(ctx)]) begin
            continue;
          end
          used[abs_half(ctx)] = 1'b1;
          req[l][taken].valid  = 1'b1;
          req[l][taken].ctx    = ctx_t'(order[i]);
          req[l][taken].line   = ctx.line;
          req[l][taken].base   = ctx.base;
          req[l][taken].limit  = ctx.limit;
          req[l][taken].tenant = tenant_t'(ctx.tenant);
          req[l][taken].half   = RmHalfW'(abs_half(ctx));
          offer_ctx[slot][l][taken] = order[i];
          offer_vld[slot][l][taken] = 1'b1;
          offer_req[slot][l][taken] = req[l][taken];
          ctx.offered = 1'b1;
          if (taken == 0) begin
            if ((run_first[l][order[i]] < 0) || (now - run_last[l][order[i]] > OfferGap)) begin
              run_first[l][order[i]] = now;
            end
            run_last[l][order[i]] = now;
          end
          taken++;
        end
      end
    endfunction

    // Offer order of the lane model, oldest first. In the starvation schedule
    // lane 0 puts its half 1 contexts ahead of the rest, which no lane does.
    function bit later(int lane, int a, int b);
      if ((mode == TrafficStarve) && (lane == 0) && (starve_half(0, a) != starve_half(0, b))) begin
        return starve_half(0, b) == 1;
      end
      return ctxs[lane][a].age > ctxs[lane][b].age;
    endfunction

    // REPORTS
    function real rate(longint count);
      return (window_cycles == 0) ? 0.0 : real'(count) / real'(window_cycles);
    endfunction

    // Lane shares of one half, or of all halves when half is negative
    function void lane_spread(int half, output real low, output real high);
      longint per_lane[MaxLanes];
      longint sum;
      sum = 0;
      for (int l = 0; l < num_lanes; l++) begin
        per_lane[l] = 0;
        for (int h = 0; h < num_halves; h++) begin
          if ((half < 0) || (h == half)) begin
            per_lane[l] += lane_half[l][h];
          end
        end
        sum += per_lane[l];
      end
      low  = 1.0e9;
      high = 0.0;
      for (int l = 0; l < num_lanes; l++) begin
        real share;
        share = (sum == 0) ? 0.0 : real'(per_lane[l]) * num_lanes / real'(sum);
        if (share < low) begin
          low = share;
        end
        if (share > high) begin
          high = share;
        end
      end
    endfunction

    // Worst (lane, half) count against the mean of all pairs
    function void pair_spread(output real low, output real high);
      longint sum;
      real    mean;
      sum = 0;
      for (int l = 0; l < num_lanes; l++) begin
        for (int h = 0; h < num_halves; h++) begin
          sum += lane_half[l][h];
        end
      end
      mean = real'(sum) / real'(num_lanes * num_halves);
      low  = 1.0e9;
      high = 0.0;
      for (int l = 0; l < num_lanes; l++) begin
        for (int h = 0; h < num_halves; h++) begin
          real share;
          share = (mean == 0.0) ? 0.0 : real'(lane_half[l][h]) / mean;
          if (share < low) begin
            low = share;
          end
          if (share > high) begin
            high = share;
          end
        end
      end
    endfunction
  endclass

endpackage
