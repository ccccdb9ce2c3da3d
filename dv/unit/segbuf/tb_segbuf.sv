interface segbuf_if;
  import imd_pkg::*;
  localparam imd_cfg_t Cfg = ImdCfg;

  logic               clk;
  logic               rst_n;
  logic               init_done;
  logic               alloc_valid;
  block_t             alloc_block;
  logic               alloc_take;
  tenant_t            alloc_tenant;
  logic               ref_valid;
  block_t             ref_block;
  logic       [  1:0] ref_count;
  logic               ref_ready;
  logic               freed_valid;
  tenant_t            freed_tenant;
  logic               wr_valid;
  chunk_t             wr_chunk;
  logic       [255:0] wr_data;
  logic               wr_ready;
  logic               fetch_valid    [Cfg.NumLanes];
  fetch_req_t         fetch_req      [Cfg.NumLanes];
  logic               fetch_ready    [Cfg.NumLanes];
  logic               fetch_rsp_valid[Cfg.NumLanes];
  fetch_rsp_t         fetch_rsp      [Cfg.NumLanes];
  logic               rel_valid      [Cfg.NumLanes];
  block_t             rel_block      [Cfg.NumLanes];
  logic               rel_ready      [Cfg.NumLanes];
endinterface

package tb_segbuf_pkg;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumBlocks = Cfg.NumBlocks;
  localparam int unsigned FetchLatency = 3;
  localparam int unsigned FreedLatency = 5;
  localparam int unsigned FetchWaitBound = 2 * NumLanes - 1;
  localparam int unsigned NumSegBanks = 8;  // chunks interleave by chunk[2:0]

  typedef struct {
    int unsigned  cycle;
    logic [3:0]   ctx;
    logic         sel;
    logic [255:0] data;
    bit           check_data;
  } fetch_exp_t;

  typedef struct {
    int unsigned cycle;
    tenant_t     tenant;
  } freed_exp_t;

  typedef struct {
    chunk_t       chunk;
    logic [255:0] data;
    int           block;  // -1 for a scratch write
  } write_t;

  // Reference model of the buffer and driver of every port
  class segbuf_env;
    virtual segbuf_if vif;

    // model state, as written by the writes taken and by those that won their bank
    logic [255:0] chunk_data[int unsigned];
    logic [255:0] bank_data[int unsigned];
    bit allocated[NumBlocks];
    tenant_t owner[NumBlocks];
    int unsigned refs_left[NumBlocks];
    int unsigned writes_left[NumBlocks];

    // ports
    write_t wr_queue[$];
    int unsigned ref_queue[$];
    int unsigned ref_count_of[NumBlocks];
    int unsigned ref_wait;
    int unsigned lane_tokens[NumLanes][$];
    int unsigned rel_pick[NumLanes];
    bit fetch_on[NumLanes];
    fetch_req_t fetch_held[NumLanes];
    bit rel_on[NumLanes];
    fetch_exp_t fetch_exp[NumLanes][$];
    // Requests that competed for their bank in the last cycle, taken then or
    // held in the port's skid. Whether one won shows in the next cycle's
    // ready, which is high exactly when the port's skid is empty.
    bit wr_bank_on;
    chunk_t wr_bank_chunk;
    logic [255:0] wr_bank_data;
    int unsigned wr_since;
    bit fetch_bank_on[NumLanes];
    fetch_req_t fetch_bank_req[NumLanes];
    int unsigned fetch_since[NumLanes];
    // Releases taken into their lane's slot, which competes for the count
    // update from the next cycle on. The lane's ready is high exactly when
    // its slot is empty or chosen in that cycle.
    bit rel_slot_on[NumLanes];
    int unsigned rel_slot_block[NumLanes];
    int unsigned rel_since[NumLanes];
    freed_exp_t freed_exp[$];
    bit write_first[NumSegBanks];  // the write wins the next meeting on the bank

    // knobs
    int unsigned take_pct;
    int unsigned fetch_pct;
    int unsigned rel_pct;
    bit allow_alloc;
    bit hammer;  // every lane reads bank 0, writes go to bank 0
    int unsigned hammer_blocks[$];
    int unsigned scratch_block;

    // results
    int unsigned cycle;
    int unsigned errors;
    int unsigned max_wr_wait;
    int unsigned max_fetch_wait;
    int unsigned n_fetches;
    int unsigned n_writes;
    int unsigned n_releases;
    int unsigned n_freed;
    int unsigned n_takes;
    int unsigned multi_release_cycles;
    int unsigned n_freed_start;
    int unsigned max_rel_wait;

    function new(virtual segbuf_if vif);
      this.vif = vif;
      take_pct = 60;
      fetch_pct = 70;
      rel_pct = 10;
      allow_alloc = 1;
      hammer = 0;
      clear();
    endfunction

    function void clear();
      chunk_data.delete();
      bank_data.delete();
      foreach (allocated[b]) begin
        allocated[b]   = 0;
        refs_left[b]   = 0;
        writes_left[b] = 0;
      end
      wr_queue.delete();
      ref_queue.delete();
      freed_exp.delete();
      for (int l = 0; l < NumLanes; l++) begin
        lane_tokens[l].delete();
        fetch_exp[l].delete();
        fetch_bank_on[l] = 0;
        rel_slot_on[l] = 0;
        fetch_on[l] = 0;
        rel_on[l] = 0;
      end
      wr_bank_on = 0;
      ref_wait = 0;
      foreach (write_first[b]) write_first[b] = 1;
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    function logic [255:0] random_data();
      logic [255:0] d;
      for (int i = 0; i < 8; i++) begin
        d[i*32+:32] = $urandom;
      end
      return d;
    endfunction

    function chunk_t chunk_of(int unsigned block, int unsigned half);
      return chunk_t'(block * 2 + half);
    endfunction

    function int unsigned outstanding_blocks();
      int unsigned n = 0;
      foreach (allocated[b]) n += allocated[b];
      return n;
    endfunction

    // Drive every input for the coming cycle
    function void drive();
      // allocation
      vif.alloc_take   = 0;
      vif.alloc_tenant = tenant_t'($urandom_range(0, Cfg.NumTenants - 1));
      if (allow_alloc && vif.alloc_valid && ($urandom_range(
              0, 99
          ) < take_pct) && (wr_queue.size() < 8)) begin
        vif.alloc_take = 1;
      end

      // writes
      vif.wr_valid  = (wr_queue.size() != 0);
      vif.wr_chunk  = (wr_queue.size() != 0) ? wr_queue[0].chunk : '0;
      vif.wr_data   = (wr_queue.size() != 0) ? wr_queue[0].data : '0;

      // counts
      vif.ref_valid = (ref_queue.size() != 0);
      vif.ref_block = (ref_queue.size() != 0) ? block_t'(ref_queue[0]) : '0;
      vif.ref_count = (ref_queue.size() != 0) ? 2'(ref_count_of[ref_queue[0]]) : '0;

      // lanes
      for (int l = 0; l < NumLanes; l++) begin
        // a pending request is held until taken
        if (!fetch_on[l]) begin
          if (hammer && hammer_blocks.size() != 0) begin
            int unsigned b = hammer_blocks[$urandom_range(0, hammer_blocks.size()-1)];
            fetch_on[l] = 1;
            fetch_held[l].chunk = chunk_of(b, 0);
            fetch_held[l].ctx = ctx_t'($urandom);
            fetch_held[l].sel = 1'($urandom);
          end else if (!hammer && lane_tokens[l].size() != 0 && ($urandom_range(
                  0, 99
              ) < fetch_pct)) begin
            int unsigned b = lane_tokens[l][$urandom_range(0, lane_tokens[l].size()-1)];
            fetch_on[l] = 1;
            fetch_held[l].chunk = chunk_of(b, $urandom_range(0, 1));
            fetch_held[l].ctx = ctx_t'($urandom);
            fetch_held[l].sel = 1'($urandom);
          end
        end
        if (!rel_on[l] && !hammer && lane_tokens[l].size() != 0 && ($urandom_range(
                0, 99
            ) < rel_pct)) begin
          rel_pick[l] = $urandom_range(0, lane_tokens[l].size() - 1);
          rel_on[l]   = 1;
        end
        vif.fetch_valid[l] = fetch_on[l];
        vif.fetch_req[l]   = fetch_on[l] ? fetch_held[l] : '0;
        vif.rel_valid[l]   = rel_on[l];
        vif.rel_block[l]   = rel_on[l] ? block_t'(lane_tokens[l][rel_pick[l]]) : '0;
      end
    endfunction

    // A block whose count is set goes to the lanes, one token per reference
    function void hand_out(int unsigned b);
      for (int unsigned r = 0; r < refs_left[b]; r++) begin
        lane_tokens[$urandom_range(0, NumLanes-1)].push_back(b);
      end
    endfunction

    function void block_freed(int unsigned b);
      allocated[b] = 0;
      freed_exp.push_back('{cycle + FreedLatency, owner[b]});
    endfunction

    // Requests of the last cycle that won their bank. A write and a fetch
    // that met on a bank took turns, the write first after reset, and a
    // lone access changed no turn.
    function void resolve_banks();
      bit wr_won = wr_bank_on && vif.wr_ready;
      bit fetch_won[NumLanes];

      for (int l = 0; l < NumLanes; l++) begin
        fetch_won[l] = fetch_bank_on[l] && vif.fetch_ready[l];
      end
      for (int unsigned b = 0; b < NumSegBanks; b++) begin
        bit write_here = wr_bank_on && (wr_bank_chunk[2:0] == 3'(b));
        bit fetch_here = 0;
        bit fetch_took = 0;
        for (int l = 0; l < NumLanes; l++) begin
          if (fetch_bank_on[l] && (fetch_bank_req[l].chunk[2:0] == 3'(b))) begin
            fetch_here = 1;
            fetch_took |= fetch_won[l];
          end
        end
        if (write_here && fetch_here) begin
          if (wr_won != write_first[b] || fetch_took == write_first[b])
            fail($sformatf("bank %0d meeting: write won %0b, fetch won %0b, write's turn %0b",
                           b, wr_won, fetch_took, write_first[b]));
          write_first[b] = !write_first[b];
        end
      end

      // A fetch reads the chunk as the writes that won in earlier cycles left
      // it. A write of the same chunk is on the same bank, so it cannot win
      // in the fetch's cycle.
      for (int l = 0; l < NumLanes; l++) begin
        if (fetch_won[l]) begin
          chunk_t c = fetch_bank_req[l].chunk;
          bit     known = bank_data.exists(c);
          if (!known) fail($sformatf("lane %0d fetch of chunk %0d won before the chunk's write", l, c));
          fetch_exp[l].push_back('{cycle - 1 + FetchLatency, fetch_bank_req[l].ctx, fetch_bank_req[l].sel,
                                   known ? bank_data[c] : '0, known});
          if (cycle - 1 - fetch_since[l] > max_fetch_wait) max_fetch_wait = cycle - 1 - fetch_since[l];
          fetch_bank_on[l] = 0;
        end
      end
      if (wr_won) begin
        bank_data[wr_bank_chunk] = wr_bank_data;
        if (cycle - 1 - wr_since > max_wr_wait) max_wr_wait = cycle - 1 - wr_since;
        wr_bank_on = 0;
      end

      // a port's ready is low only while its skid holds a request
      if (!wr_bank_on && !vif.wr_ready) fail("wr_ready low with no write held");
      for (int l = 0; l < NumLanes; l++) begin
        if (!fetch_bank_on[l] && !vif.fetch_ready[l])
          fail($sformatf("lane %0d fetch_ready low with no fetch held", l));
      end
    endfunction

    // Sample the handshakes of the cycle, just before the clock edge
    function void sample ();
      int unsigned offers = 0;
      int unsigned n_chosen = 0;

      resolve_banks();

      // allocation
      if (vif.alloc_take) begin
        int unsigned b = vif.alloc_block;
        n_takes++;
        if (b >= NumBlocks) begin
          fail($sformatf("allocated block %0d out of range", b));
        end else if (allocated[b]) begin
          fail($sformatf("block %0d allocated twice", b));
        end else begin
          allocated[b] = 1;
          owner[b] = vif.alloc_tenant;
          refs_left[b] = 0;
          writes_left[b] = 2;
          for (int unsigned h = 0; h < 2; h++) begin
            wr_queue.push_back('{chunk_of(b, h), random_data(), int'(b)});
          end
        end
      end

      // writes
      if (vif.wr_valid) begin
        if (vif.wr_ready) begin
          write_t w = wr_queue.pop_front();
          n_writes++;
          chunk_data[w.chunk] = w.data;
          wr_bank_on = 1;
          wr_bank_chunk = w.chunk;
          wr_bank_data = w.data;
          wr_since = cycle;
          if (w.block >= 0) begin
            writes_left[w.block]--;
            if (writes_left[w.block] == 0) begin
              int unsigned pick = $urandom_range(0, 9);
              ref_count_of[w.block] = (pick < 2) ? 0 : (pick < 7) ? 1 : (pick < 9) ? 2 : 3;
              if (hammer) ref_count_of[w.block] = 1;
              ref_queue.push_back(w.block);
            end
          end else if (hammer) begin
            wr_queue.push_back('{w.chunk, random_data(), -1});
          end
        end
      end

      // counts
      if (vif.ref_valid && vif.ref_ready) begin
        int unsigned b = ref_queue.pop_front();
        n_chosen++;
        refs_left[b] = ref_count_of[b];
        if (refs_left[b] == 0) begin
          block_freed(b);
        end else if (hammer) begin
          hammer_blocks.push_back(b);
        end else begin
          hand_out(b);
        end
      end

      // lane fetches and releases
      for (int l = 0; l < NumLanes; l++) begin
        if (vif.fetch_valid[l] && vif.fetch_ready[l]) begin
          chunk_t c = vif.fetch_req[l].chunk;
          n_fetches++;
          if (!chunk_data.exists(c)) fail($sformatf("lane %0d fetch of unwritten chunk %0d", l, c));
          fetch_bank_on[l]  = 1;
          fetch_bank_req[l] = vif.fetch_req[l];
          fetch_since[l]    = cycle;
          fetch_on[l]       = 0;
        end
        if (rel_slot_on[l]) offers++;
        if (rel_slot_on[l] && vif.rel_ready[l]) begin
          int unsigned b = rel_slot_block[l];
          n_chosen++;
          if (cycle - rel_since[l] > max_rel_wait) max_rel_wait = cycle - rel_since[l];
          if (refs_left[b] == 0) begin
            fail($sformatf("release of block %0d beyond its count", b));
          end else begin
            refs_left[b]--;
            if (refs_left[b] == 0) block_freed(b);
          end
          rel_slot_on[l] = 0;
        end else if (!rel_slot_on[l] && !vif.rel_ready[l]) begin
          fail($sformatf("lane %0d rel_ready low with an empty slot", l));
        end
        if (vif.rel_valid[l] && vif.rel_ready[l]) begin
          n_releases++;
          rel_slot_block[l] = vif.rel_block[l];
          rel_since[l] = cycle + 1;
          rel_slot_on[l] = 1;
          lane_tokens[l].delete(rel_pick[l]);
          rel_on[l] = 0;
        end
      end
      if (n_chosen > 1) fail($sformatf("%0d count updates chosen in one cycle", n_chosen));
      if (offers > 1) multi_release_cycles++;
    endfunction

    // Outputs registered at the last edge
    function void check_outputs();
      for (int l = 0; l < NumLanes; l++) begin
        if (vif.fetch_rsp_valid[l]) begin
          if (fetch_exp[l].size() == 0) begin
            fail($sformatf("lane %0d unexpected fetch response", l));
          end else begin
            fetch_exp_t e = fetch_exp[l].pop_front();
            if (e.cycle != cycle)
              fail($sformatf("lane %0d response at %0d, expected %0d", l, cycle, e.cycle));
            if (vif.fetch_rsp[l].ctx != e.ctx || vif.fetch_rsp[l].sel != e.sel)
              fail($sformatf("lane %0d response tag mismatch", l));
            if (e.check_data && vif.fetch_rsp[l].data !== e.data)
              fail($sformatf("lane %0d response data mismatch", l));
          end
        end else if (fetch_exp[l].size() != 0 && fetch_exp[l][0].cycle <= cycle) begin
          fail($sformatf("lane %0d fetch response missing", l));
          void'(fetch_exp[l].pop_front());
        end
      end
      if (vif.freed_valid) begin
        n_freed++;
        if (freed_exp.size() == 0) begin
          fail("unexpected freed notice");
        end else begin
          freed_exp_t e = freed_exp.pop_front();
          if (e.cycle != cycle)
            fail($sformatf("freed notice at %0d, expected %0d", cycle, e.cycle));
          if (vif.freed_tenant != e.tenant)
            fail($sformatf("freed tenant %0d, expected %0d", vif.freed_tenant, e.tenant));
        end
      end else if (freed_exp.size() != 0 && freed_exp[0].cycle <= cycle) begin
        fail("freed notice missing");
        void'(freed_exp.pop_front());
      end
      if (max_wr_wait > 1) fail($sformatf("write waited %0d cycles", max_wr_wait));
      if (max_fetch_wait > FetchWaitBound)
        fail($sformatf("fetch waited %0d cycles", max_fetch_wait));
      // round robin over the lanes and the count port
      if (max_rel_wait > NumLanes) fail($sformatf("release waited %0d cycles", max_rel_wait));
    endfunction

    function void idle_inputs();
      vif.alloc_take = 0;
      vif.alloc_tenant = '0;
      vif.ref_valid = 0;
      vif.ref_block = '0;
      vif.ref_count = '0;
      vif.wr_valid = 0;
      vif.wr_chunk = '0;
      vif.wr_data = '0;
      for (int l = 0; l < NumLanes; l++) begin
        vif.fetch_valid[l] = 0;
        vif.fetch_req[l]   = '0;
        vif.rel_valid[l]   = 0;
        vif.rel_block[l]   = '0;
      end
    endfunction

    task tick();
      @(posedge vif.clk);
      #1;
      cycle++;
      check_outputs();
      drive();
      #1;
      sample ();
    endtask

    task run(int unsigned cycles);
      for (int unsigned i = 0; i < cycles; i++) tick();
    endtask

    function int unsigned tokens();
      int unsigned n = 0;
      for (int l = 0; l < NumLanes; l++)
        n += lane_tokens[l].size() + fetch_on[l] + rel_on[l] + fetch_bank_on[l] + rel_slot_on[l];
      return n + wr_bank_on;
    endfunction

    // Let every block go back and check that the whole buffer is free again
    task drain_and_count();
      int unsigned guard = 0;
      bit seen[NumBlocks];
      int unsigned distinct = 0;
      allow_alloc = 0;
      rel_pct = 50;
      n_freed_start = n_freed;
      for (guard = 0; guard < 200000; guard++) begin
        if (tokens() == 0 && wr_queue.size() == 0 && ref_queue.size() == 0 && freed_exp.size() == 0)
          break;
        tick();
      end
      run(10);
      if (outstanding_blocks() != 0)
        fail($sformatf("%0d blocks still allocated", outstanding_blocks()));
      foreach (seen[b]) seen[b] = 0;
      // take every block once
      for (int unsigned i = 0; i < NumBlocks + 8; i++) begin
        @(posedge vif.clk);
        #1;
        cycle++;
        check_outputs();
        idle_inputs();
        vif.alloc_take = vif.alloc_valid;
        #1;
        if (vif.alloc_take) begin
          int unsigned b = vif.alloc_block;
          if (seen[b]) fail($sformatf("block %0d twice in the free list", b));
          else distinct++;
          seen[b] = 1;
          allocated[b] = 1;
          owner[b] = vif.alloc_tenant;
          ref_count_of[b] = 0;
          ref_queue.push_back(b);
        end
      end
      if (distinct != NumBlocks)
        fail($sformatf("free list holds %0d blocks, expected %0d", distinct, NumBlocks));

      // give them all back with a count of zero
      for (guard = 0; guard < 10000; guard++) begin
        if (ref_queue.size() == 0 && freed_exp.size() == 0) break;
        tick();
      end
      if (outstanding_blocks() != 0) fail("blocks not returned by a zero count");
      allow_alloc = 1;
      rel_pct = 10;
    endtask
  endclass
endpackage

module tb_segbuf;
  import imd_pkg::*;
  import tb_segbuf_pkg::*;

  segbuf_if sif ();

  initial begin
    sif.clk = 0;
    forever #5 sif.clk = ~sif.clk;
  end

  imd_segbuf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (sif.clk),
      .rst_ni           (sif.rst_n),
      .init_done_o      (sif.init_done),
      .alloc_valid_o    (sif.alloc_valid),
      .alloc_block_o    (sif.alloc_block),
      .alloc_take_i     (sif.alloc_take),
      .alloc_tenant_i   (sif.alloc_tenant),
      .ref_valid_i      (sif.ref_valid),
      .ref_block_i      (sif.ref_block),
      .ref_count_i      (sif.ref_count),
      .ref_release_i    (1'b0),
      .ref_ready_o      (sif.ref_ready),
      .freed_valid_o    (sif.freed_valid),
      .freed_tenant_o   (sif.freed_tenant),
      .wr_valid_i       (sif.wr_valid),
      .wr_chunk_i       (sif.wr_chunk),
      .wr_data_i        (sif.wr_data),
      .wr_ready_o       (sif.wr_ready),
      .fetch_valid_i    (sif.fetch_valid),
      .fetch_req_i      (sif.fetch_req),
      .fetch_ready_o    (sif.fetch_ready),
      .fetch_rsp_valid_o(sif.fetch_rsp_valid),
      .fetch_rsp_o      (sif.fetch_rsp),
      .rel_valid_i      (sif.rel_valid),
      .rel_block_i      (sif.rel_block),
      .rel_ready_o      (sif.rel_ready)
  );

  segbuf_env env;

  task automatic wait_init();
    int unsigned guard = 0;
    while (!sif.init_done && guard < 4 * NumBlocks) begin
      @(posedge sif.clk);
      #1;
      env.cycle++;
      env.check_outputs();
      env.idle_inputs();
      guard++;
    end
    if (!sif.init_done) env.fail("init_done never rose");
  endtask

  task automatic reset_pulse(int unsigned cycles);
    #2;
    sif.rst_n = 0;
    repeat (cycles) @(posedge sif.clk);
    #1;
    env.clear();
    env.idle_inputs();
    if (sif.init_done || sif.alloc_valid || sif.ref_ready || sif.freed_valid || sif.wr_ready
        || sif.fetch_ready[0])
      env.fail("outputs active in reset");
    // first cycle after reset: a write and a fetch on another bank are offered
    sif.rst_n = 1;
    sif.wr_valid = 1;
    sif.wr_chunk = chunk_t'(0);
    sif.wr_data = '1;
    sif.fetch_valid[0] = 1;
    sif.fetch_req[0] = '0;
    sif.fetch_req[0].chunk = chunk_t'(1);
    #1;
    if (sif.init_done || sif.alloc_valid)
      env.fail("allocation offered in the first cycle after reset");
    // both are held until taken, which must happen within two cycles
    for (int i = 0; i < 3 && (sif.wr_valid || sif.fetch_valid[0]); i++) begin
      bit wr_taken = sif.wr_valid && sif.wr_ready;
      bit fetch_taken = sif.fetch_valid[0] && sif.fetch_ready[0];
      if (fetch_taken) begin
        env.fetch_exp[0].push_back('{env.cycle + FetchLatency, '0, 1'b0, '0, 1'b0});
      end
      @(posedge sif.clk);
      #1;
      env.cycle++;
      env.check_outputs();
      if (wr_taken) sif.wr_valid = 0;
      if (fetch_taken) sif.fetch_valid[0] = 0;
      #1;
    end
    if (sif.wr_valid || sif.fetch_valid[0]) env.fail("first-cycle write or fetch not taken");
    env.idle_inputs();
    wait_init();
  endtask

  initial begin
    env = new(sif);
    env.idle_inputs();
    sif.rst_n = 0;
    repeat (3) @(posedge sif.clk);
    #1;
    sif.rst_n = 1;
    wait_init();
    $display("init done at cycle %0d", env.cycle);

    // DIRECTED: a block is taken in the first cycle of init_done
    env.take_pct = 100;
    env.drive();
    #1;
    env.sample();
    if (env.n_takes != 1) env.fail("no block taken in the first cycle after init_done");
    env.take_pct = 60;

    // RANDOM: takes, writes, counts of zero to three, fetches and releases
    env.run(2000);
    $display("random traffic: %0d takes, %0d writes, %0d fetches, %0d releases, %0d freed",
             env.n_takes, env.n_writes, env.n_fetches, env.n_releases, env.n_freed);
    env.drain_and_count();

    // DIRECTED: every lane and the writer on bank 0
    env.hammer   = 1;
    env.take_pct = 100;
    while (env.hammer_blocks.size() < 16) env.tick();
    env.allow_alloc = 0;
    env.run(50);
    begin
      int unsigned b;
      int unsigned found = 0;
      // keep only blocks on bank 0, plus one scratch block there for writes
      for (int i = env.hammer_blocks.size() - 1; i >= 0; i--) begin
        if (env.hammer_blocks[i] % 4 != 0) env.hammer_blocks.delete(i);
      end
      if (env.hammer_blocks.size() < 2) env.fail("too few bank-0 blocks for the hammer case");
      else begin
        b = env.hammer_blocks.pop_back();
        env.wr_queue.push_back('{env.chunk_of(b, 0), env.random_data(), -1});
        found = 1;
      end
      env.max_wr_wait = 0;
      env.max_fetch_wait = 0;
      env.run(3000);
      $display("bank hammer: write wait max %0d (bound 1), fetch wait max %0d (bound %0d)",
               env.max_wr_wait, env.max_fetch_wait, FetchWaitBound);
      if (found && env.max_fetch_wait == 0) env.fail("hammer case produced no conflicts");
    end
    env.hammer = 0;
    env.hammer_blocks.delete();
    // hand the hammer blocks to the lanes so they are released
    foreach (env.allocated[b]) begin
      if (env.allocated[b] && env.refs_left[b] != 0) env.hand_out(b);
    end
    env.take_pct = 60;
    env.allow_alloc = 1;
    env.drain_and_count();

    // RANDOM: heavy releases, then reset in mid-traffic
    env.rel_pct = 40;
    env.run(3000);
    $display("cycles with several releases waiting: %0d, release wait max %0d (bound %0d)",
             env.multi_release_cycles, env.max_rel_wait, NumLanes);
    if (env.multi_release_cycles == 0) env.fail("no cycle with several releases waiting");
    reset_pulse(4);
    env.rel_pct = 10;
    env.run(3000);
    env.drain_and_count();

    $display("totals: %0d takes, %0d writes, %0d fetches, %0d releases, %0d freed, errors %0d",
             env.n_takes, env.n_writes, env.n_fetches, env.n_releases, env.n_freed, env.errors);
    if (env.errors == 0 && env.n_fetches > 1000 && env.n_freed > 500) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: timeout");
    $finish;
  end
endmodule
