package imd_tb_pkg;
  import imd_pkg::*;

  // C REFERENCE
  import "DPI-C" function void imd_ref_stage(int index, int value);
  import "DPI-C" function int imd_ref_stage_get(int index);
  import "DPI-C" function int imd_ref_set_new();
  import "DPI-C" function int imd_ref_set_add(int set, int len, int rule);
  import "DPI-C" function int imd_ref_set_random(int set, int count, int min_len, int max_len,
                                                  int alphabet, int first_rule, int seed);
  import "DPI-C" function int imd_ref_set_build(int set);
  import "DPI-C" function int imd_ref_set_corrupt(int set, int kind, int seed);
  import "DPI-C" function void imd_ref_set_place(int set, longint addr);
  import "DPI-C" function void imd_ref_init(int tenants, int flows, int records, int rm_lines,
                                            int seg_limit);
  import "DPI-C" function void imd_model_global(int enable, int rec_shared);
  import "DPI-C" function void imd_model_tenant(int tenant, int enable, int trunc, int flow_max,
                                                 int rec_floor, int rec_cap);
  import "DPI-C" function int imd_ref_load(int tenant, int slot, int set, longint host_addr, int base,
                                            int limit, int dma_err);
  import "DPI-C" function int imd_model_activate(int tenant, int slot);
  import "DPI-C" function int imd_ref_attach(int tenant, int slot, int src_tenant, int src_slot);
  import "DPI-C" function int imd_model_drain(int tenant, int slot);
  import "DPI-C" function void imd_model_epoch_width(int width);
  import "DPI-C" function void imd_model_pieces(int enable, int piece_shared);
  import "DPI-C" function void imd_model_piece_limits(int tenant, int piece_floor, int piece_cap);
  import "DPI-C" function void imd_model_piece_return(int tenant, int count);
  import "DPI-C" function int unsigned imd_model_segments(int tenant);
  import "DPI-C" function int imd_model_reset_tenant(int tenant);
  import "DPI-C" function void imd_model_record_left(int tenant, int rgen);
  import "DPI-C" function int imd_model_in_flight(int tenant, int half);
  import "DPI-C" function void imd_model_ring(int tenant, int log2);
  import "DPI-C" function void imd_model_tail_write(int tenant, int tail);
  import "DPI-C" function void imd_model_tail_value(int tenant, int tail);
  import "DPI-C" function int imd_model_ring_credit(int tenant, int head);
  import "DPI-C" function int imd_model_ring_held(int tenant);
  import "DPI-C" function int imd_model_stopped(int tenant);
  import "DPI-C" function void imd_model_retire(int tenant, int slot, int slot_vld, int old_slot,
                                                 int old_vld);
  import "DPI-C" function int imd_ref_segment(int tenant, int flow, int open, int close, int len,
                                               int keep_beat, int nobuf_beat);
  import "DPI-C" function void imd_ref_outcome(output int seq, output int status, output int flags,
                                                output int unrec, output int exact, output int slot,
                                                output int slot_vld, output int old_slot,
                                                output int old_vld, output int seg_off,
                                                output int opens, output int n_reports,
                                                output int mismatch);
  import "DPI-C" function void imd_ref_report(int index, output int rule, output int offset);
  import "DPI-C" function int imd_ref_reads();
  import "DPI-C" function int imd_ref_piece_reads(int index);
  import "DPI-C" function void imd_ref_report_order(int index, output int piece, output int rank);
  import "DPI-C" function int imd_ref_pieces();
  import "DPI-C" function int imd_ref_record_len();
  import "DPI-C" function int imd_ref_rescan_root(int len);
  import "DPI-C" function int imd_ref_rgen();
  import "DPI-C" function int imd_model_reset_record(int tenant, int rgen, int total, int written,
                                                      output int dropped);
  import "DPI-C" function longint imd_model_late_slack(longint last, int len, longint reset);
  import "DPI-C" function int imd_model_late_header(longint last, int len, longint reset, int alone);
  import "DPI-C" function int imd_model_late_segment(int tenant, int flow, int opens, int status, inout int flags);
  import "DPI-C" function void imd_model_bridge_grant(int tenant, int grant);
  import "DPI-C" function int imd_ref_set_paths(int set, int on);
  import "DPI-C" function int imd_ref_set_inline(int set, int on);
  import "DPI-C" function int imd_ref_naive_count();
  import "DPI-C" function void imd_ref_naive_report(int index, output int rule, output int offset);
  import "DPI-C" function void imd_ref_host_read(longint addr, output bit [127:0] data);
  import "DPI-C" function void imd_ref_host_write(longint addr, input bit [127:0] data,
                                                   input bit [15:0] strb);
  import "DPI-C" function void imd_ref_host_clear();

  // Image corruptions of the image builder
  localparam int BadFailDeeper = 1;
  localparam int BadFailLoop = 2;
  localparam int BadSuffixLoop = 3;
  localparam int BadCont = 4;
  localparam int BadKind = 5;
  localparam int BadRange = 6;
  localparam int BadPathLoop = 7;

  // The narrow build gives the generation and epoch two bits each, so
  // they wrap within a short test.
  function automatic imd_cfg_t tb_cfg(imd_cfg_t cfg);
