// Flow context store testbench with a reference model of the chain.
interface flowctx_if;
  import imd_pkg::*;
  localparam imd_cfg_t Cfg = ImdCfg;

  logic                              clk;
  logic                              rst_n;
  logic                              init_done;
  tenant_cfg_t                       tenant_cfg   [Cfg.NumTenants];
  logic         [Cfg.NumTenants-1:0] tenant_stop;
  logic         [Cfg.NumTenants-1:0] tenant_reset;
  logic         [Cfg.NumTenants-1:0] cur_valid;
  logic         [Cfg.NumTenants-1:0] cur_slot;
  slot_info_t                        slot_info    [Cfg.NumTenants][2];
  logic [Cfg.NumTenants-1:0][1:0]    slot_retired;
  logic                              hdr_valid;
  seg_hdr_t                          hdr;
  logic                              hdr_ready;
  logic                              piece_valid;
  piece_t                            piece;
  logic                              piece_ready;
  logic                              sp_valid;
  sched_piece_t                      sp;
  logic                              sp_ready;
  logic                              sgo_valid;
  state_go_t                         sgo;
  logic                              sgo_ready;
  logic                              rc_valid;
  rec_create_t                       rc;
  logic                              rc_ready;
  logic                              sdone_valid;
  rec_t                              sdone_rec;
  logic                              sdone_ready;
  logic                              fstate_valid [  Cfg.NumLanes];
  fstate_t                           fstate       [  Cfg.NumLanes];
  logic                              fstate_ready [  Cfg.NumLanes];
  logic                              pin_valid;
  tenant_t                           pin_tenant;
  logic                              pin_slot;
  logic                              pin_inc;
  logic                              seg_cnt_valid;
  tenant_t                           seg_cnt_tenant;
  logic                              seg_cnt_slot;
  logic                              bridge_ask_next;
  logic                              bridge_ask;
  tenant_t                           bridge_ask_tenant;
  logic                              bridge_grant;
  logic                              bridge_take;
  logic                              bridge_rel_valid;
  bridge_rel_t                       bridge_rel;
  logic                              bridge_rel_ready;
endinterface

