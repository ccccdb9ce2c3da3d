// Unit testbench of the report path with lane, DMA and host-ring models.
package tb_report_pkg;
  import imd_pkg::*;

`ifdef TB_FULL
  localparam imd_cfg_t Cfg = ImdCfgFull;
`else
  localparam imd_cfg_t Cfg = ImdCfgSmall;
`endif
  localparam int unsigned NumL = Cfg.NumLanes;
  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned CtxPerLane = 3;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned AgeLimit = 32;  // cycles a short burst waits for more entries
  localparam int unsigned BurstsAfterErr = 3;  // already past the error check

  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("FAILED: %s", msg);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  typedef struct {
    ring_entry_t entry;
    int unsigned key;         // tenant and record
    bit          droppable;
    int unsigned epoch;       // tenant resets before the take
    int unsigned take_cycle;
  } exp_entry_t;

  // Host side: ring configuration, software tail, expected ring contents
  class host_model;
    tenant_cfg_t cfg           [NumT];
    int unsigned head          [NumT];  // entries the DMA has taken for the ring
    int unsigned ack_head      [NumT];  // entries written and acknowledged
    exp_entry_t  exp_q         [NumT]                                            [$];
    int unsigned taken         [NumT];  // report entries taken from the lanes
    int unsigned acked         [NumT];  // done beats and drops
    bit          ring_err      [NumT];
    bit          stuck         [NumT];  // software does not advance the tail
    int unsigned err_cycle     [NumT];
    int unsigned reqs_after_err[NumT];
    int unsigned epoch         [NumT];
    bit          ring_hold     [NumT];  // reset, tail not written since
    int unsigned reset_cycle   [NumT];
    int unsigned restart_at    [NumT];  // cycle from which software restarts the ring
    bit          frozen        [NumT];  // tail written by a directed case only
    logic [NumT-1:0] tail_write;  // tail writes of this cycle
    int unsigned holds_ended;
    int unsigned early_tail_writes;  // tail writes that met a hold and did not end it
    int unsigned written;
    int unsigned dropped;
    // per tenant and record: reports taken, written by an OKAY burst, dropped
    int unsigned rec_taken  [int unsigned];
    int unsigned rec_written[int unsigned];
    int unsigned rec_dropped[int unsigned];

    function void reset();
      for (int unsigned t = 0; t < NumT; t++) begin
        cfg[t] = '0;
        cfg[t].enable = 1'b1;
        cfg[t].ring_en = 1'b1;
        cfg[t].ring_log2 = 4'($urandom_range(4, 7));
        cfg[t].ring_base = ({32'($urandom()), 32'($urandom())} & ~64'hFFF) |
            (64'($urandom_range(63)) << 6);
        cfg[t].rpt_quantum = 8'($urandom_range(0, 20));
        head[t] = 0;
        ack_head[t] = 0;
        exp_q[t].delete();
        taken[t]          = 0;
        acked[t]          = 0;
        ring_err[t]       = 1'b0;
        stuck[t]          = 1'b0;
        reqs_after_err[t] = 0;
        epoch[t]          = 0;
        ring_hold[t]      = 1'b0;
        frozen[t]         = 1'b0;
      end
      tail_write = '0;
      rec_taken.delete();
      rec_written.delete();
      rec_dropped.delete();
    endfunction

    function void make_droppable(int unsigned t);
      foreach (exp_q[t][i]) exp_q[t][i].droppable = 1'b1;
    endfunction

    function void write_tail(int unsigned t, logic [15:0] value);
      cfg[t].ring_tail = value;
      tail_write[t]    = 1'b1;
    endfunction

    // Software reads entries back and moves its tail up to the head. After
    // a reset it restarts the ring with a tail of 0, and writes it again
    // while the ring stays held.
    function void software(bit draining, int unsigned cycle);
      for (int unsigned t = 0; t < NumT; t++) begin
        logic [15:0] pending;
        pending = 16'(ack_head[t]) - cfg[t].ring_tail;
        if (frozen[t]) begin
          continue;
        end else if (ring_hold[t]) begin
          if (cycle >= restart_at[t]) begin
            write_tail(t, 16'd0);
            restart_at[t] = cycle + $urandom_range(1, 20);
          end
        end else if (pending != 0 && (!stuck[t] || draining) && chance(draining ? 50 : 10)) begin
          write_tail(t, cfg[t].ring_tail + 16'($urandom_range(1, 32'(pending))));
        end
      end
    endfunction

    // Every entry taken before the reset is flushed or written by a burst
    // issued before it. The tail keeps its value, and the ring is held
    // until software writes it.
    function void tenant_reset(int unsigned t, int unsigned cycle);
      epoch[t]++;
      head[t]           = 0;
      ack_head[t]       = 0;
      ring_err[t]       = 1'b0;
      reqs_after_err[t] = 0;
      ring_hold[t]      = 1'b1;
      reset_cycle[t]    = cycle;
      restart_at[t]     = cycle + 1 + (chance(50) ? $urandom_range(0, 2) : $urandom_range(3, 300));
      make_droppable(t);
    endfunction

    // The tail strobe of a cycle stands for the register write of the cycle
    // before. Only a write after the cycle of the reset ends the hold.
    function void tail_strobes(int unsigned cycle);
      for (int unsigned t = 0; t < NumT; t++) begin
        if (tail_write[t] && ring_hold[t]) begin
          if (cycle - 1 > reset_cycle[t]) begin
            ring_hold[t] = 1'b0;
            holds_ended++;
          end else begin
            early_tail_writes++;
          end
        end
      end
    endfunction

    // Returns the tenant and record of the entry written
    function int unsigned check_entry(int unsigned t, ring_entry_t got, int unsigned burst_epoch);
      forever begin
        exp_entry_t e;
        if (exp_q[t].size() == 0) begin
          fail($sformatf("tenant %0d: ring entry %h not expected", t, got));
          return 0;
        end
        e = exp_q[t].pop_front();
        if (e.entry == got) begin
          if (e.epoch < burst_epoch) begin
            fail($sformatf("tenant %0d: entry %h flushed by a tenant reset was written", t, got));
          end
          written++;
          return e.key;
        end
        if (!e.droppable) begin
          fail($sformatf("tenant %0d: ring entry %h, expected %h", t, got, e.entry));
          return 0;
        end
        dropped++;
      end
    endfunction
  endclass

  // One lane: a few contexts, each emitting its pieces' reports then a marker
  class lane_agent;
    int unsigned lane;
    host_model   host;
    lane_rpt_t   ctx_q       [CtxPerLane][$];
    int unsigned offer_ctx;
    bit          offering;
    bit          offer_repeat;  // the report taken a cycle ago, offered again
    lane_rpt_t   last_item;
    int unsigned serial;
    logic [NumT-1:0] tenant_mask;
    // fixed-tenant mode: one tenant, a report with fixed_rate percent per
    // cycle, offered whenever one is pending
    bit          fixed;
    int unsigned fixed_tenant;
    int unsigned fixed_rate;
    int unsigned fixed_count;
    // shared mode: context c is kept backlogged with reports of tenant c
    bit          shared;
    int unsigned shared_count[CtxPerLane];

    function new(int unsigned lane, host_model host);
      this.lane   = lane;
      this.host   = host;
      tenant_mask = '1;
    endfunction

    function void reset();
      for (int unsigned c = 0; c < CtxPerLane; c++) ctx_q[c].delete();
      offering     = 1'b0;
      offer_repeat = 1'b0;
      fixed        = 1'b0;
      shared       = 1'b0;
    endfunction

    // backlog reports: a random entry, and the marker after eight entries
    function lane_rpt_t entry(int unsigned t, int unsigned c);
      lane_rpt_t r;
      r        = '0;
      r.kind   = RptEntry;
      r.tenant = tenant_t'(t);
      r.rec    = rec_t'(lane * 16 + c);
      r.flow   = flow_t'($urandom());
      r.seq    = seq_t'($urandom());
      r.rule   = rule_t'({lane[3:0], serial[15:0]});
      r.offset = $urandom();
      serial++;
      return r;
    endfunction

    function lane_rpt_t eight_done(int unsigned t, int unsigned c);
      lane_rpt_t r;
      r           = '0;
      r.kind      = RptMarker;
      r.tenant    = tenant_t'(t);
      r.rec       = rec_t'(lane * 16 + c);
      r.n_reports = count_t'(8);
      r.status    = StOk;
      return r;
    endfunction

    // Every context of a shared lane keeps four reports of its tenant
    // pending, and every eighth report of a context ends its piece.
    function void shared_reports();
      for (int unsigned c = 0; c < CtxPerLane; c++) begin
        while (ctx_q[c].size() < 4) begin
          ctx_q[c].push_back(entry(c, c));
          shared_count[c]++;
          if (shared_count[c] % 8 == 0) ctx_q[c].push_back(eight_done(c, c));
        end
      end
    endfunction

    // A backlogged lane keeps a few reports pending. Every eighth report of
    // the lane is followed by its piece-end marker.
    function bit fixed_report();
      if (fixed_rate >= 100 ? ctx_q[0].size() >= 4 : !chance(fixed_rate)) return 1'b0;
      ctx_q[0].push_back(entry(fixed_tenant, 0));
      fixed_count++;
      if (fixed_count % 8 == 0) ctx_q[0].push_back(eight_done(fixed_tenant, 0));
      return 1'b1;
    endfunction

    function bit idle();
      for (int unsigned c = 0; c < CtxPerLane; c++) if (ctx_q[c].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    function void new_piece(int unsigned c, logic [NumT-1:0] held);
      int unsigned t;
      int unsigned n;
      lane_rpt_t   r;
      t = $urandom_range(NumT - 1);
      if (tenant_mask == NumT'(1)) t = 0;
      if (!tenant_mask[t] || held[t]) return;
      n = chance(20) ? 0 : $urandom_range(1, 24);
      for (int unsigned i = 0; i < n; i++) ctx_q[c].push_back(entry(t, c));
      r           = '0;
      r.kind      = RptMarker;
      r.tenant    = tenant_t'(t);
      r.rec       = rec_t'(lane * 16 + c);
      r.n_reports = count_t'(n);
      r.n_drops   = count_t'($urandom_range(3));
      r.trunc     = (r.n_drops != '0) && chance(50);
      r.status    = chance(5) ? StImageErr : StOk;
      ctx_q[c].push_back(r);
    endfunction

    // A lane drops the reports of a tenant whose ring is off and counts them
    // in the piece's marker.
    function void drop_ring_off(logic [NumT-1:0] drop);
      for (int unsigned c = 0; c < CtxPerLane; c++) begin
        while (ctx_q[c].size() != 0 && ctx_q[c][0].kind == RptEntry && drop[ctx_q[c][0].tenant]) begin
          void'(ctx_q[c].pop_front());
          foreach (ctx_q[c][i]) begin
            if (ctx_q[c][i].kind == RptMarker) begin
              ctx_q[c][i].n_reports--;
              ctx_q[c][i].n_drops++;
              break;
            end
          end
        end
      end
    endfunction

    // A truncating lane drops the reports of a held tenant instead of
    // offering them, unless the tenant waits after a reset, and counts them
    // in the piece.
    function int unsigned drop_held(logic [NumT-1:0] trunc_held);
      int unsigned n;
      n = 0;
      for (int unsigned c = 0; c < CtxPerLane; c++) begin
        while (ctx_q[c].size() != 0 && ctx_q[c][0].kind == RptEntry
               && trunc_held[ctx_q[c][0].tenant]) begin
          void'(ctx_q[c].pop_front());
          n++;
          foreach (ctx_q[c][i]) begin
            if (ctx_q[c][i].kind == RptMarker) begin
              ctx_q[c][i].n_reports--;
              ctx_q[c][i].n_drops++;
              ctx_q[c][i].trunc = 1'b1;
              break;
            end
          end
        end
      end
      return n;
    endfunction

    // A lane registers its offer on a view of the hold two cycles old
    // (held_view), and a context of a held tenant offers no report. In the
    // cycle after a take the lane may still show the report just taken,
    // which the report path must not take again. Contexts of tenants with
    // credit in a view two cycles old go first, and the lane flags another
    // such context beside its offer.
    function bit may_offer(lane_rpt_t r, logic [NumT-1:0] held_view);
      return (r.kind == RptMarker) || !held_view[r.tenant];
    endfunction

    function void drive(output logic valid, output lane_rpt_t item, output logic more,
                        input bit enable, input logic [NumT-1:0] held,
                        input logic [NumT-1:0] held_view, input logic [NumT-1:0] credit_view,
                        input int unsigned rate, input bit just_taken);
      int unsigned picks[$];
      int unsigned credit_picks[$];
      offer_repeat = 1'b0;
      more         = 1'b0;
      if (just_taken && chance(50)) begin
        valid        = 1'b1;
        item         = last_item;
        more         = chance(50);
        offering     = 1'b0;
        offer_repeat = 1'b1;
        return;
      end
      if (fixed) begin
        valid     = (ctx_q[0].size() != 0) && may_offer(ctx_q[0][0], held_view);
        offering  = valid;
        offer_ctx = 0;
        item      = valid ? ctx_q[0][0] : '0;
        return;
      end
      if (shared) begin
        shared_reports();
      end else if (enable) begin
        for (int unsigned c = 0; c < CtxPerLane; c++) begin
          if (ctx_q[c].size() == 0 && chance(rate)) new_piece(c, held);
        end
      end
      for (int unsigned c = 0; c < CtxPerLane; c++) begin
        if (ctx_q[c].size() != 0 && may_offer(ctx_q[c][0], held_view)) begin
          picks.push_back(c);
          if (credit_view[ctx_q[c][0].tenant]) credit_picks.push_back(c);
        end
      end
      if (credit_picks.size() != 0) picks = credit_picks;
      offering = (picks.size() != 0) && chance(85);
      valid    = offering;
      if (offering) begin
        offer_ctx = picks[$urandom_range(picks.size()-1)];
        item      = ctx_q[offer_ctx][0];
        more      = credit_picks.size() > 1;
      end else begin
        item = lane_rpt_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      end
    endfunction
  endclass
endpackage

module tb_imd_report;
  import imd_pkg::*;
  import tb_report_pkg::*;

  logic clk = 1'b0;
  always #2 clk = ~clk;

  logic                    rst_ni;
  tenant_cfg_t             tenant_cfg       [NumT];
  logic         [NumT-1:0] tenant_reset;
  logic         [NumT-1:0] tail_write;
  logic         [NumT-1:0] tenant_held;
  logic         [NumT-1:0] tenant_wait;
  logic         [NumT-1:0] tenant_drop;
  logic                    rpt_valid        [NumL];
  lane_rpt_t               rpt              [NumL];
  logic                    rpt_take         [NumL];
  logic                    rpt_more         [NumL];
  logic         [NumT-1:0] tenant_credit;
  logic                    wr_req_valid;
  dma_wr_req_t             wr_req;
  logic                    wr_req_ready;
  logic                    wr_data_valid;
  logic         [   127:0] wr_data;
  logic                    wr_data_last;
  logic                    wr_data_ready;
  logic                    wr_done_valid;
  dma_wr_done_t            wr_done;
  logic                    pend_valid;
  piece_end_t              pend;
  logic                    pend_ready;
  logic                    drop_valid;
  rpt_drop_t               drop;
  logic                    drop_ready;
  logic                    drop_done_valid;
  rpt_drop_t               drop_done;
  rptcnt_t                 acked            [NumT];
  logic         [NumT-1:0] ring_err;
  logic         [    15:0] ring_head        [NumT];
  logic                    rpt_count_valid;
  tenant_t                 rpt_count_tenant;

  imd_report #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .tenant_cfg_i      (tenant_cfg),
      .tenant_reset_i    (tenant_reset),
      .tail_write_i      (tail_write),
      .tenant_held_o     (tenant_held),
      .tenant_wait_o     (tenant_wait),
      .tenant_drop_o     (tenant_drop),
      .rpt_valid_i       (rpt_valid),
      .rpt_i             (rpt),
      .rpt_more_i        (rpt_more),
      .rpt_take_o        (rpt_take),
      .tenant_credit_o   (tenant_credit),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_o          (wr_req),
      .wr_req_ready_i    (wr_req_ready),
      .wr_data_valid_o   (wr_data_valid),
      .wr_data_o         (wr_data),
      .wr_data_last_o    (wr_data_last),
      .wr_data_ready_i   (wr_data_ready),
      .wr_done_valid_i   (wr_done_valid),
      .wr_done_i         (wr_done),
      .pend_valid_o      (pend_valid),
      .pend_o            (pend),
      .pend_ready_i      (pend_ready),
      .drop_valid_o      (drop_valid),
      .drop_o            (drop),
      .drop_ready_i      (drop_ready),
      .drop_done_valid_i (drop_done_valid),
      .drop_done_i       (drop_done),
      .acked_o           (acked),
      .ring_err_o        (ring_err),
      .ring_head_o       (ring_head),
      .rpt_count_valid_o (rpt_count_valid),
      .rpt_count_tenant_o(rpt_count_tenant)
  );

  // DMA MODEL
  typedef struct {
    int unsigned tenant;
    int unsigned beats;
    int unsigned left;
    bit          stale;   // issued before a tenant reset
    int unsigned epoch;
    int unsigned aw_cycle;
    int unsigned prev_aw;      // request of the tenant's burst before
    bit          short_check;  // shorter than every limit but its age
  } burst_t;

  typedef struct {
    int unsigned tenant;
    int unsigned beats;
    int unsigned wait_cycles;
    bit          stale;
    bit          old_err;      // the ring had failed when the reset came
    int unsigned reset_cycle;
  } done_t;

  host_model   host;
  lane_agent   lanes           [NumL];
  burst_t      burst_q         [   $];
  done_t       done_q          [   $];
  piece_end_t  exp_pend_q      [   $];
  bit          stale_req       [NumT];
  bit          done_stale_now;
  bit          done_old_err_now;
  bit          done_hold;       // responses wait for done_release
  bit          done_release;    // give the next response, then clear
  bit          done_force_err;  // result of a released response
  bit          req_block;       // write requests refused
  int unsigned cycle;
  int unsigned err_pct;
  int unsigned dma_ready_pct;
  int unsigned gen_rate;
  int unsigned pend_count;
  int unsigned takes_per_tenant[NumT];
  int unsigned offered_per_tenant[NumT];  // reports made by fixed-tenant lanes
  int unsigned marker_takes;
  int unsigned held_cycles     [NumT];
  int unsigned count_pulses;
  int unsigned takes_total;
  int unsigned flight_keys[$];  // record of each beat sent, until its response
  rpt_drop_t   drop_q[$];  // drops taken by the completion unit model, not yet counted
  int unsigned drop_msgs;
  int unsigned late_old_fails;  // responses of the reset cycle counted by the failed ring
  int unsigned bursts;
  int unsigned burst_beats;
  int unsigned full_bursts;
  int unsigned short_bursts;
  int unsigned last_aw[NumT];
  bit          burst_check;
  bit          generate_on;
  bit          draining;
  logic        [NumT-1:0] held_seen[3];  // tenant_held of this cycle and the two before
  logic        [NumT-1:0] drop_seen[3];
  bit          took_last[NumL];  // lane taken in the cycle before
  logic        [NumT-1:0] reset_seen[2];  // tenant_reset one and two cycles ago
  logic        [NumT-1:0] force_reset;
  logic        [NumT-1:0] force_tail;  // directed tail writes of the next cycle
  logic        [    15:0] force_tail_value[NumT];
  logic        [NumT-1:0] wait_seen[3];
  logic        [NumT-1:0] credit_seen[3];
  int unsigned held_drops;  // reports dropped by truncating lanes
  int unsigned tenant_bursts[NumT];  // ring bursts, those issued before a reset left out
  int unsigned takes_of_lane[NumL];  // reports and markers
  int unsigned pulse_takes;  // entries whose take met their tenant's reset pulse

  // TAKES
  // A take is registered, so it answers the offer of the cycle before. An
  // entry whose take meets its tenant's reset pulse is not queued, and its
  // lane counts it as dropped in its piece.
  task automatic collect_takes();
    for (int unsigned l = 0; l < NumL; l++) begin
      if (rpt_take[l]) begin
        lane_rpt_t   r;
        int unsigned t;
        if (took_last[l]) fail($sformatf("lane %0d taken in two cycles running", l));
        if (!lanes[l].offering) begin
          fail($sformatf("lane %0d taken without a fresh offer", l));
        end else begin
          r = lanes[l].ctx_q[lanes[l].offer_ctx].pop_front();
          lanes[l].last_item = r;
          t = 32'(r.tenant);
          takes_of_lane[l]++;
          // offers of the reset cycle and the one after were made before
          // the lanes saw the reset
          if (r.kind == RptEntry && (reset_seen[0][t] || reset_seen[1][t])) begin
            fail($sformatf("lane %0d: entry of tenant %0d taken in or right after its reset", l, t));
          end
          if (r.kind == RptEntry && tenant_reset[t]) begin
            pulse_takes++;
            foreach (lanes[l].ctx_q[lanes[l].offer_ctx][i]) begin
              if (lanes[l].ctx_q[lanes[l].offer_ctx][i].kind == RptMarker) begin
                lanes[l].ctx_q[lanes[l].offer_ctx][i].n_reports--;
                lanes[l].ctx_q[lanes[l].offer_ctx][i].n_drops++;
                break;
              end
            end
          end else if (r.kind == RptEntry) begin
            exp_entry_t e;
            e.entry        = '0;
            e.entry.seq    = r.seq;
            e.entry.offset = r.offset;
            e.entry.flow   = r.flow;
            e.entry.rule   = r.rule;
            e.key          = (t << 16) | 32'(r.rec);
            e.droppable    = host.ring_err[t] || !host.cfg[t].ring_en;
            e.epoch        = host.epoch[t];
            e.take_cycle   = cycle - 1;
            host.exp_q[t].push_back(e);
            host.rec_taken[e.key]++;
            host.taken[t]++;
            takes_per_tenant[t]++;
            takes_total++;
          end else begin
            piece_end_t p;
            marker_takes++;
            p.rec       = r.rec;
            p.tenant    = r.tenant;
            p.n_reports = r.n_reports;
            p.n_drops   = r.n_drops;
            p.trunc     = r.trunc;
            p.status    = r.status;
            p.snapshot  = rptcnt_t'(host.taken[t]);
            exp_pend_q.push_back(p);
          end
        end
      end
      took_last[l] = rpt_take[l];
    end
  endtask

  task automatic drive_inputs();
    // software, first because a take that meets a reset is not queued
    reset_seen[1] = reset_seen[0];
    reset_seen[0] = tenant_reset;
    tenant_reset = force_reset;
    force_reset = '0;
    host.tail_write = '0;
    if (rst_ni && !draining) begin
      host.software(1'b0, cycle);
      for (int unsigned t = 0; t < NumT; t++) begin
        if ((host.ring_err[t] && chance(1)) || $urandom_range(3999) == 0) tenant_reset[t] = 1'b1;
      end
    end else if (rst_ni) begin
      host.software(1'b1, cycle);
    end
    for (int unsigned t = 0; t < NumT; t++) begin
      if (force_tail[t]) host.write_tail(t, force_tail_value[t]);
    end
    force_tail = '0;
    for (int unsigned t = 0; t < NumT; t++) tenant_cfg[t] = host.cfg[t];
    tail_write = host.tail_write;

    // lanes see the hold and the ring-off bit two cycles late
    held_seen[2] = held_seen[1];
    held_seen[1] = held_seen[0];
    held_seen[0] = tenant_held;
    drop_seen[2] = drop_seen[1];
    drop_seen[1] = drop_seen[0];
    drop_seen[0] = tenant_drop;
    wait_seen[2] = wait_seen[1];
    wait_seen[1] = wait_seen[0];
    wait_seen[0] = tenant_wait;
    credit_seen[2] = credit_seen[1];
    credit_seen[1] = credit_seen[0];
    credit_seen[0] = tenant_credit;
    if (rst_ni) collect_takes();
    for (int unsigned l = 0; l < NumL; l++) begin
      logic      v;
      lane_rpt_t r;
      logic      m;
      logic [NumT-1:0] trunc_held;
      for (int unsigned t = 0; t < NumT; t++) begin
        trunc_held[t] = host.cfg[t].trunc && held_seen[2][t] && !wait_seen[2][t];
      end
      if (rst_ni) lanes[l].drop_ring_off(drop_seen[2]);
      if (rst_ni) held_drops += lanes[l].drop_held(trunc_held);
      if (lanes[l].fixed && generate_on && rst_ni && lanes[l].fixed_report()) begin
        offered_per_tenant[lanes[l].fixed_tenant]++;
      end
      lanes[l].drive(v, r, m, generate_on && rst_ni, tenant_held, held_seen[2] | drop_seen[2],
                     credit_seen[2], gen_rate, rst_ni && took_last[l]);
      rpt_valid[l] = v;
      rpt[l]       = r;
      rpt_more[l]  = m;
    end

    // DMA ports
    // the DMA holds at most AxiMaxWrOut bursts awaiting their response
    wr_req_ready  = !req_block && chance(dma_ready_pct)
                    && (burst_q.size() + done_q.size() < AxiMaxWrOut);
    wr_data_ready = (burst_q.size() != 0) && chance(dma_ready_pct);
    foreach (done_q[i]) if (done_q[i].wait_cycles != 0) done_q[i].wait_cycles--;
    wr_done_valid  = 1'b0;
    wr_done        = '0;
    done_stale_now = 1'b0;
    done_old_err_now = 1'b0;
    if (done_q.size() != 0 && done_q[0].wait_cycles == 0 && (done_hold ? done_release : chance(60))) begin
      done_t d;
      d = done_q.pop_front();
      done_release = 1'b0;
      done_stale_now = d.stale;
      // The DMA's response port is registered, so a response given in the
      // cycle after the reset was taken on the bus before the reset.
      done_old_err_now = d.stale && d.old_err && (cycle == d.reset_cycle + 1);
      wr_done_valid = 1'b1;
      wr_done.tenant = tenant_t'(d.tenant);
      wr_done.beats  = 5'(d.beats);
      wr_done.err    = done_hold ? done_force_err : chance(err_pct);
    end
    pend_ready   = chance(70);

    // completion unit's drop table: takes a drop into a short queue and
    // counts it a few cycles later
    drop_done_valid = 1'b0;
    drop_done       = '0;
    if (drop_q.size() != 0 && chance(60)) begin
      drop_done_valid = 1'b1;
      drop_done       = drop_q.pop_front();
    end
    drop_ready = (drop_q.size() < 2) && chance(80);
  endtask

  task automatic sample_outputs();
    // A tenant reset restarts the enqueued count at the next multiple of
    // 2^16, after this cycle's takes.
    for (int unsigned t = 0; t < NumT; t++) begin
      if (tenant_reset[t]) host.taken[t] = (host.taken[t] + 32'hFFFF) & ~32'hFFFF;
    end

    // dropped queued reports, then markers
    if (drop_valid && drop_ready) begin
      int unsigned key;
      key = (32'(drop.tenant) << 16) | 32'(drop.rec);
      host.rec_dropped[key]++;
      if (!host.rec_taken.exists(key) || host.rec_dropped[key] > host.rec_taken[key]) begin
        fail($sformatf("drop for tenant %0d rec %0d beyond its reports", drop.tenant, drop.rec));
      end
      drop_q.push_back(drop);
      drop_msgs++;
    end
    if (pend_valid && pend_ready) begin
      if (exp_pend_q.size() == 0) begin
        fail("piece end with no marker taken");
      end else begin
        piece_end_t e;
        e = exp_pend_q.pop_front();
        if (pend != e) fail($sformatf("piece end %p, expected %p", pend, e));
        pend_count++;
      end
    end

    // ring write requests
    if (wr_req_valid && wr_req_ready) begin
      int unsigned t;
      int unsigned beats;
      int unsigned size;
      int unsigned index;
      logic [63:0] addr;
      int unsigned cap;
      logic [15:0] used;
      bit          short_check;
      t = 32'(wr_req.tenant);
      beats = 32'(wr_req.len) + 1;
      size = 1 << host.cfg[t].ring_log2;
      index = host.head[t] & (size - 1);
      addr = host.cfg[t].ring_base + 64'(index * 16);
      cap   = (host.cfg[t].rpt_quantum == 0) ? 1
              : (host.cfg[t].rpt_quantum > 16) ? 16 : 32'(host.cfg[t].rpt_quantum);
      if (!stale_req[t]) begin
        if (wr_req.addr != addr) begin
          fail($sformatf("tenant %0d: burst at %h, expected %h", t, wr_req.addr, addr));
        end
        if (index + beats > size) fail($sformatf("tenant %0d: burst crosses the ring wrap", t));
        used = 16'(host.head[t] + beats) - host.cfg[t].ring_tail;
        if (32'(used) > size) begin
          fail($sformatf("tenant %0d: burst beyond the ring credits", t));
        end
        if (host.ring_hold[t]) begin
          fail($sformatf("tenant %0d: burst before the tail was written after a reset", t));
        end
        host.head[t] += beats;
        tenant_bursts[t]++;
      end
      if (32'(wr_req.addr[11:0]) + beats * 16 > 4096) fail("burst crosses 4 KiB");
      bursts++;
      burst_beats += beats;
      if (beats == MaxBurstBeats) full_bursts++;
      if (beats > cap) fail($sformatf("tenant %0d: burst of %0d over quantum %0d", t, beats, cap));
      if (host.ring_err[t]) begin
        host.reqs_after_err[t]++;
        if (host.reqs_after_err[t] > BurstsAfterErr) begin
          fail($sformatf("tenant %0d: ring written after its error", t));
        end
      end
      // with credits far above a burst, a short burst not cut by the ring
      // end or a 4 KiB boundary must be one whose oldest entry aged out
      short_check = burst_check && !stale_req[t] && (beats < cap) && (index + beats < size)
                    && (32'(wr_req.addr[11:0]) + beats * 16 < 4096)
                    && (32'(16'(host.cfg[t].ring_tail + 16'(size)) - 16'(host.head[t])) >= 64);
      burst_q.push_back('{tenant: t, beats: beats, left: beats, stale: stale_req[t],
                        epoch: stale_req[t] ? host.epoch[t] - 1 : host.epoch[t],
                        aw_cycle: cycle, prev_aw: last_aw[t], short_check: short_check});
      last_aw[t] = cycle;
      stale_req[t] = 1'b0;
    end

    // ring write data
    if (wr_data_valid && wr_data_ready) begin
      ring_entry_t got;
      got = ring_entry_t'(wr_data);
      if (burst_q[0].short_check && burst_q[0].left == burst_q[0].beats
          && host.exp_q[burst_q[0].tenant].size() != 0) begin
        int unsigned since;
        since = host.exp_q[burst_q[0].tenant][0].take_cycle;
        if (burst_q[0].prev_aw > since) since = burst_q[0].prev_aw;
        if (burst_q[0].aw_cycle - since < AgeLimit) begin
          fail($sformatf("tenant %0d: burst of %0d beats after %0d cycles", burst_q[0].tenant,
                         burst_q[0].beats, burst_q[0].aw_cycle - since));
        end
        short_bursts++;
      end
      burst_q[0].left--;
      if (wr_data_last != (burst_q[0].left == 0)) fail("last beat flag wrong");
      flight_keys.push_back(host.check_entry(burst_q[0].tenant, got, burst_q[0].epoch));
      if (burst_q[0].left == 0) begin
        burst_t b;
        b = burst_q.pop_front();
        done_q.push_back('{tenant: b.tenant, beats: b.beats, wait_cycles: $urandom_range(0, 20),
                         stale: b.stale, old_err: 1'b0, reset_cycle: 0});
      end
    end

    // write responses and errors: after a failed burst, the later bursts of
    // the tenant count as dropped whatever their response
    if (wr_done_valid) begin
      int unsigned t;
      bit          bad;
      t = 32'(wr_done.tenant);
      bad = wr_done.err || (host.ring_err[t] && !done_stale_now) || done_old_err_now;
      if (done_old_err_now) late_old_fails++;
      host.acked[t] += 32'(wr_done.beats);
      for (int unsigned i = 0; i < 32'(wr_done.beats); i++) begin
        int unsigned key;
        key = flight_keys.pop_front();
        if (!bad) host.rec_written[key]++;
      end
      if (!done_stale_now && !bad) host.ack_head[t] += 32'(wr_done.beats);
      if (!done_stale_now && wr_done.err && !host.ring_err[t]) begin
        host.ring_err[t] = 1'b1;
        host.reqs_after_err[t] = 0;
        host.make_droppable(t);
      end
    end


    // the rest of a tenant reset, after this cycle's ring traffic
    for (int unsigned t = 0; t < NumT; t++) begin
      if (tenant_reset[t]) begin
        foreach (done_q[i]) begin
          if (done_q[i].tenant == t && !done_q[i].stale) begin
            done_q[i].old_err     = host.ring_err[t];
            done_q[i].reset_cycle = cycle;
          end
        end
        host.tenant_reset(t, cycle);
        stale_req[t] = wr_req_valid && !wr_req_ready && (32'(wr_req.tenant) == t);
        foreach (burst_q[i]) if (burst_q[i].tenant == t) burst_q[i].stale = 1'b1;
        foreach (done_q[i]) if (done_q[i].tenant == t) done_q[i].stale = 1'b1;
      end
    end
    host.tail_strobes(cycle);

    // counters and held cycles
    if (rpt_count_valid) count_pulses++;
    for (int unsigned t = 0; t < NumT; t++) if (tenant_held[t]) held_cycles[t]++;
  endtask

  // Checks of state outputs against the models, made before this cycle's events
  task automatic check_state();
    for (int unsigned t = 0; t < NumT; t++) begin
      if (reset_seen[0][t] && !(tenant_wait[t] && tenant_held[t])) begin
        fail($sformatf("tenant %0d: no post-reset hold in the cycle after the reset", t));
      end
      if (tenant_wait[t] && !tenant_held[t]) fail($sformatf("tenant %0d: wait without hold", t));
      if (ring_err[t] != host.ring_err[t]) begin
        fail($sformatf("tenant %0d: ring_err %0d, expected %0d", t, ring_err[t], host.ring_err[t]));
      end
      if (32'(acked[t]) > host.taken[t]) begin
        fail($sformatf("tenant %0d: acked %0d over taken %0d", t, acked[t], host.taken[t]));
      end
      if (32'(ring_head[t]) != (host.ack_head[t] & 32'hFFFF)) begin
        fail($sformatf("tenant %0d: head %0d, expected %0d", t, ring_head[t], host.ack_head[t]));
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive_inputs();
    #1;
    if (rst_ni) begin
      check_state();
      sample_outputs();
    end else begin
      for (int unsigned l = 0; l < NumL; l++) begin
        if (rpt_take[l]) fail("lane taken in reset");
      end
      if (wr_req_valid || wr_data_valid || pend_valid || drop_valid) fail("valid asserted in reset");
    end
    cycle++;
  endtask

  task automatic full_reset(int unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    host.reset();
    for (int unsigned l = 0; l < NumL; l++) lanes[l].reset();
    burst_q.delete();
    done_q.delete();
    exp_pend_q.delete();
    drop_q.delete();
    flight_keys.delete();
    count_pulses = 0;
    takes_total  = 0;
    for (int unsigned t = 0; t < NumT; t++) stale_req[t] = 1'b0;
    held_seen = '{default: '0};
    drop_seen = '{default: '0};
    wait_seen = '{default: '0};
    took_last = '{default: 1'b0};
    reset_seen = '{default: '0};
    force_tail = '0;
    repeat (cycles) step();
    @(negedge clk);
    rst_ni = 1'b1;
    // a report waits on lane 0 in the first cycle after reset
    lanes[0].new_piece(0, '0);
  endtask

  task automatic drain_and_check(string phase);
    generate_on = 1'b0;
    draining    = 1'b1;
    for (int unsigned i = 0; i < 20000; i++) begin
      bit idle;
      step();
      idle = (burst_q.size() == 0) && (done_q.size() == 0) && (exp_pend_q.size() == 0)
             && (drop_q.size() == 0);
      for (int unsigned l = 0; l < NumL; l++) idle &= lanes[l].idle();
      // a short burst may still wait out its age limit after the lanes empty
      for (int unsigned t = 0; t < NumT; t++) idle &= (32'(acked[t]) == host.taken[t]);
      if (idle && i > 100) break;
    end
    repeat (50) step();

    for (int unsigned t = 0; t < NumT; t++) begin
      int unsigned left;
      if (32'(acked[t]) != host.taken[t]) begin
        fail($sformatf("%s: tenant %0d: acked %0d, taken %0d", phase, t, acked[t], host.taken[t]));
      end
      left = 0;
      foreach (host.exp_q[t][i]) if (!host.exp_q[t][i].droppable) left++;
      if (left != 0) fail($sformatf("%s: tenant %0d: %0d reports never written", phase, t, left));
      host.exp_q[t].delete();
    end
    foreach (host.rec_taken[key]) begin
      int unsigned w;
      int unsigned d;
      w = host.rec_written.exists(key) ? host.rec_written[key] : 0;
      d = host.rec_dropped.exists(key) ? host.rec_dropped[key] : 0;
      if (w + d != host.rec_taken[key]) begin
        fail($sformatf("%s: tenant %0d rec %0d: %0d taken, %0d written, %0d drop messages", phase,
                       key >> 16, key & 16'hFFFF, host.rec_taken[key], w, d));
      end
    end
    host.rec_taken.delete();
    host.rec_written.delete();
    host.rec_dropped.delete();
    for (int unsigned l = 0; l < NumL; l++) begin
      if (!lanes[l].idle()) fail($sformatf("%s: lane %0d still has reports", phase, l));
    end
    if (count_pulses != takes_total) begin
      fail($sformatf("%s: %0d report count pulses for %0d reports", phase, count_pulses, takes_total
           ));
    end
    generate_on = 1'b1;
    draining    = 1'b0;
  endtask

  // COLLECTION FAIRNESS
  // Tenant 0 offers a report every cycle on all lanes but the last few, and
  // each other tenant offers on one lane of its own at its rate. Over a
  // window, each tenant must collect at least 90% of its weighted share of
  // the reports collected, where a tenant that asks for less than its share
  // is given what it asks for and its rest is shared out again by weight.
  localparam int unsigned FairLights = (NumL >= 8) ? 4 : 2;
  localparam int unsigned FairWindow = 4000;
  localparam int unsigned OneLaneReports = FairWindow / 2 * 8 / 9;

  function automatic int unsigned weight_of(int unsigned t);
    return (host.cfg[t].rpt_quantum == 0) ? 1 : 32'(host.cfg[t].rpt_quantum);
  endfunction

  // weights and rates of tenant 0 and up to four others
  task automatic fairness(string name, int unsigned weights[5], int unsigned rates[5],
                          int unsigned lights = FairLights);
    int unsigned takes_before[FairLights + 1];
    int unsigned backlog     [FairLights + 1];
    int unsigned offered     [FairLights + 1];
    int unsigned got         [FairLights + 1];
    real         expect_share[FairLights + 1];
    bit          fixed_share [FairLights + 1];
    real         left;
    int unsigned total;
    int unsigned markers_before;
    bit          changed;

    drain_and_check({name, ", before"});
    draining = 1'b1;
    for (int unsigned t = 0; t <= FairLights; t++) begin
      host.cfg[t].rpt_quantum = 8'(weights[t]);
      host.cfg[t].ring_log2   = 4'd10;
      host.cfg[t].trunc       = 1'b0;
    end
    for (int unsigned l = 0; l < NumL; l++) begin
      int unsigned t;
      t = (l < NumL - lights) ? 0 : l - (NumL - lights) + 1;
      lanes[l].fixed        = 1'b1;
      lanes[l].fixed_tenant = t;
      lanes[l].fixed_rate   = rates[t];
      lanes[l].fixed_count  = 0;
    end
    repeat (500) step();

    for (int unsigned t = 0; t <= FairLights; t++) begin
      takes_before[t] = takes_per_tenant[t];
      offered_per_tenant[t] = 0;
      backlog[t] = 0;
    end
    markers_before = marker_takes;
    for (int unsigned l = 0; l < NumL; l++) begin
      foreach (lanes[l].ctx_q[0][i]) begin
        if (lanes[l].ctx_q[0][i].kind == RptEntry) backlog[lanes[l].fixed_tenant]++;
      end
    end
    repeat (FairWindow) step();

    // weighted shares, water-filled over the tenants that ask for less
    total = 0;
    for (int unsigned t = 0; t <= FairLights; t++) begin
      got[t] = takes_per_tenant[t] - takes_before[t];
      offered[t] = offered_per_tenant[t] + backlog[t];
      // A tenant on one lane can be taken every second cycle at most, and a
      // fixed lane follows every eighth report with a marker, so a
      // backlogged one asks for that many reports.
      if (t != 0 && (rates[t] >= 100 || offered[t] > OneLaneReports)) offered[t] = OneLaneReports;
      total += got[t];
      fixed_share[t] = 1'b0;
    end
    left = real'(total);
    do begin
      int unsigned weight_sum;
      weight_sum = 0;
      for (int unsigned t = 0; t <= FairLights; t++) if (!fixed_share[t]) weight_sum += weight_of(t);
      changed = 1'b0;
      for (int unsigned t = 0; t <= FairLights; t++) begin
        if (!fixed_share[t]) begin
          expect_share[t] = left * real'(weight_of(t)) / real'(weight_sum);
          if ((rates[t] < 100 || t != 0) && real'(offered[t]) < expect_share[t]) begin
            expect_share[t] = real'(offered[t]);
            fixed_share[t] = 1'b1;
            left -= real'(offered[t]);
            changed = 1'b1;
            break;
          end
        end
      end
    end while (changed);

    $display("%s: %0d reports and %0d markers in %0d cycles", name, total,
             marker_takes - markers_before, FairWindow);
    for (int unsigned t = 0; t <= FairLights; t++) begin
      $display("  tenant %0d: weight %0d, rate %0d%%, offered %0d, collected %0d, share %0.1f", t,
               weight_of(t), rates[t], offered[t], got[t], expect_share[t]);
      if (real'(got[t]) < 0.9 * expect_share[t]) begin
        fail($sformatf("%s: tenant %0d collected %0d, below 90%% of its share %0.1f", name, t,
                       got[t], expect_share[t]));
      end
    end
    if (real'(total + marker_takes - markers_before) < 0.95 * real'(FairWindow)) begin
      fail($sformatf("%s: %0d takes in %0d cycles, the collection port is not the limit", name,
                     total + marker_takes - markers_before, FairWindow));
    end

    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    drain_and_check({name, ", after"});
  endtask

  // SHARED LANES
  // Every lane holds a backlogged context of each of the first tenants and
  // offers one report per cycle, so the quanta alone divide the reports.
  // Each tenant must collect at least 90% of its weighted share.
  task automatic shared_fairness(string name, int unsigned weights[CtxPerLane]);
    int unsigned takes_start[CtxPerLane];
    int unsigned got;
    int unsigned total;
    int unsigned weight_sum;
    real         share;

    drain_and_check({name, ", before"});
    draining = 1'b1;
    weight_sum = 0;
    for (int unsigned t = 0; t < CtxPerLane; t++) begin
      host.cfg[t].rpt_quantum = 8'(weights[t]);
      host.cfg[t].ring_log2   = 4'd10;
      host.cfg[t].trunc       = 1'b0;
      weight_sum += weights[t];
    end
    for (int unsigned l = 0; l < NumL; l++) begin
      lanes[l].shared       = 1'b1;
      lanes[l].shared_count = '{default: 0};
    end
    repeat (500) step();

    for (int unsigned t = 0; t < CtxPerLane; t++) takes_start[t] = takes_per_tenant[t];
    repeat (FairWindow) step();
    total = 0;
    for (int unsigned t = 0; t < CtxPerLane; t++) total += takes_per_tenant[t] - takes_start[t];
    $display("%s: %0d reports in %0d cycles", name, total, FairWindow);
    for (int unsigned t = 0; t < CtxPerLane; t++) begin
      got   = takes_per_tenant[t] - takes_start[t];
      share = real'(total) * real'(weights[t]) / real'(weight_sum);
      $display("  tenant %0d: weight %0d, collected %0d, share %0.1f, %0.1f%%", t, weights[t], got,
               share, 100.0 * real'(got) / share);
      if (real'(got) < 0.9 * share) begin
        fail($sformatf("%s: tenant %0d collected %0d, below 90%% of its share %0.1f", name, t, got,
                       share));
      end
    end

    for (int unsigned l = 0; l < NumL; l++) lanes[l].shared = 1'b0;
    drain_and_check({name, ", after"});
  endtask

  // COLLECTION RATE
  // The first lanes offer a report of their own tenant whenever they can
  // and the others stay idle. A lane can be taken every second cycle, so one
  // lane alone is collected at one take every two cycles and two or more
  // lanes at one take per cycle.
  localparam int unsigned RateWindow = 2000;

  task automatic lane_rate(int unsigned busy_lanes);
    int unsigned takes_start[NumL];
    int unsigned got;
    int unsigned markers_before;
    real         rate;

    drain_and_check($sformatf("%0d busy lanes, before", busy_lanes));
    draining = 1'b1;
    for (int unsigned t = 0; t < busy_lanes; t++) begin
      host.cfg[t].rpt_quantum = 8'd8;
      host.cfg[t].ring_log2   = 4'd10;
      host.cfg[t].trunc       = 1'b0;
    end
    for (int unsigned l = 0; l < NumL; l++) begin
      lanes[l].fixed        = 1'b1;
      lanes[l].fixed_tenant = (l < busy_lanes) ? l : 0;
      lanes[l].fixed_rate   = (l < busy_lanes) ? 100 : 0;
      lanes[l].fixed_count  = 0;
    end
    repeat (200) step();

    for (int unsigned l = 0; l < NumL; l++) takes_start[l] = takes_of_lane[l];
    markers_before = marker_takes;
    repeat (RateWindow) step();
    got = 0;
    for (int unsigned l = 0; l < NumL; l++) got += takes_of_lane[l] - takes_start[l];
    rate = real'(got) / real'(RateWindow);
    $display("%0d busy lanes: %0d takes (%0d markers) in %0d cycles, %0.3f per cycle", busy_lanes,
             got, marker_takes - markers_before, RateWindow, rate);
    if (busy_lanes == 1 && (2 * got + 4 < RateWindow || 2 * got > RateWindow + 2)) begin
      fail($sformatf("one lane alone: %0d takes in %0d cycles, expected one every two cycles", got,
                     RateWindow));
    end
    if (busy_lanes > 1 && got + 4 < RateWindow) begin
      fail($sformatf("%0d busy lanes: %0d takes in %0d cycles, expected one per cycle", busy_lanes,
                     got, RateWindow));
    end

    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    drain_and_check($sformatf("%0d busy lanes, after", busy_lanes));
  endtask

  // Every lane in fixed-tenant mode without reports, lane 0 on tenant t
  task automatic quiet_lanes(int unsigned t);
    for (int unsigned l = 0; l < NumL; l++) begin
      lanes[l].fixed      = 1'b1;
      lanes[l].fixed_rate = 0;
    end
    lanes[0].fixed_tenant = t;
  endtask

  // RESET WITH AN OFFER STANDING
  // Lane 0 offers one report of tenant 1 while the tenant has nothing queued
  // or outstanding, and the tenant is reset lead cycles after the offer
  // first stands. The take must refuse it in the reset cycle and the cycle
  // after, and a take in the cycle before the reset is not queued.
  task automatic reset_with_offer(int unsigned lead, inout int unsigned met);
    lane_rpt_t   r;
    int unsigned takes_before;
    drain_and_check($sformatf("reset %0d cycles after an offer, before", lead));
    draining = 1'b1;
    quiet_lanes(1);
    r        = '0;
    r.kind   = RptEntry;
    r.tenant = tenant_t'(1);
    r.rec    = rec_t'(500);
    r.rule   = rule_t'(20'hABCDE);
    r.offset = 32'(lead);
    lanes[0].ctx_q[0].push_back(r);
    r           = '0;
    r.kind      = RptMarker;
    r.tenant    = tenant_t'(1);
    r.rec       = rec_t'(500);
    r.n_reports = count_t'(1);
    r.status    = StOk;
    lanes[0].ctx_q[0].push_back(r);
    repeat (lead) step();
    takes_before   = pulse_takes;
    force_reset[1] = 1'b1;
    repeat (20) step();
    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    drain_and_check($sformatf("reset %0d cycles after an offer", lead));
    $display("reset %0d cycles after an offer: %0d takes met the pulse", lead,
             pulse_takes - takes_before);
    met += pulse_takes - takes_before;
  endtask

  // A ring error, then a reset of the tenant with bursts outstanding, and
  // an OKAY response given in the cycle right after the pulse
  task automatic reset_after_error();
    int unsigned t = 2;
    int unsigned fails_before;
    logic [7:0]  quantum;
    lane_rpt_t   r;
    drain_and_check("ring error then reset, before");
    draining = 1'b1;
    quantum = host.cfg[t].rpt_quantum;
    host.cfg[t].rpt_quantum = 8'd1;
    quiet_lanes(t);
    for (int unsigned i = 0; i < 4; i++) begin
      r        = '0;
      r.kind   = RptEntry;
      r.tenant = tenant_t'(t);
      r.rec    = rec_t'(600);
      r.rule   = rule_t'(20'h5A000 + i);
      r.offset = 32'(i);
      lanes[0].ctx_q[0].push_back(r);
    end
    r           = '0;
    r.kind      = RptMarker;
    r.tenant    = tenant_t'(t);
    r.rec       = rec_t'(600);
    r.n_reports = count_t'(4);
    r.status    = StOk;
    lanes[0].ctx_q[0].push_back(r);

    // hold the responses until three bursts wait for theirs
    done_hold = 1'b1;
    for (int unsigned i = 0; i < 2000 && done_q.size() < 3; i++) step();
    repeat (25) step();
    if (done_q.size() < 3) fail($sformatf("ring error then reset: %0d bursts wait for a response", done_q.size()));

    // the first fails, and the second is answered OKAY right after the pulse
    done_force_err = 1'b1;
    done_release   = 1'b1;
    for (int unsigned i = 0; i < 100 && done_release; i++) step();
    repeat (3) step();
    fails_before   = late_old_fails;
    force_reset[t] = 1'b1;
    step();
    done_force_err = 1'b0;
    done_release   = 1'b1;
    step();
    if (late_old_fails == fails_before) fail("ring error then reset: no response in the cycle after the pulse");
    done_hold    = 1'b0;
    done_release = 1'b0;
    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    drain_and_check("ring error then reset");
    host.cfg[t].rpt_quantum = quantum;
  endtask

  // RESET WITH A BURST WAITING
  // Tenant 1 has one-beat bursts, and the DMA refuses write requests until
  // one burst of the tenant waits in the request register and the next in
  // the write stage behind it. The tenant is reset, and the DMA takes
  // requests again a few cycles after the pulse. Only the burst of the
  // request register was issued before the reset, so the waiting one must
  // never reach the ring, and the tail is written late to restart it.
  task automatic reset_with_burst_waiting(int unsigned release_lag);
    int unsigned t = 1;
    bit          waiting;
    tenant_cfg_t cfg_before;
    string       name;
    name = $sformatf("reset with a burst waiting, requests taken %0d cycles after", release_lag);
    drain_and_check({name, ", before"});
    draining   = 1'b1;
    cfg_before = host.cfg[t];
    quiet_lanes(t);
    host.frozen[t]          = 1'b1;
    host.cfg[t].rpt_quantum = 8'd1;

    req_block = 1'b1;
    push_reports(t, 6, 800);
    waiting = 1'b0;
    for (int unsigned i = 0; i < 200 && !waiting; i++) begin
      step();
      waiting = wr_req_valid && (32'(wr_req.tenant) == t) && dut.s2_valid_q
                && (32'(dut.s2_tenant_q) == t);
    end
    repeat (3) step();
    if (!waiting || !dut.s2_valid_q) fail($sformatf("%s: no burst waiting in the write stage", name));

    force_reset[t] = 1'b1;
    step();
    repeat (release_lag) step();
    req_block = 1'b0;
    repeat (40) step();

    // software gives the ring back
    force_tail[t]       = 1'b1;
    force_tail_value[t] = 16'd0;
    step();
    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    host.frozen[t] = 1'b0;
    drain_and_check(name);
    host.cfg[t].rpt_quantum = cfg_before.rpt_quantum;
  endtask

  // RING HOLD AFTER A TENANT RESET
  // Tenant 1 is reset with ring entries 0 to 7 written and unread and a
  // tail of 0, so the new ring would have full credit from the old tail.
  // Its tail is also written in the reset cycle and in the cycle before,
  // and neither write ends the hold. No new report may reach the ring
  // until software writes the tail again, late or in the cycle right after
  // the reset cycle (restart 2 cycles after the pulse). A stalling tenant
  // keeps every report, and a truncating one drops them as held.
  localparam int unsigned HoldWait = 400;

  task automatic push_reports(int unsigned t, int unsigned n, int unsigned rec);
    lane_rpt_t r;
    for (int unsigned i = 0; i < n; i++) begin
      r        = '0;
      r.kind   = RptEntry;
      r.tenant = tenant_t'(t);
      r.rec    = rec_t'(rec);
      r.flow   = flow_t'($urandom());
      r.seq    = seq_t'($urandom());
      r.rule   = rule_t'(20'h70000 + i);
      r.offset = $urandom();
      lanes[0].ctx_q[0].push_back(r);
    end
    r           = '0;
    r.kind      = RptMarker;
    r.tenant    = tenant_t'(t);
    r.rec       = rec_t'(rec);
    r.n_reports = count_t'(n);
    r.status    = StOk;
    lanes[0].ctx_q[0].push_back(r);
  endtask

  task automatic ring_hold_after_reset(bit trunc, int unsigned restart);
    int unsigned t = 1;
    int unsigned bursts_before;
    int unsigned held_before;
    int unsigned drops_before;
    int unsigned waited;
    tenant_cfg_t cfg_before;
    string       mode;
    string       name;
    mode = trunc ? "truncate" : "stall";
    name = $sformatf("ring hold, %s, restart %0d cycles after the reset", mode, restart);
    drain_and_check({name, ", before"});
    draining   = 1'b1;
    cfg_before = host.cfg[t];
    quiet_lanes(t);
    host.frozen[t]          = 1'b1;
    host.cfg[t].ring_log2   = 4'd4;
    host.cfg[t].rpt_quantum = 8'd4;
    host.cfg[t].trunc       = trunc;

    // restart the ring at position 0 and write half of it, left unread
    force_reset[t] = 1'b1;
    step();
    repeat (2) step();
    force_tail[t]       = 1'b1;
    force_tail_value[t] = 16'd0;
    step();
    push_reports(t, 8, 700);
    for (int unsigned i = 0; i < 1000 && host.ack_head[t] < 8; i++) step();
    if (host.ack_head[t] != 8) begin
      fail($sformatf("%s: %0d of 8 entries written before the reset", name, host.ack_head[t]));
    end
    repeat (20) step();

    // the reset, with tail writes in the cycle before it and in its own cycle
    bursts_before       = tenant_bursts[t];
    held_before         = held_cycles[t];
    drops_before        = held_drops;
    force_reset[t]      = 1'b1;
    force_tail[t]       = 1'b1;
    force_tail_value[t] = 16'd0;
    step();
    force_tail[t]       = 1'b1;
    force_tail_value[t] = 16'd0;
    step();
    push_reports(t, 60, 701);
    if (restart > 2) begin
      repeat (restart - 2) step();
      if (tenant_bursts[t] != bursts_before) begin
        fail($sformatf("%s: %0d bursts before the tail was written", name,
                       tenant_bursts[t] - bursts_before));
      end
      if (held_cycles[t] == held_before) fail($sformatf("%s: tenant never held", name));
      if (trunc && held_drops == drops_before) begin
        fail($sformatf("%s: no report dropped as held", name));
      end
    end

    // software gives the ring back
    force_tail[t]       = 1'b1;
    force_tail_value[t] = 16'd0;
    step();
    for (waited = 0; waited < 200 && tenant_bursts[t] == bursts_before; waited++) step();
    if (tenant_bursts[t] == bursts_before) fail($sformatf("%s: no burst after the tail write", name));
    $display("%s: first burst %0d cycles after the tail write, %0d reports dropped as held", name,
             waited, held_drops - drops_before);
    for (int unsigned l = 0; l < NumL; l++) lanes[l].fixed = 1'b0;
    host.frozen[t] = 1'b0;
    drain_and_check(name);
    if (!trunc && held_drops != drops_before) begin
      fail($sformatf("%s: reports dropped in stall mode", name));
    end
    host.cfg[t].ring_log2   = cfg_before.ring_log2;
    host.cfg[t].rpt_quantum = cfg_before.rpt_quantum;
    host.cfg[t].trunc       = cfg_before.trunc;
  endtask

  int unsigned others_before;
  int unsigned others_after;
  int unsigned offer_met;

  initial begin
    host = new();
    for (int unsigned l = 0; l < NumL; l++) lanes[l] = new(l, host);
    rst_ni        = 1'b0;
    tenant_reset  = '0;
    held_seen     = '{default: '0};
    drop_seen     = '{default: '0};
    wait_seen     = '{default: '0};
    credit_seen   = '{default: '0};
    took_last     = '{default: 1'b0};
    takes_of_lane = '{default: 0};
    reset_seen    = '{default: '0};
    force_reset   = '0;
    force_tail    = '0;
    held_drops    = 0;
    tenant_bursts = '{default: 0};
    pulse_takes   = 0;
    err_pct       = 0;
    dma_ready_pct = 80;
    gen_rate      = 30;
    generate_on   = 1'b1;
    draining      = 1'b0;
    wr_done_valid = 1'b0;
    wr_done       = '0;
    done_hold      = 1'b0;
    done_release   = 1'b0;
    done_force_err = 1'b0;
    req_block      = 1'b0;
    late_old_fails = 0;
    host.reset();
    repeat (3) step();
    @(negedge clk);
    rst_ni = 1'b1;
    lanes[0].new_piece(0, '0);

    // normal traffic with backpressure everywhere
    repeat (3000) step();

    // tenant 0 stops reading its ring: it is held and the others keep going
    // (tenant 0 gets one tenant's share of the traffic, so the wait for a
    // full ring grows with the tenant count)
    host.stuck[0] = 1'b1;
    repeat (1500) step();
    for (int unsigned i = 0; i < 30000 && !tenant_held[0]; i++) step();
    if (!tenant_held[0]) fail("tenant 0 not held with its ring full");
    others_before = 0;
    for (int unsigned t = 1; t < NumT; t++) others_before += takes_per_tenant[t];
    repeat (1000) step();
    others_after = 0;
    for (int unsigned t = 1; t < NumT; t++) others_after += takes_per_tenant[t];
    if (others_after - others_before < 200) begin
      fail($sformatf(
           "other tenants starved while tenant 0 held: %0d reports", others_after - others_before));
    end
    host.stuck[0] = 1'b0;

    // write errors, a disabled ring and tenant resets
    err_pct = 5;
    host.cfg[1].ring_en = 1'b0;
    host.make_droppable(1);
    repeat (3000) step();
    host.cfg[1].ring_en = 1'b1;
    err_pct = 0;
    repeat (200) step();
    drain_and_check("after errors");
    repeat (500) step();

    // one tenant on every lane with a large ring read back at once: bursts
    // are full unless the ring end, a 4 KiB boundary or the age cuts them
    // (the ring is resized only while the tenant is idle)
    drain_and_check("before one tenant");
    for (int unsigned l = 0; l < NumL; l++) lanes[l].tenant_mask = NumT'(1);
    host.cfg[0].rpt_quantum = 8'd16;
    host.cfg[0].ring_log2   = 4'd10;
    draining                = 1'b1;
    gen_rate                = 80;
    repeat (200) step();
    bursts      = 0;
    burst_beats = 0;
    full_bursts = 0;
    burst_check = 1'b1;
    repeat (3000) step();
    burst_check = 1'b0;
    $display("one tenant at full load: %0d bursts, %0d beats, %0d bursts of 16 beats, %0d short bursts checked",
             bursts, burst_beats, full_bursts, short_bursts);
    if (short_bursts == 0 && full_bursts == 0) fail("no bursts at full load");
    for (int unsigned l = 0; l < NumL; l++) lanes[l].tenant_mask = '1;
    gen_rate = 30;
    drain_and_check("one tenant");

    // collection fairness: equal weights, unequal weights, and the others
    // below their share but above one lane's turn
    dma_ready_pct = 100;
    if (FairLights == 4) begin
      fairness("equal weights", '{8, 8, 8, 8, 8}, '{100, 100, 100, 100, 100});
      fairness("unequal weights", '{4, 16, 8, 12, 4}, '{100, 100, 100, 100, 100});
      fairness("others at a low rate", '{4, 8, 8, 8, 8}, '{100, 15, 15, 15, 15});
    end else begin
      fairness("equal weights", '{8, 8, 8, 0, 0}, '{100, 100, 100, 0, 0});
      fairness("unequal weights", '{4, 8, 12, 0, 0}, '{100, 100, 100, 0, 0});
      fairness("others at a low rate", '{4, 8, 8, 0, 0}, '{100, 30, 30, 0, 0});
    end

    // a tenant alone on one lane against one on every other lane
    fairness("one lane against the rest", '{8, 8, 0, 0, 0}, '{100, 100, 0, 0, 0}, 1);
    fairness("one lane against the rest, unequal", '{4, 12, 0, 0, 0}, '{100, 100, 0, 0, 0}, 1);

    // tenants whose contexts share every lane
    shared_fairness("shared lanes", '{32, 16, 8});
    shared_fairness("shared lanes, small quanta", '{4, 2, 1});

    // collection rate of one lane alone and of two lanes
    lane_rate(1);
    lane_rate(2);

    // a reset with nothing pending while a report of the tenant is on offer
    offer_met = 0;
    for (int unsigned lead = 0; lead < 3; lead++) reset_with_offer(lead, offer_met);
    if (offer_met == 0) fail("no take of the standing offer met the tenant's reset pulse");
    reset_after_error();
    reset_with_burst_waiting(0);
    reset_with_burst_waiting(3);

    // the ring after a tenant reset waits for the tail
    ring_hold_after_reset(1'b0, HoldWait);
    ring_hold_after_reset(1'b1, HoldWait);
    ring_hold_after_reset(1'b0, 2);
    dma_ready_pct = 80;

    // reset in mid-traffic
    full_reset($urandom_range(1, 5));
    dma_ready_pct = 100;
    gen_rate = 80;
    bursts = 0;
    burst_beats = 0;
    full_bursts = 0;
    repeat (2000) step();
    $display("full load: %0d bursts, %0d beats, %0d bursts of 16 beats", bursts, burst_beats,
             full_bursts);

    drain_and_check("end");
    if (host.written < 2000 || pend_count < 200) begin
      fail($sformatf("too little traffic: %0d written, %0d markers", host.written, pend_count));
    end
    $display("written %0d, dropped %0d, markers %0d, queued reports dropped %0d, count pulses %0d, held cycles t0 %0d, takes met a reset pulse %0d, responses of a reset cycle after a ring error %0d",
             host.written, host.dropped, pend_count, drop_msgs, count_pulses, held_cycles[0],
             pulse_takes, late_old_fails);
    $display("tenant resets whose ring hold a tail write ended %0d, tail writes that met a hold and left it %0d",
             host.holds_ended, host.early_tail_writes);
    if (host.early_tail_writes == 0) fail("no tail write met a ring hold without ending it");
    if (drop_msgs == 0) fail("no queued report dropped");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
