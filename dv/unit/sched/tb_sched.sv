`timescale 1ns/1ps

interface sched_if;
  import imd_pkg::*;
  localparam imd_cfg_t Cfg = ImdCfg;

  logic         clk;
  logic         rst_n;
  logic         init_done;
  tenant_cfg_t  tenant_cfg [Cfg.NumTenants];
  logic [Cfg.NumTenants-1:0] tenant_stop;
  logic [Cfg.NumTenants-1:0] tenant_reset;
  rgen_t        tenant_rgen [Cfg.NumTenants];
  slot_info_t   slot_info  [Cfg.NumTenants][2];
  logic         sp_valid;
  sched_piece_t sp;
  logic         sp_ready;
  logic         sgo_valid;
  state_go_t    sgo;
  logic         sgo_ready;
  logic         disp_valid [Cfg.NumLanes];
  dispatch_t    disp       [Cfg.NumLanes];
  logic         disp_stale [Cfg.NumLanes];
  logic         disp_ready [Cfg.NumLanes];
  logic [CtxW:0] lane_busy [Cfg.NumLanes];
  logic         charge_valid [Cfg.NumLanes];
  charge_t      charge       [Cfg.NumLanes];
  logic         charge_ready [Cfg.NumLanes];
  logic         piece_free_valid;
  tenant_t      piece_free_tenant;
  logic         read_count_valid;
  tenant_t      read_count_tenant;
  logic [8:0]   read_count;
endinterface

package tb_sched_pkg;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumLanes   = Cfg.NumLanes;
  localparam int unsigned TotalCtx   = Cfg.NumLanes * Cfg.NumCtx;
  localparam int unsigned Never      = 32'hFFFF_FFFF;
  localparam int unsigned RateInterval = 128;
  localparam int unsigned LendMargin = 2;
  localparam longint     DebtLimit  = -(64'sd1 <<< 23);
  localparam int unsigned ReadIdle   = 512;  // cycles after a charge in which a tenant still reads
  localparam longint     ReadClip   = 8;   // clip in quanta of a tenant that holds contexts and reads

  typedef int unsigned hold_vec_t [NumTenants];

  typedef enum {PcOffered, PcParked, PcQueued, PcDone} piece_state_e;

  // One piece as the bench follows it
  class tracked_piece;
    int unsigned  serial;
    sched_piece_t sp;
    piece_t       wanted;      // as it must leave on the dispatch port
    bit           released;    // parked piece whose state_go was taken
    bit           any_start;   // discarded, start and gap not checked
    piece_state_e state;
    int unsigned  queued_at;
  endclass

  typedef struct {
    state_go_t   go;
    int unsigned due;
  } pending_go_t;

  typedef struct {
    int unsigned tenant;
    longint      count;
    int unsigned at;
  } early_free_t;

  typedef struct {
    int unsigned tenant;
    int unsigned end_at;
    int unsigned charge_at;
    int unsigned charged_to;    // cycle up to which reads were charged
  } lane_ctx_t;

  // LANE MODEL
  // A context is busy from its dispatch until its ctx_free charge is taken.
  class lane_model;
    int unsigned index;
    int unsigned busy;
    lane_ctx_t   ctxs [$];
    charge_t     charges [$];
    bit          offering;
    int unsigned head_wait;
    // the scheduler's charge slot of this lane
    bit          slot_on;
    charge_t     slot;
    bit          rate_mode;     // one read per cycle per context
    bit          no_reads;      // charges carry no reads
    // A tenant with a pace sends pace_reads[t] reads from each of its
    // contexts every pace_every[t] cycles, ahead of the other read modes.
    int unsigned pace_every [NumTenants];
    int unsigned pace_reads [NumTenants];

    function new(int unsigned index);
      this.index = index;
      foreach (pace_every[t]) begin
        pace_every[t] = 0;
        pace_reads[t] = 0;
      end
      clear();
    endfunction

    function void clear();
      busy = 0;
      ctxs.delete();
      charges.delete();
      offering = 0;
      head_wait = 0;
      slot_on = 0;
    endfunction

    function bit idle();
      return busy == 0 && ctxs.size() == 0 && charges.size() == 0 && !slot_on;
    endfunction

    // Spaced so that all lanes together stay well below one intermediate charge per cycle
    function int unsigned charge_interval(int unsigned tenant);
      if (pace_every[tenant] != 0) return pace_every[tenant];
      if (rate_mode) return RateInterval;
      return $urandom_range(2 * TotalCtx, 8 * TotalCtx);
    endfunction

    function logic [8:0] reads_for(lane_ctx_t c, int unsigned now, int unsigned lo, int unsigned hi);
      if (no_reads) return '0;
      if (rate_mode) return 9'(now - c.charged_to);
      return 9'($urandom_range(lo, hi));
    endfunction

    function void start(int unsigned tenant, int unsigned now, int unsigned duration);
      lane_ctx_t c;
      c.tenant = tenant;
      c.end_at = (duration == Never) ? Never : now + duration;
      c.charge_at = now + charge_interval(tenant);
      c.charged_to = now;
      ctxs.push_back(c);
      busy++;
    endfunction

    function void tick(int unsigned now, bit stop [NumTenants]);
      for (int i = ctxs.size() - 1; i >= 0; i--) begin
        if (stop[ctxs[i].tenant] && ctxs[i].end_at > now + 3) ctxs[i].end_at = now + 3;
      end
      for (int i = 0; i < ctxs.size(); i++) begin
        charge_t c;
        c.tenant = tenant_t'(ctxs[i].tenant);
        if (now >= ctxs[i].end_at) begin
          c.reads = reads_for(ctxs[i], now, 0, 255);
          c.ctx_free = 1'b1;
          charges.push_back(c);
          ctxs.delete(i);
          i--;
        end else if (now >= ctxs[i].charge_at) begin
          c.reads = (pace_every[c.tenant] != 0) ? 9'(pace_reads[c.tenant]) : reads_for(ctxs[i], now, 1, 300);
          c.ctx_free = 1'b0;
          charges.push_back(c);
          ctxs[i].charge_at = now + charge_interval(c.tenant);
          ctxs[i].charged_to = now;
        end
      end
    endfunction

    function void release_tenant(int unsigned tenant, int unsigned now);
      foreach (ctxs[i]) begin
        if (ctxs[i].tenant == tenant && ctxs[i].end_at == Never) ctxs[i].end_at = now + $urandom_range(1, 60);
      end
    endfunction
  endclass

  // REFERENCE SCHEDULER
  // Cycle model of the tenant choice from the specification: context limits
  // with the two-cycle-old reservation, deficits, rounds and the round-robin
  // order. A dispatch is seen two cycles after its dequeue, so each cycle is
  // checked once its dequeue is known.
  class cycle_rec;
    int unsigned cycle;
    bit          stop [NumTenants];
    bit          lane_any;
    int          enq;         // tenant whose queue grows, or -1
    int          deq;         // tenant dequeued, or -1
    int          chg_tenant;  // charge taken, or -1
    int unsigned chg_reads;
    bit          chg_free;
    tenant_cfg_t cfg [NumTenants];
  endclass

  class sched_ref;
    int unsigned held [NumTenants];
    int unsigned count [NumTenants];
    longint      deficit [NumTenants];
    bit          refill_q;
    bit          charge_q;
    int unsigned charge_tenant_q;
    int unsigned idle [NumTenants];
    int unsigned charge_reads_q;
    int unsigned reserved_part_q;
    int unsigned reserved_q;
    bit          eligible_q [NumTenants];
    bit          first_q [NumTenants];
    bit          after_q [NumTenants];
    bit          stage_b_q;
    int unsigned n_refills;
    int unsigned n_debt_waits;   // cycles a queued tenant waited in debt
    int unsigned n_first;        // dispatches decided by the minimum
    int unsigned n_saturated;    // deficits held at the debt limit
    int unsigned n_lend_blocked; // tenant-cycles held back only by the reservation
    int unsigned n_round_waits;  // cycles a round waited for a reading tenant
    longint      clipped [NumTenants];   // credit lost at the clip
    longint      round_age;      // cycles since the deficits gained the last round's quanta

    function new();
      reset();
    endfunction

    function void reset();
      foreach (held[t]) begin
        held[t] = 0;
        count[t] = 0;
        deficit[t] = 0;
        eligible_q[t] = 0;
        first_q[t] = 0;
        after_q[t] = 0;
        clipped[t] = 0;
        idle[t] = 0;
      end
      refill_q = 0;
      charge_q = 0;
      charge_tenant_q = 0;
      charge_reads_q = 0;
      reserved_part_q = 0;
      reserved_q = 0;
      stage_b_q = 0;
      round_age = 0;
    endfunction

    static function longint quantum_of(tenant_cfg_t c);
      return (c.read_quantum == 0) ? 1 : longint'(c.read_quantum);
    endfunction

    function int unsigned reserved_now(cycle_rec r);
      int unsigned sum = 0;
      foreach (held[t]) begin
        int unsigned m = (r.cfg[t].ctx_min > TotalCtx) ? TotalCtx : r.cfg[t].ctx_min;
        if (held[t] < r.cfg[t].ctx_min && deficit[t] >= 0) sum += m - held[t];
      end
      return sum;
    endfunction

    // Expected dequeue of this cycle, -1 for none
    function int expected_pick();
      int best = -1;
      int best_key = 4;
      if (stage_b_q) return -1;
      foreach (eligible_q[t]) begin
        int key = 2 * int'(!first_q[t]) + int'(!after_q[t]);
        if (eligible_q[t] && key < best_key) begin
          best = t;
          best_key = key;
        end
      end
      return best;
    endfunction

    // Returns an error text, empty when the cycle matches
    function string step(cycle_rec r);
      string       err = "";
      int unsigned used = 0;
      int unsigned free_ctx;
      bit          lend_ok;
      bit          fit [NumTenants];
      bit          want [NumTenants];
      bit          elig [NumTenants];
      bit          below_min [NumTenants];
      bit          any_want = 0;
      bit          any_want_credit = 0;
      bit          round_wait = 0;
      bit          refill;
      int          pick;

      foreach (held[t]) used += held[t];
      free_ctx = (used >= TotalCtx) ? 0 : TotalCtx - used;
      lend_ok = free_ctx > reserved_q + LendMargin;
      foreach (held[t]) begin
        bit below_max = held[t] < r.cfg[t].ctx_max;
        below_min[t] = held[t] < r.cfg[t].ctx_min;
        fit[t] = count[t] != 0 && free_ctx != 0 && r.lane_any
                 && (r.stop[t] || below_min[t] || (below_max && lend_ok));
        want[t] = count[t] != 0 && free_ctx != 0 && r.lane_any && !r.stop[t] && (below_min[t] || below_max);
        elig[t] = fit[t] && (deficit[t] >= 0 || r.stop[t]);
        if (want[t]) any_want = 1;
        if (want[t] && deficit[t] >= 0) any_want_credit = 1;
        if (want[t] && deficit[t] < 0) n_debt_waits++;
        if (want[t] && !fit[t]) n_lend_blocked++;
      end
      // A round waits while a reading tenant would lose credit at the clip,
      // for at most two cycles per read of that tenant's quantum.
      foreach (held[t]) begin
        longint q = quantum_of(r.cfg[t]);
        if (held[t] != 0 && idle[t] != 0 && !r.stop[t] && deficit[t] + q > ReadClip * q && round_age < 2 * q)
          round_wait = 1;
      end
      refill = any_want && !any_want_credit && !round_wait && !refill_q;
      if (any_want && !any_want_credit && round_wait && !refill_q) n_round_waits++;

      pick = expected_pick();
      if (pick != r.deq) begin
        string el = "";
        foreach (eligible_q[t]) if (eligible_q[t]) el = {el, $sformatf(" %0d%s", t, first_q[t] ? "(first)" : "")};
        err = $sformatf("dequeue of tenant %0d, the reference expects %0d (eligible:%s)", r.deq, pick, el);
      end else if (pick >= 0 && first_q[pick]) n_first++;

      // state after the cycle, following the design's actual dequeue
      reserved_q = reserved_part_q;
      reserved_part_q = reserved_now(r);
      foreach (deficit[t]) begin
        longint q = quantum_of(r.cfg[t]);
        longint clip = (held[t] != 0 && idle[t] != 0) ? ReadClip * q
                       : (count[t] != 0 || held[t] != 0) ? 2 * q : q;
        longint sum = deficit[t];
        if (charge_q && charge_tenant_q == t) sum -= charge_reads_q;
        if (refill_q) begin
          sum += q;
          if (sum > clip) begin
            clipped[t] += sum - clip;
            sum = clip;
          end
        end
        if (sum < DebtLimit) begin
          sum = DebtLimit;
          n_saturated++;
        end
        deficit[t] = sum;
      end
      if (refill_q) n_refills++;
      foreach (idle[t]) begin
        if (charge_q && charge_tenant_q == t) idle[t] = ReadIdle - 1;
        else if (idle[t] != 0) idle[t]--;
      end
      charge_q = r.chg_tenant >= 0 && r.chg_reads != 0;
      charge_tenant_q = (r.chg_tenant >= 0) ? r.chg_tenant : 0;
      charge_reads_q = r.chg_reads;
      foreach (held[t]) begin
        if (r.deq == t) held[t]++;
        if (r.chg_tenant == t && r.chg_free && held[t] != 0) held[t]--;
        if (r.enq == t) count[t]++;
        if (r.deq == t && count[t] != 0) count[t]--;
      end
      foreach (eligible_q[t]) begin
        eligible_q[t] = elig[t];
        first_q[t] = r.stop[t] || below_min[t];
        if (r.deq >= 0) after_q[t] = t > r.deq;
      end
      round_age = refill_q ? 0 : round_age + 1;
      refill_q = refill;
      stage_b_q = r.deq >= 0;
      return err;
    endfunction
  endclass

  // ENVIRONMENT
  class sched_env;
    virtual sched_if vif;
    int unsigned cycle;
    int unsigned errors;
    int unsigned fail_kinds [string];
    int unsigned checks;

    // configuration driven into the design
    tenant_cfg_t tcfg [NumTenants];
    slot_info_t  sinfo [NumTenants][2];
    bit          stop [NumTenants];
    int unsigned stop_changed [NumTenants];

    // knobs
    int unsigned sp_gap_pct;
    int unsigned sgo_gap_pct;
    int unsigned charge_gap_pct;
    int unsigned dur_min;
    int unsigned dur_max;
    int unsigned go_delay_max;
    int unsigned margin;          // contexts the design may keep in hand
    int unsigned window;          // idle cycles tolerated while a dispatch is possible
    int unsigned order_slack;     // cycles a released piece may trail or lead its neighbours
    int unsigned queue_latency;   // cycles from acceptance to a dispatchable piece
    int unsigned free_lead;       // cycles a piece_free pulse may lead its dispatch
    bit          trace;
    bit          hold [NumTenants];
    bit          no_traffic [NumTenants];
    // Charges carry no reads, so only the context limits hold a tenant back
    // and the stall and starvation checks apply.
    bit          limit_only;
    int unsigned dur_scale [NumTenants];

    // reference scheduler and its two-cycle history
    sched_ref     ref_model;
    cycle_rec     hist [$];
    int           sgo_enq;        // tenant of a hand-off taken last cycle
    int           go_take;        // tenant of a hand-off taken this cycle
    // state hand-off skid of the scheduler's port
    bit           go_held;
    state_go_t    held_go;
    bit           go_stage;       // a hand-off was taken last cycle
    bit           go_ready;
    int unsigned  n_ref_cycles;

    // stimulus
    tracked_piece sp_q [$];
    bit           sp_offering;
    pending_go_t  go_wait [$];
    state_go_t    sgo_q [$];
    bit           sgo_offering;
    bit           rec_busy [Cfg.NumRecords];
    int unsigned  rec_pieces [Cfg.NumRecords];
    int unsigned  serial;
    lane_model    lanes [NumLanes];

    // reference
    tracked_piece tracked [int unsigned];
    tracked_piece parked [int unsigned];
    tracked_piece queue [NumTenants][$];
    hold_vec_t    held;
    int unsigned  outstanding;
    longint       dispatched [NumTenants];
    longint       freed [NumTenants];
    longint       charged_reads [NumTenants];
    longint       counted_reads [NumTenants];
    bit           init_seen;
    bit           first_cycle;    // the first cycle after reset, no port takes a transfer
    int           chosen;         // lane whose charge slot is taken this cycle, or -1
    charge_t      chosen_charge;
    int unsigned  reset_at;
    int unsigned  stall;
    int unsigned  charge_idle;
    early_free_t  early_free [$];
    bit           last_ready [NumLanes];
    int unsigned  last_busy [NumLanes];
    int unsigned  starve [NumTenants];

    // statistics
    int unsigned  n_disp;
    int unsigned  n_lend;
    int unsigned  n_parked;
    int unsigned  n_bridge;
    int unsigned  n_early_go;
    int unsigned  n_go_ahead;
    int unsigned  n_discard;
    int unsigned  n_charges;
    int unsigned  n_stopped_disp;
    int unsigned  max_held [NumTenants];
    int unsigned  n_stale;

    // Tenant resets as ingress makes them: a pulse, then the generation
    // moves on in the next cycle. A piece takes its tenant's generation when
    // the bench makes it, so it is stale once a pulse follows.
    int unsigned  reset_pct;  // chance of a pulse per cycle, in tenths of a percent
    bit           pulse    [NumTenants];
    rgen_t        rgen     [NumTenants];

    function new(virtual sched_if vif);
      this.vif = vif;
      foreach (lanes[l]) lanes[l] = new(l);
      ref_model = new();
      limit_only = 1;
      sp_gap_pct = 20;
      sgo_gap_pct = 20;
      charge_gap_pct = 10;
      dur_min = 20;
      dur_max = 300;
      go_delay_max = 150;
      margin = 2;
      window = 32;
      reset_pct = 20;
      n_stale = 0;
      foreach (rgen[t]) begin
        rgen[t] = '0;
        pulse[t] = 0;
      end
      order_slack = 8;
      queue_latency = 6;
      free_lead = 2;
      foreach (tcfg[t]) begin
        tcfg[t] = '0;
        stop[t] = 0;
        stop_changed[t] = 0;
        hold[t] = 0;
        no_traffic[t] = 0;
        sinfo[t][0] = '0;
        sinfo[t][1] = '0;
        max_held[t] = 0;
        dur_scale[t] = 1;
      end
      clear();
    endfunction

    function void set_reads(bit rate_mode, bit no_reads);
      foreach (lanes[l]) begin
        lanes[l].rate_mode = rate_mode;
        lanes[l].no_reads = no_reads;
      end
    endfunction

    function void set_pace(int unsigned tenant, int unsigned every, int unsigned reads);
      foreach (lanes[l]) begin
        lanes[l].pace_every[tenant] = every;
        lanes[l].pace_reads[tenant] = reads;
      end
    endfunction

    function void clear();
      sp_q.delete();
      sp_offering = 0;
      go_wait.delete();
      sgo_q.delete();
      sgo_offering = 0;
      foreach (rec_busy[r]) begin
        rec_busy[r] = 0;
        rec_pieces[r] = 0;
      end
      foreach (lanes[l]) lanes[l].clear();
      tracked.delete();
      parked.delete();
      go_held = 0;
      go_stage = 0;
      go_ready = 0;
      go_take = -1;
      foreach (queue[t]) begin
        queue[t].delete();
        held[t] = 0;
        dispatched[t] = 0;
        freed[t] = 0;
        charged_reads[t] = 0;
        counted_reads[t] = 0;
        starve[t] = 0;
      end
      outstanding = 0;
      stall = 0;
      charge_idle = 0;
      early_free.delete();
      init_seen = 0;
      first_cycle = 1;
      ref_model.reset();
      hist.delete();
      sgo_enq = -1;
    endfunction

    // Each kind of failure prints a few times and is counted after that
    function void fail(string msg, string kind = "");
      string key = (kind == "") ? msg.substr(0, 11) : kind;
      errors++;
      if (!fail_kinds.exists(key)) fail_kinds[key] = 0;
      fail_kinds[key]++;
      if (fail_kinds[key] <= 6) $display("FAILED cycle %0d: %s", cycle, msg);
    endfunction

    function void fail_summary();
      foreach (fail_kinds[k]) $display("failures of kind '%s': %0d", k, fail_kinds[k]);
    endfunction

    function void check(bit cond, string msg);
      checks++;
      if (!cond) fail(msg);
    endfunction

    // CONTEXT RULE
    function int unsigned free_of(hold_vec_t h);
      int unsigned used = 0;
      foreach (h[t]) used += h[t];
      return (used >= TotalCtx) ? 0 : TotalCtx - used;
    endfunction

    // Tenants in debt reserve nothing. The deficits are the reference model's,
    // two cycles old, so this view is approximate while charges flow.
    function int unsigned reserved_of(hold_vec_t h);
      int unsigned r = 0;
      foreach (h[t]) begin
        int unsigned m = (tcfg[t].ctx_min > TotalCtx) ? TotalCtx : tcfg[t].ctx_min;
        if (h[t] < tcfg[t].ctx_min && ref_model.deficit[t] >= 0) r += m - h[t];
      end
      return r;
    endfunction

    function bit allowed(int unsigned t, hold_vec_t h, int unsigned keep);
      int unsigned f = free_of(h);
      if (h[t] < tcfg[t].ctx_min) return f > 0;
      if (h[t] >= tcfg[t].ctx_max) return 0;
      return f > reserved_of(h) + keep;
    endfunction

    // Highest count tenant t reaches alone from the present holdings
    function int unsigned reach(int unsigned t, int unsigned pieces, int unsigned keep);
      hold_vec_t h = held;
      for (int unsigned i = 0; i < pieces; i++) begin
        if (!allowed(t, h, keep)) break;
        h[t]++;
      end
      return h[t];
    endfunction

    function bit stop_exempt(int unsigned t);
      return stop[t] || cycle < stop_changed[t] + 4;
    endfunction

    function bit stop_steady(int unsigned t);
      return stop[t] && cycle >= stop_changed[t] + 4;
    endfunction

    function void set_stop(int unsigned t, bit value);
      if (stop[t] != value) stop_changed[t] = cycle;
      stop[t] = value;
    endfunction

    // STIMULUS
    function int alloc_rec();
      int candidates [$];
      foreach (rec_busy[r]) if (!rec_busy[r]) candidates.push_back(r);
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(0, candidates.size() - 1)];
    endfunction

    function int unsigned credits();
      int unsigned used = outstanding + sp_q.size();
      return (used >= Cfg.NumPieces) ? 0 : Cfg.NumPieces - used;
    endfunction

    function piece_t random_piece();
      logic [$bits(piece_t)-1:0] v;
      for (int i = 0; i < $bits(piece_t); i++) v[i] = 1'($urandom);
      return piece_t'(v);
    endfunction

    function ac_state_t random_state();
      ac_state_t s;
      s.line = line_t'($urandom_range(2, 8000));
      s.pos = PosW'($urandom);
      s.depth = DepthW'($urandom);
      return s;
    endfunction

    function tracked_piece new_piece(int unsigned tenant, int unsigned rec, int unsigned index,
                                     int unsigned n_pieces, bit park);
      tracked_piece tp = new();
      piece_t p = random_piece();
      tp.serial = serial++;
      p.tenant = tenant_t'(tenant);
      p.rec = rec_t'(rec);
      p.rgen = rgen[tenant];
      p.kind = PieceScan;
      p.index = 5'(index);
      p.dep = (index == 0);
      p.final_st = (index == n_pieces - 1);
      p.n_blocks = 4'($urandom_range(1, MaxPieceBlocks));
      p.blocks[7] = block_t'(tp.serial >> BlockW);
      p.blocks[8] = block_t'(tp.serial);
      if (!park && index != 0) begin
        p.start = RootState;
        p.gap = 1'b0;
      end
      tp.sp.piece = p;
      tp.sp.park = park;
      tp.wanted = p;
      tp.state = PcOffered;
      tracked[tp.serial] = tp;
      return tp;
    endfunction

    // One segment's pieces, the first parked when asked. Returns 0 without a record.
    // A bridge segment parks an extra bridge piece behind its scan pieces,
    // none of which is parked, as a migrating segment does.
    function bit add_segment(int unsigned tenant, int unsigned n_pieces, bit park,
                             int unsigned go_delay = Never, bit bridge = 0);
      int rec = alloc_rec();
      int unsigned total = n_pieces + int'(bridge && park);
      if (rec < 0 || credits() < total) return 0;
      rec_busy[rec] = 1;
      rec_pieces[rec] = total;
      for (int unsigned k = 0; k < n_pieces; k++) begin
        tracked_piece tp = new_piece(tenant, rec, k, n_pieces, park && !bridge && k == 0);
        sp_q.push_back(tp);
      end
      if (bridge && park) begin
        tracked_piece tp = new_piece(tenant, rec, 0, n_pieces, 1);
        tp.sp.piece.kind = PieceBridge;
        tp.sp.piece.first = '0;
        tp.sp.piece.last = len_t'(63);
        tp.sp.piece.own = '0;
        tp.sp.piece.final_st = 1'b0;
        tp.wanted = tp.sp.piece;
        sp_q.push_back(tp);
        n_bridge++;
      end
      if (park) begin
        pending_go_t pg;
        pg.go.tenant = tenant_t'(tenant);
        pg.go.rec = rec_t'(rec);
        pg.go.state = random_state();
        pg.go.gap = 1'($urandom);
        pg.go.discard = stop[tenant];
        pg.due = (go_delay == Never) ? cycle + $urandom_range(0, go_delay_max) : cycle + go_delay;
        go_wait.push_back(pg);
        n_parked++;
      end
      return 1;
    endfunction

    function void go_now(int unsigned rec);
      foreach (go_wait[i]) if (go_wait[i].go.rec == rec) go_wait[i].due = cycle;
    endfunction

    function bit charges_held();
      foreach (lanes[l]) if (lanes[l].slot_on) return 1;
      return 0;
    endfunction

    function bit idle();
      bit quiet = sp_q.size() == 0 && go_wait.size() == 0 && sgo_q.size() == 0
                  && parked.size() == 0 && !go_held;
      foreach (queue[t]) if (queue[t].size() != 0) quiet = 0;
      foreach (lanes[l]) if (!lanes[l].idle()) quiet = 0;
      return quiet;
    endfunction

    function int unsigned queued_total();
      int unsigned n = 0;
      foreach (queue[t]) n += queue[t].size();
      return n;
    endfunction

    // DRIVE
    function void drive();
      for (int i = go_wait.size() - 1; i >= 0; i--) begin
        if (cycle >= go_wait[i].due) begin
          sgo_q.push_back(go_wait[i].go);
          go_wait.delete(i);
        end
      end
      foreach (lanes[l]) lanes[l].tick(cycle, stop);

      foreach (rgen[t]) begin
        rgen[t] += rgen_t'(pulse[t]);
        pulse[t] = 0;
      end
      if ($urandom_range(0, 999) < reset_pct) pulse[$urandom_range(0, NumTenants - 1)] = 1;

      foreach (tcfg[t]) begin
        vif.tenant_cfg[t] = tcfg[t];
        vif.tenant_stop[t] = stop[t];
        vif.tenant_reset[t] = pulse[t];
        vif.tenant_rgen[t] = rgen[t];
        vif.slot_info[t][0] = sinfo[t][0];
        vif.slot_info[t][1] = sinfo[t][1];
      end

      if (!sp_offering && sp_q.size() != 0 && $urandom_range(0, 99) >= sp_gap_pct) sp_offering = 1;
      vif.sp_valid = sp_offering;
      vif.sp = sp_offering ? sp_q[0].sp : '{piece: random_piece(), park: 1'($urandom)};
      if (!sgo_offering && sgo_q.size() != 0 && $urandom_range(0, 99) >= sgo_gap_pct) begin
        sgo_offering = 1;
        if (!parked.exists(sgo_q[0].rec)) n_go_ahead++;
      end
      vif.sgo_valid = sgo_offering;
      vif.sgo = sgo_offering ? sgo_q[0] : state_go_t'($urandom);

      foreach (lanes[l]) begin
        lane_model ln = lanes[l];
        vif.disp_ready[l] = (ln.busy < Cfg.NumCtx);
        vif.lane_busy[l] = (CtxW + 1)'(ln.busy);
        if (!ln.offering && ln.charges.size() != 0 && $urandom_range(0, 99) >= charge_gap_pct)
          ln.offering = 1;
        vif.charge_valid[l] = ln.offering;
        vif.charge[l] = ln.offering ? ln.charges[0] : charge_t'($urandom);
      end
    endfunction

    function void drive_reset();
      vif.sp_valid = 1'b0;
      vif.sgo_valid = 1'b0;
      foreach (lanes[l]) begin
        vif.disp_ready[l] = 1'b0;
        vif.lane_busy[l] = '0;
        vif.charge_valid[l] = 1'b0;
      end
    endfunction

    // SAMPLE AND CHECK
    // Called after the inputs settle and ahead of the rising edge, so every
    // valid and ready pair seen here is a transfer at that edge.
    function void sample();
      hold_vec_t post;
      bit        charge_now = 0;
      int        disp_lane = -1;
      int unsigned disp_tenant = 0;
      int unsigned n_fire = 0;
      bit        any_ready = 0;
      bit        elig [NumTenants];

      if (!init_seen) begin
        if (vif.init_done === 1'b1) init_seen = 1;
        else check(cycle < reset_at + 8 * Cfg.NumPieces + 200, "init_done_o not raised after reset");
      end else begin
        check(vif.init_done === 1'b1, "init_done_o fell without a reset");
      end

      // charges, taken from the lanes into their slots and chosen from a slot
      // whose ready is high while it holds a charge
      post = held;
      chosen = -1;
      chosen_charge = '0;
      foreach (lanes[l]) begin
        if (!lanes[l].slot_on) begin
          if (vif.charge_ready[l] !== !first_cycle)
            fail($sformatf("lane %0d: charge_ready %0b with an empty slot", l, vif.charge_ready[l]), "charge slot");
        end else if (vif.charge_ready[l] === 1'b1) begin
          n_fire++;
          chosen = l;
          chosen_charge = lanes[l].slot;
          if (lanes[l].slot.ctx_free && post[lanes[l].slot.tenant] != 0) begin
            post[lanes[l].slot.tenant]--;
            charge_now = 1;
          end
        end
      end
      check(n_fire <= 1, $sformatf("%0d charges taken in one cycle", n_fire));
      if (n_fire == 0 && charges_held()) begin
        charge_idle++;
        if (charge_idle == 4) fail("charges held for 4 cycles and none taken", "charge idle");
      end else charge_idle = 0;

      // eligibility ahead of this cycle's transfers
      foreach (lanes[l]) if (vif.disp_ready[l]) any_ready = 1;
      foreach (elig[t]) begin
        bit ripe = 0;
        foreach (queue[t][i]) if (queue[t][i].queued_at + queue_latency <= cycle) ripe = 1;
        elig[t] = ripe && any_ready && init_seen && (stop_steady(t) || allowed(t, held, margin));
      end

      // dispatch
      n_fire = 0;
      foreach (lanes[l]) begin
        if (vif.disp_valid[l] === 1'b1 && vif.disp_ready[l]) begin
          n_fire++;
          disp_lane = l;
        end
        if (vif.disp_valid[l] === 1'b1 && !vif.disp_ready[l])
          fail($sformatf("dispatch offered to lane %0d without disp_ready", l), "offer");
      end
      check(n_fire <= 1, $sformatf("%0d dispatches in one cycle", n_fire));
      if (disp_lane >= 0) disp_tenant = check_dispatch(disp_lane, vif.disp[disp_lane], post, charge_now);

      // liveness
      if (limit_only && disp_lane < 0 && elig.or() != 0) begin
        stall++;
        if (stall % window == 0) begin
          string who = "";
          foreach (elig[t]) begin
            if (elig[t]) who = {who, $sformatf(" %0d (held %0d, min %0d, max %0d)", t, held[t], tcfg[t].ctx_min,
                                               tcfg[t].ctx_max)};
            if (elig[t] && stop[t]) who = {who, " stopped"};
          end
          fail($sformatf("no dispatch for %0d cycles with free %0d, reserved %0d, eligible:%s",
                         stall, free_of(held), reserved_of(held), who), "stall");
        end
      end else begin
        stall = 0;
      end
      foreach (elig[t]) begin
        if (!limit_only) starve[t] = 0;
        else if (disp_lane >= 0 && t == disp_tenant) starve[t] = 0;
        else if (!elig[t]) starve[t] = 0;
        else if (disp_lane >= 0 && ((held[disp_tenant] >= tcfg[disp_tenant].ctx_min && !stop_exempt(disp_tenant))
                                    || held[t] < tcfg[t].ctx_min)) begin
          starve[t]++;
          if (starve[t] == 2 * NumTenants + 2)
            fail($sformatf("tenant %0d passed over for %0d dispatches", t, starve[t]), "starve");
        end
      end

      // pieces and state hand-offs in, a piece parked now is seen from the next cycle on
      go_step();
      if (vif.sp_valid && vif.sp_ready === 1'b1) accept_piece();

      if (trace) begin
        foreach (lanes[l]) if (vif.disp_valid[l] === 1'b1)
          $display("trace %0d: disp_valid lane %0d ready %0d tenant %0d", cycle, l, vif.disp_ready[l],
                   vif.disp[l].piece.tenant);
        if (vif.piece_free_valid === 1'b1) $display("trace %0d: piece_free tenant %0d", cycle, vif.piece_free_tenant);
      end

      // piece records back
      if (vif.piece_free_valid === 1'b1) begin
        int unsigned t = vif.piece_free_tenant;
        if (t >= NumTenants) fail($sformatf("piece_free for tenant %0d", t));
        else begin
          freed[t]++;
          if (freed[t] > dispatched[t]) early_free.push_back('{tenant: t, count: freed[t], at: cycle});
          if (outstanding != 0) outstanding--;
        end
      end

      // charges applied from the chosen slot, and taken from the lanes, which
      // free a context as their final charge is taken
      foreach (lanes[l]) begin
        if (lanes[l].slot_on && l == chosen) begin
          charge_t c = lanes[l].slot;
          lanes[l].slot_on = 0;
          lanes[l].head_wait = 0;
          n_charges++;
          charged_reads[c.tenant] += c.reads;
          if (c.ctx_free) held[c.tenant]--;
        end else if (lanes[l].slot_on) begin
          lanes[l].head_wait++;
          if (lanes[l].head_wait == 8 * NumLanes)
            fail($sformatf("charge of lane %0d waited %0d cycles", l, lanes[l].head_wait), "charge");
        end
        if (vif.charge_valid[l] && vif.charge_ready[l] === 1'b1) begin
          charge_t c = lanes[l].charges.pop_front();
          lanes[l].offering = 0;
          lanes[l].slot_on = 1;
          lanes[l].slot = c;
          if (c.ctx_free) lanes[l].busy--;
        end
      end
      if (vif.read_count_valid === 1'b1) begin
        int unsigned t = vif.read_count_tenant;
        if (t >= NumTenants) fail($sformatf("read count for tenant %0d", t));
        else begin
          counted_reads[t] += vif.read_count;
          check(counted_reads[t] <= charged_reads[t],
                $sformatf("tenant %0d read count %0d beyond charged %0d", t, counted_reads[t],
                          charged_reads[t]));
        end
      end

      // A pulse may lead its dispatch by free_lead cycles, the piece record
      // being free once the head piece has been read out.
      for (int i = early_free.size() - 1; i >= 0; i--) begin
        checks++;
        if (dispatched[early_free[i].tenant] >= early_free[i].count) early_free.delete(i);
        else if (cycle >= early_free[i].at + free_lead) begin
          fail($sformatf("piece_free for tenant %0d with no dispatch within %0d cycles (%0d dispatched, %0d freed)",
                         early_free[i].tenant, free_lead, dispatched[early_free[i].tenant], early_free[i].count), "free");
          early_free.delete(i);
        end
      end

      foreach (lanes[l]) begin
        last_ready[l] = vif.disp_ready[l];
        last_busy[l] = vif.lane_busy[l];
      end

      ref_cycle(disp_lane, disp_tenant);

      // dispatch applied
      if (disp_lane >= 0) begin
        held[disp_tenant]++;
        if (held[disp_tenant] > max_held[disp_tenant]) max_held[disp_tenant] = held[disp_tenant];
        lanes[disp_lane].start(disp_tenant, cycle, hold[disp_tenant] ? Never
                                                   : dur_scale[disp_tenant] * $urandom_range(dur_min, dur_max));
      end
      first_cycle = 0;
    endfunction

    function void ref_cycle(int disp_lane, int unsigned disp_tenant);
      cycle_rec r = new();
      r.cycle = cycle;
      r.lane_any = 0;
      foreach (lanes[l]) if (vif.disp_ready[l]) r.lane_any = 1;
      foreach (tcfg[t]) begin
        r.stop[t] = vif.tenant_stop[t];
        r.cfg[t] = vif.tenant_cfg[t];
      end
      r.enq = sgo_enq;
      if (vif.sp_valid && vif.sp_ready === 1'b1 && !vif.sp.park) r.enq = vif.sp.piece.tenant;
      sgo_enq = go_take;
      r.deq = -1;
      r.chg_tenant = -1;
      r.chg_reads = 0;
      r.chg_free = 0;
      if (chosen >= 0) begin
        r.chg_tenant = chosen_charge.tenant;
        r.chg_reads = chosen_charge.reads;
        r.chg_free = chosen_charge.ctx_free;
      end
      hist.push_back(r);
      if (disp_lane >= 0) begin
        if (hist.size() < 3) fail("dispatch within two cycles of reset", "reference");
        else hist[hist.size() - 3].deq = disp_tenant;
      end
      while (hist.size() >= 3) begin
        cycle_rec x = hist.pop_front();
        string    err = ref_model.step(x);
        checks++;
        n_ref_cycles++;
        if (err != "") fail($sformatf("cycle %0d: %s", x.cycle, err), "reference");
      end
    endfunction

    function int unsigned check_dispatch(int unsigned lane, dispatch_t d, hold_vec_t post, bit charge_now);
      piece_t       p = d.piece;
      int unsigned  key = {p.blocks[7], p.blocks[8]};
      int unsigned  t = p.tenant;
      tracked_piece tp;
      piece_t       got;
      piece_t       want;
      int           pos = -1;
      int unsigned  least = Never;

      checks++;
      if (!tracked.exists(key) || tracked[key].wanted.tenant != p.tenant) begin
        fail($sformatf("lane %0d: unknown piece dispatched (tenant %0d rec %0d tag %0d)", lane, t, p.rec, key));
        return (t < NumTenants) ? t : 0;
      end
      tp = tracked[key];
      case (tp.state)
        PcDone: begin
          fail($sformatf("piece %0d (tenant %0d rec %0d) dispatched twice", key, t, p.rec));
          return t;
        end
        PcOffered: fail($sformatf("piece %0d dispatched before it was accepted", key));
        PcParked: begin
          fail($sformatf("parked piece %0d (tenant %0d rec %0d) dispatched before its state_go", key, t, p.rec));
          parked.delete(tp.sp.piece.rec);
        end
        default: ;
      endcase

      // contents
      got = p;
      want = tp.wanted;
      if (tp.any_start || tp.state == PcParked) begin
        got.start = '0;
        got.gap = 1'b0;
        want.start = '0;
        want.gap = 1'b0;
      end
      if (got != want) begin
        if (got.start != want.start || got.gap != want.gap)
          fail($sformatf("piece %0d (rec %0d, parked %0d) start %0h gap %0d, expected %0h gap %0d", key, p.rec,
                         tp.released, got.start, got.gap, want.start, want.gap), "start");
        got.start = want.start;
        got.gap = want.gap;
        if (got != want) fail($sformatf("piece %0d (tenant %0d rec %0d) fields changed: %0h, expected %0h",
                                        key, t, p.rec, got, want), "fields");
      end else checks++;
      check(d.base == sinfo[t][p.slot].base && d.limit == sinfo[t][p.slot].limit,
            $sformatf("piece %0d base/limit %0d/%0d, expected %0d/%0d from slot %0d", key, d.base, d.limit,
                      sinfo[t][p.slot].base, sinfo[t][p.slot].limit, p.slot));
      check(d.trunc == tcfg[t].trunc, $sformatf("piece %0d trunc %0d, expected %0d", key, d.trunc, tcfg[t].trunc));
      // stale against the generation of this cycle, a pulse of this cycle is the lane's
      check(vif.disp_stale[lane] == (p.rgen != rgen[t]),
            $sformatf("piece %0d (tenant %0d generation %0d) stale %0d, tenant at generation %0d", key, t,
                      p.rgen, vif.disp_stale[lane], rgen[t]));
      if (p.rgen != rgen[t]) n_stale++;

      // tenant order
      foreach (queue[t][i]) if (queue[t][i] == tp) pos = i;
      for (int i = 0; i < pos; i++) begin
        tracked_piece earlier = queue[t][i];
        bit strict = !earlier.released && !tp.released;
        if (strict || earlier.queued_at + order_slack < tp.queued_at) begin
          fail($sformatf("tenant %0d: piece %0d (queued cycle %0d) dispatched ahead of piece %0d (queued cycle %0d)",
                         t, key, tp.queued_at, earlier.serial, earlier.queued_at), "order");
          break;
        end
      end
      checks++;
      if (pos >= 0) queue[t].delete(pos);

      // lane choice, the fewest busy contexts one cycle earlier, the lowest index on a tie
      foreach (lanes[l]) if (last_ready[l] && last_busy[l] < least) least = last_busy[l];
      if (!last_ready[lane] || last_busy[lane] != least || !lowest_least(lane, least)) begin
        int unsigned least_before = Never;
        string       before_view = "not the fewest";
        string       busy_now = "";
        string       busy_before = "";
        foreach (lanes[l]) if (last_ready[l] && last_busy[l] < least_before) least_before = last_busy[l];
        foreach (lanes[l]) begin
          busy_now = {busy_now, $sformatf(" %0d", vif.lane_busy[l])};
          busy_before = {busy_before, $sformatf(" %0d", last_busy[l])};
        end
        if (last_ready[lane] && last_busy[lane] == least_before) before_view = "the fewest";
        fail($sformatf("piece %0d to lane %0d with %0d busy one cycle earlier, a ready lane had %0d (%s, busy per lane now%s, one cycle earlier%s)",
                       key, lane, last_busy[lane], least, before_view, busy_now, busy_before), "lane");
      end else checks++;

      // context limits
      if (stop_exempt(t)) n_stopped_disp++;
      else begin
        bit ok = allowed(t, held, 0) || (charge_now && allowed(t, post, 0));
        checks++;
        if (!ok) begin
          if (held[t] >= tcfg[t].ctx_max && held[t] >= tcfg[t].ctx_min)
            fail($sformatf("tenant %0d dispatched at its maximum (held %0d, max %0d)", t, held[t], tcfg[t].ctx_max), "max");
          else if (limit_only)
            fail($sformatf("tenant %0d took a reserved context (held %0d, min %0d, free %0d, reserved %0d)",
                           t, held[t], tcfg[t].ctx_min, free_of(held), reserved_of(held)), "reserved");
        end
        if (held[t] >= tcfg[t].ctx_min) n_lend++;
      end

      tp.state = PcDone;
      tracked.delete(key);
      dispatched[t]++;
      n_disp++;
      if (rec_pieces[tp.sp.piece.rec] != 0 && --rec_pieces[tp.sp.piece.rec] == 0) rec_busy[tp.sp.piece.rec] = 0;
      return t;
    endfunction

    function bit lowest_least(int unsigned lane, int unsigned least);
      for (int unsigned l = 0; l < lane; l++) if (last_ready[l] && last_busy[l] == least) return 0;
      return 1;
    endfunction

    function void release_piece(tracked_piece tp, state_go_t go);
      tp.wanted.start = go.state;
      tp.wanted.gap = go.gap;
      tp.any_start = go.discard;
      tp.released = 1;
      tp.state = PcQueued;
      tp.queued_at = cycle;
      queue[tp.wanted.tenant].push_back(tp);
      if (go.discard) n_discard++;
    endfunction

    function void accept_piece();
      tracked_piece tp = sp_q.pop_front();
      int unsigned rec = tp.sp.piece.rec;
      sp_offering = 0;
      outstanding++;
      if (!tp.sp.park) begin
        tp.state = PcQueued;
        tp.queued_at = cycle;
        queue[tp.wanted.tenant].push_back(tp);
      end else begin
        tp.state = PcParked;
        parked[rec] = tp;
      end
    endfunction

    // The hand-off port takes a hand-off whenever its skid is empty, except
    // in the first cycle after reset. A hand-off is taken on into the queue
    // once its piece is parked and no hand-off was taken in the cycle
    // before, and it waits in the skid until then.
    function void go_step();
      bit        offered = vif.sgo_valid && vif.sgo_ready === 1'b1;
      bit        have = go_held || offered;
      state_go_t go = held_go;
      bit        take;

      check(vif.sgo_ready === go_ready,
            $sformatf("sgo_ready %0b, expected %0b with %0d hand-offs in the skid", vif.sgo_ready, go_ready,
                      go_held));
      if (offered) begin
        go = sgo_q.pop_front();
        sgo_offering = 0;
        if (!parked.exists(go.rec)) n_early_go++;
      end
      take = have && !go_stage && parked.exists(go.rec);
      go_take = take ? int'(go.tenant) : -1;
      if (take) begin
        release_piece(parked[go.rec], go);
        parked.delete(go.rec);
      end
      held_go = go;
      go_held = have && !take;
      go_stage = take;
      go_ready = !go_held;
    endfunction

    // Totals once the traffic has drained
    function void check_totals();
      foreach (held[t]) begin
        check(dispatched[t] == freed[t],
              $sformatf("tenant %0d: %0d dispatched, %0d piece_free pulses", t, dispatched[t], freed[t]));
        check(charged_reads[t] == counted_reads[t],
              $sformatf("tenant %0d: %0d reads charged, %0d counted", t, charged_reads[t], counted_reads[t]));
        check(held[t] == 0, $sformatf("tenant %0d still holds %0d contexts", t, held[t]));
      end
    endfunction
  endclass
endpackage

module tb_sched;
  import imd_pkg::*;
  import tb_sched_pkg::*;

  sched_if vif();
  sched_env e;

  initial vif.clk = 1'b0;
  always #5 vif.clk = ~vif.clk;

  imd_sched #(.Cfg(ImdCfg)) dut (
    .clk_i              (vif.clk),
    .rst_ni             (vif.rst_n),
    .init_done_o        (vif.init_done),
    .tenant_cfg_i       (vif.tenant_cfg),
    .tenant_stop_i      (vif.tenant_stop),
    .tenant_reset_i     (vif.tenant_reset),
    .tenant_rgen_i      (vif.tenant_rgen),
    .slot_info_i        (vif.slot_info),
    .sp_valid_i         (vif.sp_valid),
    .sp_i               (vif.sp),
    .sp_ready_o         (vif.sp_ready),
    .sgo_valid_i        (vif.sgo_valid),
    .sgo_i              (vif.sgo),
    .sgo_ready_o        (vif.sgo_ready),
    .disp_valid_o       (vif.disp_valid),
    .disp_o             (vif.disp),
    .disp_stale_o       (vif.disp_stale),
    .disp_ready_i       (vif.disp_ready),
    .lane_busy_i        (vif.lane_busy),
    .charge_valid_i     (vif.charge_valid),
    .charge_i           (vif.charge),
    .charge_ready_o     (vif.charge_ready),
    .piece_free_valid_o (vif.piece_free_valid),
    .piece_free_tenant_o(vif.piece_free_tenant),
    .read_count_valid_o (vif.read_count_valid),
    .read_count_tenant_o(vif.read_count_tenant),
    .read_count_o       (vif.read_count)
  );

  // CYCLE
  // Inputs change at the falling edge and are sampled one time unit later.
  task automatic settle_and_sample();
    e.drive();
    #1;
    e.sample();
    e.cycle++;
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) begin
      @(negedge vif.clk);
      settle_and_sample();
    end
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned n = 0;
    while (!e.idle() && n < limit) begin
      cycles(1);
      n++;
    end
    if (!e.idle())
      e.fail($sformatf("not idle after %0d cycles: %0d to offer, %0d hand-offs to offer, %0d parked, %0d held hand-offs, %0d queued",
                       limit, e.sp_q.size(), e.sgo_q.size() + e.go_wait.size(), e.parked.size(),
                       e.go_held, e.queued_total()));
    cycles(30);
  endtask

  // Reset, then offer a piece in the first cycle after it
  task automatic apply_reset(int unsigned low_cycles, int unsigned first_tenant);
    if (e.n_disp != 0)
      $display("reset at cycle %0d with %0d pieces queued, %0d parked and %0d contexts held", e.cycle,
               e.queued_total(), e.parked.size(), TotalCtx - e.free_of(e.held));
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    e.drive_reset();
    repeat (low_cycles) begin
      @(negedge vif.clk);
      e.cycle++;
    end
    e.clear();
    e.reset_at = e.cycle;
    vif.rst_n = 1'b1;
    void'(e.add_segment(first_tenant, 1, 0));
    e.sp_offering = 1;
    settle_and_sample();
  endtask

  // Segment with a wait for a record and piece credits
  task automatic send(int unsigned tenant, int unsigned n_pieces, bit park, int unsigned go_delay = Never,
                      bit bridge = 0);
    int unsigned n = 0;
    while (!e.add_segment(tenant, n_pieces, park, go_delay, bridge)) begin
      cycles(1);
      if (++n == 3000) end_holds_and_stops();
      if (n > 100000) begin
        e.fail("no piece credit came back");
        return;
      end
    end
  endtask

  task automatic wait_cycles_until_held(int unsigned tenant, int unsigned want, int unsigned limit, string what);
    int unsigned n = 0;
    while (e.held[tenant] < want && n < limit) begin
      cycles(1);
      n++;
    end
    e.check(e.held[tenant] >= want, $sformatf("%s: tenant %0d holds %0d after %0d cycles, expected %0d (%0d queued, free %0d, reserved %0d)",
                                              what, tenant, e.held[tenant], n, want, e.queue[tenant].size(),
                                              e.free_of(e.held), e.reserved_of(e.held)));
  endtask

  // CONFIGURATION
  task automatic configure_random();
    int unsigned share = TotalCtx / NumTenants;
    int unsigned min_sum = 0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      int unsigned lo = $urandom_range(0, share / 2 + 1);
      if (min_sum + lo > TotalCtx / 2) lo = 0;
      min_sum += lo;
      e.tcfg[t] = '0;
      e.tcfg[t].enable = 1'b1;
      e.tcfg[t].trunc = 1'($urandom);
      e.tcfg[t].ctx_min = 8'(lo);
      e.tcfg[t].ctx_max = 8'($urandom_range((lo > 1) ? lo : 1, 2 * share + 2));
      e.tcfg[t].read_quantum = 16'($urandom_range(32, 1024));
      for (int s = 0; s < 2; s++) begin
        e.sinfo[t][s] = '0;
        e.sinfo[t][s].state = SlotActive;
        e.sinfo[t][s].base = line_t'($urandom);
        e.sinfo[t][s].limit = line_t'($urandom);
      end
    end
    e.tcfg[NumTenants - 1].ctx_max = 8'd2;
    if (e.tcfg[NumTenants - 1].ctx_min > 2) e.tcfg[NumTenants - 1].ctx_min = 8'd2;
  endtask

  task automatic show_config();
    for (int unsigned t = 0; t < NumTenants; t++)
      $display("tenant %0d: ctx_min %0d ctx_max %0d read_quantum %0d trunc %0d", t, e.tcfg[t].ctx_min,
               e.tcfg[t].ctx_max, e.tcfg[t].read_quantum, e.tcfg[t].trunc);
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(int unsigned n_segs);
    for (int unsigned i = 0; i < n_segs; i++) begin
      int unsigned t;
      int unsigned n_pieces = ($urandom_range(0, 99) < 70) ? 1 : $urandom_range(2, 4);
      if ($urandom_range(0, 99) < 35) t = 0;
      else t = $urandom_range(0, NumTenants - 1);
      if (e.no_traffic[t]) t = 0;

      // stop a tenant for a while
      if ($urandom_range(0, 999) < 4) begin
        int unsigned s = $urandom_range(1, NumTenants - 1);
        e.set_stop(s, !e.stop[s]);
      end

      // a tenant that keeps its contexts for a long time
      if ($urandom_range(0, 999) < 3) begin
        int unsigned h = $urandom_range(0, NumTenants - 1);
        e.hold[h] = !e.hold[h];
        if (!e.hold[h]) foreach (e.lanes[l]) e.lanes[l].release_tenant(h, e.cycle);
      end

      if ($urandom_range(0, 99) < 30)
        send(t, n_pieces, 1, ($urandom_range(0, 99) < 30) ? 0 : Never, $urandom_range(0, 99) < 25);
      else send(t, n_pieces, 0);
      if ($urandom_range(0, 99) < 40) cycles($urandom_range(0, 6));
    end
  endtask

  task automatic end_holds_and_stops();
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (e.hold[t]) foreach (e.lanes[l]) e.lanes[l].release_tenant(t, e.cycle);
      e.hold[t] = 0;
    end
  endtask

  task automatic unstop_all();
    for (int unsigned t = 0; t < NumTenants; t++) e.set_stop(t, 0);
  endtask

  task automatic random_test(int unsigned n_segs);
    configure_random();
    show_config();
    apply_reset(4, 1);
    random_traffic(n_segs / 3);

    // reset with the lanes and queues full
    apply_reset(3, 2);
    unstop_all();
    random_traffic(n_segs / 3);
    end_holds_and_stops();
    wait_idle(200000);
    e.check_totals();

    // everyone busy at once, slower lanes
    unstop_all();
    e.dur_min = 100;
    e.dur_max = 900;
    e.sp_gap_pct = 0;
    random_traffic(n_segs / 3);
    end_holds_and_stops();
    unstop_all();
    wait_idle(400000);
    e.check_totals();
  endtask

  // RESERVATION CASES
  task automatic reserve_config();
    int unsigned share = TotalCtx / NumTenants;
    int unsigned lo = (share / 2 > 0) ? share / 2 : 1;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      e.tcfg[t] = '0;
      e.tcfg[t].enable = 1'b1;
      e.tcfg[t].trunc = 1'(t);
      e.tcfg[t].ctx_min = 8'(lo);
      e.tcfg[t].ctx_max = 8'(2 * share);
      e.tcfg[t].read_quantum = 16'd256;
      for (int s = 0; s < 2; s++) begin
        e.sinfo[t][s] = '0;
        e.sinfo[t][s].state = SlotActive;
        e.sinfo[t][s].base = line_t'(100 * t + 10 * s);
        e.sinfo[t][s].limit = line_t'(50 + t + s);
      end
    end
    // last tenant may never hold a context unless stopped
    e.tcfg[NumTenants - 1].ctx_min = 8'd0;
    e.tcfg[NumTenants - 1].ctx_max = 8'd0;
  endtask

  // Tenant t bursts alone and keeps every context it gets
  task automatic burst(int unsigned t, int unsigned n);
    int unsigned hi;
    int unsigned lo;
    hi = e.reach(t, n, 0);
    lo = e.reach(t, n, e.margin);
    e.hold[t] = 1;
    for (int unsigned i = 0; i < n; i++) send(t, 1, 0);
    cycles(300);
    $display("burst of tenant %0d: holds %0d, rule allows %0d (%0d with a margin of %0d)", t, e.held[t], hi,
             lo, e.margin);
    e.check(e.held[t] <= hi && e.held[t] >= lo,
            $sformatf("bursting tenant %0d holds %0d, expected %0d to %0d", t, e.held[t], lo, hi));
  endtask

  task automatic reserve_test();
    int unsigned share = TotalCtx / NumTenants;
    int unsigned lo;
    int unsigned n_stop = NumTenants - 1;
    int unsigned parked_rec;
    longint      base;
    e.sp_gap_pct = 0;
    e.sgo_gap_pct = 0;
    e.charge_gap_pct = 0;
    reserve_config();
    show_config();
    lo = e.tcfg[0].ctx_min;
    apply_reset(4, 0);
    wait_idle(20000);

    // a tenant at maximum 0 waits with every context free, then goes once stopped
    for (int unsigned i = 0; i < 3; i++) send(n_stop, 1, 0);
    cycles(200);
    e.check(e.held[n_stop] == 0 && e.queue[n_stop].size() == 3,
            $sformatf("tenant %0d with maximum 0 got %0d contexts", n_stop, e.dispatched[n_stop]));
    e.set_stop(n_stop, 1);
    cycles(100);
    e.check(e.dispatched[n_stop] == 3, $sformatf("stopped tenant %0d: %0d of 3 pieces dispatched", n_stop,
                                                 e.dispatched[n_stop]));
    e.set_stop(n_stop, 0);
    wait_idle(20000);

    // bursting tenants rise above their minimum up to the rule's limit
    for (int unsigned t = 1; t < NumTenants / 2 && e.free_of(e.held) > e.reserved_of(e.held); t++)
      burst(t, 4 * share);
    $display("after the bursts: free %0d, reserved %0d", e.free_of(e.held), e.reserved_of(e.held));

    // a stopped tenant goes regardless of its maximum while others hold theirs
    for (int unsigned i = 0; i < 3; i++) send(n_stop, 1, 0);
    e.set_stop(n_stop, 1);
    cycles(100);
    e.check(e.dispatched[n_stop] == 6 || e.free_of(e.held) == 0,
            $sformatf("stopped tenant %0d: %0d of 6 pieces dispatched with %0d contexts free", n_stop,
                      e.dispatched[n_stop], e.free_of(e.held)));
    e.set_stop(n_stop, 0);
    cycles(20);

    // idle tenants that become busy get their minimum at once
    for (int unsigned t = 0; t < n_stop; t++) begin
      if (e.held[t] == 0) begin
        e.hold[t] = 1;
        for (int unsigned i = 0; i < lo + 2; i++) send(t, 1, 0);
      end
    end
    for (int unsigned t = 0; t < n_stop; t++)
      wait_cycles_until_held(t, lo, 40 + 4 * NumTenants * lo, "minimum behind held maximums");
    cycles(300);
    for (int unsigned t = 0; t < n_stop; t++)
      e.check(e.held[t] >= lo, $sformatf("tenant %0d below its minimum: %0d", t, e.held[t]));
    $display("with every minimum met: free %0d, reserved %0d", e.free_of(e.held), e.reserved_of(e.held));
    end_holds_and_stops();
    wait_idle(50000);
    e.check_totals();

    // parked piece waits for its state_go, a later piece goes first
    base = e.dispatched[1];
    send(1, 1, 1, 200);
    parked_rec = e.sp_q[$].sp.piece.rec;
    send(1, 1, 0);
    cycles(150);
    e.check(e.dispatched[1] == base + 1 && e.parked.exists(parked_rec),
            $sformatf("parked rec %0d: tenant 1 dispatched %0d, parked %0d", parked_rec, e.dispatched[1] - base,
                      e.parked.exists(parked_rec)));
    wait_idle(20000);
    e.check(e.dispatched[1] == base + 2, "parked piece not dispatched after its state_go");

    // state_go ahead of its parked piece
    base = e.dispatched[2];
    e.sp_gap_pct = 100;
    send(2, 1, 1, 0);
    cycles(60);
    e.check(int'(e.go_held) + e.sgo_q.size() == 1 && e.dispatched[2] == base,
            "early state_go neither taken nor held");
    e.sp_gap_pct = 0;
    wait_idle(20000);
    e.check(e.dispatched[2] == base + 1, "piece behind an early state_go not dispatched");

    // several parked pieces, hand-offs in reverse order
    for (int unsigned i = 0; i < 6; i++) send(3, 2, 1, 400 - 50 * i);
    wait_idle(20000);
    e.check_totals();
  endtask

  // WEIGHTED SHARES
  // Every active tenant is kept backlogged and each context reads one node
  // per cycle, so a tenant's reads follow the contexts it holds and its
  // pieces' length only sets how long it holds them. The backlog is deep
  // because a tenant with credit takes every context that frees up until its
  // first charge arrives, and a queue that runs dry in that time forfeits
  // credit at the clip.
  localparam int unsigned Backlog = 24;

  function automatic int unsigned offered_of(int unsigned t);
    int unsigned n = e.queue[t].size();
    foreach (e.sp_q[i]) if (e.sp_q[i].sp.piece.tenant == tenant_t'(t)) n++;
    return n;
  endfunction

  task automatic backlog_cycles(bit active [NumTenants], int unsigned n);
    repeat (n) begin
      for (int unsigned t = 0; t < NumTenants; t++)
        if (active[t] && offered_of(t) < Backlog) void'(e.add_segment(t, 1, 0));
      cycles(1);
    end
  endtask

  task automatic share_phase(string name, int unsigned quanta [NumTenants], int unsigned scale [NumTenants],
                             bit active [NumTenants], int unsigned warm, int unsigned window);
    longint      base [NumTenants];
    longint      got [NumTenants];
    longint      clip_base [NumTenants];
    longint      def_base [NumTenants];
    int unsigned round_base;
    longint      total = 0;
    longint      qsum = 0;
    real         worst_over = 0.0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      e.tcfg[t].read_quantum = 16'(quanta[t]);
      e.dur_scale[t] = scale[t];
    end
    backlog_cycles(active, warm);
    foreach (base[t]) begin
      base[t] = e.charged_reads[t];
      clip_base[t] = e.ref_model.clipped[t];
      def_base[t] = e.ref_model.deficit[t];
    end
    round_base = e.ref_model.n_refills;
    backlog_cycles(active, window);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      got[t] = e.charged_reads[t] - base[t];
      if (active[t]) begin
        total += got[t];
        qsum += quanta[t];
      end
    end
    $display("%s: %0d reads in %0d cycles (%.1f%% of one read per context and cycle), %0d rounds", name, total,
             window, 100.0 * real'(total) / real'(TotalCtx) / real'(window), e.ref_model.n_refills - round_base);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      real share;
      real want;
      if (!active[t]) begin
        e.check(got[t] == 0, $sformatf("%s: idle tenant %0d charged %0d reads", name, t, got[t]));
        continue;
      end
      share = real'(got[t]) / real'(total);
      want = real'(quanta[t]) / real'(qsum);
      $display("  tenant %0d: quantum %0d, piece length x%0d, %0d reads, share %.4f of %.4f (%.1f%%), deficit %0d to %0d, %0d clipped, most contexts %0d",
               t, quanta[t], scale[t], got[t], share, want, 100.0 * share / want, def_base[t], e.ref_model.deficit[t],
               e.ref_model.clipped[t] - clip_base[t], e.max_held[t]);
      e.check(share >= 0.9 * want,
              $sformatf("%s: tenant %0d got %.4f of the reads against a weighted share of %.4f", name, t, share,
                        want));
      if (share / want > worst_over) worst_over = share / want;
    end
    $display("%s: the most served tenant got %.1f%% of its weighted share", name, 100.0 * worst_over);
  endtask

  // The maximum is three fair shares, the register default being two, so that
  // the heaviest weight below is not held back by its maximum. A tenant with
  // credit takes contexts until its first charge comes back, and the maximum
  // is what bounds that overdraw.
  task automatic share_test();
    int unsigned share = TotalCtx / NumTenants;
    int unsigned quanta [NumTenants];
    int unsigned scale [NumTenants];
    bit          active [NumTenants];
    int unsigned window;
    if (!$value$plusargs("window=%d", window)) window = 60000;
    e.set_reads(1, 0);
    e.limit_only = 0;
    e.sp_gap_pct = 0;
    e.sgo_gap_pct = 0;
    e.charge_gap_pct = 0;
    e.dur_min = 150;
    e.dur_max = 450;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      e.tcfg[t] = '0;
      e.tcfg[t].enable = 1'b1;
      e.tcfg[t].ctx_min = 8'(share / 2);
      e.tcfg[t].ctx_max = 8'(3 * share);
      e.tcfg[t].read_quantum = 16'd256;
      for (int s = 0; s < 2; s++) begin
        e.sinfo[t][s] = '0;
        e.sinfo[t][s].state = SlotActive;
      end
    end
    apply_reset(4, 0);

    // equal weights, tenant 0 with pieces ten times as long
    foreach (quanta[t]) begin
      quanta[t] = 256;
      scale[t] = (t == 0) ? 10 : 1;
      active[t] = 1;
    end
    share_phase("equal weights, long pieces on tenant 0", quanta, scale, active, window / 4, window);

    // unequal weights, the heaviest tenant and a light one with long pieces
    foreach (quanta[t]) begin
      quanta[t] = 128 + 64 * (t / 2);
      scale[t] = (t == NumTenants - 1 || t == 1) ? 10 : 1;
    end
    share_phase("unequal weights", quanta, scale, active, window / 4, window);

    // half the tenants leave, then come back
    foreach (active[t]) active[t] = t < NumTenants / 2;
    share_phase("half the tenants idle", quanta, scale, active, window / 4, window);
    foreach (active[t]) active[t] = 1;
    share_phase("idle tenants back", quanta, scale, active, window / 20, window);

    foreach (active[t]) active[t] = 0;
    wait_idle(200000);
    e.check_totals();
  endtask

  // LIMITS
  // Charges of one tenant pushed straight into a lane, as a lane would send them
  task automatic push_charges(int unsigned tenant, int unsigned n, int unsigned reads);
    for (int unsigned i = 0; i < n; i++) begin
      charge_t c;
      c.tenant = tenant_t'(tenant);
      c.reads = 9'(reads);
      c.ctx_free = 1'b0;
      e.lanes[i % NumLanes].charges.push_back(c);
    end
  endtask

  task automatic wait_charges();
    int unsigned n = 0;
    bit          busy = 1;
    while (busy && n < 200000) begin
      busy = 0;
      foreach (e.lanes[l]) if (e.lanes[l].charges.size() != 0 || e.lanes[l].slot_on) busy = 1;
      cycles(1);
      n++;
    end
    e.check(!busy, "pushed charges not taken");
  endtask

  task automatic limits_test(int unsigned n_segs);
    int unsigned share = TotalCtx / NumTenants;
    int unsigned n_max0 = 2;
    int unsigned n_big = 4;
    int unsigned lend_before;
    longint      base;
    e.limit_only = 0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      e.tcfg[t] = '0;
      e.tcfg[t].enable = 1'b1;
      e.tcfg[t].ctx_min = 8'(share);
      e.tcfg[t].ctx_max = 8'(2 * share);
      e.tcfg[t].read_quantum = 16'd256;
      for (int s = 0; s < 2; s++) begin
        e.sinfo[t][s] = '0;
        e.sinfo[t][s].state = SlotActive;
      end
    end
    e.tcfg[0].ctx_min = 8'd255;   // minimum above the context total
    e.tcfg[0].ctx_max = 8'd255;
    e.tcfg[1].ctx_min = 8'(2 * share + 2);   // minimum above the maximum
    e.tcfg[1].ctx_max = 8'(share);
    e.tcfg[n_max0].ctx_min = 8'd0;    // never without a stop
    e.tcfg[n_max0].ctx_max = 8'd0;
    e.no_traffic[n_max0] = 1;
    e.tcfg[3].read_quantum = 16'd0;
    e.tcfg[n_big].read_quantum = 16'hFFFF;
    e.tcfg[5].ctx_min = 8'd0;
    e.tcfg[5].ctx_max = 8'd255;
    e.no_traffic[5] = 1;
    show_config();
    apply_reset(4, 3);
    lend_before = e.n_lend;

    // Minimums that add up to more than every context: a tenant at its
    // minimum gets more only while the big minimums are in debt, so pieces
    // pile up until the minimums are lowered.
    e.dur_min = 40;
    e.dur_max = 400;
    random_traffic(n_segs);
    end_holds_and_stops();
    unstop_all();
    for (int unsigned i = 0; i < 8; i++) send(5, 1, 0);
    cycles(2000);
    $display("minimums above the pool: %0d tenant-cycles held back by the reservation, %0d dispatches above the minimum",
             e.ref_model.n_lend_blocked, e.n_lend - lend_before);
    e.check(e.ref_model.n_lend_blocked != 0, "no tenant was ever held back by the reservation");
    e.tcfg[0].ctx_min = 8'(share);
    e.tcfg[1].ctx_min = 8'(share / 2);
    for (int unsigned t = 2; t < NumTenants; t++) e.tcfg[t].ctx_min = 8'(0);
    wait_idle(400000);
    e.check_totals();
    e.check(e.n_lend > lend_before, "no dispatch above the minimum once the minimums were lowered");

    // the debt saturates, so the tenant repays at most the limit
    push_charges(n_big, 17000, 511);
    wait_charges();
    base = e.dispatched[n_big];
    for (int unsigned i = 0; i < 4; i++) send(n_big, 1, 0);
    for (int unsigned i = 0; i < 8; i++) send(5, 1, 0);
    wait_idle(400000);
    $display("debt limit: %0d cycles in which a queued tenant waited in debt, %0d deficit updates at the limit",
             e.ref_model.n_debt_waits, e.ref_model.n_saturated);
    e.check(e.ref_model.n_saturated != 0, "the debt never reached its limit");
    e.check(e.dispatched[n_big] == base + 4, "tenant with a saturated debt not served after its repayment");

    // a stopped tenant's queue drains whatever its debt and maximum
    push_charges(n_max0, 40, 500);
    wait_charges();
    base = e.dispatched[n_max0];
    for (int unsigned i = 0; i < 6; i++) send(n_max0, 1, 0);
    cycles(200);
    e.check(e.dispatched[n_max0] == base, "tenant with maximum 0 dispatched without a stop");
    e.set_stop(n_max0, 1);
    cycles(60);
    e.check(e.dispatched[n_max0] == base + 6,
            $sformatf("stopped tenant %0d: %0d of 6 queued pieces dispatched", n_max0, e.dispatched[n_max0] - base));
    e.set_stop(n_max0, 0);
    wait_idle(100000);
    e.check_totals();
  endtask

  // ROUND RULE
  // Tenant 1 holds two contexts that keep reading, with no queued piece, and
  // sits near its clip of eight quanta. Tenant 0 has pieces queued, one
  // context at most, and a debt after every piece, so it competes alone in
  // debt. The rounds of a window follow from tenant 0's reads, because its
  // deficit stays between minus its largest piece and one quantum, so it
  // gains a quantum per round and loses nothing at the clip.
  localparam int unsigned RoundReader = 1;
  localparam int unsigned RoundDebtor = 0;
  localparam int unsigned MaxEndReads = 255;  // reads of a piece's last charge
  localparam int unsigned RoundLatency = 16;  // cycles from a release to a competing debtor

  task automatic round_cycles(int unsigned n);
    repeat (n) begin
      if (offered_of(RoundDebtor) < 4) void'(e.add_segment(RoundDebtor, 1, 0));
      cycles(1);
    end
  endtask

  // Reader's pace in reads per context every 32 cycles, then the window.
  // With fast set the reader spends its quantum within the wait, and
  // otherwise the wait runs out in every round.
  task automatic round_phase(string name, int unsigned reads, bit fast, int unsigned window);
    longint q_reader = longint'(e.tcfg[RoundReader].read_quantum);
    longint q_debtor = longint'(e.tcfg[RoundDebtor].read_quantum);
    longint base_reader;
    longint base_debtor;
    longint base_disp;
    longint base_clip;
    int unsigned base_rounds;
    int unsigned base_waits;
    longint reader_reads;
    longint debtor_reads;
    longint pieces;
    real    reader_quanta;
    real    debtor_quanta;
    real    debtor_slack;
    real    reader_slack;
    real    lost;

    e.set_pace(RoundReader, 32, reads);
    round_cycles(window / 4);
    base_reader = e.charged_reads[RoundReader];
    base_debtor = e.charged_reads[RoundDebtor];
    base_disp   = e.dispatched[RoundDebtor];
    base_clip   = e.ref_model.clipped[RoundReader];
    base_rounds = e.ref_model.n_refills;
    base_waits  = e.ref_model.n_round_waits;
    round_cycles(window);

    reader_reads  = e.charged_reads[RoundReader] - base_reader;
    debtor_reads  = e.charged_reads[RoundDebtor] - base_debtor;
    pieces        = e.dispatched[RoundDebtor] - base_disp;
    reader_quanta = real'(reader_reads) / real'(q_reader);
    debtor_quanta = real'(debtor_reads) / real'(q_debtor);
    // The debtor's deficit stays within [-MaxEndReads, q_debtor), so the
    // rounds of the window are its reads per quantum within this slack.
    debtor_slack  = real'(MaxEndReads + q_debtor) / real'(q_debtor) + 1.0;
    // A reader whose rounds wait for it stays within two quanta of its clip.
    reader_slack  = 2.0;
    lost = debtor_quanta - reader_quanta - debtor_slack - reader_slack;
    $display("%s: reader %0d reads (%.1f quanta), debtor %0d reads (%.1f quanta) in %0d pieces, %0d cycles",
             name, reader_reads, reader_quanta, debtor_reads, debtor_quanta, pieces, window);
    $display("%s: reference %0d rounds, %0d cycles a round waited, reader lost %0d at the clip",
             name, e.ref_model.n_refills - base_rounds, e.ref_model.n_round_waits - base_waits,
             e.ref_model.clipped[RoundReader] - base_clip);
    e.check(pieces != 0, $sformatf("%s: no piece of the debtor dispatched", name));
    e.check(e.ref_model.n_round_waits != base_waits, $sformatf("%s: no round waited for the reader", name));

    if (fast) begin
      // No credit lost at the clip, so the rounds come at the reader's pace
      e.check(lost <= 0.0,
              $sformatf("%s: rounds at the debtor's pace, %.1f quanta of the debtor against %.1f of the reader, at least %.1f quanta lost by the reader at the clip",
                        name, debtor_quanta, reader_quanta, lost));
      e.check(reader_quanta - debtor_quanta <= debtor_slack + reader_slack,
              $sformatf("%s: rounds held back, %.1f quanta of the debtor against %.1f of the reader", name,
                        debtor_quanta, reader_quanta));
    end else begin
      // Every round waits out the reader's two cycles per read of its
      // quantum, and the debtor competes all but RoundLatency and a piece's
      // duration per piece.
      real most = real'(window) / real'(2 * q_reader) + 1.0;
      real least = real'(longint'(window) - pieces * longint'(e.dur_max + RoundLatency))
                 / real'(2 * q_reader + 4) - 1.0;
      e.check(debtor_quanta - debtor_slack <= most,
              $sformatf("%s: %.1f rounds by the debtor's reads, at most %.1f with the reader's wait", name,
                        debtor_quanta, most));
      e.check(debtor_quanta + debtor_slack >= least,
              $sformatf("%s: %.1f rounds by the debtor's reads, at least %.1f once the reader's wait runs out",
                        name, debtor_quanta, least));
    end
  endtask

  task automatic round_test();
    int unsigned window;
    if (!$value$plusargs("window=%d", window)) window = 40000;
    e.set_reads(0, 0);
    e.limit_only = 0;
    e.sp_gap_pct = 0;
    e.sgo_gap_pct = 0;
    e.charge_gap_pct = 0;
    e.dur_min = 20;
    e.dur_max = 60;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      e.tcfg[t] = '0;
      e.tcfg[t].enable = 1'b1;
      e.tcfg[t].ctx_max = 8'd2;
      e.tcfg[t].read_quantum = 16'd256;
      for (int s = 0; s < 2; s++) begin
        e.sinfo[t][s] = '0;
        e.sinfo[t][s].state = SlotActive;
      end
    end
    e.tcfg[RoundDebtor].ctx_max = 8'd1;
    e.tcfg[RoundDebtor].read_quantum = 16'd64;
    show_config();
    e.hold[RoundReader] = 1;
    apply_reset(4, RoundReader);
    send(RoundReader, 1, 0);
    wait_cycles_until_held(RoundReader, 2, 200, "reader");

    round_phase("reader at 2 reads a cycle", 32, 1, window);
    round_phase("reader at 1 read in 8 cycles", 2, 0, window);

    e.set_pace(RoundReader, 0, 0);
    end_holds_and_stops();
    wait_idle(100000);
    e.check_totals();
  endtask

  initial begin
    string mode;
    int unsigned n_segs;
    e = new(vif);
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("segs=%d", n_segs)) n_segs = 3000;
    if (!$value$plusargs("margin=%d", e.margin)) e.margin = 2;
    e.trace = $test$plusargs("trace");
    if ($test$plusargs("noreads")) e.set_reads(0, 1);
    else e.limit_only = 0;
    vif.rst_n = 1'b0;
    e.drive();
    e.drive_reset();

    case (mode)
      "reserve": reserve_test();
      "share": share_test();
      "limits": limits_test(n_segs);
      "round": round_test();
      default: random_test(n_segs);
    endcase

    $display("reference: %0d cycles compared, %0d rounds, %0d dispatches by the minimum, %0d tenant-cycles waiting in debt",
             e.n_ref_cycles, e.ref_model.n_refills, e.ref_model.n_first, e.ref_model.n_debt_waits);
    $display("bridge pieces parked behind unparked scan pieces: %0d", e.n_bridge);
    $display("checks %0d, dispatches %0d (%0d above the minimum, %0d of stopped tenants), parked %0d, hand-offs offered ahead of their piece %0d (%0d taken into the skid ahead of it), discarded %0d, charges %0d",
             e.checks, e.n_disp, e.n_lend, e.n_stopped_disp, e.n_parked, e.n_go_ahead, e.n_early_go, e.n_discard,
             e.n_charges);
    $display("stale dispatches %0d of %0d", e.n_stale, e.n_disp);
    e.check(e.n_stale != 0 && e.n_stale != e.n_disp, "dispatches were all stale or all fresh");
    for (int unsigned t = 0; t < NumTenants; t++)
      $display("  tenant %0d: most contexts held %0d (min %0d, max %0d)", t, e.max_held[t], e.tcfg[t].ctx_min,
               e.tcfg[t].ctx_max);
    e.fail_summary();
    if (e.errors == 0 && e.checks > 1000 && e.n_disp > 50) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", e.errors);
    $finish;
  end

  initial begin
    #200000000;
    $display("TEST FAILED: timeout");
    $finish;
  end
endmodule
