interface ingress_if;
  import imd_pkg::*;
  localparam imd_cfg_t Cfg = ImdCfg;

  logic                             clk;
  logic                             rst_n;
  logic                             others_done;
  logic                             segbuf_done;
  global_cfg_t                      global_cfg;
  tenant_cfg_t                      tenant_cfg        [Cfg.NumTenants];
  tenant_cfg_t                      dut_cfg           [Cfg.NumTenants];  // limits one write a cycle
  logic                             limits_write;
  tenant_t                          limits_tenant;
  logic        [Cfg.NumTenants-1:0] tenant_stop;
  logic        [Cfg.NumTenants-1:0] tenant_reset;
  logic        [Cfg.NumTenants-1:0] reset_alias;
  int unsigned                      flight            [Cfg.NumTenants][2];  // DUT counts, probed
  seg_req_t                         seg_req;
  seg_rsp_t                         seg_rsp;
  // ingress to segment buffer, observed
  logic                             alloc_valid;
  block_t                           alloc_block;
  logic                             alloc_take;
  tenant_t                          alloc_tenant;
  logic                             ref_valid;
  block_t                           ref_block;
  logic        [               1:0] ref_count;
  logic                             ref_release;
  logic                             ref_ready;
  logic                             freed_valid;
  tenant_t                          freed_tenant;
  logic                             wr_valid;
  chunk_t                           wr_chunk;
  logic        [             255:0] wr_data;
  logic                             wr_ready;
  // flow store side
  logic                             hdr_valid;
  seg_hdr_t                         hdr;
  logic                             hdr_ready;
  logic                             piece_valid;
  piece_t                           piece;
  logic                             piece_ready;
  logic                             rec_free_valid;
  rec_t                             rec_free_rec;
  tenant_t                          rec_free_tenant;
  logic                             rec_free_half;
  logic                             piece_free_valid;
  tenant_t                          piece_free_tenant;
  logic                             bridge_ask_next;
  logic                             bridge_ask;
  tenant_t                          bridge_ask_tenant;
  logic                             bridge_grant;
  logic                             bridge_take;
  logic                             bridge_rel_valid;
  bridge_rel_t                      bridge_rel;
  logic                             bridge_rel_ready;
  logic        [              31:0] bad_tenant_count;
  logic                             seg_count_valid;
  tenant_t                          seg_count_tenant;
  // lanes
  logic                             fetch_valid       [  Cfg.NumLanes];
  fetch_req_t                       fetch_req         [  Cfg.NumLanes];
  logic                             fetch_ready       [  Cfg.NumLanes];
  logic                             fetch_rsp_valid   [  Cfg.NumLanes];
  fetch_rsp_t                       fetch_rsp         [  Cfg.NumLanes];
  logic                             rel_valid         [  Cfg.NumLanes];
  block_t                           rel_block         [  Cfg.NumLanes];
  logic                             rel_ready         [  Cfg.NumLanes];
endinterface