package tb_flowctx_pkg;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumRecs = 24;  // records the bench hands out, reused often
  localparam int unsigned TestFlows = 6;
  localparam int unsigned TestTenants = 4;

  // One segment as ingress sends it
  class segment;
    int unsigned serial;
    seg_hdr_t    hdr;
    piece_t      pieces [$];
  endclass

  // Reference view of one flow
  typedef struct {
    bit          open;
    int unsigned owner;
    int unsigned gen;
    bit          slot;
    logic [31:0] next_off;
    int          pred;      // serial of the last member with pieces, -1 for the root
    bit          pred_gap;
    bit          drained;   // its slot was retired, the next member takes a gap
  } ref_flow_t;

  // What a record's dependent piece must start from
  typedef struct {
    bit          valid;
    int          pred;
    bit          gap;
    logic [31:0] seg_off;
    bit          accepted;
    bit          slot;
    bit          migrate;
    bit          old_slot;
    block_t      block0;
    int unsigned scan0_last;
    int unsigned n_pieces;
    int unsigned ended;
    bit          need_state;
    bit          rc_seen;
    bit          sdone_seen;
    int unsigned serial;
  } rec_state_t;

  // Bench view of a tenant's image slots
  typedef struct {
    bit          draining[2];
    bit          retired[2];
    int unsigned epoch[2];
    int unsigned next_epoch;
  } ref_slots_t;

  typedef struct {
    bit        ok;
    ac_state_t state;
  } final_t;

  class env;
    virtual flowctx_if vif;
    int unsigned errors;
    int unsigned checks;
    int unsigned serial;

    // reference
    ref_flow_t flows[TestFlows];
    int unsigned ten_gen[NumTenants];
    int unsigned ten_count[NumTenants];
    rec_state_t recs[NumRecs];
    final_t finals[int];  // by serial
    rec_create_t rc_exp[$];
    int pins[NumTenants][2];
    ref_slots_t slots[NumTenants];
    int unsigned epoch_mask;
    int unsigned n_migrate;
    int unsigned n_move;
    // piece admission at ingress: a tenant here gets no bridge piece record
    bit deny_bridge[NumTenants];
    bridge_rel_t rel_exp[$];  // block-0 references given back, in order
    bit bridge_seen[int unsigned];
    int unsigned n_takes;
    int unsigned n_rels;
    bit rec_busy[NumRecs];

    // stimulus
    segment hdr_q[$];
    piece_t piece_q[$];
    sched_piece_t parked[int];  // by rec
    state_go_t early_go[int];  // hand-off that overtook its parked piece, by rec
    piece_t running[$];
    int unsigned run_until[$];
    fstate_t fs_q[NumLanes][$];
    int unsigned cycle;

    // knobs
    int unsigned bp_pct;  // backpressure on outputs
    int unsigned lane_delay_max;
    int unsigned fail_pct;  // final states with ok = 0
    bit hold_lanes;  // directed cases hold final states back

    // counters
    int unsigned n_sgo;
    int unsigned n_sdone;
    int unsigned n_rc;
    int unsigned n_dep_root;
    int unsigned n_dep_chain;
    int unsigned n_status[16];

    function new(virtual flowctx_if vif);
      this.vif = vif;
      bp_pct = 30;
      lane_delay_max = 60;
      fail_pct = 3;
      clear();
    endfunction

    function void clear();
      foreach (flows[f]) begin
        flows[f] = '{
            open: 0,
            owner: 0,
            gen: 0,
            slot: 0,
            next_off: '0,
            pred: -1,
            pred_gap: 0,
            drained: 0
        };
      end
      foreach (slots[t]) begin
        slots[t] = '{draining: '{0, 0}, retired: '{0, 0}, epoch: '{0, 0}, next_epoch: 1};
      end
      foreach (ten_gen[t]) begin
        ten_gen[t]   = 0;
        ten_count[t] = 0;
        pins[t][0]   = 0;
        pins[t][1]   = 0;
      end
      foreach (recs[r]) begin
        recs[r] = '{default: 0};
        rec_busy[r] = 0;
      end
      finals.delete();
      rc_exp.delete();
      rel_exp.delete();
      bridge_seen.delete();
      hdr_q.delete();
      piece_q.delete();
      parked.delete();
      early_go.delete();
      running.delete();
      run_until.delete();
      foreach (fs_q[l]) fs_q[l].delete();
    endfunction

    function void fail(string msg);
      errors++;
      $display("FAILED cycle %0d: %s", cycle, msg);
    endfunction

    function void check(bit cond, string msg);
      checks++;
      if (!cond) fail(msg);
    endfunction

    function int free_rec();
      int candidates[$];
      foreach (rec_busy[r]) if (!rec_busy[r]) candidates.push_back(r);
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    // SEGMENT BUILDING
    function segment make_segment(int unsigned tenant, int unsigned flow, bit open, bit close,
                                  int unsigned len, status_e status, int rec);
      segment s = new();
      int unsigned n_scan;
      s.serial = serial++;
      s.hdr = '0;
      s.hdr.tenant = tenant_t'(tenant);
      s.hdr.flow = flow_t'(flow);
      s.hdr.open = open;
      s.hdr.close = close;
      s.hdr.len = off_t'(len);
      s.hdr.status = status;
      s.hdr.rec_vld = (rec >= 0);
      s.hdr.rec = rec_t'((rec >= 0) ? rec : 0);
      s.hdr.seq = seq_t'(s.serial);
      s.hdr.unrec = UnrecW'($urandom_range(3));
      if (status == StOk && len > 0) begin
        n_scan = (len + PieceBytes - 1) / PieceBytes;
        if (len > StateThreshold) begin
          s.pieces.push_back(make_piece(s, PieceState, 0, 0, 1, len - 64, len, len));
        end
        for (int unsigned k = 0; k < n_scan; k++) begin
          int unsigned first = (k == 0) ? 0 : 512 * k - 63;
          int unsigned last = (512 * k + 512 < len) ? 512 * k + 512 : len;
          s.pieces.push_back(make_piece(
                             s,
                             PieceScan,
                             k,
                             k == 0,
                             (len <= StateThreshold) && (k == n_scan - 1),
                             first,
                             last,
                             512 * k
                             ));
        end
      end
      s.hdr.n_pieces = 5'(s.pieces.size());
      s.hdr.block0 = block_t'($urandom);
      return s;
    endfunction

    function piece_t make_piece(segment s, piece_kind_e kind, int unsigned index, bit dep,
                                bit final_st, int unsigned first, int unsigned last,
                                int unsigned own);
      piece_t p = '0;
      p.tenant = s.hdr.tenant;
      p.flow = s.hdr.flow;
      p.rec = s.hdr.rec;
      p.seq = s.hdr.seq;
      p.kind = kind;
      p.index = 5'(index);
      p.dep = dep;
      p.final_st = final_st;
      p.first = len_t'(first);
      p.last = len_t'(last);
      p.own = len_t'(own);
      p.n_blocks = 4'($urandom_range(1, 9));
      for (int unsigned b = 0; b < MaxPieceBlocks; b++) p.blocks[b] = block_t'($urandom);
      return p;
    endfunction

    // REFERENCE AT HEADER ACCEPTANCE
    function void ref_header(segment s);
      int unsigned t = s.hdr.tenant;
      int unsigned f = s.hdr.flow;
      int unsigned r = s.hdr.rec;
      bit live = flows[f].open && flows[f].gen == ten_gen[flows[f].owner];
      bit own = live && flows[f].owner == t;
      bit accept = 0;
      bit make_gap = 0;
      bit dep_seen = 0;
      status_e st = s.hdr.status;
      rec_create_t e = '0;

      if (s.hdr.status != StOk) begin
        make_gap = own;
      end else if (vif.tenant_stop[t]) begin
        st = StImageErr;
        make_gap = own;
      end else if (!vif.cur_valid[t]) begin
        st = StNoImage;
        make_gap = own;
      end else if (s.hdr.open) begin
        if (live && !own) st = StNotOwner;
        else if (!own && ten_count[t] >= vif.tenant_cfg[t].flow_max) st = StFlowQuota;
        else accept = 1;
      end else if (!live) st = StNotOpen;
      else if (!own) st = StNotOwner;
      else accept = 1;
      n_status[st]++;

      if (make_gap) begin
        flows[f].next_off += s.hdr.len;
        flows[f].pred = -1;
        flows[f].pred_gap = 1;
      end
      if (accept && s.hdr.open) begin
        if (flows[f].open) pins[flows[f].owner][flows[f].slot]--;
        if (!own) ten_count[t]++;
        flows[f] = '{
            open: 1,
            owner: t,
            gen: ten_gen[t],
            slot: vif.cur_slot[t],
            next_off: '0,
            pred: -1,
            pred_gap: 0,
            drained: 0
        };
        pins[t][flows[f].slot]++;
      end
      e.flags[FlagOpen]  = s.hdr.open;
      e.flags[FlagClose] = s.hdr.close;

      // image move: migrate while the old image drains, else take a gap
      // A drained flow moves even when its slot has since been loaded and
      // activated again, because the sweep unpinned it before the load.
      if (accept && !s.hdr.open && (flows[f].slot != vif.cur_slot[t] || flows[f].drained)) begin
        int unsigned old = flows[f].slot;
        if (flows[f].drained || slots[t].retired[old] || !slots[t].draining[old]) begin
          pins[t][old]--;
          flows[f].slot = vif.cur_slot[t];
          pins[t][flows[f].slot]++;
          flows[f].pred = -1;
          flows[f].pred_gap = 1;
          flows[f].drained = 0;
          n_move++;
        end else if (s.pieces.size() > 0 && s.hdr.len >= BridgeMin && !deny_bridge[t]) begin
          pins[t][old]--;
          flows[f].slot = vif.cur_slot[t];
          pins[t][flows[f].slot]++;
          e.flags[FlagMigrate] = 1;
          n_migrate++;
        end
      end

      if (s.hdr.rec_vld) begin
        bridge_seen.delete(r);
        recs[r] = '{default: 0};
        recs[r].migrate = e.flags[FlagMigrate];
        recs[r].old_slot = 1'b1 - flows[f].slot;
        recs[r].serial = s.serial;
        recs[r].accepted = accept;
        recs[r].n_pieces = s.pieces.size() + e.flags[FlagMigrate];
        recs[r].block0 = s.hdr.block0;
        recs[r].scan0_last = (s.hdr.len < PieceBytes) ? s.hdr.len : PieceBytes;
        recs[r].need_state = accept && s.pieces.size() > 0;
        recs[r].slot = flows[f].slot;
      end
      if (accept) begin
        recs[r].seg_off = flows[f].next_off;
        flows[f].next_off += s.hdr.len;
        if (s.pieces.size() > 0) begin
          recs[r].valid = 1;
          recs[r].pred = flows[f].pred;
          recs[r].gap = flows[f].pred_gap;
          flows[f].pred = s.serial;
          flows[f].pred_gap = 0;
        end
        if (s.hdr.close) begin
          flows[f].open = 0;
          pins[t][flows[f].slot]--;
          ten_count[t]--;
        end
      end

      if (s.hdr.rec_vld) begin
        e.rec = s.hdr.rec;
        e.tenant = s.hdr.tenant;
        e.flow = s.hdr.flow;
        e.seq = s.hdr.seq;
        e.len = (s.hdr.len > 65535) ? rec_len_t'(65535) : rec_len_t'(s.hdr.len);
        e.status = st;
        e.n_pieces = s.hdr.n_pieces + 5'(e.flags[FlagMigrate]);
        e.need_state = accept && s.pieces.size() > 0;
        e.unrec = s.hdr.unrec;
        e.slot = accept ? flows[f].slot : 1'b0;
        e.slot_vld = accept;
        // the gap flag is checked where the dependent piece shows up
        rc_exp.push_back(e);
      end
      // block 0 of a segment with pieces keeps a bridge reference until here
      if (s.pieces.size() > 0 && s.hdr.len >= BridgeMin && !e.flags[FlagMigrate]) begin
        rel_exp.push_back('{tenant: s.hdr.tenant, block0: s.hdr.block0});
      end
    endfunction

    // expected start of the dependent piece of rec r
    function void check_start(int unsigned r, ac_state_t start, bit gap, string where);
      rec_state_t rs = recs[r];
      if (rs.pred < 0) begin
        check(start == RootState && gap == rs.gap, $sformatf(
              "%s rec %0d: start from the root, gap %0d expected, got line %0d gap %0d",
              where,
              r,
              rs.gap,
              start.line,
              gap
              ));
        n_dep_root++;
      end else begin
        check(finals.exists(rs.pred), $sformatf(
              "%s rec %0d starts before predecessor %0d ended", where, r, rs.pred));
        if (finals.exists(rs.pred)) begin
          if (finals[rs.pred].ok) begin
            check(start == finals[rs.pred].state && !gap, $sformatf(
                  "%s rec %0d: state of serial %0d expected", where, r, rs.pred));
          end else begin
            check(start == RootState && gap, $sformatf(
                  "%s rec %0d: root and gap after a failed predecessor", where, r));
          end
        end
        n_dep_chain++;
      end
    endfunction

    // RESET, ACTIVATION, IMAGE
    function void ref_tenant_reset(int unsigned t);
      ten_gen[t]++;
      ten_count[t] = 0;
    endfunction

    // retire records whose work is done
    function void retire();
      foreach (rec_busy[r]) begin
        if (rec_busy[r] && recs[r].rc_seen && recs[r].ended == recs[r].n_pieces
            && (!recs[r].need_state || recs[r].sdone_seen)) begin
          rec_busy[r] = 0;
        end
      end
    endfunction

    function int unsigned pins_expected(int unsigned t, int unsigned s);
      int unsigned n = 0;
      foreach (flows[f]) begin
        if (flows[f].open && flows[f].gen == ten_gen[flows[f].owner] && flows[f].owner == t
            && flows[f].slot == s && !slots[t].retired[s] && !flows[f].drained)
          n++;
      end
      return n;
    endfunction

    // drain command on slot s of tenant t
    function void ref_retire(int unsigned t, int unsigned s);
      slots[t].retired[s] = 1;
      foreach (flows[f]) begin
        if (flows[f].open && flows[f].gen == ten_gen[flows[f].owner] && flows[f].owner == t
            && flows[f].slot == s)
          flows[f].drained = 1;
      end
    endfunction

    function bit idle();
      bit lanes_empty = 1;
      foreach (fs_q[l]) if (fs_q[l].size() != 0) lanes_empty = 0;
      return hdr_q.size() == 0 && piece_q.size() == 0 && running.size() == 0 && lanes_empty
             && parked.size() == 0 && early_go.size() == 0;
    endfunction
  endclass
endpackage

module tb_flowctx
  import imd_pkg::*;
  import tb_flowctx_pkg::*;
#(
    parameter int unsigned GenW = ImdCfg.GenW,
    parameter int unsigned EpochW = ImdCfg.EpochW
);

  // Narrow-counter runs set GenW from the command line
  function automatic imd_cfg_t bench_cfg();
    imd_cfg_t cfg = Cfg;
    cfg.GenW = GenW;
    cfg.EpochW = EpochW;
    return cfg;
  endfunction

  localparam imd_cfg_t DutCfg = bench_cfg();

  flowctx_if vif ();
  env e;
  int pin_count[NumTenants][2];
  int seg_count[NumTenants][2];  // segment counts taken and not yet retired
  int seg_events[NumTenants][2];  // segment counts taken since reset
  int seg_records[NumTenants][2];  // records created on a slot since reset
  bit rec_counted[NumRecs];
  bit rec_cslot[NumRecs];
  int unsigned rec_ctenant[NumRecs];
  bit rec_hold[NumRecs];
  bit in_reset;

  int unsigned blocked_cycles;
  always @(posedge vif.clk) if (dut.reset_blocked) blocked_cycles++;

  initial vif.clk = 0;
  always #1 vif.clk = ~vif.clk;

  imd_flowctx #(
      .Cfg(DutCfg)
  ) dut (
      .clk_i         (vif.clk),
      .rst_ni        (vif.rst_n),
      .init_done_o   (vif.init_done),
      .tenant_cfg_i  (vif.tenant_cfg),
      .tenant_stop_i (vif.tenant_stop),
      .tenant_reset_i(vif.tenant_reset),
      .cur_valid_i   (vif.cur_valid),
      .cur_slot_i    (vif.cur_slot),
      .slot_info_i   (vif.slot_info),
      .slot_retired_i(vif.slot_retired),
      .hdr_valid_i   (vif.hdr_valid),
      .hdr_i         (vif.hdr),
      .hdr_ready_o   (vif.hdr_ready),
      .piece_valid_i (vif.piece_valid),
      .piece_i       (vif.piece),
      .piece_ready_o (vif.piece_ready),
      .sp_valid_o    (vif.sp_valid),
      .sp_o          (vif.sp),
      .sp_ready_i    (vif.sp_ready),
      .sgo_valid_o   (vif.sgo_valid),
      .sgo_o         (vif.sgo),
      .sgo_ready_i   (vif.sgo_ready),
      .rc_valid_o    (vif.rc_valid),
      .rc_o          (vif.rc),
      .rc_ready_i    (vif.rc_ready),
      .sdone_valid_o (vif.sdone_valid),
      .sdone_rec_o   (vif.sdone_rec),
      .sdone_ready_i (vif.sdone_ready),
      .fstate_valid_i(vif.fstate_valid),
      .fstate_i      (vif.fstate),
      .fstate_ready_o(vif.fstate_ready),
      .pin_valid_o   (vif.pin_valid),
      .pin_tenant_o  (vif.pin_tenant),
      .pin_slot_o    (vif.pin_slot),
      .pin_inc_o     (vif.pin_inc),
      .seg_cnt_valid_o (vif.seg_cnt_valid),
      .seg_cnt_tenant_o(vif.seg_cnt_tenant),
      .seg_cnt_slot_o  (vif.seg_cnt_slot),
      .bridge_ask_next_o  (vif.bridge_ask_next),
      .bridge_ask_o       (vif.bridge_ask),
      .bridge_ask_tenant_o(vif.bridge_ask_tenant),
      .bridge_grant_i     (vif.bridge_grant),
      .bridge_take_o      (vif.bridge_take),
      .bridge_rel_valid_o (vif.bridge_rel_valid),
      .bridge_rel_o       (vif.bridge_rel),
      .bridge_rel_ready_i (vif.bridge_rel_ready)
  );

  // MONITORS AND RESPONDERS
  // Sampled at the falling edge, driven for the next rising edge.
  // Handshakes are sampled at the rising edge, where the design sees them.
  bit hdr_fire, piece_fire, rc_fire, sp_fire, sgo_fire, sdone_fire, pin_fire;
  bit fs_fire[NumLanes];
  rec_create_t rc_s;
  sched_piece_t sp_s;
  state_go_t sgo_s;
  rec_t sdone_s;
  tenant_t pin_tenant_s;
  logic pin_slot_s, pin_inc_s;
  bit seg_cnt_fire;
  tenant_t seg_cnt_tenant_s;
  logic seg_cnt_slot_s;
  bit rel_fire, take_fire, ask_prev, ask_granted, grant_prev;
  bridge_rel_t rel_s;

  // A slot must hold a count while any piece of an accepted segment on it is
  // waiting or running, or a draining slot could be freed under the piece.
  function automatic void check_slot_held(piece_t p, string where);
    if (e.recs[p.rec].accepted) begin
      e.check(pin_count[p.tenant][p.slot] + seg_count[p.tenant][p.slot] > 0, $sformatf(
              "%s piece of rec %0d on tenant %0d slot %0d, which holds no count", where, p.rec,
              p.tenant, p.slot));
    end
  endfunction

  function automatic void release_parked(sched_piece_t sp, state_go_t g);
    e.check(g.tenant == sp.piece.tenant, "hand-off tenant");
    e.check(g.discard == vif.tenant_stop[g.tenant], "hand-off discard");
    e.check_start(g.rec, g.state, g.gap, "hand-off");
    e.running.push_back(sp.piece);
    e.run_until.push_back(e.cycle + $urandom_range(e.lane_delay_max));
  endfunction

  // The monitor and driver steps sit in a class so that Verilator builds each
  // as one function instead of inlining it at every call site.
  class stepper;
    static task automatic step();
      @(posedge vif.clk);
      hdr_fire = vif.hdr_valid && vif.hdr_ready;
      piece_fire = vif.piece_valid && vif.piece_ready;
      rc_fire = vif.rc_valid && vif.rc_ready;
      sp_fire = vif.sp_valid && vif.sp_ready;
      sgo_fire = vif.sgo_valid && vif.sgo_ready;
      sdone_fire = vif.sdone_valid && vif.sdone_ready;
      pin_fire = vif.pin_valid;
      rc_s = vif.rc;
      sp_s = vif.sp;
      sgo_s = vif.sgo;
      sdone_s = vif.sdone_rec;
      pin_tenant_s = vif.pin_tenant;
      pin_slot_s = vif.pin_slot;
      pin_inc_s = vif.pin_inc;
      seg_cnt_fire = vif.seg_cnt_valid;
      seg_cnt_tenant_s = vif.seg_cnt_tenant;
      seg_cnt_slot_s = vif.seg_cnt_slot;
      rel_fire = vif.bridge_rel_valid && vif.bridge_rel_ready;
      rel_s = vif.bridge_rel;
      take_fire = vif.bridge_take;
      if (vif.bridge_take && !grant_prev) e.fail("bridge record taken without a grant");
      if (vif.bridge_ask && !vif.bridge_ask_next) e.fail("bridge record asked with the stream open");
      if (ask_prev && !vif.bridge_ask_next) e.fail("stream opened the cycle after a bridge ask");
      grant_prev = vif.bridge_grant;
      ask_prev = vif.bridge_ask;
      ask_granted = vif.bridge_ask && !e.deny_bridge[vif.bridge_ask_tenant];
      for (int unsigned l = 0; l < NumLanes; l++)
        fs_fire[l] = vif.fstate_valid[l] && vif.fstate_ready[l];
      @(negedge vif.clk);
      e.cycle++;
      if (!vif.rst_n) return;

      // header and piece channels
      if (hdr_fire) begin
        segment s = e.hdr_q.pop_front();
        e.ref_header(s);
        foreach (s.pieces[i]) e.piece_q.push_back(s.pieces[i]);
      end
      if (piece_fire) void'(e.piece_q.pop_front());
      if (take_fire) e.n_takes++;
      if (rel_fire) begin
        e.n_rels++;
        if (e.rel_exp.size() == 0) e.fail("block-0 reference given back unexpected");
        else begin
          bridge_rel_t x = e.rel_exp.pop_front();
          e.check(rel_s == x, $sformatf("block-0 reference of block %0d, expected %0d", rel_s.block0,
                                        x.block0));
        end
      end

      // records
      if (rc_fire) begin
        rec_create_t exp;
        rec_create_t got = rc_s;
        e.n_rc++;
        if (e.rc_exp.size() == 0) e.fail("record with none expected");
        else begin
          exp = e.rc_exp.pop_front();
          exp.flags[FlagGap] = got.flags[FlagGap];
          e.check(got == exp, $sformatf(
                  "record rec %0d: got status %s flags %b slot %0d/%0d need %0d, exp status %s flags %b slot %0d/%0d need %0d",
                  got.rec,
                  got.status.name(),
                  got.flags,
                  got.slot_vld,
                  got.slot,
                  got.need_state,
                  exp.status.name(),
                  exp.flags,
                  exp.slot_vld,
                  exp.slot,
                  exp.need_state
                  ));
          if (e.recs[got.rec].valid && e.recs[got.rec].pred < 0) begin
            e.check(got.flags[FlagGap] == e.recs[got.rec].gap, "gap flag after a gap");
          end else if (e.recs[got.rec].valid && e.finals.exists(
                  e.recs[got.rec].pred
              ) && e.finals[e.recs[got.rec].pred].ok) begin
            e.check(!got.flags[FlagGap], "gap flag without a gap");
          end else if (!e.recs[got.rec].valid) begin
            e.check(!got.flags[FlagGap], "gap flag on a segment without a dependent piece");
          end
          e.recs[got.rec].rc_seen = 1;
          if (got.slot_vld) begin
            seg_records[got.tenant][got.slot]++;
            e.check(seg_records[got.tenant][got.slot] <= seg_events[got.tenant][got.slot],
                    $sformatf("rec %0d created before its slot count", got.rec));
            rec_counted[got.rec] = 1;
            rec_cslot[got.rec] = got.slot;
            rec_ctenant[got.rec] = got.tenant;
            rec_hold[got.rec] = got.flags[FlagMigrate];
          end
        end
      end

      // pieces to the scheduler
      if (sp_fire) begin
        sched_piece_t sp = sp_s;
        int unsigned  r = sp.piece.rec;
        if (!e.recs[r].accepted) begin
          e.check(sp.piece.last == sp.piece.first && !sp.piece.final_st && !sp.park && !sp.piece.dep,
                  $sformatf("piece of refused rec %0d not emptied", r));
          e.running.push_back(sp.piece);
          e.run_until.push_back(e.cycle + 1);
        end else begin
          e.check(sp.piece.seg_off == e.recs[r].seg_off, $sformatf(
                  "rec %0d segment offset %0d, expected %0d", r, sp.piece.seg_off, e.recs[r].seg_off
                  ));
          if (sp.piece.kind == PieceBridge) begin
            e.check(e.recs[r].migrate, $sformatf("bridge piece of rec %0d, which does not migrate",
                                                 r));
            e.check(sp.piece.slot == e.recs[r].old_slot && sp.piece.dep && sp.piece.first == 0
                    && sp.piece.last == OverlapBytes && sp.piece.own == 0
                    && sp.piece.n_blocks == 1 && sp.piece.blocks[0] == e.recs[r].block0,
                    $sformatf("bridge piece of rec %0d not over block 0 on the old slot", r));
            e.check(e.recs[r].ended == 0 && !e.bridge_seen.exists(r), $sformatf(
                    "bridge piece of rec %0d not ahead of the segment's pieces", r));
            e.bridge_seen[r] = 1;
          end else begin
            e.check(sp.piece.slot == e.recs[r].slot, $sformatf("rec %0d slot", r));
          end
          if (e.recs[r].migrate && sp.piece.kind == PieceScan && sp.piece.index == 0) begin
            // bytes from 0 on the new image, so a match across byte 63 is found
            e.check(!sp.piece.dep && sp.piece.own == OverlapBytes && sp.piece.first == 0
                    && sp.piece.last == len_t'(e.recs[r].scan0_last), $sformatf(
                    "scan piece 0 of migrating rec %0d does not scan bytes 0 to %0d from the root owning from 63",
                    r, e.recs[r].scan0_last));
          end
          if (e.recs[r].migrate && sp.piece.kind != PieceBridge) begin
            e.check(e.bridge_seen.exists(r), $sformatf(
                    "piece of migrating rec %0d ahead of its bridge piece", r));
          end
          if (sp.piece.dep) begin
            if (sp.park && e.early_go.exists(r)) begin
              release_parked(sp, e.early_go[r]);
              e.early_go.delete(r);
            end else if (sp.park) begin
              e.check(!e.parked.exists(r), $sformatf("rec %0d parked twice", r));
              e.parked[r] = sp;
            end else begin
              e.check_start(r, sp.piece.start, sp.piece.gap, "dispatch");
              e.running.push_back(sp.piece);
              e.run_until.push_back(e.cycle + $urandom_range(e.lane_delay_max));
            end
          end else begin
            e.check(!sp.park && sp.piece.start == RootState && !sp.piece.gap, $sformatf(
                    "rec %0d independent piece not from the root", r));
            e.running.push_back(sp.piece);
            e.run_until.push_back(e.cycle + $urandom_range(e.lane_delay_max));
          end
        end
      end

      // state hand-off
      // The hand-off and the parked piece travel on different channels, so
      // either may come first, as at the scheduler.
      if (sgo_fire) begin
        e.n_sgo++;
        if (e.parked.exists(sgo_s.rec)) begin
          sched_piece_t sp = e.parked[sgo_s.rec];
          e.parked.delete(sgo_s.rec);
          release_parked(sp, sgo_s);
        end else begin
          e.check(!e.early_go.exists(sgo_s.rec), $sformatf("second hand-off to rec %0d", sgo_s.rec));
          e.check(e.rec_busy[sgo_s.rec] && e.recs[sgo_s.rec].valid, $sformatf(
                  "hand-off to rec %0d, which has no dependent piece", sgo_s.rec));
          e.early_go[sgo_s.rec] = sgo_s;
        end
      end

      if (sdone_fire) begin
        int unsigned r = sdone_s;
        e.n_sdone++;
        e.check(r < NumRecs && e.rec_busy[r] && e.recs[r].need_state && !e.recs[r].sdone_seen,
                $sformatf(
                "state done for rec %0d not expected (busy %0d need %0d seen %0d)",
                r,
                e.rec_busy[r],
                e.recs[r].need_state,
                e.recs[r].sdone_seen
                ));
        e.recs[r].sdone_seen = 1;
      end

      if (seg_cnt_fire) begin
        seg_count[seg_cnt_tenant_s][seg_cnt_slot_s]++;
        seg_events[seg_cnt_tenant_s][seg_cnt_slot_s]++;
      end
      if (pin_fire) begin
        if (pin_inc_s) pin_count[pin_tenant_s][pin_slot_s]++;
        else pin_count[pin_tenant_s][pin_slot_s]--;
      end
      foreach (e.running[i]) check_slot_held(e.running[i], "running");
      foreach (e.parked[r]) check_slot_held(e.parked[r].piece, "parked");

      // lanes
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (fs_fire[l]) void'(e.fs_q[l].pop_front());
      end
      for (int i = e.running.size() - 1; i >= 0; i--) begin
        if (!e.hold_lanes && e.cycle >= e.run_until[i]) begin
          piece_t p = e.running[i];
          int unsigned r = p.rec;
          e.running.delete(i);
          e.run_until.delete(i);
          e.recs[r].ended++;
          if (p.final_st) begin
            fstate_t f;
            f.tenant = p.tenant;
            f.rec = p.rec;
            f.flow = p.flow;
            f.ok = ($urandom_range(99) >= e.fail_pct);
            f.state.line = line_t'(2 + e.recs[r].serial % 8000);
            f.state.pos = PosW'($urandom);
            f.state.depth = DepthW'($urandom);
            e.finals[e.recs[r].serial] = '{ok: f.ok, state: f.state};
            e.fs_q[$urandom_range(NumLanes-1)].push_back(f);
          end
        end
      end
      e.retire();
      foreach (rec_counted[r]) begin
        if (rec_counted[r] && !e.rec_busy[r]) begin
          seg_count[rec_ctenant[r]][rec_cslot[r]]--;
          // the completion unit releases the old slot of a migrated segment
          if (rec_hold[r]) pin_count[rec_ctenant[r]][!rec_cslot[r]]--;
          rec_counted[r] = 0;
          rec_hold[r] = 0;
        end
      end
    endtask

    static task automatic drive_slots();
      for (int unsigned t = 0; t < NumTenants; t++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          vif.slot_info[t][s] = '0;
          vif.slot_info[t][s].epoch = 8'(e.slots[t].epoch[s] & e.epoch_mask);
          vif.slot_info[t][s].state = (vif.cur_valid[t] && vif.cur_slot[t] == 1'(s)) ? SlotActive :
              e.slots[t].draining[s] ? SlotDraining : SlotFree;
          vif.slot_retired[t][s] = e.slots[t].retired[s];
        end
      end
    endtask

    static task automatic drive();
      drive_slots();
      // drive next cycle's inputs after sampling
      vif.hdr_valid = (e.hdr_q.size() != 0);
      vif.hdr = (e.hdr_q.size() != 0) ? e.hdr_q[0].hdr : '0;
      vif.piece_valid = (e.piece_q.size() != 0);
      vif.piece = (e.piece_q.size() != 0) ? e.piece_q[0] : '0;
      vif.sp_ready = ($urandom_range(99) >= e.bp_pct);
      vif.sgo_ready = ($urandom_range(99) >= e.bp_pct);
      vif.rc_ready = ($urandom_range(99) >= e.bp_pct);
      vif.sdone_ready = ($urandom_range(99) >= e.bp_pct);
      vif.bridge_rel_ready = ($urandom_range(99) >= e.bp_pct);
      // ingress answers from a flop, the cycle after the ask
      vif.bridge_grant = ask_granted;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        vif.fstate_valid[l] = (e.fs_q[l].size() != 0);
        vif.fstate[l] = (e.fs_q[l].size() != 0) ? e.fs_q[l][0] : '0;
      end
    endtask

    static task automatic cycles(int unsigned n);
      repeat (n) begin
        step();
        drive();
      end
    endtask
  endclass

  // Activate the other slot when it could have been freed and reloaded,
  // otherwise drain it at once
  task automatic swap_image(int unsigned t, bit may_drain);
    int unsigned other = 1 - vif.cur_slot[t];
    quiet_headers();
    if (pin_count[t][other] == 0 && seg_count[t][other] == 0) begin
      e.slots[t].draining[other] = 0;
      e.slots[t].retired[other] = 0;
      if ((e.slots[t].next_epoch & e.epoch_mask) == (e.slots[t].epoch[vif.cur_slot[t]] & e.epoch_mask))
        e.slots[t].next_epoch++;
      e.slots[t].epoch[other] = e.slots[t].next_epoch++;
      e.slots[t].draining[vif.cur_slot[t]] = 1;
      vif.cur_slot[t] = 1'(other);
    end else if (may_drain && e.slots[t].draining[other]) begin
      e.ref_retire(t, other);
    end
    stepper::drive_slots();
    stepper::cycles(2);
  endtask



  task automatic wait_idle(int unsigned limit);
    int unsigned n = 0;
    while (!e.idle() && n < limit) begin
      stepper::cycles(1);
      n++;
    end
    if (!e.idle())
      e.fail($sformatf(
             "not idle after %0d cycles: %0d headers, %0d pieces, %0d running, %0d parked",
             limit,
             e.hdr_q.size(),
             e.piece_q.size(),
             e.running.size(),
             e.parked.size()
             ));
    stepper::cycles(20);
  endtask

  // wait until the header channel has drained, so a control change has a clear place
  task automatic quiet_headers();
    int unsigned n = 0;
    while (e.hdr_q.size() != 0 && n < 100000) begin
      stepper::cycles(1);
      n++;
    end
    stepper::cycles(8);
  endtask

  task automatic tenant_reset(int unsigned t);
    quiet_headers();
    vif.tenant_reset[t] = 1'b1;
    stepper::step();
    e.ref_tenant_reset(t);
    vif.tenant_reset = '0;
    stepper::drive();
  endtask

  task automatic send(int unsigned tenant, int unsigned flow, bit open, bit close, int unsigned len,
                      status_e status = StOk);
    int rec;
    segment s;
    int unsigned n = 0;
    rec = e.free_rec();
    while (rec < 0) begin
      stepper::cycles(1);
      rec = e.free_rec();
      if (++n > 200000) begin
        e.fail("no record came back");
        return;
      end
    end
    e.rec_busy[rec] = 1;
    e.recs[rec] = '{default: 0};
    s = e.make_segment(tenant, flow, open, close, len, status, rec);
    e.hdr_q.push_back(s);
  endtask

  task automatic apply_reset();
    vif.rst_n = 1'b0;
    vif.hdr_valid = 1'b0;
    vif.piece_valid = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) vif.fstate_valid[l] = 1'b0;
    vif.bridge_grant = 1'b0;
    ask_granted = 0;
    ask_prev = 0;
    grant_prev = 0;
    repeat (3) @(negedge vif.clk);
    e.clear();
    foreach (pin_count[t]) begin
      pin_count[t][0] = 0;
      pin_count[t][1] = 0;
      seg_count[t][0] = 0;
      seg_count[t][1] = 0;
      seg_events[t][0] = 0;
      seg_events[t][1] = 0;
      seg_records[t][0] = 0;
      seg_records[t][1] = 0;
    end
    rec_counted = '{default: 0};
    rec_hold = '{default: 0};
    vif.rst_n = 1'b1;
  endtask

  task automatic configure();
    for (int unsigned t = 0; t < NumTenants; t++) begin
      vif.tenant_cfg[t] = '0;
      vif.tenant_cfg[t].enable = 1'b1;
      vif.tenant_cfg[t].flow_max = 15'((t == 1) ? 2 : 100);
    end
    vif.tenant_stop = '0;
    vif.tenant_reset = '0;
    vif.cur_valid = '1;
    vif.cur_valid[TestTenants-1] = 1'b0;
    vif.cur_slot = '0;
  endtask

  // TESTS
  task automatic random_traffic(int unsigned n_segs, int unsigned reset_pct_x10);
    for (int unsigned i = 0; i < n_segs; i++) begin
      int unsigned kind = $urandom_range(99);
      int unsigned len;
      status_e st = StOk;
      if (kind < 15) len = 0;
      else if (kind < 60) len = $urandom_range(1, 512);
      else if (kind < 80) len = $urandom_range(513, 1024);
      else len = $urandom_range(1025, 1800);
      if ($urandom_range(99) < 10) begin
        st  = status_e'($urandom_range(1, 4));
        len = $urandom_range(0, 600);
        // long refused members move the offset by their whole length
        if ($urandom_range(4) == 0) len = $urandom;
      end
      if ($urandom_range(999) < reset_pct_x10) tenant_reset($urandom_range(TestTenants - 1));
      if ($urandom_range(999) < 20) begin
        swap_image($urandom_range(TestTenants - 1), $urandom_range(1));
      end
      begin
        // most segments come from the flow's usual tenant
        int unsigned flow = $urandom_range(TestFlows - 1);
        int unsigned tenant = ($urandom_range(
            99
        ) < 80) ? flow % TestTenants : $urandom_range(
            TestTenants - 1
        );
        send(tenant, flow, $urandom_range(99) < 12, $urandom_range(99) < 6, len, st);
      end
      if ($urandom_range(99) < 30) stepper::cycles($urandom_range(6));
    end
  endtask

  task automatic check_pins();
    // a full sweep pass must have unpinned every flow closed by a tenant reset
    stepper::cycles(4 * Cfg.NumFlows + 64);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        e.check(pin_count[t][s] == e.pins_expected(t, s), $sformatf(
                "pins of tenant %0d slot %0d: %0d, expected %0d",
                t,
                s,
                pin_count[t][s],
                e.pins_expected(
                    t, s
                )
                ));
      end
    end
  endtask

  // The first final state of a long segment is held back while a refusal,
  // a close or a re-open passes, then must be discarded.
  // Image swaps: migration with a parked bridge piece, short segments that
  // stay on the old image, drain with idle flows, and epoch reuse
  task automatic migration_cases();
    int unsigned migrated;
    int unsigned moved;
    // tenant 0 flow 0 on slot 0, a long member still scanning at the swap
    send(0, 5, 0, 1, 0);
    send(0, 0, 1, 0, 300);
    wait_idle(20000);
    e.hold_lanes = 1;
    send(0, 0, 0, 0, 1500);
    stepper::cycles(40);
    swap_image(0, 0);
    e.check(vif.cur_slot[0] == 1'b1, "tenant 0 did not swap to slot 1");
    migrated = e.n_migrate;
    send(0, 0, 0, 0, 1500);
    send(0, 0, 0, 0, 40);
    send(0, 0, 0, 0, 200);
    stepper::cycles(200);
    e.hold_lanes = 0;
    wait_idle(20000);
    e.check(e.n_migrate == migrated + 1, "migration count after the swap");

    // a short segment stays on the old image, the next long one migrates
    send(0, 1, 1, 0, 100);
    wait_idle(20000);
    swap_image(0, 0);
    e.check(vif.cur_slot[0] == 1'b0, "tenant 0 did not swap back to slot 0");
    migrated = e.n_migrate;
    send(0, 1, 0, 0, 63);
    send(0, 1, 0, 0, 0);
    wait_idle(20000);
    e.check(e.n_migrate == migrated, "segment below 64 bytes migrated");
    // without a piece record for its bridge piece a segment stays as well
    e.deny_bridge[0] = 1;
    send(0, 1, 0, 0, 100);
    wait_idle(20000);
    e.check(e.n_migrate == migrated, "segment migrated without a bridge piece record");
    e.deny_bridge[0] = 0;
    send(0, 1, 0, 0, 64);
    wait_idle(20000);
    e.check(e.n_migrate == migrated + 1, "64-byte segment did not migrate");

    // drain with idle flows: the sweep unpins them, their next segment takes a gap
    send(1, 2, 1, 0, 700);
    send(1, 3, 1, 0, 50);
    wait_idle(20000);
    swap_image(1, 0);
    swap_image(1, 1);
    e.check(e.slots[1].retired[0], "slot 0 of tenant 1 not retired");
    stepper::cycles(4 * Cfg.NumFlows + 64);
    e.check(pin_count[1][0] == 0, $sformatf("drained slot keeps %0d pins", pin_count[1][0]));
    moved = e.n_move;
    send(1, 2, 0, 0, 700);
    send(1, 3, 0, 1, 10);
    wait_idle(20000);
    e.check(e.n_move == moved + 2, "flows of a drained slot did not move with a gap");

    // a drained flow takes a gap even when its slot is loaded and active again
    swap_image(1, 0);
    swap_image(1, 1);
    stepper::cycles(4 * Cfg.NumFlows + 64);
    swap_image(1, 0);
    e.check(vif.cur_slot[1] == 1'b1 && e.flows[2].drained,
            "slot 1 of tenant 1 not active again under a drained flow");
    moved = e.n_move;
    send(1, 2, 0, 0, 700);
    wait_idle(20000);
    e.check(e.n_move == moved + 1, "drained flow on an active slot did not move with a gap");

    // swaps back and forth with flows left on old images, so epochs are reused
    for (int unsigned i = 0; i < 12; i++) begin
      send(2, 4, i == 0, 0, 80 + 50 * i);
      send(2, 3, i == 0, 0, 30);
      e.hold_lanes = (i % 3 == 0);
      stepper::cycles(20);
      swap_image(2, i % 4 == 3);
      e.hold_lanes = 0;
      wait_idle(20000);
    end
    send(2, 4, 0, 1, 0);
    send(2, 3, 0, 1, 0);
    send(0, 0, 0, 1, 0);
    send(0, 1, 0, 1, 0);
    send(1, 2, 0, 1, 0);
    wait_idle(20000);
  endtask

  task automatic directed_cases();
    // refusal mid-chain: S2 refused by ingress, S3 starts from the root with a gap
    send(0, 0, 1, 0, 1500);
    send(0, 0, 0, 0, 300, StNoBuffer);
    send(0, 0, 0, 0, 200);
    wait_idle(20000);
    // refused members past 16 bits, and one that wraps the offset
    send(0, 0, 0, 0, 18955, StTooLong);
    send(0, 0, 0, 0, 65600, StTooLong);
    send(0, 0, 0, 0, 200);
    send(0, 0, 0, 0, 32'hFFFF_FF00, StTooLong);
    send(0, 0, 0, 0, 300);
    wait_idle(20000);
    // store refusal mid-chain: tenant 1 has no right to flow 0
    send(0, 0, 0, 0, 1500);
    send(1, 0, 0, 0, 700);
    send(0, 0, 0, 0, 100);
    wait_idle(20000);
    // close by a zero-length segment after a long one, then re-open
    e.hold_lanes = 1;
    send(0, 1, 1, 0, 1500);
    send(0, 1, 0, 1, 0);
    send(0, 1, 0, 0, 40);
    send(0, 1, 1, 0, 90);
    send(0, 1, 0, 0, 60);
    stepper::cycles(200);
    e.hold_lanes = 0;
    wait_idle(20000);
    // a chain of three parked members and a zero-length member between them
    e.hold_lanes = 1;
    send(2, 2, 1, 0, 100);
    send(2, 2, 0, 0, 0);
    send(2, 2, 0, 0, 800);
    send(2, 2, 0, 0, 300);
    send(2, 2, 0, 1, 1200);
    stepper::cycles(200);
    e.hold_lanes = 0;
    wait_idle(20000);
    // generation wrap: the flow opened before the resets must stay closed
    send(0, 3, 1, 0, 64);
    wait_idle(20000);
    for (int unsigned i = 0; i < 4; i++) tenant_reset(0);
    send(0, 3, 0, 0, 64);
    send(0, 3, 1, 0, 64);
    send(0, 3, 0, 1, 64);
    wait_idle(200000);
    // flow quota of tenant 1
    for (int unsigned f = 0; f < 4; f++) send(1, f + 2, 1, 0, 10);
    wait_idle(20000);
  endtask

  task automatic rate_test();
    int unsigned start_cycle;
    int unsigned taken = 0;
    int unsigned n = 400;
    e.bp_pct = 0;
    e.lane_delay_max = 4;
    e.fail_pct = 0;
    send(0, 0, 1, 0, 0);
    wait_idle(2000);
    for (int unsigned i = 0; i < n; i++) begin
      e.rec_busy[i%NumRecs] = 0;
    end
    // zero-length segments on one flow, back to back
    for (int unsigned i = 0; i < n; i++) begin
      segment s = e.make_segment(0, i % 2, i < 2, 0, 0, StOk, i % NumRecs);
      e.hdr_q.push_back(s);
    end
    while (e.hdr_q.size() == n) stepper::cycles(1);
    start_cycle = e.cycle;
    while (e.hdr_q.size() != 0) stepper::cycles(1);
    $display("flow store rate: %0d segments in %0d cycles, %0.2f cycles per segment", n,
             e.cycle - start_cycle, real'(e.cycle - start_cycle) / real'(n));
    e.check(real'(e.cycle - start_cycle) / real'(n) <= 4.05,
            "flow store below one segment every four cycles");
    wait_idle(2000);
  endtask

  initial begin
    string mode;
    int unsigned n_segs;
    e = new(vif);
    e.epoch_mask = (1 << EpochW) - 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("segs=%d", n_segs)) n_segs = 3000;
    configure();
    vif.rst_n = 1'b0;
    vif.hdr_valid = 1'b0;
    vif.piece_valid = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) vif.fstate_valid[l] = 1'b0;
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1'b1;

    // access in the first cycle after reset
    send(0, 5, 1, 0, 100);
    stepper::drive();
    @(posedge vif.clk);
    if (vif.hdr_ready) e.fail("header taken before the initialization sweep");
    stepper::cycles(1);
    wait_idle(20000);

    case (mode)
      "directed": directed_cases();
      "migrate": migration_cases();
      "rate": rate_test();
      default: begin
        // tenant 1 never gets a record for a bridge piece
        e.deny_bridge[1] = 1;
        random_traffic(n_segs / 2, 2);
        wait_idle(50000);
        check_pins();
        // reset in mid-traffic
        random_traffic(200, 2);
        stepper::cycles(30);
        apply_reset();
        stepper::drive();
        stepper::cycles(1);
        wait_idle(20000);
        random_traffic(n_segs / 2, 8);
        wait_idle(50000);
      end
    endcase
    check_pins();
    e.check(e.rc_exp.size() == 0, "records missing");
    e.check(e.rel_exp.size() == 0, "block-0 references not given back");
    e.check(e.n_takes == e.n_migrate, $sformatf("%0d bridge records taken for %0d migrations",
                                                 e.n_takes, e.n_migrate));

    $display("cycles with a tenant reset waiting for the sweep: %0d", blocked_cycles);
    $display("migrated segments %0d, moves with a gap %0d, block-0 references given back %0d",
             e.n_migrate, e.n_move, e.n_rels);
    $display(
        "checks %0d, records %0d, hand-offs %0d, state done %0d, chain starts %0d, root starts %0d",
        e.checks, e.n_rc, e.n_sgo, e.n_sdone, e.n_dep_chain, e.n_dep_root);
    foreach (e.n_status[i])
    if (e.n_status[i] != 0) $display("  status %s: %0d", status_e'(i), e.n_status[i]);
    if (e.errors == 0 && e.checks > 100) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", e.errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED: timeout");
    $finish;
  end
endmodule