`ifdef IMD_TB_NARROW
    cfg.GenW = 2;
    cfg.EpochW = 2;
`endif
    return cfg;
  endfunction

  localparam imd_cfg_t TbCfg = tb_cfg(ImdCfg);
  localparam int Tenants = ImdCfg.NumTenants;

  // Counter page of the specification: counter k of tenant t at
  // CntPage + CntStride t + k, 64 bits, low word first
  localparam logic [15:0] CntPage = 16'h4000;
  localparam int CntStride = 'h100;
  localparam int CntSegs = 'h00;
  localparam int CntReads = 'h10;
  localparam int CntReports = 'h18;
  localparam int CntNoRecord = 'h20;
  localparam int CntBytes = 'h28;
  localparam int CntWritten = 'h30;
  localparam int CntDropped = 'h38;
  localparam int CntStatus0 = 'h40;
  localparam int CntLoads = 'h98;
  localparam int CntLoadErrs = 'hA0;
  // Record flag of a segment admitted before a tenant reset whose record
  // leaves after it
  localparam int FlagResetBit = 6;
  localparam logic [7:0] FlagsPredicted = 8'(1 << FlagOpen | 1 << FlagClose | 1 << FlagGap | 1 << FlagMigrate);
  localparam int RmLines = ImdCfg.NumBanks * 512;
  localparam int SegLimit = ImdCfg.MaxSegBytes;
  localparam longint ImageHostBase = 64'h1000_0000;
  localparam longint RingHostBase = 64'h2000_0000;

  // ERRORS AND SHARED STATE
  int errors;
  int rm_grants;
  longint rm_reads[64];  // granted reads inside the region, per tenant
  int rm_ctx_reads[64][256];  // the same per lane and context (16 * lane + context)
  longint blk_returned[64];  // blocks back in the free list, per tenant
  longint piece_returned[64];  // piece records back from the scheduler, per tenant
  int ctx_held[64];  // contexts dispatched and not yet released, per tenant
  int ctx_lane_held[64][16];  // the same per lane
  longint ctx_busy_sum;  // busy contexts of all lanes, summed over cycles
  bit release_next;  // reset ends at the next edge, ports act in the first cycle after it
  bit check_reset_ports;  // port levels while in reset, checked by the reset test
  bit verbose = $test$plusargs("VERBOSE");
  bit region_vld[64][2];
  int region_base[64][2];
  int region_limit[64][2];

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= 40) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  function automatic bit region_holds(int tenant, int abs_line);
    for (int s = 0; s < 2; s++)
      if (region_vld[tenant][s] && abs_line >= region_base[tenant][s] &&
          abs_line < region_base[tenant][s] + region_limit[tenant][s])
        return 1;
    return 0;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Lanes on which the tenant holds a context
  function automatic int lanes_held(int tenant);
    int n = 0;
    for (int l = 0; l < ImdCfg.NumLanes; l++) if (ctx_lane_held[tenant][l] > 0) n++;
    return n;
  endfunction

  typedef class imd_record;
  typedef class imd_scoreboard;
  typedef class imd_axi_slave;

  // SEGMENT
  class imd_segment;
    int tenant;
    int flow;
    bit open;
    bit close;
    byte unsigned data[$];
    bit bad_keep;  // send the last beat with an unpacked TKEEP
    imd_record rec;  // expected record, null when none
    bit first_taken;  // the first beat has been taken
    int hold_beat = -1;  // TVALID stays low after this beat while held is set
    bit held;

    function new(int tenant, int flow, bit open, bit close);
      this.tenant = tenant;
      this.flow = flow;
      this.open = open;
      this.close = close;
    endfunction
  endclass

  // Expected completion record
  class imd_record;
    int tenant;
    int flow;
    int seq;
    int status;
    int alt_status = -1;  // also accepted where the grant of a block depends on timing
    int flags;
    int unrec;
    int len;
    int exact;
    int slot;
    int slot_vld;
    int old_slot;     // a migrating segment also counts on its old slot
    int old_vld;
    int seg_off;
    int opens;
    int n_reports;
    int reads;
    string piece_reads;  // the model's reads of each piece, for messages
    int blocks;       // admission charged to the tenant while the record is open
    int pieces;
    int resets;       // tenant resets before the segment
    int rgen;         // the same modulo 256, from the model
    bit skip_head;    // head counted from before a tenant reset
    int seen_written = -1;  // the record's fields once it has left
    int seen_dropped = -1;
    int seen_flags = -1;
    int seen_status = -1;
    longint last_beat;  // time of the segment's last beat and of its record
    bit alone;          // no other record outstanding at the last beat
    bit late_known;
    longint slack;      // the model's slack of the last beat against the next reset
    longint done;
    // The outcome from the root, for a refusal of the member before it that
    // the model did not predict
    int gap_reports = -1;
    int gap_reads;
    bit gap_keys[bit [87:0]];
  endclass

  // SEGMENT STREAM DRIVER
  class imd_seg_driver;
    virtual imd_tb_if vif;
    imd_scoreboard sb;  // tells a segment whether its record is the only one outstanding
    mailbox #(imd_segment) queue = new();
    int gap_pct = 20;       // idle cycle between beats
    int seg_gap_max = 4;    // idle cycles between segments
    int busy;
    int sent;
    longint tenant_bytes[64];

    function new(virtual imd_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.seg_req <= '0;
    endfunction

    task run();
      imd_segment seg;
      idle();
      forever begin
        queue.get(seg);
        busy = 1;
        if (!release_next) repeat (rand_range(0, seg_gap_max)) @(posedge vif.clk);
        while (!vif.rst_n && !release_next) @(posedge vif.clk);
        send(seg);
        busy = 0;
        sent++;
      end
    endtask

    function int pending();
      return queue.num() + busy;
    endfunction

    task send(imd_segment seg);
      int len = seg.data.size();
      int beats = len == 0 ? 1 : (len + 15) / 16;
      for (int b = 0; b < beats; b++) begin
        seg_req_t req = '0;
        int n = len - 16 * b > 16 ? 16 : len - 16 * b;
        while (chance(gap_pct)) begin
          vif.seg_req.tvalid <= 1'b0;
          @(posedge vif.clk);
        end
        req.tvalid = 1'b1;
        for (int i = 0; i < 16; i++) req.tdata[8*i+:8] = i < n ? seg.data[16*b+i] : 8'($urandom);
        req.tkeep = n <= 0 ? 16'h0 : 16'((32'h1 << n) - 1);
        if (seg.bad_keep && b == beats - 1) req.tkeep = 16'h0002;
        req.tlast = b == beats - 1;
        req.tuser.tenant = tenant_t'(seg.tenant);
        req.tuser.flow = flow_t'(seg.flow);
        req.tuser.open = seg.open;
        req.tuser.close = seg.close;
        vif.seg_req <= req;
        do begin
          @(posedge vif.clk);
          if (!vif.rst_n && !release_next) begin
            vif.seg_req.tvalid <= 1'b0;
            return;
          end
        end while (!(vif.seg_rsp.tready && vif.rst_n));
        seg.first_taken = 1;
        if (b == seg.hold_beat && seg.held) begin
          vif.seg_req.tvalid <= 1'b0;
          while (seg.held) @(posedge vif.clk);
        end
      end
      if (seg.rec != null) begin
        seg.rec.last_beat = $time;
        seg.rec.alone = sb != null && sb.pending == 1;
      end
      if (seg.tenant < 64) tenant_bytes[seg.tenant] += len;
      vif.seg_req.tvalid <= 1'b0;
    endtask
  endclass

  // APB DRIVER
  class imd_apb_driver;
    virtual imd_tb_if vif;
    semaphore lock = new(1);
    imd_scoreboard sb;  // told of every tail write
    imd_axi_slave axi;

    function new(virtual imd_tb_if vif);
      this.vif = vif;
    endfunction

    task transfer(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                  output bit slverr);
      apb_req_t req = '0;
      int waits = 0;
      lock.get();
      req.psel = 1'b1;
      req.pwrite = write;
      req.paddr = addr;
      req.pwdata = wdata;
      req.pstrb = 4'hF;
      vif.apb_req <= req;
      @(posedge vif.clk);
      req.penable = 1'b1;
      vif.apb_req <= req;
      do begin
        @(posedge vif.clk);
        if (++waits > 64) begin
          tb_error($sformatf("APB: no PREADY for address 0x%04x", addr));
          break;
        end
      end while (!vif.apb_rsp.pready);
      if (waits > 1) tb_error($sformatf("APB: %0d wait states at address 0x%04x", waits - 1, addr));
      rdata = vif.apb_rsp.prdata;
      slverr = vif.apb_rsp.pslverr;
      vif.apb_req <= '0;
      lock.put();
    endtask

    task write(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] rdata;
      bit err;
      transfer(1, addr, data, rdata, err);
      if (err != expect_err) tb_error($sformatf("APB: write 0x%04x PSLVERR %0d, expected %0d", addr, err, expect_err));
      if (!err && sb != null && addr >= RegTenantBase && addr < RegTenantBase + 16'(Tenants * RegTenantStride) &&
          7'(addr - RegTenantBase) == RegTRingTail)
        sb.tail_written(int'((addr - RegTenantBase) / RegTenantStride), int'(data[15:0]), axi.cycle);
    endtask

    task read(logic [15:0] addr, output logic [31:0] data);
      bit err;
      transfer(0, addr, 0, data, err);
      if (err) tb_error($sformatf("APB: read 0x%04x PSLVERR", addr));
    endtask

    task read_counter(int tenant, int offset, output longint value);
      logic [31:0] lo, hi;
      read(CntPage + 16'(tenant * CntStride + offset), lo);
      read(CntPage + 16'(tenant * CntStride + offset + 4), hi);
      value = {hi, lo};
    endtask

    function logic [15:0] treg(int tenant, logic [6:0] offset);
      return RegTenantBase + 16'(tenant * RegTenantStride) + 16'(offset);
    endfunction
  endclass

  // Ring write seen by the host memory
  class imd_burst;
    longint addr;
    int beats;
    bit err;
    bit [127:0] data[$];
    longint aw_cycle;
    longint aw_take;   // cycle of the AW handshake
    longint w_cycle;   // cycle the AW and every W beat had been taken
  endclass

  typedef class imd_scoreboard;

  // HOST MEMORY AXI SLAVE
  class imd_axi_slave;
    virtual imd_tb_if vif;
    imd_scoreboard sb;
    longint cycle;

    // backpressure and latency
    int aw_ready_pct = 70;
    int w_ready_pct = 70;
    int ar_ready_pct = 70;
    int r_gap_pct = 20;
    int b_lat_min = 1;
    int b_lat_max = 20;
    int r_lat_min = 2;
    int r_lat_max = 30;

    // error injection, a count of bursts inside an address window
    longint wr_err_lo, wr_err_hi;
    int wr_err_count;
    longint rd_err_lo, rd_err_hi;
    int rd_err_count;

    // stale responses presented in the first cycle after reset
    bit stale_b;
    bit stale_r;

    axi_ax_t aw_q[$];
    longint aw_cycle_q[$];
    longint aw_take_q[$];
    longint aw_valid_since = -1;  // cycle the waiting AW was raised
    axi_w_t w_q[$];
    imd_burst b_q[$];
    longint b_due[$];
    axi_ax_t ar_q[2][$];     // per read ID (0 unused by the design, kept for order checks)
    longint ar_due[2][$];
    int r_beat;
    int r_id;
    bit r_busy;
    bit r_err;
    int wr_out;
    int rd_out;
    axi_req_t req_d;
    axi_rsp_t rsp_d;
    int wr_bursts;
    int rd_bursts;
    longint b_cycles[$];  // cycles of the last ring B handshakes

    function new(virtual imd_tb_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      aw_q.delete();
      aw_cycle_q.delete();
      aw_take_q.delete();
      aw_valid_since = -1;
      w_q.delete();
      b_q.delete();
      b_due.delete();
      for (int i = 0; i < 2; i++) begin
        ar_q[i].delete();
        ar_due[i].delete();
      end
      r_busy = 0;
      wr_out = 0;
      rd_out = 0;
      req_d = '0;
      rsp_d = '0;
    endfunction

    function void check_ax(axi_ax_t ax, bit write);
      string ch = write ? "AW" : "AR";
      longint last_byte = ax.addr + 16 * (longint'(ax.len) + 1) - 1;
      if (ax.id != (write ? AxiIdRing : AxiIdImage)) tb_error($sformatf("AXI %s: ID %0d", ch, ax.id));
      if (ax.burst != 2'b01) tb_error($sformatf("AXI %s: burst type %0d", ch, ax.burst));
      if (ax.size != 3'd4) tb_error($sformatf("AXI %s: size %0d", ch, ax.size));
      if (ax.len > 15) tb_error($sformatf("AXI %s: length %0d beats", ch, ax.len + 1));
      if (ax.addr[3:0] != 0) tb_error($sformatf("AXI %s: unaligned address 0x%0x", ch, ax.addr));
      if ((ax.addr >> 12) != (last_byte >> 12)) tb_error($sformatf("AXI %s: burst at 0x%0x crosses 4 KiB", ch, ax.addr));
      if (ax.cache != 0 || ax.prot != 0) tb_error($sformatf("AXI %s: AxCACHE/AxPROT not zero", ch));
    endfunction

    // Valid and payload held until the handshake
    function void check_stable(axi_req_t req);
      if (req_d.aw_valid && !rsp_d.aw_ready && (!req.aw_valid || req.aw != req_d.aw))
        tb_error("AXI AW: request changed before AWREADY");
      if (req_d.w_valid && !rsp_d.w_ready && (!req.w_valid || req.w != req_d.w))
        tb_error("AXI W: beat changed before WREADY");
      if (req_d.ar_valid && !rsp_d.ar_ready && (!req.ar_valid || req.ar != req_d.ar))
        tb_error("AXI AR: request changed before ARREADY");
    endfunction

    function bit take_error(ref longint lo, ref longint hi, ref int count, input longint addr);
      if (count > 0 && addr >= lo && addr < hi) begin
        count--;
        return 1;
      end
      return 0;
    endfunction

    // Complete write bursts whose beats have all arrived
    function void assemble();
      while (aw_q.size() > 0 && w_q.size() >= int'(aw_q[0].len) + 1) begin
        axi_ax_t aw = aw_q.pop_front();
        imd_burst b = new();
        b.addr = aw.addr;
        b.beats = int'(aw.len) + 1;
        b.aw_cycle = aw_cycle_q.pop_front();
        b.aw_take = aw_take_q.pop_front();
        b.w_cycle = cycle;
        b.err = take_error(wr_err_lo, wr_err_hi, wr_err_count, aw.addr);
        for (int i = 0; i < b.beats; i++) begin
          axi_w_t w = w_q.pop_front();
          if (w.last != (i == b.beats - 1)) tb_error($sformatf("AXI W: WLAST %0d on beat %0d of %0d", w.last, i, b.beats));
          if (w.strb != 16'hFFFF) tb_error($sformatf("AXI W: WSTRB 0x%04x", w.strb));
          b.data.push_back(w.data);
          if (!b.err) imd_ref_host_write(aw.addr + 16 * i, w.data, w.strb);
        end
        b_q.push_back(b);
        b_due.push_back(cycle + rand_range(b_lat_min, b_lat_max));
      end
    endfunction

    task run();
      axi_rsp_t rsp;
      bit was_reset = 1;
      forever begin
        axi_req_t req;
        @(posedge vif.clk);
        cycle++;
        req = vif.axi_req;
        rsp = vif.axi_rsp;
        if (!vif.rst_n) begin
          if (check_reset_ports && cycle > 1 && (req.aw_valid || req.w_valid || req.ar_valid || req.b_ready || req.r_ready))
            tb_error("AXI: master valid or ready high in reset");
          clear();
          rsp = '0;
          if (release_next && stale_b) begin
            rsp.b_valid = 1'b1;
            rsp.b.id = AxiIdRing;
          end
          if (release_next && stale_r) begin
            rsp.r_valid = 1'b1;
            rsp.r.id = AxiIdImage;
            rsp.r.last = 1'b1;
            rsp.r.data = {4{32'hDEAD_BEEF}};
          end
          rsp_d = rsp;
          vif.axi_rsp <= rsp;
          was_reset = 1;
          continue;
        end
        check_stable(req);

        // HANDSHAKES
        // A burst counts as issued when its AWVALID rises, because the
        // master cannot take it back while AWREADY is low.
        if (req.aw_valid && aw_valid_since < 0) aw_valid_since = cycle;
        if (req.aw_valid && rsp.aw_ready) begin
          check_ax(req.aw, 1);
          aw_q.push_back(req.aw);
          aw_cycle_q.push_back(aw_valid_since);
          aw_take_q.push_back(cycle);
          aw_valid_since = -1;
          wr_out++;
          wr_bursts++;
          if (wr_out > AxiMaxWrOut) tb_error($sformatf("AXI: %0d write bursts outstanding", wr_out));
        end
        // A W beat may be taken before its AW handshake, but its AW must be presented.
        if (req.w_valid && rsp.w_ready) begin
          int beats_owed = 0;
          foreach (aw_q[i]) beats_owed += int'(aw_q[i].len) + 1;
          if (req.aw_valid && !rsp.aw_ready) beats_owed += int'(req.aw.len) + 1;
          if (w_q.size() >= beats_owed) tb_error("AXI W: beat ahead of its AW");
          w_q.push_back(req.w);
        end
        assemble();
        if (rsp.b_valid && req.b_ready) begin
          if (was_reset && stale_b) stale_b = 0;
          else begin
            imd_burst b = b_q.pop_front();
            void'(b_due.pop_front());
            b_cycles.push_back(cycle);
            if (b_cycles.size() > 64) void'(b_cycles.pop_front());
            wr_out--;
            if (sb != null) sb.ring_burst(b, cycle);
          end
        end
        if (req.ar_valid && rsp.ar_ready) begin
          check_ax(req.ar, 0);
          ar_q[req.ar.id == AxiIdImage].push_back(req.ar);
          ar_due[req.ar.id == AxiIdImage].push_back(cycle + rand_range(r_lat_min, r_lat_max));
          rd_out++;
          rd_bursts++;
          if (rd_out > AxiMaxRdOut) tb_error($sformatf("AXI: %0d read bursts outstanding", rd_out));
        end
        if (rsp.r_valid && req.r_ready) begin
          if (was_reset && stale_r) stale_r = 0;
          else if (rsp.r.last) begin
            void'(ar_q[r_id].pop_front());
            void'(ar_due[r_id].pop_front());
            r_busy = 0;
            rd_out--;
          end else r_beat++;
        end
        if (!stale_b && !stale_r) was_reset = 0;
        req_d = req;
        rsp_d = rsp;

        // NEXT OUTPUTS
        rsp.aw_ready = chance(aw_ready_pct);
        rsp.w_ready = chance(w_ready_pct);
        rsp.ar_ready = chance(ar_ready_pct);
        if (was_reset && stale_b) begin
          rsp.b_valid = 1'b1;
          rsp.b.id = AxiIdRing;
          rsp.b.resp = 2'b00;
        end else if (!(rsp.b_valid && !req.b_ready)) begin
          rsp.b_valid = b_q.size() > 0 && b_due[0] <= cycle;
          if (rsp.b_valid) begin
            rsp.b.id = AxiIdRing;
            rsp.b.resp = b_q[0].err ? 2'b10 : 2'b00;
          end
        end
        if (was_reset && stale_r) begin
          rsp.r_valid = 1'b1;
          rsp.r.id = AxiIdImage;
          rsp.r.last = 1'b1;
          rsp.r.resp = 2'b00;
          rsp.r.data = {4{32'hDEAD_BEEF}};
        end else if (!(rsp.r_valid && !req.r_ready)) begin
          rsp.r_valid = 1'b0;
          if (!r_busy) begin
            int ready_ids[$];
            for (int i = 0; i < 2; i++) if (ar_q[i].size() > 0 && ar_due[i][0] <= cycle) ready_ids.push_back(i);
            if (ready_ids.size() > 0) begin
              r_id = ready_ids[$urandom % ready_ids.size()];
              r_busy = 1;
              r_beat = 0;
              r_err = take_error(rd_err_lo, rd_err_hi, rd_err_count, ar_q[r_id][0].addr);
            end
          end
          if (r_busy && !chance(r_gap_pct)) begin
            axi_ax_t ar = ar_q[r_id][0];
            bit [127:0] data;
            imd_ref_host_read(ar.addr + 16 * r_beat, data);
            rsp.r_valid = 1'b1;
            rsp.r.id = ar.id;
            rsp.r.data = data;
            rsp.r.resp = r_err ? 2'b10 : 2'b00;
            rsp.r.last = r_beat == int'(ar.len);
          end
        end
        vif.axi_rsp <= rsp;
      end
    endtask
  endclass

  // COMPLETION SINK
  class imd_cpl_sink;
    virtual imd_tb_if vif;
    mailbox #(bit [191:0]) records = new();
    int ready_pct = 70;
    bit [127:0] beats;  // beats 0 and 1 of the record being taken
    int beat;           // beat of the next handshake
    cpl_req_t req_d;
    bit ready_d;
    bit seen_edge;     // the first edge applies the asynchronous reset
    longint cycle;     // counted as the AXI slave counts
    longint shown = -1;  // cycle beat 0 of the waiting record was first seen valid
    longint presented[$];  // the same for each record put

    function new(virtual imd_tb_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        cpl_req_t req;
        @(posedge vif.clk);
        cycle++;
        req = vif.cpl_req;
        if (!vif.rst_n) begin
          if (check_reset_ports && req.tvalid && seen_edge) tb_error("completion: TVALID high in reset");
          seen_edge = 1;
          beat = 0;
          shown = -1;
          req_d = '0;
          ready_d = 0;
          vif.cpl_rsp.tready <= release_next;
          continue;
        end
        if (req_d.tvalid && !ready_d && (!req.tvalid || req.tdata != req_d.tdata || req.tlast != req_d.tlast))
          tb_error("completion: beat changed before TREADY");
        if (req.tvalid && beat == 0 && shown < 0) shown = cycle;
        if (req.tvalid && vif.cpl_rsp.tready) begin
          if (beat < 2) begin
            if (req.tlast) tb_error($sformatf("completion: TLAST on beat %0d", beat));
            beats[64*beat+:64] = req.tdata;
            beat++;
          end else begin
            if (!req.tlast) tb_error("completion: no TLAST on beat 2");
            presented.push_back(shown);
            shown = -1;
            records.put({req.tdata, beats});
            beat = 0;
          end
        end
        req_d = req;
        ready_d = vif.cpl_rsp.tready;
        vif.cpl_rsp.tready <= chance(ready_pct);
      end
    endtask
  endclass

  // RING STATE OF ONE TENANT, as software sees it
  class imd_ring;
    longint base;
    int log2;
    int head;          // entries written, free running
    int tail;          // last tail written by software
    bit err;           // ring disabled by a write error
    longint err_cycle;
    bit trunc;
    bit disabled;      // ring_en clear
    bit drain = 1;     // software consumes entries

    function int size();
      return 1 << log2;
    endfunction
  endclass

  // Ring entry of a burst answered while a tenant reset ran or after it
  typedef struct {
    longint aw_valid;  // AWVALID rose
    longint aw_take;   // AW handshake
    longint b;         // B handshake
    bit     ok;        // the burst's own response was OKAY
    bit     failed;    // an earlier burst of the tenant had failed
  } old_entry_t;

  // Record of a segment of before a tenant reset that left while the
  // reset ran, whose check waits for the reset edge
  typedef struct {
    imd_record  r;
    cpl_beat0_t b0;
    cpl_beat1_t b1;
    cpl_beat2_t b2;
    longint     presented;
  } deferred_t;

  // SCOREBOARD
  class imd_scoreboard;
    imd_record expected[64][$];
    int exp_report[bit [87:0]];     // model reports not yet seen, value is the sequence number
    int naive_report[bit [87:0]];
    bit seen_report[bit [87:0]];
    bit [87:0] seq_keys[bit [29:0]][$];
    int seq_written[bit [29:0]];
    int seq_last_pos[bit [29:0]];
    old_entry_t seq_old[bit [29:0]][$];  // entries of bursts answered from a tenant reset on
    int key_piece[bit [87:0]];      // piece and scan-order rank of each model report
    int key_rank[bit [87:0]];
    int key_pos[bit [87:0]];        // ring position of each written report
    int resets[64];                 // tenant resets issued
    bit reset_open[64];             // between the command write and its end
    longint reset_edges[64][$];     // AXI cycle of the edge at which each reset took effect
    deferred_t deferred[64][$];     // records of before a running reset, checked at its end
    int ambiguous_issue[64];        // entries of bursts whose AW handshake met the reset edge
    int written_after_edge[64];     // entries written by a response that came after the reset edge
    int reset_records[64];          // records with FlagReset
    longint reset_dropped[64];      // reports those records count as dropped
    imd_ring old_ring[64];          // ring as it stood before the last reset
    longint credit_from[64];        // AXI cycle of the tail write that gave the current ring its credit
    bit tail_pending[64];           // a tail write during a reset command, placed at its edge
    int tail_pending_value[64];
    longint tail_pending_at[64];
    int reset_refused[64];          // tenant resets ended with CmdResetBusy
    int list_errors;
    longint partial_lists[64];      // outputs written in part
    int ok_after_err[64];           // OKAY bursts after a failed one
    imd_record rec_info[bit [29:0]];
    imd_ring ring[64];
    int records;
    int reports;
    int pending;
    int out_records[64];
    int out_blocks[64];
    int out_pieces[64];
    longint last_progress;
    longint cycle;
    longint run_from;        // cycle 0 of the design, the first after the block reset
    bit loose[64];           // admission refusals of the tenant are not predicted
    bit flow_gap[bit [19:0]];  // flows of loose tenants whose next member takes a gap
    int root_checked[64];      // members checked against the model's scan from the root
    int loose_refused[64];   // StNoBuffer records and segments without a record seen
    longint drops[64];       // dropped reports counted in records
    longint model_reports[64];
    longint model_reads[64];
    bit inexact[64];         // a malformed image made some report counts an upper bound
    longint reports_written[64];  // per tenant, summed over its records
    longint unrec[64];
    longint bytes_ok[64];
    longint status_count[64][10];

    function new();
      for (int t = 0; t < 64; t++) begin
        ring[t] = new();
        old_ring[t] = ring[t];
      end
    endfunction

    // A re-opened flow starts again at offset 0, so the open count is part of the key
    function bit [87:0] key(int tenant, int flow, int opens, int rule, int offset);
      return {6'(tenant), 14'(flow), 16'(opens), 20'(rule), 32'(offset)};
    endfunction

    // Sequence numbers restart at every tenant reset, so the key also holds
    // the resets before the segment.
    function bit [29:0] seq_key(int tenant, int seq, int gen);
      return {8'(gen), 6'(tenant), 16'(seq)};
    endfunction

    function bit [29:0] rec_key(imd_record r);
      return seq_key(r.tenant, r.seq, r.resets);
    endfunction

    // Resets of the tenant that had taken effect before the given AXI cycle
    function int gen_at(int t, longint axi_cycle);
      int n = 0;
      foreach (reset_edges[t][i]) if (reset_edges[t][i] < axi_cycle) n++;
      return n;
    endfunction

    function void clear();
      for (int t = 0; t < 64; t++) begin
        expected[t].delete();
        ring[t] = new();
        old_ring[t] = ring[t];
        reset_edges[t].delete();
        deferred[t].delete();
      end
      seq_old.delete();
      flow_gap.delete();
      root_checked = '{default: 0};
      credit_from = '{default: 0};
      tail_pending = '{default: 0};
      reset_refused = '{default: 0};
      reset_open = '{default: 0};
      ambiguous_issue = '{default: 0};
      written_after_edge = '{default: 0};
      reset_records = '{default: 0};
      reset_dropped = '{default: 0};
      exp_report.delete();
      naive_report.delete();
      seen_report.delete();
      seq_keys.delete();
      seq_written.delete();
      seq_last_pos.delete();
      key_piece.delete();
      key_rank.delete();
      key_pos.delete();
      resets = '{default: 0};
      partial_lists = '{default: 0};
      ok_after_err = '{default: 0};
      rec_info.delete();
      pending = 0;
      out_records = '{default: 0};
      out_blocks = '{default: 0};
      out_pieces = '{default: 0};
      drops = '{default: 0};
      model_reports = '{default: 0};
      model_reads = '{default: 0};
      inexact = '{default: 0};
      reports_written = '{default: 0};
      unrec = '{default: 0};
      bytes_ok = '{default: 0};
      status_count = '{default: '{default: 0}};
    endfunction

    // Expected outcome of a segment just given to the model
    function void expect_segment(imd_record r);
      int rule, offset;
      bit [29:0] sk;
      r.resets = resets[r.tenant];
      sk = rec_key(r);
      expected[r.tenant].push_back(r);
      rec_info[sk] = r;
      out_records[r.tenant]++;
      out_blocks[r.tenant] += r.blocks;
      out_pieces[r.tenant] += r.pieces;
      seq_written[sk] = 0;
      seq_last_pos[sk] = -1;
      pending++;
      // A disabled ring takes no entry, and its records are checked on
      // their counts alone, so the keys of lists of thousands are not kept.
      if (ring[r.tenant].disabled) return;
      for (int i = 0; i < r.n_reports; i++) begin
        bit [87:0] k;
        int piece, rank;
        imd_ref_report(i, rule, offset);
        imd_ref_report_order(i, piece, rank);
        k = key(r.tenant, r.flow, r.opens, rule, offset);
        if (exp_report.exists(k)) tb_error($sformatf("model: report tenant %0d flow %0d rule %0d offset %0d twice", r.tenant, r.flow, rule, offset));
        exp_report[k] = r.seq;
        key_piece[k] = piece;
        key_rank[k] = rank;
        seq_keys[sk].push_back(k);
      end
      for (int i = 0; i < imd_ref_naive_count(); i++) begin
        imd_ref_naive_report(i, rule, offset);
        naive_report[key(r.tenant, r.flow, r.opens, rule, offset)] = r.seq;
      end
    endfunction

    function int ring_of(longint addr);
      for (int t = 0; t < Tenants; t++)
        if (ring[t].log2 != 0 && addr >= ring[t].base && addr < ring[t].base + 16 * ring[t].size()) return t;
      return -1;
    endfunction

    // A ring burst acknowledged by the host memory. A burst raised before a
    // tenant reset took effect belongs to the ring as it was before that
    // reset. Once the reset has begun, its entries are kept with their
    // cycles, and the records they belong to are judged at the reset edge.
    function void ring_burst(imd_burst b, longint now);
      int t = ring_of(b.addr);
      int gen;
      imd_ring rg;
      if (t < 0) begin
        tb_error($sformatf("ring: write to 0x%0x outside every ring", b.addr));
        return;
      end
      gen = gen_at(t, b.aw_cycle);
      last_progress = now;
      // A burst that the report path committed before the reset may raise
      // AWVALID after it. It is taken for one of before the reset when it
      // starts at the old ring's next position with a report of before.
      if (gen > 0 && gen == resets[t] && old_content(t, b.data[0], gen) &&
          (old_ring[t].err || b.addr == old_ring[t].base + 16 * (old_ring[t].head % old_ring[t].size())))
        gen--;
      if (gen < resets[t]) begin
        old_burst(t, b, now, gen);
        return;
      end
      rg = ring[t];
      if (rg.disabled) tb_error($sformatf("ring: tenant %0d written while its ring is disabled", t));
      if (rg.err && b.aw_cycle > rg.err_cycle)
        tb_error($sformatf("ring: tenant %0d written %0d cycles after its ring error", t, b.aw_cycle - rg.err_cycle));
      // From the first failed burst on, the head stays put and every entry,
      // of a failed burst or of a later one with OKAY, counts as dropped.
      if (b.err && !rg.err) rg.err_cycle = now;
      if (rg.err && !b.err) ok_after_err[t]++;
      if (b.err) rg.err = 1;
      if (rg.err) return;
      for (int i = 0; i < b.beats; i++) begin
        longint want = rg.base + 16 * (rg.head % rg.size());
        bit [127:0] e = b.data[i];
        if (b.addr + 16 * i != want)
          tb_error($sformatf("ring: tenant %0d entry %0d written at 0x%0x, head position is 0x%0x", t, rg.head, b.addr + 16 * i, want));
        if (((rg.head - rg.tail) & 32'hFFFF) >= rg.size())
          tb_error($sformatf("ring: tenant %0d entry %0d written without credit (tail %0d, size %0d)", t, rg.head, rg.tail, rg.size()));
        if (imd_model_ring_credit(t, rg.head) <= 0)
          tb_error($sformatf("ring: tenant %0d entry %0d written while the model gives the ring no credit (%s)", t, rg.head,
                             imd_model_ring_held(t) ? "held since a tenant reset" : "full"));
        if (b.aw_cycle < credit_from[t])
          tb_error($sformatf("ring: tenant %0d entry %0d raised in cycle %0d, before %s gave credit", t, rg.head, b.aw_cycle,
                             credit_from[t] > cycle ? "the tail write after the reset" :
                             $sformatf("the tail write of cycle %0d", credit_from[t])));
        ring_entry(t, e, rg.head, gen, 0, '{default: 0});
        rg.head++;
      end
    endfunction

    // A burst of before a reset answered after the reset began. Its
    // positions follow the ring of before the reset up to a failed burst.
    function void old_burst(int t, imd_burst b, longint now, int gen);
      imd_ring rg = old_ring[t];
      old_entry_t info;
      info.aw_valid = b.aw_cycle;
      info.aw_take = b.aw_take;
      info.b = now;
      info.ok = !b.err;
      info.failed = rg.err;
      if (b.err && !rg.err) rg.err_cycle = now;
      for (int i = 0; i < b.beats; i++) begin
        int pos = rg.head + i;
        if (!rg.err && b.addr + 16 * i != rg.base + 16 * (pos % rg.size()))
          tb_error($sformatf("ring: tenant %0d entry %0d of before reset %0d written at 0x%0x, head position is 0x%0x", t,
                             pos, gen + 1, b.addr + 16 * i, rg.base + 16 * (pos % rg.size())));
        if (!rg.err && ((pos - rg.tail) & 32'hFFFF) >= rg.size())
          tb_error($sformatf("ring: tenant %0d entry %0d of before reset %0d written without credit (tail %0d, size %0d)", t,
                             pos, gen + 1, rg.tail, rg.size()));
        ring_entry(t, b.data[i], pos, gen, 1, info);
      end
      if (!rg.err && !b.err) rg.head += b.beats;
      if (b.err) rg.err = 1;
    endfunction

    // The entry is a report of a segment of the generation before gen
    // The report key holds no generation, so the segment's flow must match.
    function bit old_content(int t, bit [127:0] e, int gen);
      bit [29:0] sk = seq_key(t, int'(e[111:96]), gen - 1);
      if (!rec_info.exists(sk) || rec_info[sk].flow != int'(e[45:32])) return 0;
      // A segment whose record has left has no report left to write.
      if (rec_info[sk].seen_written >= 0) return 0;
      return exp_report.exists(key(t, int'(e[45:32]), rec_info[sk].opens, int'(e[19:0]), int'(e[95:64])));
    endfunction

    // A report of a segment from before a tenant reset, found in a burst of
    // a later generation
    function bit stale_entry(int t, int gen, int flow, int rule, int offset, int seq, int pos);
      for (int g = gen - 1; g >= 0; g--) begin
        bit [29:0] sk = seq_key(t, seq, g);
        bit [87:0] k;
        if (!rec_info.exists(sk) || rec_info[sk].flow != flow) continue;
        k = key(t, flow, rec_info[sk].opens, rule, offset);
        if (!exp_report.exists(k) && !naive_report.exists(k)) continue;
        tb_error($sformatf("ring: tenant %0d entry %0d, rule %0d offset %0d seq %0d of a segment of before tenant reset %0d, in a burst raised after that reset took effect",
                           t, pos, rule, offset, seq, g + 1));
        forget(k);
        return 1;
      end
      return 0;
    endfunction

    function void ring_entry(int t, bit [127:0] e, int pos, int gen, bit old, old_entry_t info);
      int rule = int'(e[19:0]);
      int flow = int'(e[45:32]);
      int offset = int'(e[95:64]);
      int seq = int'(e[111:96]);
      bit [29:0] sk = seq_key(t, seq, gen);
      int opens = rec_info.exists(sk) ? rec_info[sk].opens : -1;
      bit [87:0] k = key(t, flow, opens, rule, offset);
      reports++;
      if (e[31:20] != 0 || e[63:46] != 0 || e[127:112] != 0)
        tb_error($sformatf("ring: tenant %0d entry %0d has reserved bits set", t, pos));
      if (gen > 0 && !exp_report.exists(k) && stale_entry(t, gen, flow, rule, offset, seq, pos)) return;
      if (seen_report.exists(k)) begin
        tb_error($sformatf("invariant: tenant %0d flow %0d rule %0d offset %0d reported twice", t, flow, rule, offset));
        return;
      end
      seen_report[k] = 1;
      // a malformed image may report what its damaged lines say
      if (!naive_report.exists(k) && !(rec_info.exists(sk) && !rec_info[sk].exact))
        tb_error($sformatf("naive: tenant %0d flow %0d rule %0d offset %0d seq %0d is not a match of the stream", t, flow, rule, offset, seq));
      if (!exp_report.exists(k)) begin
        tb_error($sformatf("ring: unexpected report tenant %0d flow %0d rule %0d offset %0d seq %0d", t, flow, rule, offset, seq));
        return;
      end
      if (exp_report[k] != seq)
        tb_error($sformatf("ring: report tenant %0d flow %0d rule %0d offset %0d carries seq %0d, expected %0d", t, flow, rule, offset, seq, exp_report[k]));
      exp_report.delete(k);
      if (rec_info.exists(sk)) begin
        imd_record r = rec_info[sk];
        imd_tb_cover_pkg::note_report(t, seq, rule, offset, r.seg_off);
        // arrival order: the report lies inside its own segment's bytes of the flow
        if (r.flow != flow || int'(32'(offset - r.seg_off)) < 0 || 32'(offset - r.seg_off) >= r.len)
          tb_error($sformatf("order: report offset %0d of seq %0d lies outside its segment [%0d, %0d) of flow %0d",
                             offset, seq, r.seg_off, r.seg_off + r.len, r.flow));
        if (old) seq_old[sk].push_back(info);
        else seq_written[sk]++;
        seq_last_pos[sk] = pos;
        key_pos[k] = pos;
      end
    endfunction

    // A chain member that the model scanned and the design refused makes a
    // gap, and its record carries no FlagGap of its own.
    function void refused_member(imd_record r);
      if (r.status != StOk || r.flags & (1 << FlagOpen | 1 << FlagClose)) return;
      flow_gap[{6'(r.tenant), 14'(r.flow)}] = 1;
      r.flags &= ~(1 << FlagGap);
    endfunction

    // The member after such a refusal, scanned from the root
    function void gap_member(imd_record r, bit [29:0] sk, string id);
      bit [87:0] kept[$];
      if (r.flags & (1 << FlagGap)) return;
      if (r.gap_reports < 0) begin
        tb_error($sformatf("record %s: a gap came before it, and the model has no scan of it from the root", id));
        return;
      end
      root_checked[r.tenant]++;
      r.flags |= 1 << FlagGap;
      r.n_reports = r.gap_reports;
      r.reads = r.gap_reads;
      foreach (seq_keys[sk][i]) begin
        bit [87:0] k = seq_keys[sk][i];
        if (r.gap_keys.exists(k)) kept.push_back(k);
        else begin
          if (key_pos.exists(k))
            tb_error($sformatf("record %s: rule %0d at offset %0d written, though it spans the gap", id, k[51:32], k[31:0]));
          forget(k);
        end
      end
      seq_keys[sk] = kept;
    endfunction

    // An expected segment that the design refused for lack of room
    function void discard(imd_record r);
      bit [29:0] sk = rec_key(r);
      foreach (seq_keys[sk][i]) forget(seq_keys[sk][i]);
      seq_keys.delete(sk);
      pending--;
      out_records[r.tenant]--;
      out_blocks[r.tenant] -= r.blocks;
      out_pieces[r.tenant] -= r.pieces;
      loose_refused[r.tenant]++;
      refused_member(r);
      imd_model_record_left(r.tenant, r.rgen);
      imd_model_retire(r.tenant, r.slot, r.slot_vld, r.old_slot, r.old_vld);
    endfunction

    // A completion record from the stream
    function void record(bit [191:0] raw, longint now, longint presented, output imd_record r);
      cpl_beat0_t b0 = raw[63:0];
      cpl_beat1_t b1 = raw[127:64];
      cpl_beat2_t b2 = raw[191:128];
      int t = int'(b0.tenant);
      bit [29:0] sk;
      string id;
      r = null;
      records++;
      last_progress = now;
      id = $sformatf("tenant %0d seq %0d flow %0d", t, b0.seq, b0.flow);
      if (b0.rsvd0 != 0 || b0.rsvd1 != 0 || b2.rsvd != 0) tb_error($sformatf("record %s: reserved bits set", id));
      if (t >= Tenants || expected[t].size() == 0) begin
        tb_error($sformatf("record %s: not expected (status %0d)", id, b0.status));
        return;
      end
      // Segments of a loose tenant may be refused without a record, so
      // the record's unrec count tells how many were skipped.
      if (loose[t]) begin
        int skipped = 0;
        while (expected[t].size() > 1 && int'(b0.seq) != expected[t][0].seq) begin
          discard(expected[t].pop_front());
          skipped++;
        end
        if (int'(b0.unrec) != skipped)
          tb_error($sformatf("record %s: unrec %0d, %0d segments skipped since the last record", id, b0.unrec, skipped));
      end
      r = expected[t].pop_front();
      imd_model_record_left(t, r.rgen);
      r.done = $time;
      r.seen_written = int'(b1.n_reports);
      r.seen_dropped = int'(b1.n_drops);
      r.seen_flags = int'(b0.flags);
      r.seen_status = int'(b0.status);
      sk = rec_key(r);
      if (loose[t]) begin
        r.unrec = int'(b0.unrec);
        if (int'(b0.status) == StNoBuffer && r.status == StOk) begin
          refused_member(r);
          r.status = StNoBuffer;
          r.n_reports = 0;
          r.reads = 0;
          loose_refused[t]++;
          foreach (seq_keys[sk][i]) forget(seq_keys[sk][i]);
          seq_keys[sk].delete();
        end else if (int'(b0.status) == StOk && flow_gap.exists({6'(t), 14'(r.flow)})) begin
          flow_gap.delete({6'(t), 14'(r.flow)});
          gap_member(r, sk, id);
        end
      end
      pending--;
      out_records[t]--;
      out_blocks[t] -= r.blocks;
      out_pieces[t] -= r.pieces;
      if (verbose)
        $display("[%0t] record %s status %0d flags 0x%02x len %0d reports %0d drops %0d head %0d", $time, id,
                 b0.status, b0.flags, b2.len, b1.n_reports, b1.n_drops, b2.head);
      if (int'(b0.seq) != r.seq) begin
        tb_error($sformatf("record %s: out of order, expected seq %0d", id, r.seq));
        return;
      end

      // A record of a segment of before a reset that is still running is
      // judged once the reset edge is known, because the edge can change
      // its status.
      if (r.resets != resets[t] && reset_open[t]) begin
        deferred_t d;
        d.r = r;
        d.b0 = b0;
        d.b1 = b1;
        d.b2 = b2;
        d.presented = presented;
        deferred[t].push_back(d);
        return;
      end
      record_check(r, b0, b1, b2, presented);
    endfunction

    // Fields of a record that depend on its reports, and the reset rule. A
    // record of a segment of before a reset carries FlagReset exactly when
    // its beat 0 was first presented after the reset edge. Its written
    // count then holds the reports of ring bursts issued before the edge
    // and counted as written, and the rest are dropped.
    function void record_check(imd_record r, cpl_beat0_t b0, cpl_beat1_t b1, cpl_beat2_t b2, longint presented);
      int t = r.tenant;
      bit [29:0] sk = rec_key(r);
      bit stale = r.resets != resets[t];
      bit flagged = b0.flags[FlagResetBit];
      bit after_edge = 0;
      longint reset_at = -1;
      int written = seq_written[sk];
      int issued = 0;      // counted written, AW handshake before the reset_at
      int undecided = 0;   // counted written, AWVALID before the reset_at and its handshake at it or after
      imd_ring rg = stale ? old_ring[t] : ring[t];
      string id = $sformatf("tenant %0d seq %0d flow %0d", t, b0.seq, b0.flow);

      if (stale) late_segment(r, int'(b0.status), b0.flags[FlagResetBit]);
      field_check(r, b0, b2, id);
      if (stale) begin
        reset_at = reset_edges[t][r.resets];
        after_edge = presented > reset_at;
        foreach (seq_old[sk][i]) begin
          old_entry_t e = seq_old[sk][i];
          bit counted = e.b <= reset_at ? e.ok && !e.failed : e.ok;
          if (!counted) continue;
          if (e.b > reset_at) written_after_edge[t]++;
          if (!after_edge) begin
            if (e.b > presented) tb_error($sformatf("record %s: presented in cycle %0d before its entry answered in cycle %0d", id, presented, e.b));
            written++;
          end else if (e.aw_take < reset_at) issued++;
          else begin
            undecided++;
            ambiguous_issue[t]++;
          end
        end
      end
      if (flagged && !stale)
        tb_error($sformatf("record %s: FlagReset on a segment of after the last tenant reset", id));
      if (stale && flagged != after_edge)
        tb_error($sformatf("record %s: FlagReset %0d, beat 0 first presented in cycle %0d and the reset edge in cycle %0d",
                           id, flagged, presented, reset_at));

      drops[t] += b1.n_drops;
      reports_written[t] += b1.n_reports;
      unrec[t] += b0.unrec;
      if (b0.status < 10) status_count[t][b0.status]++;
      if (b0.status == StOk) bytes_ok[t] += b2.len;
      if (r.exact) model_reports[t] += r.n_reports;
      else inexact[t] = 1;
      model_reads[t] += r.reads;
      if (stale && after_edge) reset_record(r, b0, b1, b2, sk, id, written + issued, undecided);
      else normal_record(r, b0, b1, b2, sk, id, written, rg, stale);

      // reports of the segment that the design dropped legitimately
      foreach (seq_keys[sk][i]) begin
        bit [87:0] k = seq_keys[sk][i];
        if (exp_report.exists(k)) begin
          if (r.exact && !rg.err && !rg.disabled && !rg.trunc && !(stale && after_edge))
            tb_error($sformatf("record %s: left before report rule %0d offset %0d was written", id, k[51:32], k[31:0]));
        end
        forget(k);
      end
      seq_keys.delete(sk);
      imd_model_retire(t, r.slot, r.slot_vld, r.old_slot, r.old_vld);
    endfunction

    function void field_check(imd_record r, cpl_beat0_t b0, cpl_beat2_t b2, string id);
      if (int'(b0.flow) != r.flow) tb_error($sformatf("record %s: flow, expected %0d", id, r.flow));
      if (int'(b0.status) != r.status && int'(b0.status) != r.alt_status)
        tb_error($sformatf("record %s: status %0d, expected %0d%s", id, b0.status, r.status,
                           r.alt_status >= 0 ? $sformatf(" or %0d", r.alt_status) : ""));
      if (int'(b2.len) != r.len) tb_error($sformatf("record %s: length %0d, expected %0d", id, b2.len, r.len));
      if (int'(b0.unrec) != r.unrec) tb_error($sformatf("record %s: unrec %0d, expected %0d", id, b0.unrec, r.unrec));
      if ((b0.flags & FlagsPredicted) != r.flags)
        tb_error($sformatf("record %s: flags 0x%02x, expected open/close/gap/migrate 0x%02x", id, b0.flags, r.flags));
      if (b0.flags[7]) tb_error($sformatf("record %s: reserved flags 0x%02x", id, b0.flags));
    endfunction

    // The flow store takes a segment's header after its last beat, and a
    // reset that took effect before then has closed the segment's flow.
    // Other segments in flight can delay the header by a time that is not
    // specified, so for a record with FlagReset the status that the design
    // gives then decides between the model's two. The model learns of a
    // flow that the segment opens again only here, so a test sends nothing
    // more on that flow before the record has left.
    function void late_segment(imd_record r, int seen_status, bit flagged);
      int t = r.tenant;
      int status = r.status;
      int flags = r.flags;
      int header;
      bit [29:0] sk = rec_key(r);
      longint last = (r.last_beat + 5) / 10 - run_from;  // edge n comes at 10 n - 5
      longint reset;
      if (r.late_known || r.resets >= reset_edges[t].size()) return;
      reset = reset_edges[t][r.resets] - run_from;
      r.late_known = 1;
      r.slack = imd_model_late_slack(last, r.len, reset);
      header = imd_model_late_header(last, r.len, reset, int'(r.alone));
      if (header == 0 || (header < 0 && (!flagged || r.flags[FlagOpen] || seen_status != StNotOpen))) return;
      status = imd_model_late_segment(t, r.flow, r.opens, r.status, flags);
      if (status == r.status) return;
      r.status = status;
      r.flags = flags;
      r.n_reports = 0;
      r.reads = 0;
      r.exact = 1;
      foreach (seq_keys[sk][i]) forget(seq_keys[sk][i]);
      seq_keys[sk].delete();
    endfunction

    function void normal_record(imd_record r, cpl_beat0_t b0, cpl_beat1_t b1, cpl_beat2_t b2, bit [29:0] sk, string id, int written,
                                imd_ring rg, bit stale);
      int model_total = r.n_reports;
      int head_gap, acked_gap;
      if (int'(b1.n_reports) != written)
        tb_error($sformatf("record %s: %0d reports and %0d drops counted, %0d written to the ring before the record, model %0d",
                           id, b1.n_reports, b1.n_drops, written, r.n_reports));
      if (!r.exact) begin
        if (written > model_total) tb_error($sformatf("record %s: %0d reports written, model allows %0d", id, written, model_total));
      end else if (rg.err || rg.disabled) begin
        if (int'(b1.n_reports) + int'(b1.n_drops) != model_total)
          tb_error($sformatf("record %s: %0d written + %0d dropped, model %0d", id, b1.n_reports, b1.n_drops, model_total));
        if (rg.err && written < model_total && !b0.flags[FlagRingErr])
          tb_error($sformatf("record %s: %0d of %0d reports lost to a ring error without FlagRingErr", id, model_total - written, model_total));
      end else if (rg.trunc) begin
        if (int'(b1.n_reports) + int'(b1.n_drops) != model_total)
          tb_error($sformatf("record %s: %0d written + %0d dropped, model %0d", id, b1.n_reports, b1.n_drops, model_total));
        if (b0.flags[FlagTrunc] != (b1.n_drops != 0)) tb_error($sformatf("record %s: FlagTrunc %0d with %0d drops", id, b0.flags[FlagTrunc], b1.n_drops));
      end else begin
        if (int'(b1.n_reports) != model_total) tb_error($sformatf("record %s: %0d reports, model %0d", id, b1.n_reports, model_total));
        if (b1.n_drops != 0) tb_error($sformatf("record %s: %0d drops in stall mode", id, b1.n_drops));
        if (b0.flags[FlagTrunc] || b0.flags[FlagRingErr]) tb_error($sformatf("record %s: flags 0x%02x", id, b0.flags));
      end
      if (b0.flags[FlagRingErr] && !rg.err) tb_error($sformatf("record %s: FlagRingErr without a ring error", id));
      if (r.exact && !rg.err && !stale) list_check(sk, id);

      // head covers the segment's entries and no more than were written
      if (!rg.err && !rg.disabled && !r.skip_head) begin
        head_gap = int'(signed'(16'(b2.head - 16'(seq_last_pos[sk] + 1))));
        acked_gap = int'(signed'(16'(16'(rg.head) - b2.head)));
        if (written > 0 && head_gap < 0)
          tb_error($sformatf("record %s: head %0d before its last entry %0d", id, b2.head, seq_last_pos[sk]));
        if (acked_gap < 0) tb_error($sformatf("record %s: head %0d ahead of the %0d entries written", id, b2.head, rg.head));
      end
    endfunction

    // Record with FlagReset: written are the reports of bursts issued before
    // the edge, and those of a burst whose AW handshake came at the edge or
    // after it may be counted either way.
    function void reset_record(imd_record r, cpl_beat0_t b0, cpl_beat1_t b1, cpl_beat2_t b2, bit [29:0] sk, string id, int issued,
                               int undecided);
      int t = r.tenant;
      int dropped;
      int flag = imd_model_reset_record(t, r.rgen, r.n_reports, int'(b1.n_reports), dropped);
      reset_records[t]++;
      reset_dropped[t] += b1.n_drops;
      if (flag != (1 << FlagResetBit))
        tb_error($sformatf("record %s: FlagReset, but the model has no reset after generation %0d", id, r.rgen));
      if (int'(b1.n_reports) < issued || int'(b1.n_reports) > issued + undecided)
        tb_error($sformatf("record %s: FlagReset with %0d reports written, %0d went out in bursts issued before the reset edge%s",
                           id, b1.n_reports, issued,
                           undecided ? $sformatf(" and %0d in bursts raised before it and taken at it or after", undecided) : ""));
      if (r.exact && int'(b1.n_drops) != dropped)
        tb_error($sformatf("record %s: FlagReset with %0d written and %0d dropped, the model has %0d reports, so %0d dropped",
                           id, b1.n_reports, b1.n_drops, r.n_reports, dropped));
      if (!r.exact && int'(b1.n_reports) + int'(b1.n_drops) > r.n_reports)
        tb_error($sformatf("record %s: FlagReset with %0d written and %0d dropped, the model allows %0d", id, b1.n_reports,
                           b1.n_drops, r.n_reports));
      if (b2.head != 0) tb_error($sformatf("record %s: FlagReset with head %0d, not 0", id, b2.head));
      if (b0.flags[FlagRingErr]) tb_error($sformatf("record %s: FlagReset with FlagRingErr", id));
      if (b0.flags[FlagTrunc] && !old_ring[t].trunc)
        tb_error($sformatf("record %s: FlagTrunc on a stall-mode tenant's record dropped by a reset", id));
      if (r.exact && !old_ring[t].err && !old_ring[t].trunc && !old_ring[t].disabled) piece_prefix_check(sk, id);
    endfunction

    function void forget(bit [87:0] k);
      exp_report.delete(k);
      key_piece.delete(k);
      key_rank.delete(k);
      key_pos.delete(k);
    endfunction

    function void list_error(string text);
      if (list_errors < 8) tb_error(text);
      list_errors++;
    endfunction

    // The written reports of one piece are in scan order in the ring, and
    // those of one output (one end offset of a piece) are a prefix of its
    // list, whatever a hold dropped.
    function void list_check(bit [29:0] sk, string id);
      bit [87:0] keys[$] = seq_keys[sk];
      int last_pos[int];
      bit dropped[bit [63:0]];
      int written_n[bit [63:0]];
      keys.sort() with (key_rank[item]);
      foreach (keys[i]) begin
        bit [87:0] k = keys[i];
        int piece = key_piece[k];
        bit [63:0] output_id = {32'(piece), k[31:0]};
        if (!written_n.exists(output_id)) written_n[output_id] = 0;
        if (!key_pos.exists(k)) begin
          dropped[output_id] = 1;
          continue;
        end
        written_n[output_id]++;
        if (dropped.exists(output_id))
          list_error($sformatf("record %s: rule %0d at offset %0d written after an earlier report of its list was dropped",
                               id, k[51:32], k[31:0]));
        if (last_pos.exists(piece) && key_pos[k] <= last_pos[piece])
          list_error($sformatf("record %s: rule %0d at offset %0d of piece %0d at ring entry %0d, before entry %0d of an earlier report",
                               id, k[51:32], k[31:0], piece, key_pos[k], last_pos[piece]));
        last_pos[piece] = key_pos[k];
      end
      foreach (written_n[o]) if (written_n[o] > 0 && dropped.exists(o)) partial_lists[sk[21:16]]++;
    endfunction

    // In stall mode a reset cuts each piece in scan order: the reports
    // that reached the ring are the first ones of the piece.
    function void piece_prefix_check(bit [29:0] sk, string id);
      bit [87:0] keys[$] = seq_keys[sk];
      bit cut[int];
      keys.sort() with (key_rank[item]);
      foreach (keys[i]) begin
        bit [87:0] k = keys[i];
        int piece = key_piece[k];
        if (!key_pos.exists(k)) cut[piece] = 1;
        else if (cut.exists(piece))
          list_error($sformatf("record %s: rule %0d at offset %0d of piece %0d written after an earlier report of the piece was dropped by the reset",
                               id, k[51:32], k[31:0], piece));
      end
    endfunction

    // A tenant reset from the command write on, with the model's result.
    // The ring starts again from head 0 and has no credit until the next
    // tail write, and bursts raised before the reset edge are checked
    // against the ring as it was. A refused reset changes nothing.
    function int reset_begin(int t);
      imd_ring fresh = new();
      int result = imd_model_reset_tenant(t);
      if (result != CmdOk) begin
        reset_refused[t]++;
        return result;
      end
      fresh.base = ring[t].base;
      fresh.log2 = ring[t].log2;
      fresh.trunc = ring[t].trunc;
      fresh.disabled = ring[t].disabled;
      fresh.drain = ring[t].drain;
      old_ring[t] = ring[t];
      ring[t] = fresh;
      resets[t]++;
      reset_open[t] = 1;
      credit_from[t] = 64'h7FFF_FFFF_FFFF_FFFF;
      return result;
    endfunction

    // A write access to RegTRingTail ends the hold of the ring after a
    // reset. One that completes while a reset command runs is placed once
    // the edge is known, because a write up to the edge's cycle does not.
    function void tail_written(int t, int value, longint at);
      if (t >= Tenants) return;
      if (reset_open[t]) begin
        tail_pending[t] = 1;
        tail_pending_value[t] = value;
        tail_pending_at[t] = at;
        return;
      end
      imd_model_tail_write(t, value);
      if (credit_from[t] > at) credit_from[t] = at;
    endfunction

    // The edge at which the reset took effect, in AXI cycles
    function void reset_end(int t, longint reset_at);
      reset_open[t] = 0;
      reset_edges[t].push_back(reset_at);
      if (tail_pending[t]) begin
        tail_pending[t] = 0;
        if (tail_pending_at[t] > reset_at) tail_written(t, tail_pending_value[t], tail_pending_at[t]);
        else imd_model_tail_value(t, tail_pending_value[t]);
      end
      while (deferred[t].size() > 0) begin
        deferred_t d = deferred[t].pop_front();
        record_check(d.r, d.b0, d.b1, d.b2, d.presented);
      end
    endfunction

    function void final_check();
      int shown = 0;
      for (int t = 0; t < Tenants; t++)
        if (expected[t].size() > 0)
          tb_error($sformatf("end: tenant %0d has %0d records outstanding, first seq %0d", t, expected[t].size(), expected[t][0].seq));
      foreach (exp_report[k]) begin
        if (shown++ < 8)
          tb_error($sformatf("end: report tenant %0d flow %0d rule %0d offset %0d never written", k[87:82], k[81:68], k[51:32], k[31:0]));
      end
    endfunction
  endclass

  // TENANT SETTINGS
  class imd_tenant_cfg;
    bit enable = 1;
    bit trunc = 0;
    bit ring_en = 1;
    int ring_log2 = 6;
    int ctx_min = 2;
    int ctx_max = 8;
    int blk_floor = 24;
    int blk_cap = 88;
    int rec_floor = 16;
    int rec_cap = 64;
    int piece_floor = 16;
    int piece_cap = 64;
    int flow_max = 256;
    int read_quantum = 256;
    int rpt_quantum = 16;
  endclass

  // ENVIRONMENT
  class imd_env;
    virtual imd_tb_if vif;
    imd_seg_driver seg;
    imd_apb_driver apb;
    imd_axi_slave axi;
    imd_cpl_sink cpl;
    imd_scoreboard sb;
    longint cycle;
    longint watchdog_cycles = 50000;
    longint max_cycles = 5000000;
    int drain_delay_max = 200;
    int set_lines[64];
    int blk_shared = ImdCfg.NumBlocks / 4;
    bit throttle = 1;  // keep every tenant within its floors, so no refusal depends on timing
    bit held_by_release;  // blocks and pieces count as held until the design returns them
    longint blk_sent[64];
    longint piece_sent[64];
    longint throttle_cycles[64];
    int blk_budget[64];
    int blk_cap[64] = '{default: -1};
    int rec_budget[64];
    int piece_budget[64];
    int rec_shared = ImdCfg.NumRecords / 2;
    int piece_shared = ImdCfg.NumPieces / 2;
    bit check_rm_reads = 1;
    bit paths = $test$plusargs("PATHS");  // pattern sets with path-compressed nodes
    longint reset_lead = -1;  // AXI cycles from the command write to the reset edge
    bit b_at_reset_edge;      // answer the oldest waiting burst in the reset edge's cycle
    int loads_ok[64];
    int loads_err[64];

    function new(virtual imd_tb_if vif);
      this.vif = vif;
      seg = new(vif);
      apb = new(vif);
      axi = new(vif);
      cpl = new(vif);
      sb = new();
      axi.sb = sb;
      apb.sb = sb;
      seg.sb = sb;
      apb.axi = axi;
    endfunction

    // Reset is asserted ahead of the first clock edge, so the asynchronous
    // reset has taken effect when the first edge comes.
    task start();
      #2;
      vif.rst_n = 1'b0;
      vif.apb_req <= '0;
      imd_ref_init(Tenants, ImdCfg.NumFlows, ImdCfg.NumRecords, RmLines, SegLimit);
      imd_model_epoch_width(TbCfg.EpochW);
      fork
        seg.run();
        axi.run();
        cpl.run();
        clock();
        scoreboard();
        software();
      join_none
    endtask

    task clock();
      forever begin
        @(posedge vif.clk);
        cycle++;
        sb.cycle = cycle;
        if (!vif.rst_n) sb.run_from = cycle + 1;
        if (check_reset_ports && !vif.rst_n && cycle > 1) begin
          if (vif.seg_rsp.tready) tb_error("reset: TREADY high in reset");
          if (vif.apb_rsp.pready) tb_error("reset: PREADY high in reset");
        end
        if (cycle > max_cycles) begin
          tb_error($sformatf("watchdog: %0d cycles", cycle));
          finish();
        end
        if (sb.pending > 0 && cycle - sb.last_progress > watchdog_cycles) begin
          tb_error($sformatf("watchdog: no record or report for %0d cycles with %0d records outstanding",
                             watchdog_cycles, sb.pending));
          finish();
        end
        if (sb.pending == 0) sb.last_progress = cycle;
      end
    endtask

    task scoreboard();
      bit [191:0] raw;
      imd_record r;
      forever begin
        cpl.records.get(raw);
        sb.record(raw, cycle, cpl.presented.pop_front(), r);
      end
    endtask

    // Software consumes ring entries and returns credits
    task software();
      forever begin
        repeat (rand_range(20, drain_delay_max)) @(posedge vif.clk);
        if (!vif.rst_n) continue;
        for (int t = 0; t < Tenants; t++) begin
          imd_ring rg = sb.ring[t];
          if (rg.log2 != 0 && rg.drain && rg.tail != rg.head) begin
            int head = rg.head;
            apb.write(apb.treg(t, RegTRingTail), 32'(head & 16'hFFFF));
            rg.tail = head;
          end
        end
      end
    endtask

    // RESET AND CONFIGURATION
    task reset(int cycles = 10);
      vif.rst_n <= 1'b0;
      reset_release(cycles);
    endtask

    // Reset in mid-traffic: everything in flight is lost, the model restarts
    task reset_assert();
      imd_segment s;
      bit [191:0] raw;
      vif.rst_n <= 1'b0;
      while (seg.queue.try_get(s)) ;
      while (cpl.records.try_get(raw)) ;
      cpl.presented.delete();
      sb.clear();
      imd_ref_init(Tenants, ImdCfg.NumFlows, ImdCfg.NumRecords, RmLines, SegLimit);
      imd_model_epoch_width(TbCfg.EpochW);
      @(posedge vif.clk);
      for (int t = 0; t < 64; t++) region_vld[t] = '{0, 0};
    endtask

    // Ports see release_next at the release edge and act in the cycle after it.
    task reset_release(int cycles = 10);
      repeat (cycles - 1) @(posedge vif.clk);
      @(negedge vif.clk);
      release_next = 1;
      @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
      release_next = 0;
    endtask

    task wait_init();
      logic [31:0] data;
      int polls = 0;
      do begin
        apb.read(RegStatus, data);
        if (++polls > 20000) begin
          tb_error("init: RegStatus never shows initialization done");
          finish();
        end
      end while (!data[0]);
    endtask

    task global_setup();
      apb.write(RegBlkShared, blk_shared);
      apb.write(RegRecShared, rec_shared);
      apb.write(RegPieceShared, piece_shared);
      apb.write(RegCtrl, 32'h1);
      imd_model_global(1, rec_shared);
    endtask

    task tenant_setup(int t, imd_tenant_cfg c);
      imd_ring rg = sb.ring[t];
      longint ring_base = RingHostBase + 64'(t) * 64'h10_0000;
      apb.write(apb.treg(t, RegTReadQuantum), c.read_quantum);
      apb.write(apb.treg(t, RegTRptQuantum), c.rpt_quantum);
      apb.write(apb.treg(t, RegTCtxLimits), {16'h0, 8'(c.ctx_max), 8'(c.ctx_min)});
      apb.write(apb.treg(t, RegTBlkLimits), {5'h0, 11'(c.blk_cap), 5'h0, 11'(c.blk_floor)});
      apb.write(apb.treg(t, RegTRecLimits), {5'h0, 11'(c.rec_cap), 5'h0, 11'(c.rec_floor)});
      apb.write(apb.treg(t, RegTPieceLimits), {5'h0, 11'(c.piece_cap), 5'h0, 11'(c.piece_floor)});
      apb.write(apb.treg(t, RegTFlowMax), c.flow_max);
      apb.write(apb.treg(t, RegTRingBaseLo), ring_base[31:0]);
      apb.write(apb.treg(t, RegTRingBaseHi), ring_base[63:32]);
      apb.write(apb.treg(t, RegTRingSize), c.ring_log2);
      imd_model_ring(t, c.ring_log2);
      apb.write(apb.treg(t, RegTRingTail), 0);
      apb.write(apb.treg(t, RegTCtrl), {29'h0, c.ring_en, c.trunc, c.enable});
      rg.base = ring_base;
      rg.log2 = c.ring_log2;
      rg.head = 0;
      rg.tail = 0;
      rg.trunc = c.trunc;
      rg.disabled = !c.ring_en;
      blk_budget[t] = c.blk_floor;
      blk_cap[t] = c.blk_cap;
      rec_budget[t] = c.rec_floor;
      piece_budget[t] = c.piece_floor;
      imd_model_tenant(t, c.enable, c.trunc, c.flow_max, c.rec_floor, c.rec_cap);
    endtask

    task command(logic [31:0] cmd, output int result);
      logic [31:0] data;
      int polls = 0;
      apb.write(RegCmd, cmd);
      do begin
        apb.read(RegCmdStatus, data);
        if (++polls > 50000) begin
          tb_error($sformatf("command 0x%0x never ends", cmd));
          finish();
        end
      end while (data[0]);
      result = int'(data[7:4]);
    endtask

    // Load a pattern set; the model predicts the result
    task load(int t, int slot, int set, int base, int limit = 0, int dma_err = 0);
      longint host = ImageHostBase + 64'(t) * 64'h4_0000 + 64'(slot) * 64'h2_0000;
      int lines = set_lines[set];
      int expected, result;
      if (limit == 0) limit = lines;
      if (limit < 0) limit = 0;
      imd_ref_set_place(set, host);
      if (dma_err) begin
        axi.rd_err_lo = host;
        axi.rd_err_hi = host + 64'(limit) * 64;
        axi.rd_err_count = 1;
      end
      expected = imd_ref_load(t, slot, set, host, base, limit, dma_err);
      apb.write(RegCmdHostLo, host[31:0]);
      apb.write(RegCmdHostHi, host[63:32]);
      apb.write(RegCmdRegion, {3'h0, 13'(limit), 3'h0, 13'(base)});
      command({15'h0, 1'(slot), 2'h0, 6'(t), 5'h0, CmdLoad}, result);
      axi.rd_err_count = 0;
      if (result != expected) tb_error($sformatf("load tenant %0d slot %0d: result %0d, model %0d", t, slot, result, expected));
      if (result == CmdOk) loads_ok[t]++;
      else loads_err[t]++;
      if (expected == CmdOk) begin
        imd_tb_cover_pkg::note_load(t, set);
        region_vld[t][slot] = 1;
        region_base[t][slot] = base;
        region_limit[t][slot] = limit;
      end
    endtask

    // A command on one slot, its result against the model's
    task slot_command(logic [2:0] op, int t, int slot, int expected, string what, logic [31:0] source = 0);
      int result;
      command(source | {15'h0, 1'(slot), 2'h0, 6'(t), 5'h0, op}, result);
      if (result != expected) tb_error($sformatf("%s tenant %0d slot %0d: result %0d, model %0d", what, t, slot, result, expected));
    endtask

    task activate(int t, int slot);
      int expected = imd_model_activate(t, slot);
      slot_command(CmdActivate, t, slot, expected, "activate");
      if (expected == CmdOk) imd_tb_cover_pkg::note_swap(t);
    endtask

    // Attach a free slot to another tenant's ready or active slot
    task attach(int t, int slot, int src_t, int src_slot);
      int expected = imd_ref_attach(t, slot, src_t, src_slot);
      slot_command(CmdAttach, t, slot, expected, $sformatf("attach to tenant %0d slot %0d,", src_t, src_slot),
                   {1'b0, 1'(src_slot), 6'(src_t), 24'h0});
      if (expected == CmdOk) begin
        region_vld[t][slot] = 1;
        region_base[t][slot] = region_base[src_t][src_slot];
        region_limit[t][slot] = region_limit[src_t][src_slot];
      end
    endtask

    task drain(int t, int slot);
      slot_command(CmdDrain, t, slot, imd_model_drain(t, slot), "drain");
    endtask

    // The reset takes effect two edges before irq_o rises on the
    // command-done cause, so the cause is cleared and enabled alone while the
    // command runs, and the enables are given back after it. Software writes
    // the tail after the command ends, which gives the ring its credit back.
    task tenant_reset(int t, bit write_tail = 1);
      int result;
      tenant_reset_result(t, write_tail, result);
    endtask

    // The same with the command's result, which the model predicts. A
    // refused reset has no edge and leaves the ring as it was.
    task tenant_reset_result(int t, bit write_tail, output int result);
      logic [31:0] enables, data;
      longint cmd_cycle;
      int expected;
      int polls = 0;
      apb.read(RegIrqEnable, enables);
      apb.write(RegIrqEnable, 32'h0);
      apb.write(RegIrqStatus, 32'h1);
      apb.write(RegIrqEnable, 32'h1);
      expected = sb.reset_begin(t);
      // The reset leaves the tail as it is, so a ring whose tail software
      // does not write again keeps its old tail once the hold ends.
      if (expected == CmdOk && !write_tail) sb.ring[t].tail = sb.old_ring[t].tail;
      apb.write(RegCmd, {15'h0, 1'b0, 2'h0, 6'(t), 5'h0, CmdReset});
      cmd_cycle = axi.cycle;
      if (expected == CmdOk) begin
        // The B handshake comes in the cycle after its response is due, so
        // the response is made due one cycle before the expected edge.
        if (b_at_reset_edge && reset_lead > 0 && axi.b_q.size() > 0 && axi.b_due[0] > axi.cycle)
          axi.b_due[0] = cmd_cycle + reset_lead - 1;
        wait_reset_edge(t);
        reset_lead = sb.reset_edges[t][$] - cmd_cycle;
      end
      do begin
        apb.read(RegCmdStatus, data);
        if (++polls > 2000) tb_error("reset: RegCmdStatus busy 2000 reads after the command");
      end while (data[0] && polls <= 2000);
      result = int'(data[7:4]);
      if (result != expected) tb_error($sformatf("reset tenant %0d: result %0d, model %0d", t, result, expected));
      apb.write(RegIrqEnable, enables);
      if (write_tail && expected == CmdOk) apb.write(apb.treg(t, RegTRingTail), 0);
    endtask

    // The inner fork keeps disable fork away from the environment's own
    // threads, which are children of the caller as well.
    task wait_reset_edge(int t);
      fork
        begin
          fork
            @(posedge vif.irq);
            begin
              repeat (20000) @(posedge vif.clk);
              tb_error("tenant reset: irq_o never rose on the command-done cause");
              finish();
            end
          join_any
          disable fork;
        end
      join
      sb.reset_end(t, axi.cycle - 2);
    endtask

    // PATTERN SETS
    function int new_set();
      int set = imd_ref_set_new();
      if (paths) void'(imd_ref_set_paths(set, 1));
      return set;
    endfunction

    function int pattern_set(int count, int min_len, int max_len, int alphabet, int first_rule, int seed);
      int set = new_set();
      if (imd_ref_set_random(set, count, min_len, max_len, alphabet, first_rule, seed) != 0)
        tb_error("pattern set: builder refused a pattern");
      return set;
    endfunction

    function void add_pattern(int set, string text, int rule);
      for (int i = 0; i < text.len(); i++) imd_ref_stage(i, text[i]);
      if (imd_ref_set_add(set, text.len(), rule) != 0) tb_error($sformatf("pattern set: builder refused '%s'", text));
      imd_tb_cover_pkg::note_pattern(set, text, rule);
    endfunction

    function void build(int set);
      int lines = imd_ref_set_build(set);
      if (lines <= 0) tb_error("pattern set: image build failed");
      set_lines[set] = lines;
    endfunction

    // SEGMENTS
    // A refusal that the test arranges is forced_status (StNoBuffer) at
    // forced_beat, where -1 stands for the piece records after the last beat.
    task send(imd_segment s, int forced_status = StOk, int forced_beat = -1);
      imd_record r = new();
      int mismatch;
      int len = s.data.size();
      int beats = len == 0 ? 1 : (len + 15) / 16;
      int keep_beat = s.bad_keep ? beats - 1 : -1;
      int nobuf_beat = -1;
      int first_beat;
      r.tenant = s.tenant;
      r.flow = s.flow;
      // an unpacked last beat counts the bytes its TKEEP marks
      r.len = s.bad_keep ? 16 * ((len - 1) / 16) + 1 : len;
      r.blocks = len == 0 ? 1 : (len + 63) / 64;
      // Scan pieces, the state piece and a bridge piece, until the model
      // tells whether the segment migrates
      r.pieces = (len + PieceBytes - 1) / PieceBytes + (len > StateThreshold) + (len >= 64);

      // Block refusals by stream position. A segment with more blocks than
      // its cap and the pool can ever give is refused on the beat that
      // starts the first block past them, whatever the timing.
      if (forced_status == StNoBuffer) nobuf_beat = forced_beat >= 0 ? forced_beat : beats;
      if (s.tenant < Tenants && blk_cap[s.tenant] >= 0) begin
        int most = blk_cap[s.tenant] < blk_budget[s.tenant] + blk_shared ? blk_cap[s.tenant] :
            blk_budget[s.tenant] + blk_shared;
        int most_beat = most * 64 / 16;
        if (r.blocks > most && (nobuf_beat < 0 || most_beat < nobuf_beat)) nobuf_beat = most_beat;
      end

      // First beat of a keep or length refusal, for the timing check below
      first_beat = keep_beat;
      if (r.len > SegLimit && (first_beat < 0 || SegLimit / 16 < first_beat)) first_beat = SegLimit / 16;
      while (budget_waits(s)) begin
        throttle_cycles[s.tenant]++;
        @(posedge vif.clk);
      end
      if (held_by_release && s.tenant < Tenants && (blocks_held(s.tenant) < 0 || pieces_held(s.tenant) < 0))
        tb_error($sformatf("tenant %0d: more blocks or pieces returned than sent", s.tenant));
      if (s.tenant < Tenants) blk_sent[s.tenant] += r.blocks;
      // Stage the bytes only now, because other threads share the model's
      // staging buffer while this one waits for its budget.
      foreach (s.data[i]) imd_ref_stage(i, s.data[i]);
      if (imd_ref_segment(s.tenant, s.flow, s.open, s.close, r.len, keep_beat, nobuf_beat)) begin
        imd_ref_outcome(r.seq, r.status, r.flags, r.unrec, r.exact, r.slot, r.slot_vld, r.old_slot, r.old_vld,
                        r.seg_off, r.opens, r.n_reports, mismatch);
        r.len = imd_ref_record_len();
        // The blocks ahead of a keep or length refusal come from the floor
        // only up to the floor. Past it they come from the pool that other
        // tenants share, so an earlier StNoBuffer is accepted as well.
        if ((r.status == StBadKeep || r.status == StTooLong) && (first_beat + 3) / 4 > blk_budget[s.tenant])
          r.alt_status = StNoBuffer;
        if (mismatch != 0) tb_error($sformatf("naive: model and naive matcher differ on tenant %0d seq %0d", s.tenant, r.seq));
        r.reads = imd_ref_reads();
        r.rgen = imd_ref_rgen();
        if (r.status == StOk && len > 0) r.piece_reads = piece_reads(len, r.flags[FlagMigrate]);
        // only a migrating segment takes a record for its bridge piece
        r.pieces = r.status == StOk ? imd_ref_pieces() : r.pieces - (len >= 64);
        sb.expect_segment(r);
        if (sb.loose[s.tenant] && r.status == StOk && r.exact && len >= 64 &&
            !(r.flags & (1 << FlagOpen | 1 << FlagGap | 1 << FlagMigrate))) root_outcome(r);
        s.rec = r;
        if (r.status == StOk)
          imd_tb_cover_pkg::note_segment(s.tenant, s.flow, r.seq, s.open || r.flags[FlagGap], r.seg_off, s.data);
        if (verbose)
          $display("[%0t] segment tenant %0d flow %0d seq %0d len %0d open %0d close %0d: status %0d flags 0x%02x reports %0d",
                   $time, s.tenant, s.flow, r.seq, len, s.open, s.close, r.status, r.flags, r.n_reports);
      end
      if (s.tenant < Tenants) piece_sent[s.tenant] += r.pieces;
      seg.queue.put(s);
    endtask

    // A loose tenant's member may follow a refusal that the model did not
    // predict, so its outcome from the root is kept as well.
    function void root_outcome(imd_record r);
      int rule, offset;
      r.gap_reports = imd_ref_rescan_root(r.len);
      r.gap_reads = imd_ref_reads();
      for (int i = 0; i < r.gap_reports; i++) begin
        imd_ref_report(i, rule, offset);
        r.gap_keys[sb.key(r.tenant, r.flow, r.opens, rule, offset)] = 1;
      end
    endfunction

    // The model's reads of the segment just sent, piece by piece
    function string piece_reads(int len, bit migrate);
      int scans = (len + PieceBytes - 1) / PieceBytes;
      string text = "";
      for (int k = 0; k < scans; k++) begin
        if (k > 0) text = {text, ", "};
        text = {text, $sformatf("scan %0d: %0d", k, imd_ref_piece_reads(k))};
      end
      if (len > StateThreshold) text = {text, $sformatf(", state: %0d", imd_ref_piece_reads(scans))};
      if (migrate) text = {text, $sformatf(", bridge: %0d", imd_ref_piece_reads(-1))};
      return text;
    endfunction

    // A segment waits in send while its tenant is over one of its budgets
    function bit budget_waits(imd_segment s);
      int len = s.data.size();
      int blocks = len == 0 ? 1 : (len + 63) / 64;
      int pieces = (len + PieceBytes - 1) / PieceBytes + (len > StateThreshold) + (len >= 64);
      if (!throttle || s.tenant >= Tenants || sb.loose[s.tenant] || sb.out_records[s.tenant] == 0) return 0;
      return sb.out_records[s.tenant] + 1 > rec_budget[s.tenant] ||
             blocks_held(s.tenant) + blocks > blk_budget[s.tenant] ||
             pieces_held(s.tenant) + pieces > piece_budget[s.tenant];
    endfunction

    // Held blocks and pieces, either until the record leaves or, when the
    // test relies on it, until the design returns them. Only tests that
    // refuse nothing may count returns, because a refused segment's pieces
    // are never taken.
    function int blocks_held(int t);
      return held_by_release ? int'(blk_sent[t] - blk_returned[t]) : sb.out_blocks[t];
    endfunction

    function int pieces_held(int t);
      return held_by_release ? int'(piece_sent[t] - piece_returned[t]) : sb.out_pieces[t];
    endfunction

    function imd_segment make(int t, int flow, bit open, bit close, int len, int alphabet = 4);
      imd_segment s = new(t, flow, open, close);
      for (int i = 0; i < len; i++) s.data.push_back(8'("a" + $urandom % alphabet));
      return s;
    endfunction

    function imd_segment text(int t, int flow, bit open, bit close, string bytes);
      imd_segment s = new(t, flow, open, close);
      for (int i = 0; i < bytes.len(); i++) s.data.push_back(bytes[i]);
      return s;
    endfunction

    // Per-tenant counters once traffic has stopped, against the model, the
    // records seen, the load results and the grants at the rule memory
    task check_counters(int t);
      longint value;
      string names[8] = '{"segments", "reads", "segments refused without a record", "bytes", "reports written",
                          "reports dropped", "loads", "failed loads"};
      int offsets[8] = '{CntSegs, CntReads, CntNoRecord, CntBytes, CntWritten, CntDropped, CntLoads, CntLoadErrs};
      longint want[8];
      want = '{longint'(imd_model_segments(t)), rm_reads[t], sb.unrec[t], sb.bytes_ok[t], sb.reports_written[t],
               sb.drops[t], longint'(loads_ok[t]), longint'(loads_err[t])};
      foreach (names[i]) begin
        apb.read_counter(t, offsets[i], value);
        if (value != want[i]) tb_error($sformatf("counter: tenant %0d %s %0d, expected %0d", t, names[i], value, want[i]));
      end
      for (int st = 0; st < 10; st++) begin
        apb.read_counter(t, CntStatus0 + 8 * st, value);
        if (value != sb.status_count[t][st])
          tb_error($sformatf("counter: tenant %0d records with status %0d %0d, seen %0d", t, st, value, sb.status_count[t][st]));
      end
      if (!sb.inexact[t] && sb.reports_written[t] + sb.drops[t] != sb.model_reports[t])
        tb_error($sformatf("counter: tenant %0d %0d reports written and %0d dropped, model %0d", t,
                           sb.reports_written[t], sb.drops[t], sb.model_reports[t]));
      apb.read_counter(t, CntReads, value);
      if (!sb.inexact[t] && value != sb.model_reads[t])
        tb_error($sformatf("counter: tenant %0d reads %0d, the model's walk reads %0d lines", t, value, sb.model_reads[t]));
      // Entries a reset dropped from the queue had entered it
      apb.read_counter(t, CntReports, value);
      if (!sb.ring[t].trunc && !sb.ring[t].err && !sb.ring[t].disabled && !sb.old_ring[t].err) begin
        if (sb.reset_records[t] == 0 && value != sb.reports_written[t])
          tb_error($sformatf("counter: tenant %0d reports entered %0d, %0d written in stall mode", t, value, sb.reports_written[t]));
        if (sb.reset_records[t] != 0 && (value < sb.reports_written[t] || value > sb.reports_written[t] + sb.reset_dropped[t]))
          tb_error($sformatf("counter: tenant %0d reports entered %0d, %0d written in stall mode and %0d dropped by resets",
                             t, value, sb.reports_written[t], sb.reset_dropped[t]));
      end
    endtask

    task wait_done();
      while (seg.pending() > 0 || sb.pending > 0) @(posedge vif.clk);
    endtask

    task wait_tenant(int t);
      while (seg.pending() > 0 || sb.expected[t].size() > 0) @(posedge vif.clk);
    endtask

    task idle(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    task finish();
      sb.final_check();
      if (check_rm_reads && rm_grants == 0) tb_error("rule-memory bound checker saw no granted read");
      $display("records %0d, ring entries %0d, rule-memory grants %0d, write bursts %0d, read bursts %0d, cycles %0d",
               sb.records, sb.reports, rm_grants, axi.wr_bursts, axi.rd_bursts, cycle);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    endtask
  endclass

  // TEST BASE
  virtual class imd_test;
    imd_env env;

    function new(imd_env env);
      this.env = env;
    endfunction

    pure virtual task body();

    // Reset, wait for the sweeps, enable the block
    task bring_up();
      env.reset();
      env.wait_init();
      env.global_setup();
    endtask

    task run();
      env.start();
      body();
      env.wait_done();
      repeat (100) @(posedge env.vif.clk);
      env.finish();
    endtask
  endclass
endpackage

// Block and piece-record returns seen at the ingress, counted per tenant a
// few cycles late, so that a segment sent on a count never arrives before
// the ingress has taken the return into the tenant's allotment.
module imd_tb_admit_mon
  import imd_pkg::*;
#(
    parameter int Delay = 8
) (
    input logic    clk_i,
    input logic    rst_ni,
    input logic    freed_valid_i,
    input tenant_t freed_tenant_i,
    input logic    piece_free_valid_i,
    input tenant_t piece_free_tenant_i
);
  logic    blk_vld_q  [Delay];
  tenant_t blk_t_q    [Delay];
  logic    piece_vld_q[Delay];
  tenant_t piece_t_q  [Delay];

  // The stages are reset, so no return is counted from their power-up
  // values.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Delay; i++) begin
        blk_vld_q[i]   <= 1'b0;
        blk_t_q[i]     <= '0;
        piece_vld_q[i] <= 1'b0;
        piece_t_q[i]   <= '0;
      end
    end else begin
      blk_vld_q[0]   <= freed_valid_i;
    blk_t_q[0]     <= freed_tenant_i;
    piece_vld_q[0] <= piece_free_valid_i;
    piece_t_q[0]   <= piece_free_tenant_i;
    for (int i = 1; i < Delay; i++) begin
      blk_vld_q[i]   <= blk_vld_q[i-1];
      blk_t_q[i]     <= blk_t_q[i-1];
      piece_vld_q[i] <= piece_vld_q[i-1];
      piece_t_q[i]   <= piece_t_q[i-1];
    end
      if (blk_vld_q[Delay-1] === 1'b1 && int'(blk_t_q[Delay-1]) < 64) imd_tb_pkg::blk_returned[blk_t_q[Delay-1]]++;
      if (piece_vld_q[Delay-1] === 1'b1 && int'(piece_t_q[Delay-1]) < 64)
        imd_tb_pkg::piece_returned[piece_t_q[Delay-1]]++;
    end
  end
endmodule

bind imd_ingress imd_tb_admit_mon u_tb_admit_mon (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .freed_valid_i      (freed_valid_i),
    .freed_tenant_i     (freed_tenant_i),
    .piece_free_valid_i (piece_free_valid_i),
    .piece_free_tenant_i(piece_free_tenant_i)
);

// Contexts in use, per tenant from dispatches and releasing charges, and in
// total from the lanes' busy counts
module imd_tb_ctx_mon
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input logic                 clk_i,
    input logic                 disp_valid_i [Cfg.NumLanes],
    input dispatch_t            disp_i       [Cfg.NumLanes],
    input logic                 disp_ready_i [Cfg.NumLanes],
    input logic      [CtxW:0]   lane_busy_i  [Cfg.NumLanes],
    input logic                 charge_valid_i [Cfg.NumLanes],
    input charge_t              charge_i     [Cfg.NumLanes],
    input logic                 charge_ready_i [Cfg.NumLanes]
);
  always_ff @(posedge clk_i) begin
    automatic longint busy = 0;
    for (int l = 0; l < Cfg.NumLanes; l++) begin
      busy += longint'(lane_busy_i[l]);
      if (disp_valid_i[l] === 1'b1 && disp_ready_i[l] === 1'b1) begin
        imd_tb_pkg::ctx_held[disp_i[l].piece.tenant]++;
        imd_tb_pkg::ctx_lane_held[disp_i[l].piece.tenant][l]++;
      end
      if (charge_valid_i[l] === 1'b1 && charge_ready_i[l] === 1'b1 && charge_i[l].ctx_free) begin
        imd_tb_pkg::ctx_held[charge_i[l].tenant]--;
        imd_tb_pkg::ctx_lane_held[charge_i[l].tenant][l]--;
      end
    end
    imd_tb_pkg::ctx_busy_sum += busy;
  end
endmodule

// The gate-level netlist of imd_sched has flat ports and no Cfg, so the
// monitor is bound to the RTL only.
`ifndef IMD_GLS
bind imd_sched imd_tb_ctx_mon #(
    .Cfg(Cfg)
) u_tb_ctx_mon (
    .clk_i         (clk_i),
    .disp_valid_i  (disp_valid_o),
    .disp_i        (disp_o),
    .disp_ready_i  (disp_ready_i),
    .lane_busy_i   (lane_busy_i),
    .charge_valid_i(charge_valid_i),
    .charge_i      (charge_i),
    .charge_ready_i(charge_ready_o)
);
`endif
