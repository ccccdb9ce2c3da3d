// Image update testbench: commands, host reads, load writes, slot counts and tenant stop.
module tb_image;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned RuleLines = Cfg.NumBanks * 512;
  localparam int unsigned FreeWait = 6;  // cycles a drained slot may stay draining

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic cmd_valid;
  cmd_t cmd;
  logic cmd_ready;
  logic cmd_done;
  cmd_result_e cmd_result;
  slot_info_t slot_info[NumTenants][2];
  logic [NumTenants-1:0] cur_valid;
  logic [NumTenants-1:0] cur_slot;
  logic [NumTenants-1:0] tenant_stop;
  logic [NumTenants-1:0] tenant_reset;
  logic [NumTenants-1:0] reset_alias;
  logic rd_req_valid;
  dma_rd_req_t rd_req;
  logic rd_req_ready;
  logic rd_data_valid;
  dma_rd_data_t rd_data;
  logic rd_data_ready;
  logic wr_valid;
  rm_wr_t wr;
  logic wr_ready;
  logic malformed_valid[NumLanes];
  tenant_t malformed_tenant[NumLanes];
  logic pin_valid;
  tenant_t pin_tenant;
  logic pin_slot;
  logic pin_inc;
  logic seg_pin_valid;
  tenant_t seg_pin_tenant;
  logic seg_pin_slot;
  logic retire_valid;
  tenant_t retire_tenant;
  logic retire_slot;
  logic retire_hold;
  logic [NumTenants-1:0][1:0] slot_retired;
  logic irq_stopped;
  logic irq_slot_free;

  imd_image #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid),
      .cmd_i             (cmd),
      .cmd_ready_o       (cmd_ready),
      .cmd_done_o        (cmd_done),
      .cmd_result_o      (cmd_result),
      .slot_info_o       (slot_info),
      .slot_retired_o    (slot_retired),
      .cur_valid_o       (cur_valid),
      .cur_slot_o        (cur_slot),
      .tenant_stop_o     (tenant_stop),
      .tenant_reset_o    (tenant_reset),
      .reset_alias_i     (reset_alias),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready),
      .rd_data_valid_i   (rd_data_valid),
      .rd_data_i         (rd_data),
      .rd_data_ready_o   (rd_data_ready),
      .wr_valid_o        (wr_valid),
      .wr_o              (wr),
      .wr_ready_i        (wr_ready),
      .malformed_valid_i (malformed_valid),
      .malformed_tenant_i(malformed_tenant),
      .pin_valid_i       (pin_valid),
      .pin_tenant_i      (pin_tenant),
      .pin_slot_i        (pin_slot),
      .pin_inc_i         (pin_inc),
      .seg_pin_valid_i   (seg_pin_valid),
      .seg_pin_tenant_i  (seg_pin_tenant),
      .seg_pin_slot_i    (seg_pin_slot),
      .retire_valid_i    (retire_valid),
      .retire_tenant_i   (retire_tenant),
      .retire_slot_i     (retire_slot),
      .retire_hold_i     (retire_hold),
      .irq_stopped_o     (irq_stopped),
      .irq_slot_free_o   (irq_slot_free)
  );

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("FAILED: %s (time %0t)", msg, $time);
    end
  endfunction

  function automatic bit overlap(line_t base_a, line_t limit_a, line_t base_b, line_t limit_b);
    return (int'(base_a) < int'(base_b) + int'(limit_b)) &&
           (int'(base_b) < int'(base_a) + int'(limit_a));
  endfunction

  // HOST MEMORY
  typedef enum {
    FailNone,
    FailKind,
    FailMagic,
    FailVersion,
    FailLinesZero,
    FailLinesBig,
    FailDma
  } fail_mode_e;

  class host_mem_t;
    logic [127:0] beat[logic [63:0]];
    bit err[logic [63:0]];
    logic [63:0] next_area = 64'h0000_0123_4000_0000;

    // Builds an image of limit lines. Reserved header fields are random
    // because the loader must not look at them.
    function logic [63:0] build(line_t limit, fail_mode_e mode, output int err_beat);
      logic [63:0] host;
      header_line_t h;
      logic [511:0] line;
      host = next_area;
      if ($urandom_range(0, 2) == 0) begin
        host = next_area + 64'h1000 - 64'(64 * $urandom_range(1, 6));
      end
      next_area = (host + 64'(limit) * 64 + 64'h2000) & ~64'hFFF;
      h = header_line_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      h.kind = LineHeader;
      h.magic = ImageMagic;
      h.version = ImageVersion;
      h.n_lines = ($urandom_range(0, 3) == 0) ? 16'(limit) : 16'($urandom_range(1, limit));
      unique case (mode)
        FailKind: h.kind = line_type_e'(4'($urandom_range(0, 3)));
        FailMagic: h.magic = ImageMagic ^ (32'h1 << $urandom_range(0, 31));
        FailVersion: h.version = ImageVersion + 8'($urandom_range(1, 255));
        FailLinesZero: h.n_lines = '0;
        FailLinesBig:
        h.n_lines = 16'(limit) +
            (($urandom_range(0, 1) == 0) ? 16'd1 : 16'($urandom_range(2, 100)));
        default: ;
      endcase
      err_beat = -1;
      if (mode == FailDma) err_beat = $urandom_range(0, 4 * limit - 1);
      for (int unsigned l = 0; l < limit; l++) begin
        line = (l == 0) ? 512'(h) : {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                     $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                     $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                     $urandom()};
        for (int b = 0; b < 4; b++) begin
          beat[host+64'(64*l+16*b)] = line[128*b+:128];
          err[host+64'(64*l+16*b)]  = (int'(4 * l) + b == err_beat);
        end
      end
      return host;
    endfunction

    function logic [511:0] line_at(logic [63:0] addr);
      return {beat[addr+48], beat[addr+32], beat[addr+16], beat[addr]};
    endfunction
  endclass

  host_mem_t mem = new();

  // DMA READ SLAVE
  // Random ready on requests, random gaps on data, data held while not
  // taken. Checks burst rules and the address sequence of the load.
  class dma_slave_t;
    dma_rd_req_t queue[$];
    int beat_idx;
    bit presenting;
    logic [63:0] expect_addr;
    logic [63:0] span_end;
    int beats_requested;
    int req_count;
    int max_outstanding;
    int page_splits;

    function void start(logic [63:0] host, line_t limit);
      expect_addr     = host;
      span_end        = host + 64'(limit) * 64;
      beats_requested = 0;
    endfunction

    function void flush();
      queue.delete();
      beat_idx   = 0;
      presenting = 0;
    endfunction

    function void take_request(dma_rd_req_t r);
      if (r.addr != expect_addr) begin
        fail($sformatf("read at 0x%0h, expected 0x%0h", r.addr, expect_addr));
      end
      if (r.addr[5:0] != 0 || r.len[1:0] != 2'b11) fail("read request not whole lines");
      if ((r.addr[11:0] + (13'(r.len) + 1) * 16) > 13'h1000) fail("read crosses 4 KiB");
      if (r.addr + (64'(r.len) + 1) * 16 > span_end) fail("read beyond the image");
      expect_addr = r.addr + (64'(r.len) + 1) * 16;
      beats_requested += int'(r.len) + 1;
      req_count++;
      if (r.len != 4'hF && ((r.addr + (64'(r.len) + 1) * 16) & 64'hFFF) == 0) page_splits++;
      queue.push_back(r);
      if (queue.size() > max_outstanding) max_outstanding = queue.size();
      if (queue.size() > AxiMaxRdOut) fail("more than four reads outstanding");
    endfunction

    // Drives the data channel for this cycle.
    function void drive(output logic valid, output dma_rd_data_t data, input bit no_gaps);
      logic [63:0] a;
      valid = 1'b0;
      data  = '0;
      if (queue.size() == 0) return;
      if (!presenting && !no_gaps && $urandom_range(0, 9) < 3) return;
      presenting = 1;
      a          = queue[0].addr + 64'(16 * beat_idx);
      valid      = 1'b1;
      data.data  = mem.beat.exists(a) ? mem.beat[a] : '0;
      data.err   = mem.err.exists(a) ? mem.err[a] : 1'b0;
      data.last  = (beat_idx == int'(queue[0].len));
    endfunction

    function void beat_taken();
      presenting = 0;
      if (beat_idx == int'(queue[0].len)) begin
        void'(queue.pop_front());
        beat_idx = 0;
      end else begin
        beat_idx++;
      end
    endfunction
  endclass

  dma_slave_t dma = new();

  // SLOT MODEL
  class slot_model_t;
    slot_state_e state[NumTenants][2];
    logic [7:0] epoch[NumTenants][2];
    line_t base[NumTenants][2];
    line_t limit[NumTenants][2];
    int flows[NumTenants][2];
    int segs[NumTenants][2];
    int links[NumTenants][2];  // live slots attached to this one
    int source[NumTenants][2];  // 2 * tenant + slot of the attach source, -1 if loaded
    bit retired[NumTenants][2];
    int freed_at[NumTenants][2];  // cycle the slot was last freed
    int zero_age[NumTenants][2];
    logic [7:0] next_epoch[NumTenants];
    logic [NumTenants-1:0] stop;

    function void reset();
      for (int t = 0; t < NumTenants; t++) begin
        for (int s = 0; s < 2; s++) begin
          state[t][s]    = SlotFree;
          epoch[t][s]    = '0;
          base[t][s]     = '0;
          limit[t][s]    = '0;
          flows[t][s]    = 0;
          segs[t][s]     = 0;
          links[t][s]    = 0;
          source[t][s]   = -1;
          retired[t][s]  = 0;
          freed_at[t][s] = -100;
          zero_age[t][s] = 0;
        end
        next_epoch[t] = '0;
      end
      stop = '0;
    endfunction

    function bit live(slot_state_e s);
      return s inside {SlotLoading, SlotReady, SlotActive, SlotDraining};
    endfunction

    function int count(int t, int s);
      return flows[t][s] + segs[t][s] + links[t][s];
    endfunction

    // Region owner: the attach source, or the slot itself
    function int region_root(int t, int s);
      int i = 2 * t + s;
      for (int n = 0; n < 2 * NumTenants && source[i/2][i%2] >= 0; n++) i = source[i/2][i%2];
      return i;
    endfunction

    // Epoch of a new image, skipping the other live slot's number. A slot
    // freed in the last few cycles may count either way, so both are given.
    function void new_epoch(int t, int s, int now, output logic [7:0] e, output logic [7:0] alt);
      e   = next_epoch[t];
      alt = next_epoch[t];
      if (live(state[t][!s]) && epoch[t][!s] == next_epoch[t]) begin
        e   = next_epoch[t] + 1;
        alt = e;
      end
      if (now - freed_at[t][!s] < 4 && epoch[t][!s] == next_epoch[t]) alt = next_epoch[t] + 1;
    endfunction

    // Result of a command against a snapshot of slot states. A tenant reset
    // is refused when ingress flags it in the cycle the command is decoded.
    function cmd_result_e result(cmd_t c, slot_state_e st[NumTenants][2], fail_mode_e mode,
                                 bit alias_at_decode);
      int unsigned cmd_end;
      if (c.tenant >= NumTenants) return CmdBadOp;
      if (!(c.op inside {CmdLoad, CmdActivate, CmdReset, CmdAttach, CmdDrain})) return CmdBadOp;
      if (c.op == CmdAttach && c.src_tenant >= NumTenants) return CmdBadOp;
      if (c.op == CmdReset) return alias_at_decode ? CmdResetBusy : CmdOk;
      if (c.op == CmdActivate) return (st[c.tenant][c.slot] == SlotReady) ? CmdOk : CmdNotReady;
      if (c.op == CmdDrain) begin
        return (st[c.tenant][c.slot] inside {SlotReady, SlotActive, SlotDraining}) ? CmdOk :
            CmdNotReady;
      end
      if (!(st[c.tenant][c.slot] inside {SlotFree, SlotFailed})) return CmdSlotBusy;
      if (c.op == CmdAttach) begin
        return (st[c.src_tenant][c.src_slot] inside {SlotReady, SlotActive}) ? CmdOk : CmdNotReady;
      end
      cmd_end = int'(c.base) + int'(c.limit);
      if (c.limit == 0 || cmd_end > RuleLines) return CmdBadRegion;
      for (int t = 0; t < NumTenants; t++) begin
        for (int s = 0; s < 2; s++) begin
          if (live(st[t][s]) && overlap(c.base, c.limit, base[t][s], limit[t][s])) begin
            return CmdOverlap;
          end
        end
      end
      unique case (mode)
        FailNone: return CmdOk;
        FailDma:  return CmdDmaErr;
        default:  return CmdBadHeader;
      endcase
    endfunction

    function void apply(cmd_t c, cmd_result_e r, logic [7:0] dut_epoch, int now);
      logic [7:0] e;
      logic [7:0] alt;
      if (r == CmdOk && c.op inside {CmdLoad, CmdAttach}) begin
        new_epoch(c.tenant, c.slot, now, e, alt);
        if (dut_epoch != e && dut_epoch != alt) begin
          fail($sformatf("slot %0d.%0d got epoch %0d, expected %0d", c.tenant, c.slot, dut_epoch,
                         e));
        end
        if (dut_epoch == alt) e = alt;
        epoch[c.tenant][c.slot] = e;
        next_epoch[c.tenant] = e + 1;
      end
      if (r == CmdOk && c.op == CmdAttach) begin
        state[c.tenant][c.slot]  = SlotReady;
        base[c.tenant][c.slot]   = base[c.src_tenant][c.src_slot];
        limit[c.tenant][c.slot]  = limit[c.src_tenant][c.src_slot];
        source[c.tenant][c.slot] = 2 * int'(c.src_tenant) + int'(c.src_slot);
        links[c.src_tenant][c.src_slot]++;
      end
      if (r == CmdOk && c.op == CmdDrain) begin
        state[c.tenant][c.slot]   = SlotDraining;
        retired[c.tenant][c.slot] = 1;
      end
      if (r == CmdOk && c.op == CmdActivate) begin
        if (state[c.tenant][!c.slot] == SlotActive) state[c.tenant][!c.slot] = SlotDraining;
        state[c.tenant][c.slot] = SlotActive;
      end
      if (c.op == CmdLoad && r inside {CmdOk, CmdDmaErr, CmdBadHeader}) begin
        base[c.tenant][c.slot]  = c.base;
        limit[c.tenant][c.slot] = c.limit;
        if (r == CmdOk) begin
          state[c.tenant][c.slot] = SlotReady;
        end else begin
          state[c.tenant][c.slot] = SlotFailed;
        end
      end
    endfunction
  endclass

  slot_model_t model = new();

  // COMMAND IN FLIGHT
  cmd_t cur_cmd;  // accepted, not done
  bit cmd_accepted;
  fail_mode_e cur_mode;
  int cur_err_beat;
  cmd_t next_cmd;  // offered on the command port
  bit next_presented;
  fail_mode_e next_mode;
  int next_err_beat;
  int cmd_gap;
  cmd_result_e expect_accept;
  slot_state_e snap[NumTenants][2];
  int lines_written;
  line_t next_line;
  int reset_pulses[NumTenants];
  bit decode_next;  // the accepted command is decoded in the next cycle
  bit alias_seen;  // alias bit of the command's tenant in its decode cycle

  // COVERAGE COUNTS
  int result_seen[9];
  bit full_speed;  // first load, no backpressure anywhere
  int accept_cycle;
  int frees_seen;
  int stops_seen;
  int resets_seen;
  int busy_cmd_cycles;
  int holds_seen;
  int attach_seen;
  int drain_seen;

  // Most traffic goes to a few tenants so that their slots cycle through
  // every state, the rest is spread over all of them.
  function automatic int pick_tenant();
    if (NumTenants > 8 && $urandom_range(0, 3) != 0) return $urandom_range(0, 7);
    return $urandom_range(0, NumTenants - 1);
  endfunction

  function automatic cmd_t random_command();
    cmd_t c;
    int pick;
    c        = '0;
    pick     = $urandom_range(0, 99);
    c.tenant = tenant_t'(pick_tenant());
    if (NumTenants < 64 && $urandom_range(0, 49) == 0) begin
      c.tenant = tenant_t'($urandom_range(NumTenants, 63));
    end
    c.slot       = $urandom_range(0, 1);
    c.src_tenant = tenant_t'(($urandom_range(0, 9) == 0) ? $urandom() : pick_tenant());
    c.src_slot   = $urandom_range(0, 1);
    if (pick < 45) begin
      c.op = CmdLoad;
    end else if (pick < 52) begin
      c.op = CmdAttach;
    end else if (pick < 58) begin
      c.op = CmdDrain;
    end else if (pick < 82) begin
      c.op = CmdActivate;
    end else if (pick < 92) begin
      c.op = CmdReset;
    end else begin
      c.op = cmd_op_e'($urandom_range(0, 7));
    end
    // Regions: mostly small and packed into a narrow window so that
    // overlaps occur, some out of range.
    c.limit = line_t'($urandom_range(1, 48));
    c.base  = line_t'($urandom_range(0, 255));
    if ($urandom_range(0, 3) == 0) c.base = line_t'($urandom_range(0, RuleLines - 64));
    if ($urandom_range(0, 19) == 0) c.limit = '0;
    if ($urandom_range(0, 19) == 0) c.base = line_t'(RuleLines - $urandom_range(1, 40));
    return c;
  endfunction

  // CHECKS EACH CYCLE
  // The interrupt must pulse in exactly the cycles where a slot is seen to
  // go from draining to free. The model decides whether that was allowed.
  slot_state_e dut_prev[NumTenants][2];

  task automatic check_slots(bit skip_cmd_tenant, int now);
    logic any_freed;
    logic dut_freed;
    any_freed = 1'b0;
    dut_freed = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < 2; s++) begin
        if (model.state[t][s] == SlotDraining && slot_info[t][s].state == SlotFree) dut_freed = 1'b1;
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      for (int s = 0; s < 2; s++) begin
        if (dut_prev[t][s] == SlotDraining && slot_info[t][s].state == SlotFree) any_freed = 1'b1;
        dut_prev[t][s] = slot_info[t][s].state;
        if (model.state[t][s] == SlotDraining && slot_info[t][s].state == SlotFree) begin
          if (model.count(t, s) != 0) begin
            fail($sformatf("slot %0d.%0d freed with count %0d", t, s, model.count(t, s)));
          end
          model.state[t][s] = SlotFree;
          model.retired[t][s] = 0;
          model.freed_at[t][s] = now;
          if (model.source[t][s] >= 0) begin
            model.links[model.source[t][s]/2][model.source[t][s]%2]--;
            model.source[t][s] = -1;
          end
          frees_seen++;
        end
        if (slot_retired[t][s] !== (model.state[t][s] == SlotDraining && model.retired[t][s]) &&
            !(skip_cmd_tenant && t == int'(cur_cmd.tenant))) begin
          fail($sformatf("slot %0d.%0d retired %0b", t, s, slot_retired[t][s]));
        end
        // Slots are freed one per cycle, so a slot waits only while others go
        if (model.state[t][s] == SlotDraining && model.count(t, s) == 0) begin
          if (!dut_freed) model.zero_age[t][s]++;
          if (model.zero_age[t][s] > FreeWait) begin
            fail($sformatf("slot %0d.%0d not freed at count zero", t, s));
            model.zero_age[t][s] = -1000;
          end
        end else begin
          model.zero_age[t][s] = 0;
        end
        if (skip_cmd_tenant && t == int'(cur_cmd.tenant)) continue;
        if (slot_info[t][s].state != model.state[t][s] ||
            slot_info[t][s].epoch != model.epoch[t][s] ||
            (model.state[t][s] != SlotFree &&
             (slot_info[t][s].base != model.base[t][s] ||
              slot_info[t][s].limit != model.limit[t][s]))) begin
          fail($sformatf(
               "slot %0d.%0d is %s epoch %0d [%0d+%0d], expected %s epoch %0d [%0d+%0d]",
               t,
               s,
               slot_info[t][s].state.name(),
               slot_info[t][s].epoch,
               slot_info[t][s].base,
               slot_info[t][s].limit,
               model.state[t][s].name(),
               model.epoch[t][s],
               model.base[t][s],
               model.limit[t][s]
               ));
          model.state[t][s] = slot_info[t][s].state;
        end
      end
      if (!(skip_cmd_tenant && t == int'(cur_cmd.tenant))) begin
        if (cur_valid[t] != (model.state[t][0] == SlotActive || model.state[t][1] == SlotActive) ||
            (cur_valid[t] && cur_slot[t] != (model.state[t][1] == SlotActive))) begin
          fail($sformatf("cur_valid/cur_slot of tenant %0d", t));
        end
      end
    end
    if (irq_slot_free !== any_freed) begin
      fail($sformatf("irq_slot_free_o %0b, slots freed %0b", irq_slot_free, any_freed));
    end
  endtask

  function automatic bit busy_tenant(int t);
    return (cmd_accepted && int'(cur_cmd.tenant) == t) ||
           (next_presented && int'(next_cmd.tenant) == t);
  endfunction

  // Live regions of all tenants never overlap, whatever the commands did.
  task automatic check_disjoint();
    for (int a = 0; a < 2 * NumTenants; a++) begin
      slot_info_t x;
      x = slot_info[a/2][a%2];
      if (!model.live(x.state)) continue;
      if (int'(x.base) + int'(x.limit) > RuleLines || x.limit == 0) begin
        fail($sformatf("slot %0d.%0d holds region [%0d+%0d]", a / 2, a % 2, x.base, x.limit));
      end
      for (int b = a + 1; b < 2 * NumTenants; b++) begin
        slot_info_t y;
        y = slot_info[b/2][b%2];
        if (model.live(y.state) && overlap(x.base, x.limit, y.base, y.limit) &&
            model.region_root(a / 2, a % 2) != model.region_root(b / 2, b % 2) &&
            !(cmd_accepted && cur_cmd.op == CmdAttach &&
              (a == 2 * int'(cur_cmd.tenant) + int'(cur_cmd.slot) ||
               b == 2 * int'(cur_cmd.tenant) + int'(cur_cmd.slot)))) begin
          fail($sformatf("slots %0d.%0d and %0d.%0d overlap", a / 2, a % 2, b / 2, b % 2));
        end
      end
    end
  endtask

  // MAIN LOOP
  int num_cycles;
  int reset_at[$];
  logic [NumLanes-1:0] mal_prev;
  tenant_t mal_tenant_prev[NumLanes];
  logic [NumTenants-1:0] stop_prev;
  logic [NumTenants-1:0] cleared;
  logic [NumTenants-1:0] newly;
  int first_cmd_after_reset;
  int after_reset = -1;  // cycles since the last reset ended

  task automatic drive_idle();
    cmd_valid      = 1'b0;
    cmd            = '0;
    rd_req_ready   = 1'b0;
    rd_data_valid  = 1'b0;
    rd_data        = '0;
    wr_ready       = 1'b0;
    pin_valid      = 1'b0;
    pin_tenant     = '0;
    pin_slot       = 1'b0;
    pin_inc        = 1'b0;
    seg_pin_valid  = 1'b0;
    seg_pin_tenant = '0;
    seg_pin_slot   = 1'b0;
    retire_valid   = 1'b0;
    retire_tenant  = '0;
    retire_slot    = 1'b0;
    retire_hold    = 1'b0;
    reset_alias    = '0;
    for (int l = 0; l < NumLanes; l++) begin
      malformed_valid[l]  = 1'b0;
      malformed_tenant[l] = '0;
    end
  endtask

  task automatic reset_bench();
    model.reset();
    dma.flush();
    next_presented = 0;
    cmd_accepted   = 0;
    cmd_gap        = 0;
    mal_prev       = '0;
    stop_prev      = '0;
    decode_next    = 0;
    alias_seen     = 0;
    for (int t = 0; t < NumTenants; t++) begin
      reset_pulses[t] = 0;
      dut_prev[t][0]  = SlotFree;
      dut_prev[t][1]  = SlotFree;
    end
  endtask

  // DIRECTED: TENANT RESET AGAINST THE ALIAS BIT
  // Only the bit of the command's tenant in the decode cycle counts. Tenant 0
  // is stopped first, so the refused reset must leave it stopped.
  task automatic directed_reset_alias();
    cmd_result_e want[3] = '{CmdResetBusy, CmdOk, CmdOk};
    bit at_take[3] = '{1'b0, 1'b1, 1'b0};  // in the cycle the command is taken
    bit at_decode[3] = '{1'b1, 1'b0, 1'b0};  // in the decode cycle
    @(negedge clk);
    malformed_valid[0]  = 1'b1;
    malformed_tenant[0] = '0;
    @(negedge clk);
    malformed_valid[0] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      cmd_t c;
      int t;
      int pulses;
      int stray;
      t        = (k == 2) ? NumTenants - 1 : 0;
      c        = '0;
      c.op     = CmdReset;
      c.tenant = tenant_t'(t);
      while (!cmd_ready) @(negedge clk);
      cmd_valid      = 1'b1;
      cmd            = c;
      reset_alias    = '0;
      reset_alias[t] = at_take[k];
      @(negedge clk);
      cmd_valid      = 1'b0;
      reset_alias    = '0;
      reset_alias[t] = at_decode[k];
      if (k == 2) reset_alias[0] = 1'b1;
      pulses = 0;
      stray  = 0;
      for (int n = 0; n < 10 && !cmd_done; n++) begin
        @(negedge clk);
        reset_alias = '1;
        if (tenant_reset[t]) pulses++;
        if ((tenant_reset & ~(NumTenants'(1) << t)) != '0) stray++;
      end
      reset_alias = '0;
      if (!cmd_done) begin
        fail("directed tenant reset did not end");
      end else if (cmd_result != want[k]) begin
        fail($sformatf("directed tenant reset %0d gave %s, expected %s", k, cmd_result.name(),
                       want[k].name()));
      end
      result_seen[cmd_result]++;
      if (pulses != ((want[k] == CmdOk) ? 1 : 0) || stray != 0) begin
        fail($sformatf("directed tenant reset %0d pulsed %0d times, %0d stray", k, pulses, stray));
      end
      if (k == 0 && tenant_stop[0] !== 1'b1) fail("refused tenant reset cleared the stop");
      if (k == 1 && tenant_stop[0] !== 1'b0) fail("tenant reset left the stop set");
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    bit skip;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 60000;
    drive_idle();
    reset_bench();
    for (int r = 0; r < 3; r++) reset_at.push_back($urandom_range(2000, num_cycles - 2000));
    reset_at.sort();
    repeat (3) @(negedge clk);
    rst_ni                = 1'b1;
    directed_reset_alias();
    first_cmd_after_reset = 0;
    full_speed            = 1;

    for (int cycle = 0; cycle < num_cycles; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic, released on a falling edge so the next
      // command and events are offered in the first cycle after it.
      if (reset_at.size() != 0 && cycle == reset_at[0]) begin
        void'(reset_at.pop_front());
        #2 rst_ni = 1'b0;
        drive_idle();
        repeat ($urandom_range(
            1, 3
        )) begin
          @(negedge clk);
          if (rd_req_valid !== 1'b0 || wr_valid !== 1'b0 || cmd_done !== 1'b0 ||
              tenant_reset !== '0 || rd_data_ready !== 1'b0 || cmd_ready !== 1'b0) begin
            fail("outputs not idle in reset");
          end
        end
        rst_ni = 1'b1;
        reset_bench();
        first_cmd_after_reset++;
        after_reset = 0;
      end

      // OBSERVE CYCLE OUTPUTS
      skip = cmd_accepted;
      if (cmd_done) begin
        cmd_result_e alt;
        slot_state_e snap_late[NumTenants][2];
        if (!cmd_accepted) begin
          fail("cmd_done_o without a command");
        end else begin
          // A slot that drained while the command ran may count either way.
          snap_late = snap;
          for (int t = 0; t < NumTenants; t++) begin
            for (int s = 0; s < 2; s++) begin
              if (snap[t][s] == SlotDraining && model.state[t][s] == SlotFree)
                snap_late[t][s] = SlotFree;
            end
          end
          alt = model.result(cur_cmd, snap_late, cur_mode, alias_seen);
          if (cmd_result != expect_accept && cmd_result != alt) begin
            fail($sformatf(
                 "%s t%0d s%0d [%0d+%0d] gave %s, expected %s",
                 cur_cmd.op.name(),
                 cur_cmd.tenant,
                 cur_cmd.slot,
                 cur_cmd.base,
                 cur_cmd.limit,
                 cmd_result.name(),
                 expect_accept.name()
                 ));
          end
          result_seen[cmd_result]++;
          if (cmd_result == CmdOk && cur_cmd.op == CmdAttach) attach_seen++;
          if (cmd_result == CmdOk && cur_cmd.op == CmdDrain) drain_seen++;
          model.apply(cur_cmd, cmd_result, slot_info[cur_cmd.tenant][cur_cmd.slot].epoch, cycle);
          if (cur_cmd.op == CmdLoad) begin
            int want;
            want = 0;
            if (cmd_result == CmdOk) want = cur_cmd.limit;
            if (cmd_result == CmdDmaErr) want = cur_err_beat / 4;
            if (lines_written != want) begin
              fail($sformatf("load wrote %0d lines, expected %0d", lines_written, want));
            end
            if (dma.queue.size() != 0) fail("load finished with reads outstanding");
            if (cmd_result == CmdOk && dma.beats_requested != 4 * int'(cur_cmd.limit)) begin
              fail("load did not read the whole region");
            end
          end
          if (cur_cmd.op == CmdReset && cmd_result == CmdOk) begin
            if (reset_pulses[cur_cmd.tenant] != 1) fail("tenant reset did not pulse once");
            resets_seen++;
          end
          if (cur_cmd.op == CmdReset && cmd_result == CmdResetBusy &&
              reset_pulses[cur_cmd.tenant] != 0) begin
            fail("refused tenant reset pulsed");
          end
          cmd_accepted = 0;
          // A load streams at one beat per cycle when nothing pushes back.
          if (full_speed) begin
            $display("image: 48-line load took %0d cycles", cycle - accept_cycle);
            if (cycle - accept_cycle > 4 * 48 + 24) fail("load does not stream");
            full_speed = 0;
          end
        end
      end
      check_slots(skip && !cmd_done, cycle);
      if (cycle % 16 == 0) check_disjoint();

      // Tenant reset pulses and stop bits. A malformed report in the cycle
      // of the reset keeps the tenant stopped.
      cleared = '0;
      for (int t = 0; t < NumTenants; t++) begin
        if (tenant_reset[t]) begin
          cleared[t] = 1'b1;
          reset_pulses[t]++;
          if (!(cmd_accepted && cur_cmd.op == CmdReset && int'(cur_cmd.tenant) == t)) begin
            fail($sformatf("tenant_reset_o[%0d] without a reset command", t));
          end
          model.stop[t] = 1'b0;
        end
      end
      begin
        logic [NumTenants-1:0] set;
        set = '0;
        for (int l = 0; l < NumLanes; l++) begin
          if (mal_prev[l] && mal_tenant_prev[l] < NumTenants) set[mal_tenant_prev[l]] = 1'b1;
        end
        // A report that meets the reset sets the stop again and interrupts.
        newly = set & ~(stop_prev & ~cleared);
        if (irq_stopped !== |newly) begin
          fail($sformatf("irq_stopped_o %0b, expected %0b", irq_stopped, |newly));
        end
        if (|newly) stops_seen++;
        model.stop = model.stop | set;
        if (tenant_stop !== model.stop) begin
          fail($sformatf("tenant_stop_o %h, expected %h", tenant_stop, model.stop));
          model.stop = tenant_stop;
        end
        stop_prev = model.stop;
      end

      // DRIVE INPUTS
      // Commands: held valid until taken, random gaps between them
      // The next command is often offered while one runs, so the port
      // sees backpressure.
      if (!next_presented && cmd_gap > 0) begin
        cmd_gap--;
      end else if (!next_presented) begin
        int pick;
        next_cmd      = random_command();
        next_mode     = FailNone;
        next_err_beat = -1;
        if (next_cmd.op == CmdLoad) begin
          pick = $urandom_range(0, 9);
          next_mode = (pick < 6) ? FailNone : (pick < 8) ? FailDma :
              fail_mode_e'($urandom_range(FailKind, FailLinesBig));
          next_cmd.host_addr = mem.build((next_cmd.limit == 0) ? line_t'(1) : next_cmd.limit,
                                         next_mode, next_err_beat);
        end
        if (full_speed) begin
          next_cmd.op        = CmdLoad;
          next_cmd.tenant    = '0;
          next_cmd.slot      = 1'b0;
          next_cmd.base      = '0;
          next_cmd.limit     = line_t'(48);
          next_mode          = FailNone;
          next_cmd.host_addr = mem.build(next_cmd.limit, next_mode, next_err_beat);
        end
        next_presented = 1;
      end
      cmd_valid    = next_presented;
      cmd          = next_cmd;

      // Alias bits, each high for stretches of a few tens of cycles
      for (int t = 0; t < NumTenants; t++) begin
        if (reset_alias[t] ? ($urandom_range(0, 14) == 0) : ($urandom_range(0, 39) == 0)) begin
          reset_alias[t] = !reset_alias[t];
        end
      end

      // Host reads
      rd_req_ready = full_speed || ($urandom_range(0, 9) < 5);
      dma.drive(rd_data_valid, rd_data, full_speed);
      wr_ready = full_speed || ($urandom_range(0, 9) < 6);

      // Malformed reports
      for (int l = 0; l < NumLanes; l++) begin
        malformed_valid[l] = ($urandom_range(0, 999) < 2);
        malformed_tenant[l] = tenant_t'($urandom_range(0, (NumTenants < 64) ? NumTenants + 2 : 63));
        // Reports that race a reset of their own tenant
        if (l == 0 && cmd_accepted && cur_cmd.op == CmdReset && $urandom_range(0, 3) == 0) begin
          malformed_valid[l]  = 1'b1;
          malformed_tenant[l] = cur_cmd.tenant;
        end
        mal_prev[l]        = malformed_valid[l];
        mal_tenant_prev[l] = malformed_tenant[l];
      end

      // Count events. Pins go to the active slot, segments to slots with a
      // pinned flow, releases only where something is held. A tenant with a
      // command in flight gets none.
      pin_valid     = 1'b0;
      seg_pin_valid = 1'b0;
      retire_valid  = 1'b0;
      begin
        int t;
        int s;
        bit last_unpin;
        t = pick_tenant();
        s = $urandom_range(0, 1);
        if (!busy_tenant(t)) begin
          if ($urandom_range(0, 2) == 0 && model.state[t][s] == SlotActive) begin
            pin_valid = 1'b1;
            pin_inc   = 1'b1;
          end else if ($urandom_range(0, 1) == 0 && model.flows[t][s] > 0) begin
            pin_valid = 1'b1;
            pin_inc   = 1'b0;
          end
          pin_tenant = tenant_t'(t);
          pin_slot   = 1'(s);
        end
        t = pick_tenant();
        s = $urandom_range(0, 1);
        // A segment never arrives on a slot whose last pin goes in the same cycle.
        last_unpin = pin_valid && !pin_inc && int'(pin_tenant) == t && pin_slot == 1'(s) &&
                     model.flows[t][s] == 1 && model.segs[t][s] == 0;
        if (!busy_tenant(t) && model.flows[t][s] > 0 && !last_unpin) begin
          seg_pin_valid  = ($urandom_range(0, 2) == 0);
          seg_pin_tenant = tenant_t'(t);
          seg_pin_slot   = 1'(s);
        end
        t = pick_tenant();
        s = $urandom_range(0, 1);
        retire_hold = 1'b0;
        if (!busy_tenant(t) && model.segs[t][s] > 0) begin
          retire_valid  = ($urandom_range(0, 1) == 0);
          retire_tenant = tenant_t'(t);
          retire_slot   = 1'(s);
          // a migrated segment also releases its hold on the other slot
          retire_hold   = retire_valid && (model.flows[t][!s] > 0) && !(pin_valid && !pin_inc &&
              int'(pin_tenant) == t && pin_slot == 1'(!s)) && ($urandom_range(0, 3) == 0);
        end
        if (pin_valid) model.flows[pin_tenant][pin_slot] += pin_inc ? 1 : -1;
        if (seg_pin_valid) model.segs[seg_pin_tenant][seg_pin_slot]++;
        if (retire_valid) model.segs[retire_tenant][retire_slot]--;
        if (retire_hold) begin
          model.flows[retire_tenant][!retire_slot]--;
          holds_seen++;
        end
      end

      // HANDSHAKES OF THIS CYCLE
      #1;
      if (decode_next) begin
        decode_next = 0;
        alias_seen  = (cur_cmd.tenant < NumTenants) && reset_alias[cur_cmd.tenant];
        expect_accept = model.result(cur_cmd, snap, cur_mode, alias_seen);
      end
      if (cmd_valid && cmd_ready) begin
        if (cmd_accepted) fail("command taken while another runs");
        cur_cmd        = next_cmd;
        cur_mode       = next_mode;
        cur_err_beat   = next_err_beat;
        next_presented = 0;
        cmd_gap        = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 30) : 0;
        cmd_accepted   = 1;
        accept_cycle   = cycle;
        snap           = model.state;
        expect_accept  = model.result(cur_cmd, snap, cur_mode, 0);
        decode_next    = 1;
        lines_written  = 0;
        next_line      = cur_cmd.base;
        if (cur_cmd.op == CmdLoad) dma.start(cur_cmd.host_addr, cur_cmd.limit);
        for (int t = 0; t < NumTenants; t++) reset_pulses[t] = 0;
      end
      if (cmd_valid && !cmd_ready) busy_cmd_cycles++;
      // The command offered in the first cycle after reset is taken in the second.
      if (after_reset == 1 && !(cmd_valid && cmd_ready)) begin
        fail("command offered after reset not taken in the second cycle");
      end
      if (after_reset >= 0) after_reset++;
      if (after_reset > 1) after_reset = -1;
      if (rd_req_valid && rd_req_ready) dma.take_request(rd_req);
      if (rd_data_valid && rd_data_ready) dma.beat_taken();
      if (wr_valid && wr_ready) begin
        if (!(cmd_accepted && cur_cmd.op == CmdLoad)) begin
          fail("rule-memory write outside a load");
        end else begin
          if (wr.line != next_line || int'(wr.line) >= int'(cur_cmd.base) + int'(cur_cmd.limit)) begin
            fail($sformatf("write to line %0d, expected %0d", wr.line, next_line));
          end
          if (wr.data != mem.line_at(cur_cmd.host_addr + 64'(64 * (wr.line - cur_cmd.base)))) begin
            fail($sformatf("line %0d data differs from the host image", wr.line));
          end
          next_line++;
          lines_written++;
        end
      end
    end

    $display(
        "image: results ok %0d busy %0d overlap %0d region %0d dma %0d header %0d notready %0d badop %0d resetbusy %0d",
        result_seen[CmdOk], result_seen[CmdSlotBusy], result_seen[CmdOverlap],
        result_seen[CmdBadRegion], result_seen[CmdDmaErr], result_seen[CmdBadHeader],
        result_seen[CmdNotReady], result_seen[CmdBadOp], result_seen[CmdResetBusy]);
    $display(
        "image: %0d frees, %0d stops, %0d tenant resets, %0d reads (%0d cut at a page end), max %0d outstanding, %0d cycles with the command held",
        frees_seen, stops_seen, resets_seen, dma.req_count, dma.page_splits, dma.max_outstanding,
        busy_cmd_cycles);
    for (int r = 0; r < 9; r++) begin
      if (result_seen[r] < 2)
        fail($sformatf("result %s seen %0d times", cmd_result_e'(r), result_seen[r]));
    end
    $display("image: %0d attaches, %0d drains, %0d hold releases", attach_seen, drain_seen,
             holds_seen);
    if (holds_seen < 5 || attach_seen < 5 || drain_seen < 5) begin
      fail("attach, drain or hold traffic too thin");
    end
    if (frees_seen < 5 || stops_seen < 5 || resets_seen < 5 || dma.max_outstanding < 2 ||
        dma.page_splits < 5) begin
      fail("traffic too thin");
    end
    if (first_cmd_after_reset != 3) fail("not every reset was applied");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