package tb_ingress_pkg;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned SegLimit = Cfg.MaxSegBytes;
  localparam int Window = 6;  // cycles around a decision where returns race
  localparam int LimitSlack = 2;  // cycles around a decision where limit writes race

  typedef struct {
    int unsigned tenant;
    flow_t flow;
    bit          open;
    bit          close;
    byte         payload[$];
    int          bad_beat;    // beat with a malformed TKEEP, -1 for none
  } seg_t;

  typedef struct {
    seg_t        seg;
    int unsigned beat_cycle[$];  // acceptance cycle of every beat
    logic [15:0] keep[$];
  } seg_obs_t;

  typedef struct {
    int unsigned time_;
    int unsigned tenant;
    int          delta;
  } res_event_t;

  typedef struct {
    int unsigned time_;
    int          floor_;
    int          cap;
  } limits_t;

  // Per-tenant allotment of one resource, reconstructed from port events
  class res_track;
    string      name;
    int         floor_ [NumTenants];
    int         cap    [NumTenants];
    int         shared;
    int         base   [NumTenants];
    res_event_t events [         $];
    limits_t    written[NumTenants][$];  // limits as the unit sees them, from the first cycle

    function new(string name);
      this.name = name;
      clear();
    endfunction

    function void clear();
      foreach (base[t]) base[t] = 0;
      events.delete();
    endfunction

    function void add(int unsigned time_, int unsigned tenant, int delta);
      events.push_back('{time_, tenant, delta});
    endfunction

    // Events well before the oldest decision still open are folded in
    function void fold(int unsigned limit);
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (events[i].time_ + Window + 2 < limit) begin
          base[events[i].tenant] += events[i].delta;
          events.delete(i);
        end
      end
    endfunction

    function void held_at(int unsigned at, int unsigned ret_limit, ref int held[NumTenants]);
      foreach (held[t]) held[t] = base[t];
      foreach (events[i]) begin
        if (events[i].delta > 0 && events[i].time_ < at) held[events[i].tenant] += events[i].delta;
        if (events[i].delta < 0 && events[i].time_ <= ret_limit)
          held[events[i].tenant] += events[i].delta;
      end
    endfunction

    function void set_limits(int unsigned at, int unsigned tenant, int floor_units, int cap_units);
      written[tenant].push_back('{at, floor_units, cap_units});
    endfunction

    // Limits in force in cycle at, or the configured ones before any write
    function void limits_at(int at, output int floors[NumTenants], output int caps[NumTenants]);
      foreach (floors[t]) begin
        floors[t] = floor_[t];
        caps[t]   = cap[t];
        for (int i = written[t].size() - 1; i >= 0; i--) begin
          if (int'(written[t][i].time_) <= at) begin
            floors[t] = written[t][i].floor_;
            caps[t]   = written[t][i].cap;
            break;
          end
        end
      end
    endfunction

    // The pool is the sum over tenants of the units held above the floor
    function bit rule(ref int held[NumTenants], input int unsigned tenant, input int amount,
                      ref int floors[NumTenants], ref int caps[NumTenants]);
      int pool = 0;
      int h = held[tenant];
      int above;
      foreach (held[t]) pool += (held[t] > floors[t]) ? held[t] - floors[t] : 0;
      above = h + amount - ((h > floors[tenant]) ? h : floors[tenant]);
      if (above <= 0) return 1;
      return (h + amount <= caps[tenant]) && (pool + above <= shared);
    endfunction

    // Whether a grant must and may happen at a decision near cycle at. Limits
    // written near the decision are tried in every order within LimitSlack
    // cycles, the tenant's own apart from the others'.
    function void bounds(int unsigned at, int unsigned tenant, int amount, output bit must,
                         output bit may);
      int held_must[NumTenants];
      int held_may[NumTenants];
      int floors_near[2*LimitSlack+1][NumTenants];
      int caps_near[2*LimitSlack+1][NumTenants];
      held_at(at, (at > Window) ? at - Window : 0, held_must);
      held_at(at, at + Window, held_may);
      for (int d = 0; d <= 2 * LimitSlack; d++) begin
        limits_at(int'(at) + d - LimitSlack, floors_near[d], caps_near[d]);
      end
      must = 1;
      may  = 0;
      for (int own = 0; own <= 2 * LimitSlack; own++) begin
        for (int other = 0; other <= 2 * LimitSlack; other++) begin
          int floors[NumTenants] = floors_near[other];
          int caps[NumTenants] = caps_near[other];
          floors[tenant] = floors_near[own][tenant];
          caps[tenant]   = caps_near[own][tenant];
          must &= rule(held_must, tenant, amount, floors, caps);
          may  |= rule(held_may, tenant, amount, floors, caps);
        end
      end
    endfunction
  endclass

  typedef struct {
    int unsigned due;
    rec_t        rec;
    int unsigned tenant;
  } rec_ret_t;

  // Numbers a segment gets in the cycle after its first beat
  typedef struct {
    int unsigned cycle;
    int unsigned seq;
    int unsigned rgen;
  } number_t;

  // A segment with a record entering or leaving a generation half
  typedef struct {
    int unsigned cycle;
    int unsigned tenant;
    bit          half;
  } flight_event_t;

  // Ports and counts seen in one cycle, checked once every event before it is known
  typedef struct {
    int unsigned           cycle;
    int unsigned           flight[NumTenants][2];
    logic [NumTenants-1:0] alias_bits;
    int unsigned           rgen[NumTenants];
  } flight_snap_t;

  typedef struct {
    piece_t piece;
    byte    payload[$];
  } lane_job_t;

  class ingress_env;
    virtual ingress_if         vif;
    int unsigned               cycle;
    int unsigned               errors;

    // stream
    seg_t                      to_send                [         $];
    seg_t                      cur;
    bit                        cur_on;
    bit                        stream_valid;
    int unsigned               cur_beat;
    int unsigned               valid_pct;
    seg_obs_t                  obs_cur;
    seg_obs_t                  observed               [         $];

    // model
    res_track                  blk;
    res_track                  rec;
    res_track                  pce;
    int unsigned               seq                    [NumTenants];
    int unsigned               rgen                   [NumTenants];
    int unsigned               unrec                  [NumTenants];
    int unsigned               bad_tenants;
    int unsigned               take_cycles            [         $];
    block_t                    take_blocks            [         $];
    block_t                    ref_blocks             [         $];
    int unsigned               ref_counts             [         $];
    bit                        rec_busy[int unsigned];
    seg_hdr_t                  pending_hdr            [         $];
    int unsigned               rec_left[int unsigned];
    lane_job_t                 pending_jobs           [         $];
    int unsigned               seg_count_seen;
    int unsigned               seg_count_expected;
    int unsigned               ambiguous;
    int unsigned               status_hist            [        16];
    int unsigned               status_by_tenant       [NumTenants][16];
    int unsigned               norec_by_tenant        [NumTenants];

    // numbering and segments in flight per generation half
    logic              [NumTenants-1:0] reset_req;  // tenant reset pulses of the next cycle
    int unsigned               reset_per_mille;  // random resets, never while the alias bit is set
    bit                        number_pending;
    int unsigned               number_tenant;
    number_t                   numbers                [         $];
    bit                        rec_half[int unsigned];
    flight_event_t             ups                    [         $];
    flight_event_t             downs                  [         $];
    flight_snap_t              snaps                  [         $];
    int unsigned               flight_model           [NumTenants][2];
    int unsigned               flight_checked;
    int unsigned               alias_high_checked;

    // flow store sink and returns
    int unsigned               hdr_pct;
    int unsigned               piece_pct;
    bit                        hdr_every4;
    int unsigned               last_hdr_cycle;
    int unsigned               rec_delay_max          [NumTenants];
    rec_ret_t                  rec_rets               [         $];
    int unsigned               piece_rets             [         $];

    // flow store's bridge decisions: a migrating try asks for a piece record
    // and makes a bridge piece if granted, every other segment of 64 bytes
    // or more gives its block-0 reference back
    lane_job_t                 bridge_todo            [         $];
    bit                        bridge_try             [         $];
    int unsigned               migrate_pct;
    int unsigned               ask_step;  // 0 idle, 1 ask, 2 grant, 3 take
    bit                        ask_granted;
    bit                        rel_on;
    lane_job_t                 rel_job;
    int unsigned               n_bridges;
    int unsigned               n_rels;
    int unsigned               n_denied;

    // lanes
    lane_job_t                 jobs                   [         $];
    bit                        lane_busy              [  NumLanes];
    lane_job_t                 lane_job               [  NumLanes];
    int unsigned               lane_next_chunk        [  NumLanes];
    int unsigned               lane_chunks            [  NumLanes];
    logic              [255:0] lane_exp_data          [  NumLanes] [$];
    int unsigned               lane_exp_first         [  NumLanes] [$];
    logic              [ 31:0] lane_exp_mask          [  NumLanes] [$];
    int unsigned               lane_rsp_left          [  NumLanes];
    int unsigned               lane_rel_next          [  NumLanes];
    bit                        fetch_on               [  NumLanes];
    fetch_req_t                fetch_held             [  NumLanes];
    int unsigned               lane_pct;

    // results
    int unsigned               n_hdrs;
    int unsigned               n_pieces;
    int unsigned               n_bytes_checked;
    int unsigned               accepted_bytes;
    int unsigned               beats_taken;

    function new(virtual ingress_if vif);
      this.vif = vif;
      blk = new("block");
      rec = new("record");
      pce = new("piece");
      valid_pct = 80;
      hdr_pct = 70;
      piece_pct = 70;
      lane_pct = 80;
      hdr_every4 = 0;
      migrate_pct = 30;
      foreach (rec_delay_max[t]) rec_delay_max[t] = 200;
      clear();
    endfunction

    function void clear();
      to_send.delete();
      cur_on = 0;
      stream_valid = 0;
      observed.delete();
      blk.clear();
      rec.clear();
      pce.clear();
      foreach (seq[t]) begin
        seq[t]   = 0;
        rgen[t]  = 0;
        unrec[t] = 0;
      end
      bad_tenants = 0;
      reset_req = '0;
      number_pending = 0;
      numbers.delete();
      rec_half.delete();
      ups.delete();
      downs.delete();
      snaps.delete();
      foreach (flight_model[t]) begin
        flight_model[t][0] = 0;
        flight_model[t][1] = 0;
      end
      seg_count_seen = 0;
      seg_count_expected = 0;
      take_cycles.delete();
      take_blocks.delete();
      ref_blocks.delete();
      ref_counts.delete();
      rec_busy.delete();
      rec_left.delete();
      pending_hdr.delete();
      pending_jobs.delete();
      rec_rets.delete();
      piece_rets.delete();
      bridge_todo.delete();
      bridge_try.delete();
      ask_step = 0;
      rel_on = 0;
      jobs.delete();
      for (int l = 0; l < NumLanes; l++) begin
        lane_busy[l] = 0;
        fetch_on[l]  = 0;
        lane_exp_data[l].delete();
        lane_exp_first[l].delete();
        lane_exp_mask[l].delete();
      end
    endfunction

    function void fail(string msg);
      errors++;
      if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    // SEGMENTS
    function seg_t make_seg(int unsigned tenant, int unsigned len, int bad_beat = -1);
      seg_t s;
      s.tenant = tenant;
      s.flow = flow_t'($urandom);
      s.open = 1'($urandom);
      s.close = 1'($urandom);
      s.bad_beat = bad_beat;
      for (int unsigned i = 0; i < len; i++) s.payload.push_back(byte'($urandom));
      return s;
    endfunction

    function int unsigned n_beats(ref seg_t s);
      return (s.payload.size() == 0) ? 1 : (s.payload.size() + 15) / 16;
    endfunction

    function logic [15:0] beat_keep(ref seg_t s, input int unsigned b);
      int unsigned left = s.payload.size() - 16 * b;
      logic [15:0] keep;
      if (s.payload.size() == 0) keep = '0;
      else if (left >= 16) keep = '1;
      else keep = (16'(1) << left) - 1'b1;
      if (int'(b) == s.bad_beat) keep = (b + 1 == n_beats(s)) ? 16'h00F0 : 16'h7FFF;
      return keep;
    endfunction

    // PORT DRIVING, just after the clock edge
    function void drive();
      // stream
      if (!cur_on && to_send.size() != 0) begin
        cur = to_send.pop_front();
        cur_on = 1;
        cur_beat = 0;
        obs_cur.seg = cur;
        obs_cur.beat_cycle.delete();
        obs_cur.keep.delete();
      end
      if (cur_on && (stream_valid || $urandom_range(0, 99) < valid_pct)) begin
        stream_valid = 1;
        vif.seg_req.tvalid = 1;
        vif.seg_req.tkeep = beat_keep(cur, cur_beat);
        vif.seg_req.tlast = (cur_beat + 1 == n_beats(cur));
        for (int i = 0; i < 16; i++) begin
          int unsigned j = 16 * cur_beat + i;
          vif.seg_req.tdata[8*i+:8] = (j < cur.payload.size()) ? cur.payload[j] : 8'($urandom);
        end
        vif.seg_req.tuser.tenant = tenant_t'(cur.tenant);
        vif.seg_req.tuser.flow   = cur.flow;
        vif.seg_req.tuser.open   = cur.open;
        vif.seg_req.tuser.close  = cur.close;
      end else begin
        vif.seg_req.tvalid = 0;
      end

      // flow store sink
      vif.hdr_ready = hdr_every4 ?
          (cycle >= last_hdr_cycle + 4) : ($urandom_range(0, 99) < hdr_pct);
      vif.piece_ready = $urandom_range(0, 99) < piece_pct;

      // tenant resets
      if (reset_per_mille != 0 && $urandom_range(0, 999) < reset_per_mille) begin
        int unsigned t = $urandom_range(0, NumTenants - 1);
        if (!vif.reset_alias[t]) reset_req[t] = 1'b1;
      end
      vif.tenant_reset = reset_req;
      reset_req = '0;

      // returns
      vif.rec_free_valid = 0;
      if (rec_rets.size() != 0 && rec_rets[0].due <= cycle) begin
        vif.rec_free_valid = 1;
        vif.rec_free_rec = rec_rets[0].rec;
        vif.rec_free_tenant = tenant_t'(rec_rets[0].tenant);
        vif.rec_free_half = rec_half[rec_rets[0].rec];
      end
      vif.piece_free_valid = 0;
      if (piece_rets.size() != 0) begin
        vif.piece_free_valid  = 1;
        vif.piece_free_tenant = tenant_t'(piece_rets[0]);
      end

      // bridge decisions, one at a time
      vif.bridge_ask_next = 0;
      vif.bridge_ask = 0;
      vif.bridge_take = 0;
      vif.bridge_ask_tenant = '0;
      if (ask_step == 0 && !rel_on && bridge_todo.size() != 0 && $urandom_range(0, 99) < 50) begin
        if (bridge_try[0]) begin
          ask_step = 1;
        end else begin
          rel_on  = 1;
          rel_job = bridge_todo.pop_front();
          void'(bridge_try.pop_front());
        end
      end
      if (ask_step != 0) begin
        vif.bridge_ask_next   = (ask_step <= 2);
        vif.bridge_ask        = (ask_step == 1);
        vif.bridge_take       = (ask_step == 3) && ask_granted;
        vif.bridge_ask_tenant = bridge_todo[0].piece.tenant;
      end
      vif.bridge_rel_valid = rel_on;
      vif.bridge_rel.tenant = rel_on ? rel_job.piece.tenant : '0;
      vif.bridge_rel.block0 = rel_on ? rel_job.piece.blocks[0] : '0;

      // lanes
      for (int l = 0; l < NumLanes; l++) begin
        if (!lane_busy[l] && jobs.size() != 0) begin
          lane_job[l] = jobs.pop_front();
          lane_busy[l] = 1;
          lane_next_chunk[l] = lane_job[l].piece.first / 32;
          lane_chunks[l] = (lane_job[l].piece.last + 31) / 32;
          lane_rsp_left[l] = lane_chunks[l] - lane_next_chunk[l];
          lane_rel_next[l] = 0;
        end
        if (lane_busy[l] && !fetch_on[l] && lane_next_chunk[l] < lane_chunks[l] && $urandom_range(
                0, 99
            ) < lane_pct) begin
          int unsigned c = lane_next_chunk[l];
          fetch_on[l] = 1;
          fetch_held[l].chunk = chunk_t'({
            lane_job[l].piece.blocks[c/2-lane_job[l].piece.first/64], 1'(c % 2)
          });
          fetch_held[l].ctx = ctx_t'(c);
          fetch_held[l].sel = 1'(c / 16);
        end
        vif.fetch_valid[l] = fetch_on[l];
        vif.fetch_req[l] = fetch_on[l] ? fetch_held[l] : '0;
        vif.rel_valid[l] = lane_busy[l] && lane_rsp_left[l] == 0
                         && lane_rel_next[l] < lane_job[l].piece.n_blocks;
        vif.rel_block[l] = vif.rel_valid[l] ? lane_job[l].piece.blocks[lane_rel_next[l]] : '0;
      end
    endfunction

    // HANDSHAKES, just before the clock edge
    function void sample ();
      flight_snap_t snap;

      // counts and alias bits of this cycle, checked later
      snap.cycle = cycle;
      snap.alias_bits = vif.reset_alias;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        snap.flight[t][0] = vif.flight[t][0];
        snap.flight[t][1] = vif.flight[t][1];
        snap.rgen[t] = rgen[t];
      end
      snaps.push_back(snap);

      // numbering, the cycle after a first beat, ahead of this cycle's resets
      if (number_pending) begin
        number_pending = 0;
        numbers.push_back('{cycle, seq[number_tenant], rgen[number_tenant]});
        seq[number_tenant]++;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (vif.tenant_reset[t]) begin
          seq[t]  = 0;
          rgen[t] = (rgen[t] + 1) % 256;
        end
      end

      // stream
      if (vif.seg_req.tvalid && vif.seg_rsp.tready) begin
        if (obs_cur.beat_cycle.size() == 0 && cur.tenant < NumTenants) begin
          number_pending = 1;
          number_tenant  = cur.tenant;
        end
        beats_taken++;
        obs_cur.beat_cycle.push_back(cycle);
        obs_cur.keep.push_back(vif.seg_req.tkeep);
        cur_beat++;
        if (vif.seg_req.tlast) begin
          // a tenant out of range gets no header, only the count
          if (cur.tenant >= NumTenants) bad_tenants++;
          else observed.push_back(obs_cur);
          cur_on = 0;
          accepted_bytes += cur.payload.size();
        end
        stream_valid = 0;
      end

      // buffer side, observed
      if (vif.alloc_take) begin
        take_cycles.push_back(cycle);
        take_blocks.push_back(vif.alloc_block);
      end
      if (vif.ref_valid && vif.ref_ready && !vif.ref_release) begin
        ref_blocks.push_back(vif.ref_block);
        ref_counts.push_back(vif.ref_count);
      end
      if (vif.freed_valid) blk.add(cycle, vif.freed_tenant, -1);
      if (vif.seg_count_valid) begin
        seg_count_seen++;
        if (vif.seg_count_tenant >= NumTenants) fail("segment counted for a tenant out of range");
      end

      // returns
      if (vif.rec_free_valid) begin
        rec_t r = rec_rets[0].rec;
        rec.add(cycle, rec_rets[0].tenant, -1);
        rec_busy.delete(r);
        downs.push_back('{cycle, rec_rets[0].tenant, rec_half[r]});
        rec_half.delete(r);
        void'(rec_rets.pop_front());
      end
      if (vif.piece_free_valid) begin
        pce.add(cycle, piece_rets[0], -1);
        void'(piece_rets.pop_front());
      end

      // bridge decisions
      if (rel_on && vif.bridge_rel_ready) begin
        rel_on = 0;
        n_rels++;
        release_bridge(rel_job.piece.rec);
      end
      if (ask_step == 2) begin
        bit must;
        bit may;
        pce.bounds(cycle, bridge_todo[0].piece.tenant, 1, must, may);
        if (must != may) ambiguous++;
        if (vif.bridge_grant && !may) fail("bridge piece record beyond the allotment");
        if (!vif.bridge_grant && must) fail("bridge piece record refused within the allotment");
        ask_granted = vif.bridge_grant;
      end
      if (ask_step == 3) begin
        lane_job_t j;
        j = bridge_todo.pop_front();
        void'(bridge_try.pop_front());
        ask_step = 0;
        if (ask_granted) begin
          pce.add(cycle, j.piece.tenant, 1);
          jobs.push_back(j);
          n_bridges++;
        end else begin
          // no record, the segment stays on its image and block 0 goes back
          n_denied++;
          bridge_todo.push_front(j);
          bridge_try.push_front(0);
        end
      end else if (ask_step != 0) begin
        if (vif.seg_req.tvalid && vif.seg_rsp.tready) fail("beat taken while the flow store asks");
        ask_step++;
      end

      // flow store sink
      if (vif.hdr_valid && vif.hdr_ready) begin
        last_hdr_cycle = cycle;
        check_header(vif.hdr);
      end
      if (vif.piece_valid && vif.piece_ready) check_piece(vif.piece);
      check_flight();

      // lanes
      for (int l = 0; l < NumLanes; l++) begin
        if (fetch_on[l] && vif.fetch_ready[l]) begin
          int unsigned c = lane_next_chunk[l];
          logic [255:0] d = '0;
          int unsigned valid_bytes = 0;
          logic [31:0] mask = '0;
          for (int i = 0; i < 32; i++) begin
            if (32 * c + i < lane_job[l].piece.last && 32 * c + i >= lane_job[l].piece.first) begin
              d[8*i+:8] = lane_job[l].payload[32*c+i];
              valid_bytes++;
              mask[i] = 1'b1;
            end
          end
          lane_exp_data[l].push_back(d);
          lane_exp_first[l].push_back(valid_bytes);
          lane_exp_mask[l].push_back(mask);
          lane_next_chunk[l]++;
          fetch_on[l] = 0;
        end
        if (vif.rel_valid[l] && vif.rel_ready[l]) begin
          lane_rel_next[l]++;
          if (lane_rel_next[l] == lane_job[l].piece.n_blocks) begin
            lane_busy[l] = 0;
            piece_rets.push_back(lane_job[l].piece.tenant);
            rec_left[lane_job[l].piece.rec]--;
            if (rec_left[lane_job[l].piece.rec] == 0) begin
              rec_left.delete(lane_job[l].piece.rec);
              schedule_rec(lane_job[l].piece.rec, lane_job[l].piece.tenant);
            end
          end
        end
      end
    endfunction

    // Responses are registered, so they are read just after the edge
    function void check_responses();
      for (int l = 0; l < NumLanes; l++) begin
        if (vif.fetch_rsp_valid[l]) begin
          if (lane_exp_data[l].size() == 0) begin
            fail($sformatf("lane %0d unexpected fetch response", l));
          end else begin
            logic [255:0] e = lane_exp_data[l].pop_front();
            int unsigned valid_bytes = lane_exp_first[l].pop_front();
            logic [31:0] mask = lane_exp_mask[l].pop_front();
            for (int i = 0; i < 32; i++) begin
              if (mask[i]) begin
                n_bytes_checked++;
                if (vif.fetch_rsp[l].data[8*i+:8] !== e[8*i+:8]) begin
                  fail($sformatf(
                       "lane %0d byte %0d of chunk read %h, sent %h",
                       l,
                       i,
                       vif.fetch_rsp[l].data[8*i+:8],
                       e[8*i+:8]
                       ));
                end
              end
            end
            lane_rsp_left[l]--;
          end
        end
      end
    endfunction

    // The bridge piece counted in its record's pieces will not come
    function void release_bridge(rec_t r);
      rec_left[r]--;
      if (rec_left[r] == 0) begin
        rec_left.delete(r);
        schedule_rec(r, rel_job.piece.tenant);
      end
    endfunction

    function void schedule_rec(rec_t r, int unsigned tenant);
      rec_ret_t x;
      int unsigned due = cycle + $urandom_range(0, rec_delay_max[tenant]);
      x = '{due, r, tenant};
      // keep the queue in order of due cycle
      for (int i = 0; i < rec_rets.size(); i++) begin
        if (rec_rets[i].due > due) begin
          rec_rets.insert(i, x);
          return;
        end
      end
      rec_rets.push_back(x);
    endfunction

    function string piece_text(piece_t p);
      string txt = $sformatf(
          "t%0d rec %0d kind %0d k%0d dep %0d fin %0d [%0d,%0d) own %0d nb %0d:",
          p.tenant,
          p.rec,
          p.kind,
          p.index,
          p.dep,
          p.final_st,
          p.first,
          p.last,
          p.own,
          p.n_blocks
      );
      for (int i = 0; i < MaxPieceBlocks; i++) txt = {txt, $sformatf(" %0d", p.blocks[i])};
      return txt;
    endfunction

    function string hdr_text(seg_hdr_t h);
      return $sformatf(
          "t%0d f%0d o%0d c%0d len %0d st %0d rec %0d/%0d seq %0d rgen %0d unrec %0d pieces %0d",
          h.tenant,
          h.flow,
          h.open,
          h.close,
          h.len,
          h.status,
          h.rec_vld,
          h.rec,
          h.seq,
          h.rgen,
          h.unrec,
          h.n_pieces
      );
    endfunction

    // Pieces of an accepted segment of n bytes, state piece first
    function void cut(input seg_hdr_t e, ref block_t seg_blocks[$], ref piece_t pieces[$]);
      int unsigned n = e.len;
      int unsigned scans = (n + PieceBytes - 1) / PieceBytes;
      pieces.delete();
      if (n > StateThreshold)
        pieces.push_back(make_piece(e, seg_blocks, PieceState, 0, n - 64, n, n));
      for (int unsigned k = 0; k < scans; k++) begin
        int unsigned first = (k == 0) ? 0 : PieceBytes * k - OverlapBytes;
        int unsigned last = (n < PieceBytes * (k + 1)) ? n : PieceBytes * (k + 1);
        pieces.push_back(make_piece(e, seg_blocks, PieceScan, k, first, last, PieceBytes * k));
      end
    endfunction

    function int unsigned piece_count(int unsigned n);
      return (n + PieceBytes - 1) / PieceBytes + ((n > StateThreshold) ? 1 : 0);
    endfunction

    function piece_t make_piece(seg_hdr_t e, ref block_t seg_blocks[$], input piece_kind_e kind,
                                input int unsigned k, input int unsigned first,
                                input int unsigned last, input int unsigned own);
      piece_t p = '0;
      int unsigned first_block = first / 64;
      int unsigned end_block = (last + 63) / 64;
      p.tenant = e.tenant;
      p.flow = e.flow;
      p.rec = e.rec;
      p.seq = e.seq;
      p.rgen = e.rgen;
      p.kind = kind;
      p.index = 5'(k);
      p.dep = (kind == PieceBridge) || ((kind == PieceScan) && (k == 0));
      p.final_st = (kind == PieceState)
          || (kind == PieceScan && e.len <= StateThreshold && last == e.len);
      p.first = len_t'(first);
      p.last = len_t'(last);
      p.own = len_t'(own);
      p.n_blocks = 4'(end_block - first_block);
      for (int unsigned i = first_block; i < end_block; i++)
      p.blocks[i-first_block] = seg_blocks[i];
      return p;
    endfunction

    // MODEL OF ONE SEGMENT, checked when its header arrives
    function void check_header(seg_hdr_t h);
      seg_obs_t o;
      seg_hdr_t e;
      int unsigned t;
      int unsigned len = 0;
      int unsigned nbeats;
      int unsigned blocks_taken = 0;
      bit must;
      bit may;
      status_e st;
      block_t seg_blocks[$];
      piece_t pieces[$];

      if (observed.size() == 0) begin
        fail("header without a segment");
        return;
      end
      o = observed.pop_front();
      t = o.seg.tenant;
      nbeats = o.beat_cycle.size();
      n_hdrs++;
      seg_count_expected++;
      blk.fold(o.beat_cycle[0]);
      rec.fold(o.beat_cycle[0]);
      pce.fold(o.beat_cycle[0]);

      e = '0;
      e.tenant = tenant_t'(t);
      e.flow = o.seg.flow;
      e.open = o.seg.open;
      e.close = o.seg.close;
      foreach (o.keep[b]) len += $countones(o.keep[b]);
      e.len = off_t'(len);
      if (numbers.size() == 0) begin
        fail("header of a segment that was never numbered");
        return;
      end
      begin
        number_t n = numbers.pop_front();
        if (n.cycle != o.beat_cycle[0] + 1) fail("numbering not in the cycle after the first beat");
        e.seq = seq_t'(n.seq);
        e.rgen = rgen_t'(n.rgen);
      end

      // record
      rec.bounds(o.beat_cycle[0], t, 1, must, may);
      if (must != may) ambiguous++;
      if (h.rec_vld && !may) fail($sformatf("tenant %0d got a record beyond its allotment", t));
      if (!h.rec_vld && must)
        fail($sformatf("tenant %0d refused a record within its allotment", t));
      e.rec_vld = h.rec_vld;
      e.rec = h.rec_vld ? h.rec : '0;
      if (h.rec_vld) begin
        if (rec_busy.exists(h.rec)) fail($sformatf("record %0d handed out twice", h.rec));
        rec_busy[h.rec] = 1;
        rec_half[h.rec] = e.rgen[RgenW-1];
        ups.push_back('{o.beat_cycle[0] + 2, t, e.rgen[RgenW-1]});  // one cycle after numbering
        rec.add(o.beat_cycle[0], t, 1);
        e.unrec  = UnrecW'(unrec[t]);
        unrec[t] = 0;
      end else begin
        e.unrec = '0;
        if (unrec[t] < 4095) unrec[t]++;
        norec_by_tenant[t]++;
      end

      // status, first refusal wins
      st = StOk;
      if (!(vif.global_cfg.enable && vif.tenant_cfg[t].enable)) st = StTenantOff;
      else if (vif.tenant_stop[t]) st = StImageErr;
      else if (!h.rec_vld) st = StNoBuffer;
      for (int unsigned b = 0; b < nbeats && st == StOk; b++) begin
        logic [15:0] k = o.keep[b];
        bit last = (b + 1 == nbeats);
        bit packed_ok = (k != 0) && ((k & (k + 1'b1)) == 0);
        if (last ? !(packed_ok || (b == 0 && k == 0)) : (k != 16'hFFFF)) st = StBadKeep;
        else if (k != 0 && 16 * b >= SegLimit) st = StTooLong;
        else if (k != 0 && b % 4 == 0) begin
          bit taken = 0;
          blk.bounds(o.beat_cycle[b] + 1, t, 1, must, may);
          if (must != may) ambiguous++;
          if (take_cycles.size() != 0 && take_cycles[0] <= o.beat_cycle[nbeats-1] + 1) begin
            taken = 1;
            blk.add(take_cycles[0], t, 1);
            seg_blocks.push_back(take_blocks[0]);
            void'(take_cycles.pop_front());
            void'(take_blocks.pop_front());
          end
          if (taken && !may) fail($sformatf("tenant %0d got a block beyond its allotment", t));
          if (!taken && must) fail($sformatf("tenant %0d refused a block within its allotment", t));
          if (!taken) st = StNoBuffer;
        end
      end
      // a take left over belongs to no segment
      if (take_cycles.size() != 0 && take_cycles[0] <= o.beat_cycle[nbeats-1] + 1) begin
        fail("block taken for a refused beat");
      end

      // pieces, all at the last beat
      e.n_pieces = '0;
      if (st == StOk && len != 0) begin
        int unsigned amount = piece_count(len);
        pce.bounds(o.beat_cycle[nbeats-1] + 1, t, amount, must, may);
        if (must != may) ambiguous++;
        if (h.n_pieces != 0 && !may)
          fail($sformatf("tenant %0d got a piece beyond its allotment", t));
        if (h.n_pieces == 0 && must)
          fail($sformatf("tenant %0d refused a piece within its allotment", t));
        if (h.n_pieces != 0) begin
          e.n_pieces = 5'(amount);
          pce.add(o.beat_cycle[nbeats-1] + 1, t, amount);
        end else begin
          st = StNoBuffer;
        end
      end
      e.status = st;
      // block 0 is named for a segment with blocks, and is free otherwise
      e.block0 = (seg_blocks.size() != 0) ? seg_blocks[0] : h.block0;
      status_hist[st]++;
      status_by_tenant[t][st]++;

      if (h !== e) begin
        fail($sformatf("header mismatch\n  got      %s\n  expected %s", hdr_text(h), hdr_text(e)));
      end

      if (st == StOk && len != 0) cut(e, seg_blocks, pieces);
      else pieces.delete();

      // every block got its count, the pieces that read it, before the header
      foreach (seg_blocks[i]) begin
        int unsigned users = 0;
        foreach (pieces[p]) begin
          if (pieces[p].first / 64 <= i && i < pieces[p].first / 64 + pieces[p].n_blocks) users++;
        end
        // a reference for a bridge piece until the flow store decides
        if (i == 0 && pieces.size() != 0 && len >= BridgeMin) users++;
        if (ref_blocks.size() == 0) begin
          fail("header before the counts of its blocks");
          break;
        end
        if (ref_blocks[0] != seg_blocks[i]) fail("count set for the wrong block");
        if (ref_counts[0] != users)
          fail($sformatf(
               "block %0d of %0d bytes: count %0d, expected %0d", i, len, ref_counts[0], users));
        void'(ref_blocks.pop_front());
        void'(ref_counts.pop_front());
      end

      // the pieces that must follow
      foreach (pieces[p]) begin
        lane_job_t j;
        j.piece   = pieces[p];
        j.payload = o.seg.payload;
        pending_jobs.push_back(j);
      end
      if (pieces.size() != 0) rec_left[e.rec] = pieces.size();
      else if (h.rec_vld) schedule_rec(h.rec, t);
      if (pieces.size() != 0 && len >= BridgeMin) begin
        lane_job_t   b;
        b.piece = make_piece(e, seg_blocks, PieceBridge, 0, 0, OverlapBytes, 0);
        b.payload = o.seg.payload;
        rec_left[e.rec]++;
        bridge_todo.push_back(b);
        bridge_try.push_back($urandom_range(0, 99) < migrate_pct);
      end
    endfunction

    // SEGMENTS IN FLIGHT
    // A snapshot of cycle y is checked once every segment numbered before y
    // has passed its header, so that the model holds every event up to y - 1.
    // Counts change at the end of an event's cycle, and the alias bit
    // follows the counts and generation of its own cycle.
    function void check_flight();
      int unsigned known = cycle + 1;
      if (observed.size() != 0) known = observed[0].beat_cycle[0] + 1;
      else if (cur_on && obs_cur.beat_cycle.size() != 0) known = obs_cur.beat_cycle[0] + 1;
      if (number_pending && cycle + 1 < known) known = cycle + 1;
      while (snaps.size() != 0 && snaps[0].cycle <= known) begin
        flight_snap_t y = snaps.pop_front();
        while (ups.size() != 0 && ups[0].cycle < y.cycle) begin
          flight_model[ups[0].tenant][ups[0].half]++;
          void'(ups.pop_front());
        end
        while (downs.size() != 0 && downs[0].cycle < y.cycle) begin
          if (flight_model[downs[0].tenant][downs[0].half] == 0) fail("model count below zero");
          else flight_model[downs[0].tenant][downs[0].half]--;
          void'(downs.pop_front());
        end
        for (int unsigned t = 0; t < NumTenants; t++) begin
          bit exp_alias;
          bit half;
          half = y.rgen[t] / 128;
          exp_alias = (y.rgen[t] % 128 == 127) && (flight_model[t][!half] != 0);
          if (y.flight[t][0] != flight_model[t][0] || y.flight[t][1] != flight_model[t][1]) begin
            fail($sformatf("cycle %0d tenant %0d in flight %0d/%0d, expected %0d/%0d", y.cycle, t,
                           y.flight[t][0], y.flight[t][1], flight_model[t][0],
                           flight_model[t][1]));
          end
          if (y.alias_bits[t] !== exp_alias) begin
            fail($sformatf("cycle %0d tenant %0d alias %0b, expected %0b (generation %0d)", y.cycle,
                           t, y.alias_bits[t], exp_alias, y.rgen[t]));
          end
          if (exp_alias) alias_high_checked++;
        end
        flight_checked++;
      end
    endfunction

    function void check_piece(piece_t p);
      lane_job_t   j;
      int unsigned at = 0;
      n_pieces++;
      if (pending_jobs.size() == 0) begin
        fail("piece without a header");
        return;
      end

      j = pending_jobs[at];
      pending_jobs.delete(at);
      if (p !== j.piece)
        fail($sformatf(
             "piece mismatch\n  got      %s\n  expected %s", piece_text(p), piece_text(j.piece)));
      jobs.push_back(j);
    endfunction

    function void idle_inputs();
      vif.seg_req = '0;
      vif.hdr_ready = 0;
      vif.piece_ready = 0;
      vif.rec_free_valid = 0;
      vif.rec_free_rec = '0;
      vif.rec_free_tenant = '0;
      vif.rec_free_half = 0;
      vif.tenant_reset = '0;
      vif.piece_free_valid = 0;
      vif.piece_free_tenant = '0;
      vif.bridge_ask_next = 0;
      vif.bridge_ask = 0;
      vif.bridge_ask_tenant = '0;
      vif.bridge_take = 0;
      vif.bridge_rel_valid = 0;
      vif.bridge_rel = '0;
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
      check_responses();
      drive();
      #1;
      sample ();
    endtask

    task run(int unsigned cycles);
      for (int unsigned i = 0; i < cycles; i++) tick();
    endtask

    function bit busy();
      bit b = cur_on || to_send.size() != 0 || observed.size() != 0
              || pending_jobs.size() != 0 || jobs.size() != 0 || ref_blocks.size() != 0
              || rec_rets.size() != 0 || piece_rets.size() != 0
              || bridge_todo.size() != 0 || ask_step != 0 || rel_on;
      for (int l = 0; l < NumLanes; l++) b |= lane_busy[l];
      return b;
    endfunction

    int unsigned drain_count;

    task run_until_idle(int unsigned limit);
      drain_count = 0;
      while (busy() && drain_count < limit) begin
        tick();
        drain_count++;
      end
      run(50);
      if (busy())
        fail($sformatf(
             "traffic did not drain: cur %0d send %0d pend %0d jobs %0d counts %0d rec %0d piece %0d",
             cur_on,
             to_send.size(),
             pending_jobs.size(),
             jobs.size(),
             ref_blocks.size(),
             rec_rets.size(),
             piece_rets.size()
             ));
    endtask

    // A short segment with random content, sometimes malformed or too long
    function seg_t random_seg(int unsigned tenant_max);
      int unsigned pick = $urandom_range(0, 99);
      int unsigned len;
      int bad = -1;
      if (pick < 5) len = 0;
      else if (pick < 45) len = $urandom_range(1, 64);
      else if (pick < 85) len = $urandom_range(65, PieceBytes);
      else if (pick < 95) len = $urandom_range(PieceBytes + 1, 2000);
      else if (pick < 98) len = $urandom_range(2001, SegLimit);
      else len = $urandom_range(SegLimit + 1, SegLimit + 100);
      if ($urandom_range(0, 99) < 3 && len > 0) bad = $urandom_range(0, (len + 15) / 16 - 1);
      return make_seg($urandom_range(0, tenant_max), len, bad);
    endfunction
  endclass
endpackage

module tb_ingress;
  import imd_pkg::*;
  import tb_ingress_pkg::*;

  ingress_if vif ();

  initial begin
    vif.clk = 0;
    forever #5 vif.clk = ~vif.clk;
  end

  // REGISTER BLOCK STAND-IN
  // Limits reach the unit as register writes would, one tenant a cycle with
  // its write strobe in the cycle the new values are seen. The other fields
  // pass at once.
  tenant_cfg_t limits_q[NumTenants];

  function automatic bit limits_differ(tenant_cfg_t a, tenant_cfg_t b);
    return {a.blk_floor, a.blk_cap, a.rec_floor, a.rec_cap, a.piece_floor, a.piece_cap}
        != {b.blk_floor, b.blk_cap, b.rec_floor, b.rec_cap, b.piece_floor, b.piece_cap};
  endfunction

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      vif.dut_cfg[t]             = vif.tenant_cfg[t];
      vif.dut_cfg[t].blk_floor   = limits_q[t].blk_floor;
      vif.dut_cfg[t].blk_cap     = limits_q[t].blk_cap;
      vif.dut_cfg[t].rec_floor   = limits_q[t].rec_floor;
      vif.dut_cfg[t].rec_cap     = limits_q[t].rec_cap;
      vif.dut_cfg[t].piece_floor = limits_q[t].piece_floor;
      vif.dut_cfg[t].piece_cap   = limits_q[t].piece_cap;
    end
  end

  always_ff @(posedge vif.clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      for (int t = 0; t < NumTenants; t++) begin
        limits_q[t] <= vif.tenant_cfg[t];
        if (env != null && limits_differ(limits_q[t], vif.tenant_cfg[t])) begin
          env.blk.set_limits(env.cycle + 1, t, vif.tenant_cfg[t].blk_floor, vif.tenant_cfg[t].blk_cap);
          env.rec.set_limits(env.cycle + 1, t, vif.tenant_cfg[t].rec_floor, vif.tenant_cfg[t].rec_cap);
          env.pce.set_limits(env.cycle + 1, t, vif.tenant_cfg[t].piece_floor,
                             vif.tenant_cfg[t].piece_cap);
        end
      end
      vif.limits_write  <= 1'b0;
      vif.limits_tenant <= '0;
    end else begin
      automatic int pick = -1;
      for (int t = 0; t < NumTenants; t++) begin
        if (pick < 0 && limits_differ(limits_q[t], vif.tenant_cfg[t])) pick = t;
      end
      vif.limits_write <= (pick >= 0);
      if (pick >= 0) begin
        limits_q[pick]    <= vif.tenant_cfg[pick];
        vif.limits_tenant <= tenant_t'(pick);
        env.blk.set_limits(env.cycle + 1, pick, vif.tenant_cfg[pick].blk_floor,
                           vif.tenant_cfg[pick].blk_cap);
        env.rec.set_limits(env.cycle + 1, pick, vif.tenant_cfg[pick].rec_floor,
                           vif.tenant_cfg[pick].rec_cap);
        env.pce.set_limits(env.cycle + 1, pick, vif.tenant_cfg[pick].piece_floor,
                           vif.tenant_cfg[pick].piece_cap);
      end
    end
  end

  imd_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i              (vif.clk),
      .rst_ni             (vif.rst_n),
      .init_done_i        (vif.others_done && vif.segbuf_done),
      .global_cfg_i       (vif.global_cfg),
      .tenant_cfg_i       (vif.dut_cfg),
      .limits_write_i     (vif.limits_write),
      .limits_tenant_i    (vif.limits_tenant),
      .tenant_stop_i      (vif.tenant_stop),
      .tenant_reset_i     (vif.tenant_reset),
      .reset_alias_o      (vif.reset_alias),
      .s_seg_req_i        (vif.seg_req),
      .s_seg_rsp_o        (vif.seg_rsp),
      .alloc_valid_i      (vif.alloc_valid),
      .alloc_block_i      (vif.alloc_block),
      .alloc_take_o       (vif.alloc_take),
      .alloc_tenant_o     (vif.alloc_tenant),
      .ref_valid_o        (vif.ref_valid),
      .ref_block_o        (vif.ref_block),
      .ref_count_o        (vif.ref_count),
      .ref_release_o      (vif.ref_release),
      .ref_ready_i        (vif.ref_ready),
      .freed_valid_i      (vif.freed_valid),
      .freed_tenant_i     (vif.freed_tenant),
      .wr_valid_o         (vif.wr_valid),
      .wr_chunk_o         (vif.wr_chunk),
      .wr_data_o          (vif.wr_data),
      .wr_ready_i         (vif.wr_ready),
      .hdr_valid_o        (vif.hdr_valid),
      .hdr_o              (vif.hdr),
      .hdr_ready_i        (vif.hdr_ready),
      .piece_valid_o      (vif.piece_valid),
      .piece_o            (vif.piece),
      .piece_ready_i      (vif.piece_ready),
      .rec_free_valid_i   (vif.rec_free_valid),
      .rec_free_rec_i     (vif.rec_free_rec),
      .rec_free_tenant_i  (vif.rec_free_tenant),
      .rec_free_half_i    (vif.rec_free_half),
      .piece_free_valid_i (vif.piece_free_valid),
      .piece_free_tenant_i(vif.piece_free_tenant),
      .bridge_ask_next_i  (vif.bridge_ask_next),
      .bridge_ask_i       (vif.bridge_ask),
      .bridge_ask_tenant_i(vif.bridge_ask_tenant),
      .bridge_grant_o     (vif.bridge_grant),
      .bridge_take_i      (vif.bridge_take),
      .bridge_rel_valid_i (vif.bridge_rel_valid),
      .bridge_rel_i       (vif.bridge_rel),
      .bridge_rel_ready_o (vif.bridge_rel_ready),
      .bad_tenant_count_o (vif.bad_tenant_count),
      .seg_count_valid_o  (vif.seg_count_valid),
      .seg_count_tenant_o (vif.seg_count_tenant)
  );

  imd_segbuf #(
      .Cfg(Cfg)
  ) u_segbuf (
      .clk_i            (vif.clk),
      .rst_ni           (vif.rst_n),
      .init_done_o      (vif.segbuf_done),
      .alloc_valid_o    (vif.alloc_valid),
      .alloc_block_o    (vif.alloc_block),
      .alloc_take_i     (vif.alloc_take),
      .alloc_tenant_i   (vif.alloc_tenant),
      .ref_valid_i      (vif.ref_valid),
      .ref_block_i      (vif.ref_block),
      .ref_count_i      (vif.ref_count),
      .ref_release_i    (vif.ref_release),
      .ref_ready_o      (vif.ref_ready),
      .freed_valid_o    (vif.freed_valid),
      .freed_tenant_o   (vif.freed_tenant),
      .wr_valid_i       (vif.wr_valid),
      .wr_chunk_i       (vif.wr_chunk),
      .wr_data_i        (vif.wr_data),
      .wr_ready_o       (vif.wr_ready),
      .fetch_valid_i    (vif.fetch_valid),
      .fetch_req_i      (vif.fetch_req),
      .fetch_ready_o    (vif.fetch_ready),
      .fetch_rsp_valid_o(vif.fetch_rsp_valid),
      .fetch_rsp_o      (vif.fetch_rsp),
      .rel_valid_i      (vif.rel_valid),
      .rel_block_i      (vif.rel_block),
      .rel_ready_o      (vif.rel_ready)
  );

  for (genvar t = 0; t < NumTenants; t++) begin : g_flight_probe
    assign vif.flight[t][0] = 32'(u_ingress.flight_q[t][0]);
    assign vif.flight[t][1] = 32'(u_ingress.flight_q[t][1]);
  end

  ingress_env env;


  // Allotments of the reduced build: floors and the shared pool fit the totals
  task automatic configure();
    vif.global_cfg = '0;
    vif.global_cfg.enable = 1;
    vif.global_cfg.blk_shared = 11'(Cfg.NumBlocks / 2);
    vif.global_cfg.rec_shared = 11'(Cfg.NumRecords / 4);
    vif.global_cfg.piece_shared = 11'(Cfg.NumPieces / 8);
    for (int t = 0; t < NumTenants; t++) begin
      vif.tenant_cfg[t] = '0;
      vif.tenant_cfg[t].enable = 1;
      vif.tenant_cfg[t].blk_floor = 11'(Cfg.NumBlocks / (4 * NumTenants));
      vif.tenant_cfg[t].blk_cap = 11'(Cfg.NumBlocks / 4);
      vif.tenant_cfg[t].rec_floor = 11'(Cfg.NumRecords / (4 * NumTenants));
      vif.tenant_cfg[t].rec_cap = 11'(Cfg.NumRecords / 8);
      vif.tenant_cfg[t].piece_floor = 11'(2);
      vif.tenant_cfg[t].piece_cap = 11'(Cfg.NumPieces / 16);
    end
    vif.tenant_stop  = '0;
    vif.tenant_reset = '0;
    for (int t = 0; t < NumTenants; t++) begin
      env.blk.floor_[t] = vif.tenant_cfg[t].blk_floor;
      env.blk.cap[t] = vif.tenant_cfg[t].blk_cap;
      env.rec.floor_[t] = vif.tenant_cfg[t].rec_floor;
      env.rec.cap[t] = vif.tenant_cfg[t].rec_cap;
      env.pce.floor_[t] = vif.tenant_cfg[t].piece_floor;
      env.pce.cap[t] = vif.tenant_cfg[t].piece_cap;
    end
    env.blk.shared = vif.global_cfg.blk_shared;
    env.rec.shared = vif.global_cfg.rec_shared;
    env.pce.shared = vif.global_cfg.piece_shared;
  endtask

  // Tenant t gets tight allotments so that its refusals are reached
  task automatic squeeze(int t, int blk_floor, int blk_cap, int rec_floor, int rec_cap);
    vif.tenant_cfg[t].blk_floor = 11'(blk_floor);
    vif.tenant_cfg[t].blk_cap = 11'(blk_cap);
    vif.tenant_cfg[t].rec_floor = 11'(rec_floor);
    vif.tenant_cfg[t].rec_cap = 11'(rec_cap);
    env.blk.floor_[t] = blk_floor;
    env.blk.cap[t] = blk_cap;
    env.rec.floor_[t] = rec_floor;
    env.rec.cap[t] = rec_cap;
  endtask

  task automatic wait_ready(int unsigned limit);
    for (int unsigned i = 0; i < limit && !vif.seg_rsp.tready; i++) env.tick();
    if (!vif.seg_rsp.tready) env.fail("TREADY never rose after reset");
  endtask

  // Segment offered from the first cycle after reset: TREADY stays low until
  // every sweep has ended
  task automatic reset_in_traffic(int unsigned cycles);
    #2;
    vif.rst_n = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge vif.clk);
      #1;
      if (vif.seg_rsp.tready) env.fail("TREADY high in reset");
    end
    env.clear();
    env.idle_inputs();
    vif.rst_n = 1;
    env.to_send.push_back(env.make_seg(1, 100));
    env.valid_pct = 100;
    env.drive();
    #1;
    if (!vif.seg_req.tvalid) env.fail("no beat offered in the first cycle after reset");
    if (vif.seg_rsp.tready) env.fail("TREADY in the first cycle after reset");
    env.sample();
    for (int unsigned i = 0; i < 2 * Cfg.NumRecords + 40; i++) begin
      bit init_seen = vif.segbuf_done;
      env.tick();
      if (vif.seg_rsp.tready && !(init_seen && u_ingress.rec_init_done)) begin
        env.fail("TREADY before the initialization sweeps ended");
      end
      if (env.beats_taken != 0 && env.observed.size() != 0) break;
    end
  endtask

  task automatic check_counters();
    $display("counters: %0d segments counted, %0d out-of-range tenants", env.seg_count_seen,
             vif.bad_tenant_count);
    if (env.seg_count_seen != env.seg_count_expected)
      env.fail($sformatf(
               "%0d segments counted, expected %0d", env.seg_count_seen, env.seg_count_expected));
    if (vif.bad_tenant_count != env.bad_tenants)
      env.fail($sformatf("bad tenant count %0d, expected %0d", vif.bad_tenant_count, env.bad_tenants
               ));
  endtask

  task automatic reset_tenant(int t);
    env.reset_req[t] = 1'b1;
    env.tick();
    env.run($urandom_range(0, 2));
  endtask

  // GENERATION HALVES
  // Tenant 1 keeps the record of a segment numbered at generation 128 while
  // the generation goes round to 127. A second segment is numbered in the
  // cycle of the reset from 255 to 0, so it keeps 255. The alias bit must be
  // high at 127 until both records are back. The per-cycle check compares
  // it with the bench's counts throughout.
  task automatic generation_halves();
    int unsigned wait_cycles;
    env.run_until_idle(20000);
    env.valid_pct = 100;
    env.rec_delay_max[1] = 1000000;
    while (env.rgen[1] != 128) reset_tenant(1);
    env.to_send.push_back(env.make_seg(1, 100));
    while (env.to_send.size() != 0 || env.cur_on || env.observed.size() != 0) env.tick();
    while (env.rgen[1] != 255) reset_tenant(1);
    if (vif.reset_alias[1] !== 1'b0) env.fail("alias bit high at 255 with nothing in the lower half");

    env.to_send.push_back(env.make_seg(1, 40));
    while (!env.number_pending) env.tick();
    env.reset_req[1] = 1'b1;
    env.tick();
    if (env.numbers.size() == 0 || env.numbers[$].rgen != 255) begin
      env.fail("second segment not numbered at generation 255");
    end
    while (env.to_send.size() != 0 || env.cur_on || env.observed.size() != 0) env.tick();

    while (env.rgen[1] != 127) reset_tenant(1);
    env.run(3);
    if (vif.reset_alias[1] !== 1'b1) env.fail("alias bit low at 127 with the upper half in flight");
    wait_cycles = 0;
    while (env.rec_rets.size() != 2 && wait_cycles < 5000) begin
      env.tick();
      wait_cycles++;
    end
    if (env.rec_rets.size() != 2) env.fail("records of the held segments not ready");
    env.rec_rets[0].due = env.cycle;
    while (env.rec_rets.size() == 2) env.tick();
    env.run(3);
    if (vif.reset_alias[1] !== 1'b1) env.fail("alias bit low with one upper-half segment left");
    env.rec_rets[0].due = env.cycle;
    while (env.rec_rets.size() != 0) env.tick();
    env.run(3);
    if (vif.reset_alias[1] !== 1'b0) env.fail("alias bit high after the last record came back");
    reset_tenant(1);
    env.rec_delay_max[1] = 200;
    env.valid_pct = 80;
    env.run_until_idle(5000);
    $display("generation halves: %0d cycles checked, %0d with an alias bit expected high",
             env.flight_checked, env.alias_high_checked);
    if (env.alias_high_checked == 0) env.fail("alias bit never checked high");
  endtask

  int unsigned rate_lens   [] = '{64, 100, 512, 1500};
  int unsigned rate_cycles;
  int unsigned rate_bytes;
  int unsigned rate_beats;
  real         rate;
  real         beat_rate;

  task automatic measure_rate(int unsigned len, int unsigned count);
    int unsigned first_cycle;
    int unsigned beats0;
    env.run_until_idle(20000);
    // no tenant has a draining image, so the flow store asks for no record
    env.migrate_pct = 0;
    env.valid_pct  = 100;
    env.hdr_every4 = 1;
    env.piece_pct  = 100;
    env.lane_pct   = 100;
    foreach (env.rec_delay_max[t]) env.rec_delay_max[t] = 20;
    for (int unsigned i = 0; i < count; i++)
      env.to_send.push_back(env.make_seg(i % NumTenants, len));
    beats0 = env.beats_taken;
    while (env.beats_taken == beats0) env.tick();
    first_cycle = env.cycle;
    while (env.to_send.size() != 0 || env.cur_on) env.tick();
    rate_cycles = env.cycle - first_cycle + 1;
    rate_bytes = len * count;
    rate_beats = env.beats_taken - beats0;
    rate = real'(rate_bytes) / real'(rate_cycles);
    beat_rate = real'(rate_beats) / real'(rate_cycles);
    env.run_until_idle(20000);
    env.migrate_pct = 30;
    env.hdr_every4 = 0;
    env.piece_pct  = 70;
    env.lane_pct   = 80;
    env.valid_pct  = 80;
    foreach (env.rec_delay_max[t]) env.rec_delay_max[t] = 200;
  endtask

  // REFUSED BLOCKS BACK IN THE ALLOTMENT
  // Tenant 5 holds exactly b blocks. Segment A needs b + 1 and is refused
  // holding all b. Segment C needs b and asks for its first block one cycle
  // after the bound from A's last beat, so it is refused if any block of A
  // is late by more than the spacing of C's block requests.
  localparam int unsigned ReturnBase = 24;

  task automatic refusal_return_test();
    int unsigned blocks [] = '{1, 3, 8, 20};
    int unsigned tried = 0;
    int unsigned base;
    if (!$value$plusargs("return_base=%d", base)) base = ReturnBase;
    env.valid_pct = 100;
    foreach (blocks[i]) begin
      int unsigned b = blocks[i];
      int unsigned bound = base + b * (NumLanes + 1);
      int unsigned nobuf;
      int unsigned ok;

      // on odd rounds the lanes release blocks of other tenants meanwhile
      env.run_until_idle(20000);
      if (i % 2 == 1) begin
        for (int unsigned k = 0; k < 2 * NumLanes; k++) env.to_send.push_back(env.make_seg(1 + k % 3, 1500));
        while (env.to_send.size() != 0 || env.cur_on || env.observed.size() != 0) env.tick();
      end
      squeeze(5, int'(b), int'(b), 2, 4);
      nobuf = env.status_by_tenant[5][StNoBuffer];
      ok = env.status_by_tenant[5][StOk];
      env.to_send.push_back(env.make_seg(5, 64 * b + 1));
      while (env.to_send.size() != 0 || env.cur_on) env.tick();
      env.run(bound - 1);
      env.to_send.push_back(env.make_seg(5, 64 * b));
      env.run_until_idle(20000);
      tried++;
      $display("refusal holding %0d blocks, next segment %0d cycles after its last beat: %0d refused, %0d accepted",
               b, bound, env.status_by_tenant[5][StNoBuffer] - nobuf, env.status_by_tenant[5][StOk] - ok);
      if (env.status_by_tenant[5][StNoBuffer] != nobuf + 1 || env.status_by_tenant[5][StOk] != ok + 1)
        env.fail($sformatf("%0d blocks of a refused segment not back within %0d cycles", b, bound));
    end
    configure();
    if (tried != blocks.size()) env.fail("refusal rounds missing");
  endtask

  // ONE TENANT OVERLOADED
  // Tenant 0 sends the longest segments back to back and keeps its records,
  // so it runs into its block, record and piece limits. The other tenants
  // send one short segment each per round, well inside their floors, and are
  // never refused. With pool set, tenant 0's cap lies above the shared pool.
  task automatic overload_round(bit pool_bound, int unsigned rounds);
    int unsigned others_refused = 0;
    int unsigned others_sent = 0;
    int unsigned seen0 [16];
    int unsigned norec0 = env.norec_by_tenant[0];
    foreach (seen0[st]) seen0[st] = env.status_by_tenant[0][st];
    vif.tenant_cfg[0].blk_floor = 11'(4);
    vif.tenant_cfg[0].blk_cap = 11'(pool_bound ? Cfg.NumBlocks - 8 : Cfg.NumBlocks / 4);
    vif.tenant_cfg[0].rec_floor = 11'(1);
    vif.tenant_cfg[0].rec_cap = 11'(pool_bound ? Cfg.NumRecords - 8 : 6);
    vif.tenant_cfg[0].piece_floor = 11'(1);
    vif.tenant_cfg[0].piece_cap = 11'(pool_bound ? Cfg.NumPieces - 8 : 3);
    if (pool_bound) begin
      vif.global_cfg.rec_shared = 11'(12);
      env.rec.shared = 12;
    end
    env.blk.floor_[0] = 4;
    env.blk.cap[0] = vif.tenant_cfg[0].blk_cap;
    env.rec.floor_[0] = 1;
    env.rec.cap[0] = vif.tenant_cfg[0].rec_cap;
    env.pce.floor_[0] = 1;
    env.pce.cap[0] = vif.tenant_cfg[0].piece_cap;
    for (int t = 1; t < NumTenants; t++) begin
      vif.tenant_cfg[t].piece_floor = 11'(4);
      env.pce.floor_[t] = 4;
    end
    // Records come back late enough that the pool round also runs out of them
    env.rec_delay_max[0] = pool_bound ? 8000 : 4000;
    env.valid_pct = 100;
    for (int unsigned r = 0; r < rounds; r++) begin
      env.to_send.push_back(env.make_seg(0, SegLimit));
      env.to_send.push_back(env.make_seg(0, 1500));
      env.to_send.push_back(env.make_seg(0, 1000));
      env.to_send.push_back(env.make_seg(0, 1500));
      for (int unsigned t = 1; t < NumTenants && t < 9; t++) begin
        env.to_send.push_back(env.make_seg(t, 64));
        others_sent++;
      end
      while (env.to_send.size() != 0) env.tick();
    end
    env.rec_delay_max[0] = 200;
    env.run_until_idle(200000);
    for (int t = 1; t < NumTenants; t++) begin
      others_refused += env.norec_by_tenant[t];
      for (int st = 1; st < 16; st++) others_refused += env.status_by_tenant[t][st];
    end
    $display("overload with the %s binding: tenant 0 refused %0d midway or at its pieces, %0d without a record, accepted %0d; others sent %0d, refused %0d",
             pool_bound ? "pool" : "caps", env.status_by_tenant[0][StNoBuffer] - seen0[StNoBuffer],
             env.norec_by_tenant[0] - norec0, env.status_by_tenant[0][StOk] - seen0[StOk], others_sent,
             others_refused);
    if (others_refused != 0) env.fail($sformatf("%0d segments of tenants inside their floors refused", others_refused));
    if (env.status_by_tenant[0][StNoBuffer] == seen0[StNoBuffer])
      env.fail("the overloaded tenant never ran out of blocks or pieces");
    if (env.norec_by_tenant[0] == norec0) env.fail("the overloaded tenant never ran out of records");
    if (env.status_by_tenant[0][StOk] == seen0[StOk]) env.fail("the overloaded tenant got nothing through");
  endtask

  // FLOORS MOVED WHILE HELD
  // Records come back slowly, so every tenant holds units of each kind while
  // the floors of one tenant after another are rewritten. The floors stay
  // within the totals beside the shared pools and at or below the caps. Every
  // decision is checked against the rule with the floors of its cycle.
  // Tenant 0 holds four records while its record floor moves, and tenant 1
  // then sends five segments against a pool of three.
  task automatic floor_pool_case(int unsigned held_floor, int unsigned moved_floor, int unsigned later_floor,
                                 bit return_first, int unsigned expect_norec);
    int unsigned norec1;
    vif.global_cfg.rec_shared = 11'(3);
    env.rec.shared = 3;
    vif.tenant_cfg[0].rec_floor = 11'(held_floor);
    vif.tenant_cfg[0].rec_cap = 11'(8);
    vif.tenant_cfg[1].rec_floor = 11'(0);
    vif.tenant_cfg[1].rec_cap = 11'(8);
    env.rec_delay_max[0] = 1000000;
    env.rec_delay_max[1] = 1000000;
    env.run(10);
    for (int i = 0; i < 4; i++) env.to_send.push_back(env.make_seg(0, 16));
    env.run(300);
    vif.tenant_cfg[0].rec_floor = 11'(moved_floor);
    env.run(10);
    if (return_first) begin
      foreach (env.rec_rets[i]) env.rec_rets[i].due = env.cycle;
      env.run_until_idle(5000);
      vif.tenant_cfg[0].rec_floor = 11'(later_floor);
      env.run(10);
    end
    norec1 = env.norec_by_tenant[1];
    for (int i = 0; i < 5; i++) env.to_send.push_back(env.make_seg(1, 16));
    env.run(300);
    if (env.norec_by_tenant[1] - norec1 != expect_norec)
      env.fail($sformatf("tenant 1 refused %0d of five segments without a record, expected %0d",
                         env.norec_by_tenant[1] - norec1, expect_norec));
    env.rec_delay_max[0] = 200;
    env.rec_delay_max[1] = 200;
    foreach (env.rec_rets[i]) env.rec_rets[i].due = env.cycle;
    env.run_until_idle(5000);
    configure();
    env.run(2 * NumTenants);
  endtask

  task automatic floor_moves(int unsigned segments);
    int unsigned writes = 0;
    int unsigned blk_top = Cfg.NumBlocks / (2 * NumTenants);
    int unsigned rec_top = 3 * Cfg.NumRecords / (4 * NumTenants);
    int unsigned piece_top = 7 * Cfg.NumPieces / (8 * NumTenants);
    foreach (env.rec_delay_max[t]) env.rec_delay_max[t] = 3000;
    env.valid_pct = 100;
    for (int unsigned i = 0; i < segments; i++) env.to_send.push_back(env.random_seg(NumTenants - 1));
    while (env.to_send.size() != 0) begin
      int unsigned t = $urandom_range(0, NumTenants - 1);
      vif.tenant_cfg[t].blk_floor = 11'($urandom_range(0, blk_top));
      vif.tenant_cfg[t].rec_floor = 11'($urandom_range(0, (rec_top < vif.tenant_cfg[t].rec_cap) ?
                                                      rec_top : vif.tenant_cfg[t].rec_cap));
      vif.tenant_cfg[t].piece_floor = 11'($urandom_range(0, (piece_top < vif.tenant_cfg[t].piece_cap) ?
                                                        piece_top : vif.tenant_cfg[t].piece_cap));
      writes++;
      env.run($urandom_range(1, 120));
    end
    foreach (env.rec_delay_max[t]) env.rec_delay_max[t] = 200;
    env.run_until_idle(100000);
    $display("floors rewritten %0d times under traffic", writes);
    if (writes < 20) env.fail("too few floor writes under traffic");
  endtask

  initial begin
    string mode;
    env = new(vif);
    env.idle_inputs();
    vif.others_done = 1;
    vif.rst_n = 0;
    configure();
    repeat (3) @(posedge vif.clk);
    #1;
    vif.rst_n = 1;

    // DIRECTED: first segment offered in the first cycle after reset
    reset_in_traffic(2);
    env.run_until_idle(5000);

    if ($value$plusargs("mode=%s", mode)) begin
      case (mode)
        "return": refusal_return_test();
        "overload": begin
          overload_round(0, 12);
          configure();
          overload_round(1, 12);
        end
        "floors": begin
          // raised while held, then back: the pool of three is whole again
          floor_pool_case(1, 6, 1, 1, 2);
          // lowered while held: tenant 0's four records fill the pool
          floor_pool_case(4, 0, 0, 0, 5);
          floor_moves(1500);
          configure();
          floor_moves(500);
        end
        default: env.fail($sformatf("unknown mode %s", mode));
      endcase
      env.run_until_idle(100000);
      if (env.observed.size() != 0) env.fail("segment without a header");
      $display("headers %0d, pieces %0d, ambiguous decisions %0d", env.n_hdrs, env.n_pieces, env.ambiguous);
      $display("bridge pieces %0d, bridge records refused %0d", env.n_bridges, env.n_denied);
      $display("segments in flight: %0d cycles checked", env.flight_checked);
      if (env.flight_checked < env.cycle / 2) env.fail("too few cycles of the in-flight counts checked");
      if (env.errors == 0 && env.n_pieces > 20) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", env.errors);
      $finish;
    end

    // DIRECTED: every refusal once
    begin
      seg_t s;
      env.to_send.push_back(env.make_seg(0, 0));
      env.to_send.push_back(env.make_seg(0, 48, 1));  // TKEEP gap mid-segment
      env.to_send.push_back(env.make_seg(0, 40, 2));  // last beat not packed
      env.to_send.push_back(env.make_seg(0, SegLimit));
      env.to_send.push_back(env.make_seg(0, SegLimit + 1));
      env.to_send.push_back(env.make_seg(0, 18955));  // past the 14-bit piece length
      env.to_send.push_back(env.make_seg(0, 65600));  // past the record's 16 bits
      if (NumTenants < 64) env.to_send.push_back(env.make_seg(NumTenants + 3, 200));
      env.to_send.push_back(env.make_seg(0, 16));
      env.run_until_idle(20000);
      vif.tenant_cfg[2].enable = 0;
      vif.tenant_stop[3] = 1;
      env.to_send.push_back(env.make_seg(2, 100));
      env.to_send.push_back(env.make_seg(3, 100));
      env.run_until_idle(5000);
      vif.tenant_cfg[2].enable = 1;
      vif.tenant_stop[3] = 0;
      vif.global_cfg.enable = 0;
      env.to_send.push_back(env.make_seg(4, 100));
      env.run_until_idle(5000);
      vif.global_cfg.enable = 1;
    end

    // DIRECTED: no block left midway, and no record left
    begin
      int unsigned held_recs;
      squeeze(5, 2, 3, 1, 2);
      env.rec_delay_max[5] = 100000;
      env.to_send.push_back(env.make_seg(5, SegLimit));  // refused at its fourth block
      env.to_send.push_back(env.make_seg(5, 100));
      env.to_send.push_back(env.make_seg(5, 10));  // no record left
      env.to_send.push_back(env.make_seg(5, 0));  // no record left
      env.run(1500);
      if (env.unrec[5] != 2)
        env.fail($sformatf("model counts %0d refusals without a record", env.unrec[5]));
      env.rec_delay_max[5] = 200;
      foreach (env.rec_rets[i]) env.rec_rets[i].due = env.cycle;
      env.run_until_idle(5000);
      env.to_send.push_back(env.make_seg(5, 30));  // carries the count of two
      env.run_until_idle(5000);
      squeeze(5, int'(Cfg.NumBlocks / (4 * NumTenants)), int'(Cfg.NumBlocks / 4),
              int'(Cfg.NumRecords / (4 * NumTenants)), int'(Cfg.NumRecords / 8));
    end

    // DIRECTED: piece boundaries, with room for the longest segment
    begin
      int unsigned lens[] = '{
          512,
          513,
          575,
          576,
          1023,
          1024,
          1025,
          1088,
          1089,
          1500,
          4000,
          63,
          64,
          100,
          SegLimit,
          SegLimit + 1,
          3
      };
      vif.tenant_cfg[0].piece_cap = 11'(40);
      env.pce.cap[0] = 40;
      squeeze(0, int'(Cfg.NumBlocks * 5 / 8), int'(Cfg.NumBlocks - 16),
              int'(Cfg.NumRecords / (4 * NumTenants)), int'(Cfg.NumRecords / 8));
      foreach (lens[i]) env.to_send.push_back(env.make_seg(0, lens[i]));
      env.run_until_idle(20000);
      configure();
    end

    // DIRECTED: tenant reset restarts the sequence numbers
    reset_tenant(0);
    env.to_send.push_back(env.make_seg(0, 20));
    env.run_until_idle(5000);

    generation_halves();

    // RATE: back-to-back segments, TVALID always high. The stream carries 16
    // bytes per cycle when a beat is taken every cycle, so the check is on beats.
    // A segment whose length is not a multiple of 16 ends in a partial beat.
    foreach (rate_lens[i]) begin
      measure_rate(rate_lens[i], (rate_lens[i] < 1000) ? 400 * 64 / rate_lens[i] : 40);
      $display(
          "ingress rate, %0d-byte segments: %0d beats and %0d bytes in %0d cycles, %.3f beats and %.3f bytes per cycle",
          rate_lens[i], rate_beats, rate_bytes, rate_cycles, beat_rate, rate);
      if (beat_rate < 1.0)
        env.fail($sformatf("TREADY dropped for %0d-byte segments", rate_lens[i]));
    end

    // RANDOM: every tenant, tight allotments on two of them, backpressure
    squeeze(6, 1, 4, 1, 3);
    squeeze(7, 0, 2, 0, 2);
    env.rec_delay_max[6] = 1500;
    for (int i = 0; i < 600; i++) begin
      env.to_send.push_back(env.random_seg((NumTenants < 64) ? NumTenants + 1 : NumTenants - 1));
    end
    env.run_until_idle(100000);
    check_counters();
    for (int i = 0; i < 300; i++) env.to_send.push_back(env.random_seg(NumTenants - 1));
    env.run(1500);

    // RANDOM: reset in mid-traffic, then more traffic
    reset_in_traffic(3);
    configure();
    squeeze(6, 1, 4, 1, 3);
    env.valid_pct = 60;
    env.reset_per_mille = 20;
    for (int i = 0; i < 600; i++) env.to_send.push_back(env.random_seg(NumTenants - 1));
    env.run_until_idle(100000);
    env.reset_per_mille = 0;

    if (env.observed.size() != 0) env.fail("segment without a header");
    $display("headers %0d, pieces %0d, bytes read back %0d, ambiguous decisions %0d", env.n_hdrs,
             env.n_pieces, env.n_bytes_checked, env.ambiguous);
    $display("bridge pieces %0d, block-0 references given back %0d, bridge records refused %0d",
             env.n_bridges, env.n_rels, env.n_denied);
    if (env.n_bridges == 0 || env.n_rels == 0) env.fail("no bridge piece or no block-0 release");
    $display(
        "status counts: ok %0d, no buffer %0d, bad keep %0d, too long %0d, off %0d, stopped %0d",
        env.status_hist[StOk], env.status_hist[StNoBuffer], env.status_hist[StBadKeep],
        env.status_hist[StTooLong], env.status_hist[StTenantOff], env.status_hist[StImageErr]);
    check_counters();
    $display("segments in flight: %0d cycles checked, %0d with an alias bit expected high",
             env.flight_checked, env.alias_high_checked);
    if (env.flight_checked < env.cycle / 2) env.fail("too few cycles of the in-flight counts checked");
    foreach (env.status_hist[s]) begin
      if (s <= 4 && env.status_hist[s] == 0) env.fail($sformatf("status %0d never seen", s));
    end
    if (env.errors == 0 && env.n_pieces > 500) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", env.errors);
    $finish;
  end

  initial begin
    #100ms;
    $display("TEST FAILED: timeout");
    $finish;
  end
endmodule
