// Unit testbench of the completion unit with a record-level reference model.
package tb_cpl_pkg;
  import imd_pkg::*;

`ifdef TB_FULL
  localparam imd_cfg_t Cfg = ImdCfgFull;
`else
  localparam imd_cfg_t Cfg = ImdCfgSmall;
`endif
  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned NumR = Cfg.NumRecords;

  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("FAILED: %s", msg);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // One segment record as the reference model sees it
  class seg_rec;
    rec_create_t rc;
    int unsigned ended;
    bit          sdone;
    bit          piece_err;
    int unsigned n_reports;
    int unsigned n_drops;
    bit          trunc;
    rptcnt_t     snapshot;
    int unsigned pieces_left;  // piece ends not yet generated
    bit          sdone_sent;
    bit          ready_seen;
    int unsigned ready_cycle;  // first cycle the record could be built
    rptcnt_t     ready_acked;  // acknowledged count at that cycle

    function new(rec_create_t rc);
      this.rc     = rc;
      pieces_left = 32'(rc.n_pieces);
    endfunction

    function bit ready(rptcnt_t acked);
      if (ended != 32'(rc.n_pieces)) return 1'b0;
      if (rc.need_state && !sdone) return 1'b0;
      if (rc.n_pieces == 0) return 1'b1;
      return $signed(acked - snapshot) >= 0;
    endfunction
  endclass

  // Reports of one piece that the report path drops after its piece end.
  // The report path resolves a tenant's reports in queue order, so the
  // acknowledged count stops at the first of them until the completion unit
  // has counted every drop.
  typedef struct {
    rec_t        rec;
    rptcnt_t     pos;
    int unsigned k;
    bit          sent;
    int unsigned left;
  } drop_batch_t;

  class cpl_model;
    seg_rec by_rec[NumR];
    seg_rec list[NumT][$];  // arrival order per tenant
    int unsigned free_q[$];
    rptcnt_t enq[NumT];
    rptcnt_t acked[NumT];
    drop_batch_t batch[NumT][$];
    bit ack_stall[NumT];
    seq_t seq[NumT];
    rgen_t rgen[NumT];  // tenant generation, driven to the unit
    int unsigned live;
    int unsigned tenant_span;  // tenants 0 to span-1 get records
    bit empty_only;  // records without pieces

    function void reset();
      free_q.delete();
      for (int unsigned r = 0; r < NumR; r++) begin
        free_q.push_back(r);
        by_rec[r] = null;
      end
      free_q.shuffle();
      for (int unsigned t = 0; t < NumT; t++) begin
        list[t].delete();
        // start near the wrap so the signed compare is exercised
        enq[t]   = 32'hFFFF_FC00 + $urandom_range(0, 2048);
        acked[t] = enq[t];
        batch[t].delete();
        ack_stall[t] = 1'b0;
        seq[t]       = '0;
        rgen[t]      = rgen_t'($urandom());
      end
      live        = 0;
      tenant_span = NumT;
      empty_only  = 1'b0;
    endfunction

    // A tenant reset advances the generation and restarts the numbers
    function void tenant_reset(int unsigned t);
      rgen[t]++;
      seq[t] = '0;
    endfunction

    function rec_create_t make_rc();
      rec_create_t rc;
      int unsigned t;
      rc        = '0;
      t         = $urandom_range(tenant_span - 1);
      rc.rec    = rec_t'(free_q.pop_front());
      rc.tenant = tenant_t'(t);
      rc.flow   = flow_t'($urandom());
      rc.seq    = seq[t];
      rc.rgen   = rgen[t];
      seq[t]++;
      rc.len      = len_t'($urandom_range(0, 9216));
      rc.flags    = 8'($urandom()) & 8'h07;
      rc.unrec    = chance(10) ? 12'($urandom()) : '0;
      rc.slot     = 1'($urandom());
      rc.slot_vld = chance(70);
      if (chance(20) || empty_only) begin
        rc.status   = status_e'($urandom_range(1, 9));
        rc.n_pieces = '0;
      end else begin
        rc.status   = StOk;
        rc.n_pieces = 5'($urandom_range(0, 5));
      end
      rc.need_state = (rc.n_pieces != 0) && chance(50);
      return rc;
    endfunction
  endclass
endpackage

module tb_imd_cpl;
  import imd_pkg::*;
  import tb_cpl_pkg::*;

  logic clk = 1'b0;
  always #2 clk = ~clk;

  logic                   rst_ni;
  logic                   init_done;
  logic                   rc_valid;
  rec_create_t            rc;
  logic                   rc_ready;
  logic                   sdone_valid;
  rec_t                   sdone_rec;
  logic                   sdone_ready;
  logic                   pend_valid;
  piece_end_t             pend;
  logic                   pend_ready;
  logic                   drop_valid;
  rpt_drop_t              drop;
  logic                   drop_ready;
  logic                   drop_done_valid;
  rpt_drop_t              drop_done;
  rptcnt_t                acked           [NumT];
  logic        [NumT-1:0] ring_err;
  rgen_t                  tenant_rgen     [NumT];
  cpl_req_t               cpl_req;
  cpl_rsp_t               cpl_rsp;
  logic                   rec_free_valid;
  rec_t                   rec_free_rec;
  tenant_t                rec_free_tenant;
  logic                   rec_free_half;
  logic                   retire_valid;
  tenant_t                retire_tenant;
  logic                   retire_slot;

  imd_cpl #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done),
      .rc_valid_i       (rc_valid),
      .rc_i             (rc),
      .rc_ready_o       (rc_ready),
      .sdone_valid_i    (sdone_valid),
      .sdone_rec_i      (sdone_rec),
      .sdone_ready_o    (sdone_ready),
      .pend_valid_i     (pend_valid),
      .pend_i           (pend),
      .pend_ready_o     (pend_ready),
      .drop_valid_i     (drop_valid),
      .drop_i           (drop),
      .drop_ready_o     (drop_ready),
      .drop_done_valid_o(drop_done_valid),
      .drop_done_o      (drop_done),
      .acked_i          (acked),
      .ring_err_i       (ring_err),
      .tenant_rgen_i    (tenant_rgen),
      .m_cpl_req_o      (cpl_req),
      .m_cpl_rsp_i      (cpl_rsp),
      .rec_free_valid_o (rec_free_valid),
      .rec_free_rec_o   (rec_free_rec),
      .rec_free_tenant_o(rec_free_tenant),
      .rec_free_half_o  (rec_free_half),
      .retire_valid_o   (retire_valid),
      .retire_tenant_o  (retire_tenant),
      .retire_slot_o    (retire_slot)
  );

  cpl_model model;
  rec_create_t rc_q[$];  // offered, not yet accepted
  seg_rec pend_pool[$];  // records with pieces or a state hand-off still to come
  piece_end_t pend_q[$];
  rpt_drop_t drop_q[$];
  int unsigned drops_out;  // taken by the completion unit, not yet counted
  rec_t sdone_q[$];
  int unsigned retire_exp_q[$];  // {tenant, slot} of retires in order
  int unsigned free_exp_q[$];
  int unsigned emitted;
  int unsigned drops_taken;
  int unsigned refused_emitted;
  int unsigned wide_counts;  // records with a count past 16 bits
  int unsigned ring_err_change[NumT];
  int unsigned cycle;
  int unsigned rc_rate;
  int unsigned tready_pct;
  int unsigned emit_cycle[NumT];
  bit generate_on;
  bit hold_pieces;  // no piece end or state hand-off is sent
  bit ring_err_fixed;  // ring errors change only where a case sets them
  int unsigned reset_rate;  // tenant resets per 10,000 cycles
  bit beat0_shown;  // beat 0 on the stream has been presented
  bit reset_exp;  // FlagReset of the presented record by the rule
  int unsigned flag_set;
  int unsigned flag_held;  // generation changed after beat 0 was first presented
  int unsigned beat_next;  // beat of the next handshake
  bit free_due;  // the last beat was taken in the last cycle
  cpl_beat0_t beat0_seen;
  cpl_beat1_t beat1_seen;
  logic [63:0] last_tdata;
  bit last_stalled;

  task automatic drive_inputs();
    // record creation, at most one every 4 cycles on average
    if (generate_on && rst_ni && rc_q.size() == 0 && model.free_q.size() > 8 && chance(
            rc_rate
        )) begin
      rc_q.push_back(model.make_rc());
    end
    rc_valid = (rc_q.size() != 0) && (chance(70) || rc_valid);
    if (rc_q.size() != 0) rc = rc_q[0];

    // piece ends in random order across a record's pieces
    if (pend_pool.size() != 0 && !hold_pieces && chance(40)) begin
      int unsigned i;
      seg_rec      s;
      i = $urandom_range(pend_pool.size() - 1);
      s = pend_pool[i];
      if (s.rc.need_state && !s.sdone_sent && (s.pieces_left == 0 || chance(20))) begin
        sdone_q.push_back(s.rc.rec);
        s.sdone_sent = 1'b1;
      end else if (s.pieces_left != 0) begin
        piece_end_t  p;
        int unsigned t;
        t           = 32'(s.rc.tenant);
        p.rec       = s.rc.rec;
        p.tenant    = s.rc.tenant;
        p.n_reports = count_t'($urandom_range(0, 30));
        p.n_drops   = chance(20) ? count_t'($urandom_range(1, 5)) : '0;
        // counts past 16 bits
        if (chance(3)) p.n_reports = count_t'($urandom_range(40000, 140000));
        if (chance(3)) p.n_drops = count_t'($urandom_range(40000, 140000));
        p.trunc     = (p.n_drops != '0) && chance(50);
        p.status    = chance(5) ? StImageErr : StOk;
        model.enq[t] += rptcnt_t'(p.n_reports);
        p.snapshot = model.enq[t];
        pend_q.push_back(p);
        s.pieces_left--;
        if (p.n_reports != 0 && chance(30)) begin
          drop_batch_t b;
          b.k    = $urandom_range(1, (p.n_reports < 4) ? 32'(p.n_reports) : 4);
          b.rec  = s.rc.rec;
          b.pos  = p.snapshot - rptcnt_t'(b.k);
          b.sent = 1'b0;
          b.left = b.k;
          model.batch[t].push_back(b);
        end
      end
      if (s.pieces_left == 0 && (!s.rc.need_state || s.sdone_sent)) pend_pool.delete(i);
    end
    pend_valid = (pend_q.size() != 0) && (chance(80) || pend_valid);
    if (pend_q.size() != 0) pend = pend_q[0];
    drop_valid = (drop_q.size() != 0) && (chance(70) || drop_valid);
    if (drop_q.size() != 0) drop = drop_q[0];
    sdone_valid = (sdone_q.size() != 0) && (chance(80) || sdone_valid);
    if (sdone_q.size() != 0) sdone_rec = sdone_q[0];

    // acknowledgements chase the enqueued counts, with long stalls, up to
    // the first report that a drop message resolves
    for (int unsigned t = 0; t < NumT; t++) begin
      rptcnt_t limit;
      limit = model.enq[t];
      if (model.batch[t].size() != 0) begin
        limit = model.batch[t][0].sent ? model.acked[t] : model.batch[t][0].pos;
        if (!model.batch[t][0].sent && model.acked[t] == limit) begin
          model.batch[t][0].sent = 1'b1;
          for (int unsigned j = 0; j < model.batch[t][0].k; j++) begin
            rpt_drop_t d;
            d        = '0;
            d.rec    = model.batch[t][0].rec;
            d.tenant = tenant_t'(t);
            d.fail   = chance(50);
            drop_q.push_back(d);
          end
        end
      end
      if (chance(1)) model.ack_stall[t] = !model.ack_stall[t];
      if (!model.ack_stall[t] && model.acked[t] != limit && chance(50)) begin
        rptcnt_t gap;
        gap = limit - model.acked[t];
        if (gap > 256) model.acked[t] += rptcnt_t'($urandom_range(1, gap / 8));
        else model.acked[t] += (gap < 4) ? gap : rptcnt_t'($urandom_range(1, 4));
      end
      acked[t] = model.acked[t];
      if (!ring_err_fixed && $urandom_range(999) == 0) begin
        ring_err[t]        = !ring_err[t];
        ring_err_change[t] = cycle;
      end
    end

    // tenant resets
    if (rst_ni && $urandom_range(9999) < reset_rate) begin
      model.tenant_reset($urandom_range(NumT - 1));
    end
    for (int unsigned t = 0; t < NumT; t++) tenant_rgen[t] = model.rgen[t];

    cpl_rsp.tready = chance(tready_pct);
  endtask

  task automatic check_record(cpl_beat0_t b0, cpl_beat1_t b1, cpl_beat2_t b2, bit reset_flag);
    int unsigned        t;
    seg_rec             s;
    logic        [ 7:0] flags;
    status_e            status;
    logic        [15:0] head;
    t = 32'(b0.tenant);
    if (t >= NumT || model.list[t].size() == 0) begin
      fail($sformatf("record for tenant %0d with none outstanding", t));
      return;
    end
    s = model.list[t].pop_front();
    if (!s.ready(model.acked[t])) begin
      fail($sformatf(
           "tenant %0d rec %0d emitted before it was complete (ended %0d/%0d sdone %0d acked %h snapshot %h)",
           t,
           s.rc.rec,
           s.ended,
           s.rc.n_pieces,
           s.sdone,
           model.acked[t],
           s.snapshot
           ));
    end
    flags = s.rc.flags;
    if (s.trunc) flags[FlagTrunc] = 1'b1;
    status = (s.rc.status == StOk && s.piece_err) ? StImageErr : s.rc.status;
    // without pieces the head is the acknowledged count when it is built
    head   = s.snapshot[15:0];
    if (s.rc.n_pieces == 0 && !reset_flag) begin
      head = b2.head;
      // Every head fits a window of 65,536 counts or more
      if (model.acked[t] - s.ready_acked < 32'h10000
          && 16'(b2.head - s.ready_acked[15:0]) > 16'(model.acked[t][15:0] - s.ready_acked[15:0])) begin
        fail($sformatf(
             "tenant %0d rec %0d head %h outside the acknowledged counts %h to %h",
             t,
             s.rc.rec,
             b2.head,
             s.ready_acked[15:0],
             model.acked[t][15:0]
             ));
      end
    end
    // The flag is sampled when the record is built, which can be any cycle
    // from the one it became complete to the one it leaves, so it is free
    // only if the ring error changed in that window.
    flags[FlagRingErr] = ring_err[t];
    if (!s.ready_seen || ring_err_change[t] + 1 >= s.ready_cycle) begin
      flags[FlagRingErr] = b0.flags[FlagRingErr];
    end

    // A record of an older generation than its tenant's when beat 0 was first
    // presented leaves with FlagReset, head 0 and no FlagRingErr.
    if (reset_flag) begin
      flags[FlagReset]   = 1'b1;
      flags[FlagRingErr] = 1'b0;
      head               = '0;
      flag_set++;
    end else if (s.rc.rgen != model.rgen[t]) begin
      flag_held++;
    end
    if (b0.seq != s.rc.seq || b0.flow != s.rc.flow || b0.status != status || b0.flags != flags
        || b0.unrec != s.rc.unrec || b0.rsvd0 != 0 || b0.rsvd1 != 0) begin
      fail($sformatf(
           "tenant %0d rec %0d beat 0 %p, expected seq %h flow %h status %0d flags %h unrec %h",
           t,
           s.rc.rec,
           b0,
           s.rc.seq,
           s.rc.flow,
           status,
           flags,
           s.rc.unrec
           ));
    end
    if (32'(b1.n_reports) != s.n_reports || 32'(b1.n_drops) != s.n_drops) begin
      fail($sformatf(
           "tenant %0d rec %0d beat 1 %p, expected reports %0d drops %0d",
           t,
           s.rc.rec,
           b1,
           s.n_reports,
           s.n_drops
           ));
    end
    if (b2.head != head || b2.len != 16'(s.rc.len) || b2.rsvd != '0) begin
      fail($sformatf(
           "tenant %0d rec %0d beat 2 %p, expected head %h len %0d",
           t,
           s.rc.rec,
           b2,
           head,
           s.rc.len
           ));
    end
    if (s.n_reports > 32'hFFFF || s.n_drops > 32'hFFFF) wide_counts++;
    free_exp_q.push_back({s.rc.rgen[RgenW-1], t[14:0], 16'(s.rc.rec)});
    if (s.rc.slot_vld) retire_exp_q.push_back({t[15:0], 15'd0, s.rc.slot});
    model.by_rec[s.rc.rec] = null;
    emitted++;
    if (s.rc.n_pieces == 0) refused_emitted++;
  endtask

  task automatic sample_outputs();
    bit last_taken;
    last_taken = (beat_next == 2);

    // record creation
    if (rc_valid && rc_ready) begin
      seg_rec s;
      s = new(rc_q.pop_front());
      model.by_rec[s.rc.rec] = s;
      model.list[s.rc.tenant].push_back(s);
      if (s.pieces_left != 0 || s.rc.need_state) pend_pool.push_back(s);
      model.live++;
    end

    // piece ends and state hand-offs
    if (pend_valid && pend_ready) begin
      piece_end_t p;
      seg_rec     s;
      p = pend_q.pop_front();
      s = model.by_rec[p.rec];
      s.ended++;
      s.n_reports += 32'(p.n_reports);
      s.n_drops += 32'(p.n_drops);
      if (p.trunc) s.trunc = 1'b1;
      if (p.status != StOk) s.piece_err = 1'b1;
      if (s.ended == 32'(s.rc.n_pieces)) s.snapshot = p.snapshot;
    end

    // dropped queued reports: taken, then counted, which the report path
    // adds to the acknowledged count
    if (drop_valid && drop_ready) begin
      void'(drop_q.pop_front());
      drops_out++;
    end
    if (drop_done_valid) begin
      seg_rec      s;
      int unsigned t;
      t = 32'(drop_done.tenant);
      s = model.by_rec[drop_done.rec];
      if (drops_out == 0 || s == null || model.batch[t].size() == 0
          || model.batch[t][0].rec != drop_done.rec) begin
        fail($sformatf("drop of tenant %0d rec %0d counted out of order", t, drop_done.rec));
      end else begin
        drops_out--;
        s.n_reports -= 1;
        s.n_drops += 1;
        model.acked[t] += rptcnt_t'(1);
        model.batch[t][0].left--;
        if (model.batch[t][0].left == 0) void'(model.batch[t].pop_front());
        drops_taken++;
      end
    end
    if (sdone_valid && sdone_ready) begin
      seg_rec s;
      s = model.by_rec[sdone_q.pop_front()];
      s.sdone = 1'b1;
    end

    // completion stream
    if (cpl_req.tvalid) begin
      if (last_stalled && cpl_req.tdata != last_tdata) fail("TDATA changed while stalled");
      if (cpl_req.tlast != (beat_next == 2)) fail("TLAST on the wrong beat");
      if (beat_next == 0 && !beat0_shown) begin
        cpl_beat0_t  b0;
        int unsigned t;
        b0          = cpl_beat0_t'(cpl_req.tdata);
        t           = 32'(b0.tenant);
        beat0_shown = 1'b1;
        reset_exp   = 1'b0;
        if (t < NumT && model.list[t].size() != 0) begin
          reset_exp = (model.list[t][0].rc.rgen != model.rgen[t]);
        end
      end
      if (cpl_rsp.tready) begin
        case (beat_next)
          0: beat0_seen = cpl_beat0_t'(cpl_req.tdata);
          1: beat1_seen = cpl_beat1_t'(cpl_req.tdata);
          default: begin
            check_record(beat0_seen, beat1_seen, cpl_beat2_t'(cpl_req.tdata), reset_exp);
            beat0_shown = 1'b0;
          end
        endcase
        beat_next = (beat_next + 1) % 3;
      end
    end else if (last_stalled) begin
      fail("TVALID dropped before TREADY");
    end
    last_stalled = cpl_req.tvalid && !cpl_rsp.tready;
    last_tdata   = cpl_req.tdata;

    // completion times for the ring-error flag window
    for (int unsigned t = 0; t < NumT; t++) begin
      foreach (model.list[t][i]) begin
        if (!model.list[t][i].ready_seen && model.list[t][i].ready(model.acked[t])) begin
          model.list[t][i].ready_seen  = 1'b1;
          model.list[t][i].ready_cycle = cycle;
          model.list[t][i].ready_acked = model.acked[t];
        end
      end
    end

    // side pulses, the record free one cycle after its last beat
    if (rec_free_valid !== free_due) begin
      fail($sformatf("rec_free_valid %0b, last beat taken in the last cycle %0b", rec_free_valid,
                     free_due));
    end
    free_due = cpl_req.tvalid && cpl_rsp.tready && last_taken;
    if (rec_free_valid) begin
      int unsigned e;
      if (free_exp_q.size() == 0) begin
        fail("record freed before its emission");
      end else begin
        e = free_exp_q.pop_front();
        if (e != {rec_free_half, 15'(rec_free_tenant), 16'(rec_free_rec)}) begin
          fail($sformatf(
               "rec_free %0d/%0d half %0d, expected %0d/%0d half %0d",
               rec_free_tenant,
               rec_free_rec,
               rec_free_half,
               (e >> 16) & 16'h7FFF,
               e & 16'hFFFF,
               e >> 31
               ));
        end
        model.free_q.push_back(32'(rec_free_rec));
        model.live--;
      end
    end
    if (retire_valid) begin
      if (retire_exp_q.size() == 0
          || retire_exp_q.pop_front() != {16'(retire_tenant), 15'd0, retire_slot}) begin
        fail("retire out of order");
      end
    end
  endtask

  // Every ready output comes from a register, so new inputs in mid-cycle
  // must leave them unchanged.
  task automatic step();
    logic [3:0] ready_before;
    logic [3:0] ready_after;
    @(negedge clk);
    ready_before = {rc_ready, pend_ready, sdone_ready, drop_ready};
    drive_inputs();
    #1;
    ready_after = {rc_ready, pend_ready, sdone_ready, drop_ready};
    if (ready_after != ready_before) begin
      fail($sformatf("ready outputs %b moved to %b with the inputs", ready_before, ready_after));
    end
    if (rst_ni) begin
      sample_outputs();
    end else if (cpl_req.tvalid || rc_ready || pend_ready || sdone_ready || rec_free_valid
                 || retire_valid || init_done || drop_ready || drop_done_valid) begin
      fail("output active in reset");
    end
    cycle++;
  endtask

  task automatic full_reset(int unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    model.reset();
    rc_q.delete();
    pend_pool.delete();
    pend_q.delete();
    drop_q.delete();
    drops_out = 0;
    sdone_q.delete();
    retire_exp_q.delete();
    free_exp_q.delete();
    beat_next    = 0;
    free_due     = 1'b0;
    beat0_shown  = 1'b0;
    last_stalled = 1'b0;
    repeat (cycles) step();
    @(negedge clk);
    rst_ni = 1'b1;
    // a record waits in the first cycle after reset
    rc_q.push_back(model.make_rc());
  endtask

  task automatic drain(string phase);
    bit generate_was;
    generate_was = generate_on;
    generate_on  = 1'b0;
    for (int unsigned t = 0; t < NumT; t++) model.ack_stall[t] = 1'b0;
    for (int unsigned i = 0; i < 20000; i++) begin
      step();
      if (model.live == 0 && rc_q.size() == 0) break;
    end
    repeat (20) step();
    if (model.live != 0 || retire_exp_q.size() != 0 || free_exp_q.size() != 0) begin
      fail($sformatf(
           "%s: %0d records never completed (retires %0d frees %0d)",
           phase,
           model.live,
           retire_exp_q.size(),
           free_exp_q.size()
           ));
    end
    generate_on = generate_was;
  endtask

  // DIRECTED TENANT RESETS
  // Offer one record of tenant 0, with one piece or none, and wait for it
  task automatic offer(bit with_piece);
    rec_create_t rc;
    rc = model.make_rc();
    if (with_piece) begin
      rc.status     = StOk;
      rc.n_pieces   = 5'd1;
      rc.need_state = 1'b0;
    end else begin
      rc.n_pieces   = '0;
      rc.need_state = 1'b0;
    end
    rc_q.push_back(rc);
    for (int unsigned i = 0; i < 100 && rc_q.size() != 0; i++) step();
    if (rc_q.size() != 0) fail("directed record never taken");
  endtask

  task automatic wait_presented(string name);
    for (int unsigned i = 0; i < 200 && !(cpl_req.tvalid && beat_next == 0); i++) step();
    if (!(cpl_req.tvalid && beat_next == 0)) fail({name, ": no record presented"});
  endtask

  task automatic expect_flags(string name, int unsigned set0, int unsigned set_add,
                              int unsigned held0, int unsigned held_add);
    if (flag_set != set0 + set_add || flag_held != held0 + held_add) begin
      fail($sformatf(
           "%s: %0d records with FlagReset and %0d held across a reset, expected %0d and %0d",
           name,
           flag_set - set0,
           flag_held - held0,
           set_add,
           held_add
           ));
    end
  endtask

  task automatic reset_cases();
    int unsigned set0;
    int unsigned held0;
    generate_on       = 1'b0;
    reset_rate        = 0;
    model.tenant_span = 1;
    model.empty_only  = 1'b0;

    // beat 0 presented and held by TREADY across the reset, a second record
    // complete before the reset and presented after it
    set0              = flag_set;
    held0             = flag_held;
    tready_pct        = 0;
    offer(1'b0);
    offer(1'b0);
    wait_presented("held across");
    repeat (5) step();
    model.tenant_reset(0);
    repeat (5) step();
    tready_pct = 100;
    drain("held across");
    expect_flags("held across", set0, 1, held0, 1);

    // two resets in a row over records of both generations, the record
    // without pieces waiting behind them
    set0        = flag_set;
    held0       = flag_held;
    tready_pct  = 70;
    hold_pieces = 1'b1;
    offer(1'b1);
    model.tenant_reset(0);
    offer(1'b1);
    offer(1'b0);
    model.tenant_reset(0);
    repeat (20) step();
    hold_pieces = 1'b0;
    drain("two resets");
    expect_flags("two resets", set0, 3, held0, 0);

    // a ring error on the tenant, on a record of before the reset and on one
    // of after it
    set0               = flag_set;
    held0              = flag_held;
    ring_err_fixed     = 1'b1;
    ring_err[0]        = 1'b1;
    ring_err_change[0] = cycle;
    repeat (5) step();
    hold_pieces = 1'b1;
    offer(1'b1);
    model.tenant_reset(0);
    offer(1'b0);
    repeat (10) step();
    hold_pieces = 1'b0;
    drain("ring error");
    expect_flags("ring error", set0, 1, held0, 0);
    ring_err[0]        = 1'b0;
    ring_err_change[0] = cycle;
    ring_err_fixed     = 1'b0;

    // The generation wraps after 256 resets, so a record that waits
    // through 256 of them leaves as one of after the last.
    set0               = flag_set;
    held0              = flag_held;
    hold_pieces        = 1'b1;
    offer(1'b1);
    repeat (256) begin
      model.tenant_reset(0);
      step();
    end
    hold_pieces = 1'b0;
    drain("256 resets");
    expect_flags("256 resets", set0, 0, held0, 0);
    hold_pieces = 1'b1;
    offer(1'b1);
    repeat (255) begin
      model.tenant_reset(0);
      step();
    end
    hold_pieces = 1'b0;
    drain("255 resets");
    expect_flags("255 resets", set0, 1, held0, 0);

    model.tenant_span = NumT;
    tready_pct        = 70;
  endtask

  initial begin
    int unsigned init_wait;
    model = new();
    model.reset();
    rst_ni         = 1'b0;
    rc_valid       = 1'b0;
    rc             = '0;
    pend_valid     = 1'b0;
    pend           = '0;
    sdone_valid    = 1'b0;
    sdone_rec      = '0;
    ring_err       = '0;
    cpl_rsp        = '0;
    rc_rate        = 25;
    tready_pct     = 70;
    generate_on    = 1'b1;
    hold_pieces    = 1'b0;
    ring_err_fixed = 1'b0;
    reset_rate     = 20;
    beat0_shown    = 1'b0;
    flag_set       = 0;
    flag_held      = 0;
    beat_next      = 0;
    free_due       = 1'b0;
    last_stalled   = 1'b0;
    for (int unsigned t = 0; t < NumT; t++) tenant_rgen[t] = '0;
    repeat (3) step();
    @(negedge clk);
    rst_ni = 1'b1;
    rc_q.push_back(model.make_rc());
    init_wait = 0;
    while (!init_done && init_wait < 5000) begin
      step();
      init_wait++;
    end
    if (!init_done) fail("init_done never rose");

    repeat (6000) step();
    drain("steady");

    reset_cases();
    generate_on = 1'b1;

    // one tenant, records back to back behind a stalled stream, so links
    // are written in the cycle their predecessor is emitted
    model.tenant_span = 1;
    model.empty_only  = 1'b1;
    rc_rate    = 50;
    tready_pct = 50;
    reset_rate = 100;
    repeat (3000) step();
    drain("one tenant");
    model.tenant_span = NumT;
    model.empty_only  = 1'b0;
    rc_rate    = 25;
    reset_rate = 20;

    // heavy output backpressure
    tready_pct = 20;
    repeat (3000) step();
    tready_pct = 70;

    // reset in mid-traffic
    full_reset($urandom_range(1, 5));
    repeat (4000) step();
    drain("end");

    $display("records %0d (refused or empty %0d), dropped queued reports %0d", emitted,
             refused_emitted, drops_taken);
    $display("records with FlagReset %0d, presented before a reset and left after it %0d",
             flag_set, flag_held);
    $display("records with a count past 65,535 %0d", wide_counts);
    if (flag_set < 50) fail($sformatf("too few records with FlagReset: %0d", flag_set));
    if (drops_taken < 100) fail($sformatf("too few dropped queued reports: %0d", drops_taken));
    if (emitted < 1000) fail($sformatf("too few records: %0d", emitted));
    if (wide_counts < 20) fail($sformatf("too few records with counts past 16 bits: %0d", wide_counts));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
