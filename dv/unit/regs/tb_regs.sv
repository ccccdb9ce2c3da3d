// Register block testbench: APB traffic against a cycle model built from the register header.
module tb_regs;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumCycles = 80000;
  // Back-to-back records of maximum size for one tenant, long enough to carry
  // the record counters into their high words
  localparam int unsigned CarryCycles = 210000;
  localparam int unsigned CarryTenant = (NumTenants > 1) ? 1 : 0;

  // HEADER ACCESS
  import "DPI-C" function int unsigned hdr_const(
    input  string name,
    output int    found
  );
  import "DPI-C" function int unsigned hdr_mask(input string name);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = !clk;

  // DUT
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  global_cfg_t global_cfg;
  tenant_cfg_t tenant_cfg[NumTenants];
  logic [NumTenants-1:0] tail_write;
  logic limits_write;
  tenant_t limits_tenant;
  logic cmd_valid;
  cmd_t cmd;
  logic cmd_ready;
  logic cmd_done;
  cmd_result_e cmd_result;
  logic init_done;
  slot_info_t slot_info[NumTenants][2];
  logic [NumTenants-1:0] cur_valid;
  logic [NumTenants-1:0] cur_slot;
  logic [NumTenants-1:0] tenant_stop;
  logic [NumTenants-1:0] ring_err;
  logic [15:0] ring_head[NumTenants];
  logic [31:0] bad_tenant_count;
  logic irq_stopped;
  logic irq_slot_free;
  logic cnt_valid[4];  // segments, pieces, node reads, reports
  tenant_t cnt_tenant[4];
  logic [8:0] read_amount;
  logic cpl_fire;
  logic [63:0] cpl_data;
  logic cpl_last;

  imd_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .s_apb_req_i        (apb_req),
      .s_apb_rsp_o        (apb_rsp),
      .irq_o              (irq),
      .global_cfg_o       (global_cfg),
      .tenant_cfg_o       (tenant_cfg),
      .tail_write_o       (tail_write),
      .limits_write_o     (limits_write),
      .limits_tenant_o    (limits_tenant),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .cmd_ready_i        (cmd_ready),
      .cmd_done_i         (cmd_done),
      .cmd_result_i       (cmd_result),
      .init_done_i        (init_done),
      .slot_info_i        (slot_info),
      .cur_valid_i        (cur_valid),
      .cur_slot_i         (cur_slot),
      .tenant_stop_i      (tenant_stop),
      .ring_err_i         (ring_err),
      .ring_head_i        (ring_head),
      .bad_tenant_count_i (bad_tenant_count),
      .irq_stopped_i      (irq_stopped),
      .irq_slot_free_i    (irq_slot_free),
      .seg_count_valid_i   (cnt_valid[0]),
      .seg_count_tenant_i  (cnt_tenant[0]),
      .piece_count_valid_i (cnt_valid[1]),
      .piece_count_tenant_i(cnt_tenant[1]),
      .read_count_valid_i  (cnt_valid[2]),
      .read_count_tenant_i (cnt_tenant[2]),
      .read_count_i        (read_amount),
      .rpt_count_valid_i   (cnt_valid[3]),
      .rpt_count_tenant_i  (cnt_tenant[3]),
      .cpl_fire_i          (cpl_fire),
      .cpl_data_i          (cpl_data),
      .cpl_last_i          (cpl_last)
  );

  int errors = 0;
  longint now;
  longint stop_focus_until;  // reads favour the stop counters while stops queue

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("FAILED: %s (time %0t)", msg, $time);
    end
  endfunction

  // HEADER FIELDS
  class header_t;
    int unsigned masks[string];

    function int unsigned addr(string name);
      int found;
      int unsigned value;
      value = hdr_const(name, found);
      if (found == 0) begin
        fail($sformatf("header has no %s", name));
      end
      return value;
    endfunction

    function int unsigned mask(string name);
      if (!masks.exists(name)) begin
        masks[name] = hdr_mask(name);
        if (masks[name] == 0) begin
          fail($sformatf("header has no field %s", name));
        end
      end
      return masks[name];
    endfunction

    function int unsigned get(string name, logic [31:0] word);
      int unsigned m;
      m = mask(name);
      return (word & m) >> $clog2(m & -m);
    endfunction

    function logic [31:0] put(string name, int unsigned value);
      int unsigned m;
      m = mask(name);
      return (value << $clog2(m & -m)) & m;
    endfunction
  endclass

  header_t hdr = new();

  // REGISTER MODEL
  // One entry per register: writable bits from the header's fields, the
  // reset value from the specification's rules, and the access kind.
  typedef enum {
    AccRW,
    AccRO,
    AccWO,
    AccW1C
  } access_e;

  class reg_def_t;
    logic [15:0] offset;
    access_e access;
    logic [31:0] rw_mask;
    logic [31:0] reset;
    bit counter;
    function new(logic [15:0] offset, access_e access, logic [31:0] rw_mask, logic [31:0] reset);
      this.offset  = offset;
      this.access  = access;
      this.rw_mask = rw_mask;
      this.reset   = reset;
    endfunction
  endclass

  // A counter event and the first iteration whose setup phase must see it
  typedef struct {
    int tenant;
    int index;
    longint unsigned amount;
    longint due;
  } cnt_event_t;

  class regs_model_t;
    reg_def_t gdefs[logic [15:0]];
    reg_def_t tdefs[logic [15:0]];
    reg_def_t cdefs[logic [15:0]];
    logic [31:0] gword[logic [15:0]];
    logic [31:0] tword[NumTenants][logic [15:0]];
    logic [3:0] irq_status;
    logic irq_expect;
    logic busy;
    logic cmd_valid;
    cmd_t cmd_expect;
    logic [3:0] last_result;
    logic [63:0] counters[NumTenants][RegCntNum];
    cnt_event_t pending[$];
    logic [31:0] count_high;
    logic [NumTenants-1:0] stop_pending;
    logic [NumTenants-1:0] ring_err_prev;

    function void add_global(logic [15:0] a, access_e acc, logic [31:0] m, logic [31:0] r);
      reg_def_t d = new(a, acc, m, r);
      gdefs[a] = d;
    endfunction

    function void add_tenant(logic [15:0] a, access_e acc, logic [31:0] m, logic [31:0] r);
      reg_def_t d = new(a, acc, m, r);
      tdefs[a] = d;
    endfunction

    // Floor a quarter of the fair share, cap the whole pool
    function logic [31:0] pool(int unsigned total);
      return hdr.put("IMD_T_FLOOR", total / NumTenants / 4) | hdr.put("IMD_T_CAP", total);
    endfunction

    function new();
      logic [31:0] ctx_mask;
      int unsigned fair;
      int unsigned ctx_min;
      logic [31:0] cfg0;
      logic [31:0] cfg1;
      logic [31:0] limits;
      logic [31:0] region;
      logic [31:0] tctrl;
      logic [31:0] ctx;
      fair = (Cfg.NumLanes * Cfg.NumCtx) / NumTenants;
      ctx_min = (fair > 1) ? fair / 2 : 1;
      cfg0 = hdr.put("IMD_CFG0_LANES", Cfg.NumLanes) | hdr.put("IMD_CFG0_BANKS", Cfg.NumBanks);
      cfg0 = cfg0 | hdr.put("IMD_CFG0_TENANTS", NumTenants) | hdr.put("IMD_CFG0_CTX", Cfg.NumCtx);
      cfg1 = hdr.put("IMD_CFG1_FLOWS", Cfg.NumFlows) | hdr.put("IMD_CFG1_BLOCKS", Cfg.NumBlocks);
      limits = hdr.mask("IMD_T_FLOOR") | hdr.mask("IMD_T_CAP");
      region = hdr.mask("IMD_REGION_BASE") | hdr.mask("IMD_REGION_LIMIT");
      tctrl = hdr.mask("IMD_T_CTRL_ENABLE") | hdr.mask("IMD_T_CTRL_TRUNC");
      tctrl = tctrl | hdr.mask("IMD_T_CTRL_RING_EN");
      ctx_mask = hdr.mask("IMD_T_CTX_MIN") | hdr.mask("IMD_T_CTX_MAX");
      ctx = hdr.put("IMD_T_CTX_MIN", ctx_min) | hdr.put("IMD_T_CTX_MAX", 2 * fair);

      add_global(RegId, AccRO, 0, hdr.addr("IMD_ID_VALUE"));
      add_global(RegCfg0, AccRO, 0, cfg0);
      add_global(RegCfg1, AccRO, 0, cfg1);
      add_global(RegStatus, AccRO, 0, 0);
      add_global(RegCtrl, AccRW, hdr.mask("IMD_CTRL_ENABLE"), 0);
      add_global(RegIrqStatus, AccW1C, hdr.addr("IMD_IRQ_ALL_MASK"), 0);
      add_global(RegIrqEnable, AccRW, hdr.addr("IMD_IRQ_ALL_MASK"), 0);
      add_global(RegBlkShared, AccRW, hdr.mask("IMD_SHARED"), Cfg.NumBlocks / 2);
      add_global(RegRecShared, AccRW, hdr.mask("IMD_SHARED"), Cfg.NumRecords / 2);
      add_global(RegPieceShared, AccRW, hdr.mask("IMD_SHARED"), Cfg.NumPieces / 2);
      add_global(RegCmd, AccWO, 0, 0);
      add_global(RegCmdHostLo, AccRW, hdr.mask("IMD_CMD_HOST_LO"), 0);
      add_global(RegCmdHostHi, AccRW, 32'hFFFF_FFFF, 0);
      add_global(RegCmdRegion, AccRW, region, 0);
      add_global(RegCmdStatus, AccRO, 0, 0);
      add_global(RegBadTenant, AccRO, 0, 0);
      add_global(RegStoppedLo, AccRO, 0, 0);
      add_global(RegStoppedHi, AccRO, 0, 0);
      add_global(RegRingErrLo, AccRO, 0, 0);
      add_global(RegRingErrHi, AccRO, 0, 0);
      add_global(RegVersion, AccRO, 0, hdr.put("IMD_VERSION_IMAGE", hdr.addr("IMD_VERSION_IMAGE")
                 ) | hdr.put("IMD_VERSION_MAP", hdr.addr("IMD_VERSION_MAP")));
      add_global(RegCfg2, AccRO, 0, hdr.put("IMD_CFG2_RECORDS", Cfg.NumRecords) | hdr.put(
                 "IMD_CFG2_PIECES", Cfg.NumPieces));
      add_global(RegCfg3, AccRO, 0, hdr.put("IMD_CFG3_RM_LINES", Cfg.NumBanks * 512) | hdr.put(
                 "IMD_CFG3_MAX_SEG", Cfg.MaxSegBytes));

      add_tenant(16'(RegTCtrl), AccRW, tctrl, 0);
      add_tenant(16'(RegTStatus), AccRO, 0, 0);
      add_tenant(16'(RegTReadQuantum), AccRW, hdr.mask("IMD_T_READ_QUANTUM"), 256);
      add_tenant(16'(RegTRptQuantum), AccRW, hdr.mask("IMD_T_RPT_QUANTUM"), 16);
      add_tenant(16'(RegTCtxLimits), AccRW, ctx_mask, ctx);
      add_tenant(16'(RegTBlkLimits), AccRW, limits, pool(Cfg.NumBlocks));
      add_tenant(16'(RegTRecLimits), AccRW, limits, pool(Cfg.NumRecords));
      add_tenant(16'(RegTPieceLimits), AccRW, limits, pool(Cfg.NumPieces));
      add_tenant(16'(RegTFlowMax), AccRW, hdr.mask("IMD_T_FLOW_MAX"), Cfg.NumFlows);
      add_tenant(16'(RegTRingBaseLo), AccRW, hdr.mask("IMD_T_RING_BASE_LO"), 0);
      add_tenant(16'(RegTRingBaseHi), AccRW, 32'hFFFF_FFFF, 0);
      add_tenant(16'(RegTRingSize), AccRW, hdr.mask("IMD_T_RING_LOG2"), hdr.addr("IMD_RING_LOG2_MIN"
                 ));
      add_tenant(16'(RegTRingTail), AccRW, hdr.mask("IMD_T_RING_PTR"), 0);
      add_tenant(16'(RegTRingHead), AccRO, 0, 0);
      add_tenant(16'(RegTSlot0), AccRO, 0, 0);
      add_tenant(16'(RegTSlot1), AccRO, 0, 0);
      add_tenant(16'(RegTSlotRegion0), AccRO, 0, 0);
      add_tenant(16'(RegTSlotRegion1), AccRO, 0, 0);
      for (int k = 0; k < int'(hdr.addr("IMD_CNT_NUM")); k++) begin
        for (int half = 0; half < 2; half++) begin
          reg_def_t d = new(16'(8 * k + half * hdr.addr("IMD_CNT_HI")), AccRO, 0, 0);
          d.counter = 1;
          cdefs[d.offset] = d;
        end
      end
      reset();
    endfunction

    function void reset();
      foreach (gdefs[a]) gword[a] = gdefs[a].reset;
      for (int t = 0; t < NumTenants; t++) begin
        foreach (tdefs[a]) tword[t][a] = tdefs[a].reset;
      end
      irq_status    = '0;
      irq_expect    = 1'b0;
      busy          = 1'b0;
      cmd_valid     = 1'b0;
      cmd_expect    = '0;
      last_result   = '0;
      ring_err_prev = '0;
      stop_pending  = '0;
      count_high    = '0;
      pending.delete();
      for (int t = 0; t < NumTenants; t++) begin
        for (int k = 0; k < RegCntNum; k++) counters[t][k] = '0;
      end
    endfunction

    function void count(int tenant, int index, longint unsigned amount, longint due);
      cnt_event_t e;
      if (tenant >= NumTenants || amount == 0) return;
      e.tenant = tenant;
      e.index  = index;
      e.amount = amount;
      e.due    = due;
      pending.push_back(e);
    endfunction

    // Applies every event due by the given iteration
    function void settle(longint now);
      cnt_event_t keep[$];
      foreach (pending[i]) begin
        if (pending[i].due <= now) begin
          counters[pending[i].tenant][pending[i].index] += pending[i].amount;
        end else begin
          keep.push_back(pending[i]);
        end
      end
      pending = keep;
    endfunction

    // Address class: global register, tenant register or none.
    function reg_def_t lookup(logic [15:0] a, output int tenant);
      logic [15:0] offset;
      tenant = -1;
      if (a[1:0] != 0) return null;
      if (a < RegTenantBase) begin
        return gdefs.exists(a) ? gdefs[a] : null;
      end
      if (a >= hdr.addr("IMD_CNT_BASE")) begin
        if (int'((a - hdr.addr("IMD_CNT_BASE")) / hdr.addr("IMD_CNT_STRIDE")) >= NumTenants) begin
          return null;
        end
        tenant = int'((a - hdr.addr("IMD_CNT_BASE")) / hdr.addr("IMD_CNT_STRIDE"));
        offset = 16'((a - hdr.addr("IMD_CNT_BASE")) % hdr.addr("IMD_CNT_STRIDE"));
        return cdefs.exists(offset) ? cdefs[offset] : null;
      end
      if (int'((a - RegTenantBase) / RegTenantStride) >= NumTenants) return null;
      tenant = int'((a - RegTenantBase) / RegTenantStride);
      offset = 16'((a - RegTenantBase) % RegTenantStride);
      return tdefs.exists(offset) ? tdefs[offset] : null;
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) old[8*b+:8] = data[8*b+:8];
      end
      return old;
    endfunction

    // Read value and error of a transfer seen in its setup phase
    function logic [31:0] read_value(reg_def_t d, int tenant);
      logic [31:0] v;
      int s;
      v = '0;
      if (tenant < 0) begin
        unique case (d.offset)
          RegStatus:
          v = hdr.put("IMD_STATUS_INIT_DONE", init_done) | hdr.put("IMD_STATUS_CMD_BUSY", busy);
          RegIrqStatus: v = 32'(irq_status);
          RegCmd: v = '0;
          RegCmdStatus:
          v = hdr.put("IMD_CMD_STATUS_BUSY", busy) | hdr.put("IMD_CMD_STATUS_RESULT", last_result);
          RegBadTenant: v = bad_tenant_count;
          RegStoppedLo: v = 32'(64'(tenant_stop));
          RegStoppedHi: v = 32'(64'(tenant_stop) >> 32);
          RegRingErrLo: v = 32'(64'(ring_err));
          RegRingErrHi: v = 32'(64'(ring_err) >> 32);
          default: v = gword[d.offset];
        endcase
      end else if (d.counter) begin
        // A low-word read captures the high word for later high-word reads
        if (d.offset % 8 == hdr.addr("IMD_CNT_HI")) begin
          v = count_high;
        end else begin
          v          = counters[tenant][d.offset/8][31:0];
          count_high = counters[tenant][d.offset/8][63:32];
        end
      end else begin
        s = (d.offset == 16'(RegTSlot1) || d.offset == 16'(RegTSlotRegion1)) ? 1 : 0;
        unique case (d.offset)
          16'(RegTStatus):
          v = hdr.put("IMD_T_STATUS_STOPPED", tenant_stop[tenant]) |
              hdr.put("IMD_T_STATUS_RING_ERR", ring_err[tenant]) |
              hdr.put("IMD_T_STATUS_CUR_VALID", cur_valid[tenant]) |
              hdr.put("IMD_T_STATUS_CUR_SLOT", cur_slot[tenant]);
          16'(RegTRingHead): v = hdr.put("IMD_T_RING_PTR", ring_head[tenant]);
          16'(RegTSlot0), 16'(RegTSlot1):
          v = hdr.put("IMD_T_SLOT_STATE", slot_info[tenant][s].state) |
              hdr.put("IMD_T_SLOT_EPOCH", slot_info[tenant][s].epoch) |
              hdr.put("IMD_T_SLOT_COUNT", slot_info[tenant][s].count);
          16'(RegTSlotRegion0), 16'(RegTSlotRegion1):
          v = hdr.put("IMD_REGION_BASE", slot_info[tenant][s].base) |
              hdr.put("IMD_REGION_LIMIT", slot_info[tenant][s].limit);
          default: v = tword[tenant][d.offset];
        endcase
      end
      return v;
    endfunction

    // Errors known at the setup phase. A busy command register is checked at access.
    function bit setup_error(logic [15:0] a, logic write, logic [31:0] data, logic [3:0] strb);
      reg_def_t d;
      int tenant;
      d = lookup(a, tenant);
      if (d == null) return 1;
      if (write && d.access == AccRO) return 1;
      if (write && tenant >= 0 && d.offset == 16'(RegTRingSize)) begin
        int unsigned log2;
        log2 = hdr.get("IMD_T_RING_LOG2", merge(tword[tenant][d.offset], data, strb));
        if (log2 < hdr.addr("IMD_RING_LOG2_MIN")) return 1;
      end
      return 0;
    endfunction

    function void write(logic [15:0] a, logic [31:0] data, logic [3:0] strb);
      reg_def_t d;
      int tenant;
      d = lookup(a, tenant);
      if (tenant >= 0) begin
        tword[tenant][d.offset] = merge(tword[tenant][d.offset], data, strb) & d.rw_mask;
      end else if (d.access == AccRW) begin
        gword[d.offset] = merge(gword[d.offset], data, strb) & d.rw_mask;
      end
    endfunction

    function cmd_t command(logic [31:0] word);
      cmd_t c;
      c.op         = cmd_op_e'(hdr.get("IMD_CMD_OP", word));
      c.tenant     = tenant_t'(hdr.get("IMD_CMD_TENANT", word));
      c.slot       = 1'(hdr.get("IMD_CMD_SLOT", word));
      c.src_tenant = tenant_t'(hdr.get("IMD_CMD_SRC_TENANT", word));
      c.src_slot   = 1'(hdr.get("IMD_CMD_SRC_SLOT", word));
      c.host_addr  = {gword[RegCmdHostHi], gword[RegCmdHostLo]};
      c.base       = line_t'(hdr.get("IMD_REGION_BASE", gword[RegCmdRegion]));
      c.limit      = line_t'(hdr.get("IMD_REGION_LIMIT", gword[RegCmdRegion]));
      return c;
    endfunction
  endclass

  regs_model_t model;

  // APB TRANSFER
  class apb_xfer_t;
    logic [15:0] addr;
    logic write;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] expect_data;
    bit expect_err;
    bit is_cmd;
    int gap;
  endclass

  // Picks an address: mostly mapped registers, also holes, unaligned and
  // tenants beyond the configured count.
  function automatic apb_xfer_t random_xfer(regs_model_t m);
    apb_xfer_t x = new();
    int pick;
    logic [15:0] keys[$];
    pick = $urandom_range(0, 109);
    if (now < stop_focus_until && $urandom_range(0, 4) != 0) begin
      x.addr = hdr.addr("IMD_CNT_BASE") + 16'($urandom_range(0, NumTenants - 1) * hdr.addr(
                                              "IMD_CNT_STRIDE")) + 16'(hdr.addr("IMD_CNT_STOPS"));
    end else if (pick >= 100) begin
      // Counter page, mapped offsets mostly, low words twice as often
      x.addr = hdr.addr("IMD_CNT_BASE") +
          16'($urandom_range(0, NumTenants - 1) * hdr.addr("IMD_CNT_STRIDE"));
      if (pick < 107) begin
        x.addr += 16'(8 * $urandom_range(0, hdr.addr("IMD_CNT_NUM") - 1));
        if ($urandom_range(0, 2) == 0) x.addr += 16'(hdr.addr("IMD_CNT_HI"));
      end else begin
        x.addr += 16'(4 * $urandom_range(0, 63));
      end
    end else if (pick < 30) begin
      foreach (m.gdefs[a]) keys.push_back(a);
      x.addr = keys[$urandom_range(0, keys.size()-1)];
      if ($urandom_range(0, 3) == 0) x.addr = RegCmd;
    end else if (pick < 75) begin
      foreach (m.tdefs[a]) keys.push_back(a);
      x.addr = RegTenantBase + 16'($urandom_range(0, NumTenants - 1) * RegTenantStride) +
          keys[$urandom_range(0, keys.size()-1)];
    end else if (pick < 83) begin
      x.addr = 16'($urandom_range(0, 16'h0FFF) & ~3);
    end else if (pick < 88) begin
      x.addr = RegTenantBase + 16'($urandom_range(0, NumTenants - 1) * RegTenantStride) +
          16'($urandom_range(0, 31) * 4);
    end else if (pick < 93) begin
      x.addr = 16'($urandom_range(RegTenantBase + NumTenants * RegTenantStride, 16'hFFFC));
    end else begin
      x.addr      = 16'($urandom_range(0, 16'hFFFF));
      x.addr[1:0] = 2'($urandom_range(1, 3));
    end
    x.write = $urandom_range(0, 1);
    if (now < stop_focus_until && x.addr[7:0] == hdr.addr("IMD_CNT_STOPS")) x.write = 0;
    x.data  = $urandom();
    if ($urandom_range(0, 3) == 0) x.data[3:0] = 4'($urandom_range(0, 15));
    x.strb   = ($urandom_range(0, 4) == 0) ? 4'($urandom_range(0, 15)) : 4'hF;
    x.gap    = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 4) : 0;
    x.is_cmd = (x.addr == RegCmd);
    return x;
  endfunction

  // STIMULUS STATE
  apb_xfer_t cur;
  int phase;  // 0 idle gap, 1 setup, 2 access
  int gap_left;
  bit done_pending;
  int done_delay;
  bit last_write_ok;
  apb_xfer_t last_write;
  int cmds_started;
  int cmds_refused;
  int transfers;
  int errors_seen;
  logic cnt_valid_prev[4];
  tenant_t cnt_tenant_prev[4];
  int unsigned cnt_amount_prev[4];
  logic cpl_fire_prev;
  logic cpl_last_prev;
  logic [63:0] cpl_data_prev;
  int cpl_beat_prev;
  cpl_beat0_t cpl_beat0_prev;
  cpl_beat1_t cpl_beat1_prev;
  int cpl_beat;  // beat of the next record handshake
  logic [NumTenants-1:0] stop_before;
  bit carry_mode;
  int irq_collisions[4];
  logic cmd_done_prev;
  logic [3:0] cmd_result_prev;
  logic irq_stopped_prev;
  logic irq_slot_free_prev;
  logic cmd_fire_prev;
  bit sweep_mode;
  int sweep_index;
  apb_xfer_t sweep_list[$];
  int tail_writes;
  int tail_writes_no_strobe;
  int tail_writes_same;
  apb_xfer_t burst_list[$];
  int limits_writes[3];  // block, record, piece
  int limits_runs;  // limits writes two cycles after one to another tenant
  int limits_refused;
  int limits_writes_no_strobe;
  int tenant_writes_other;
  longint last_limits_cycle;
  int last_limits_tenant;

  task automatic drive_idle_inputs();
    apb_req          = '0;
    cmd_ready        = 1'b0;
    cmd_done         = 1'b0;
    cmd_result       = CmdOk;
    irq_stopped      = 1'b0;
    irq_slot_free    = 1'b0;
    init_done        = 1'b0;
    cur_valid        = '0;
    cur_slot         = '0;
    tenant_stop      = '0;
    ring_err         = '0;
    bad_tenant_count = '0;
    read_amount      = '0;
    cpl_fire         = 1'b0;
    cpl_data         = '0;
    cpl_last         = 1'b0;
    for (int c = 0; c < 4; c++) begin
      cnt_valid[c]  = 1'b0;
      cnt_tenant[c] = '0;
    end
    for (int t = 0; t < NumTenants; t++) begin
      ring_head[t]    = '0;
      slot_info[t][0] = '0;
      slot_info[t][1] = '0;
    end
  endtask

  // True when the next cycle is the access phase of a write to RegIrqStatus
  function automatic bit irq_clear_next();
    return phase == 1 && cur != null && cur.write && cur.addr == RegIrqStatus && !cur.expect_err;
  endfunction

  // OUTPUT CHECKS
  function automatic void check_field(int t, string what, int unsigned got, int unsigned want);
    if (got != want) begin
      fail($sformatf("tenant_cfg_o[%0d].%s is 0x%0h, expected 0x%0h", t, what, got, want));
    end
  endfunction

  task automatic check_tenant_cfg(int t);
    tenant_cfg_t c;
    logic [31:0] w[logic [15:0]];
    c = tenant_cfg[t];
    w = model.tword[t];
    check_field(t, "enable", c.enable, hdr.get("IMD_T_CTRL_ENABLE", w[RegTCtrl]));
    check_field(t, "trunc", c.trunc, hdr.get("IMD_T_CTRL_TRUNC", w[RegTCtrl]));
    check_field(t, "ring_en", c.ring_en, hdr.get("IMD_T_CTRL_RING_EN", w[RegTCtrl]));
    check_field(t, "read_quantum", c.read_quantum, hdr.get("IMD_T_READ_QUANTUM", w[RegTReadQuantum]
                ));
    check_field(t, "rpt_quantum", c.rpt_quantum, hdr.get("IMD_T_RPT_QUANTUM", w[RegTRptQuantum]));
    check_field(t, "ctx_min", c.ctx_min, hdr.get("IMD_T_CTX_MIN", w[RegTCtxLimits]));
    check_field(t, "ctx_max", c.ctx_max, hdr.get("IMD_T_CTX_MAX", w[RegTCtxLimits]));
    check_field(t, "blk_floor", c.blk_floor, hdr.get("IMD_T_FLOOR", w[RegTBlkLimits]));
    check_field(t, "blk_cap", c.blk_cap, hdr.get("IMD_T_CAP", w[RegTBlkLimits]));
    check_field(t, "rec_floor", c.rec_floor, hdr.get("IMD_T_FLOOR", w[RegTRecLimits]));
    check_field(t, "rec_cap", c.rec_cap, hdr.get("IMD_T_CAP", w[RegTRecLimits]));
    check_field(t, "piece_floor", c.piece_floor, hdr.get("IMD_T_FLOOR", w[RegTPieceLimits]));
    check_field(t, "piece_cap", c.piece_cap, hdr.get("IMD_T_CAP", w[RegTPieceLimits]));
    check_field(t, "flow_max", c.flow_max, hdr.get("IMD_T_FLOW_MAX", w[RegTFlowMax]));
    check_field(t, "ring_base_lo", c.ring_base[31:0], w[RegTRingBaseLo]);
    check_field(t, "ring_base_hi", c.ring_base[63:32], w[RegTRingBaseHi]);
    check_field(t, "ring_log2", c.ring_log2, hdr.get("IMD_T_RING_LOG2", w[RegTRingSize]));
    check_field(t, "ring_tail", c.ring_tail, hdr.get("IMD_T_RING_PTR", w[RegTRingTail]));
  endtask

  task automatic check_outputs(bit all_tenants, int tenant);
    if (irq !== model.irq_expect) begin
      fail($sformatf("irq_o %0b, expected %0b", irq, model.irq_expect));
    end
    if (cmd_valid !== model.cmd_valid) begin
      fail($sformatf("cmd_valid_o %0b, expected %0b", cmd_valid, model.cmd_valid));
    end else if (cmd_valid && cmd !== model.cmd_expect) begin
      fail($sformatf("cmd_o %p, expected %p", cmd, model.cmd_expect));
    end
    if (global_cfg.enable != hdr.get("IMD_CTRL_ENABLE", model.gword[RegCtrl])) begin
      fail("global_cfg_o.enable differs from the register model");
    end
    if (global_cfg.blk_shared != model.gword[RegBlkShared] ||
        global_cfg.rec_shared != model.gword[RegRecShared] ||
        global_cfg.piece_shared != model.gword[RegPieceShared]) begin
      fail("global_cfg_o shared pools differ from the register model");
    end
    if (all_tenants) begin
      for (int t = 0; t < NumTenants; t++) check_tenant_cfg(t);
    end else if (tenant >= 0) begin
      check_tenant_cfg(tenant);
    end
  endtask

  // TAIL WRITE STROBE
  // Every write access to RegTRingTail is flagged for its tenant one cycle
  // after its access phase, whatever its byte strobes and value.
  function automatic logic [NumTenants-1:0] expected_tail_write(apb_xfer_t access_xfer,
                                                                bit access_ok);
    logic [NumTenants-1:0] expected;
    reg_def_t d;
    int t;
    expected = '0;
    if (access_xfer == null || !access_ok || !access_xfer.write) return expected;
    d = model.lookup(access_xfer.addr, t);
    if (d == null || t < 0 || d.counter || d.offset != 16'(RegTRingTail)) return expected;
    expected[t] = 1'b1;
    tail_writes++;
    if (access_xfer.strb == '0) tail_writes_no_strobe++;
    if ((model.merge(model.tword[t][d.offset], access_xfer.data, access_xfer.strb) & d.rw_mask)
        == model.tword[t][d.offset]) begin
      tail_writes_same++;
    end
    return expected;
  endfunction

  // LIMITS WRITE STROBE
  // A write access to RegTBlkLimits, RegTRecLimits or RegTPieceLimits of a
  // tenant is flagged with that tenant one cycle after its access phase, the
  // first cycle of the new floor. Returns the tenant, or -1 for no flag.
  function automatic int limits_kind(logic [15:0] offset);
    unique case (offset)
      16'(RegTBlkLimits): return 0;
      16'(RegTRecLimits): return 1;
      16'(RegTPieceLimits): return 2;
      default: return -1;
    endcase
  endfunction

  // Also for tenants at or above NumTenants
  function automatic int limits_kind_at(logic [15:0] addr);
    if (addr < RegTenantBase || addr >= RegCntBase) return -1;
    return limits_kind(16'((addr - RegTenantBase) % RegTenantStride));
  endfunction

  function automatic int expected_limits_write(apb_xfer_t access_xfer, bit access_ok,
                                               longint cycle);
    reg_def_t d;
    int t;
    int kind;
    if (access_xfer == null || !access_xfer.write) return -1;
    if (!access_ok) begin
      if (limits_kind_at(access_xfer.addr) >= 0) limits_refused++;
      return -1;
    end
    d = model.lookup(access_xfer.addr, t);
    if (d == null || t < 0 || d.counter) return -1;
    kind = limits_kind(d.offset);
    if (kind < 0) begin
      if (d.access == AccRW) tenant_writes_other++;
      return -1;
    end
    limits_writes[kind]++;
    if (access_xfer.strb == '0) limits_writes_no_strobe++;
    if (cycle == last_limits_cycle + 2 && t != last_limits_tenant) limits_runs++;
    last_limits_cycle  = cycle;
    last_limits_tenant = t;
    return t;
  endfunction

  // Writes to the limits registers of several tenants in a row, one transfer
  // every two cycles, mixed with other per-tenant writes, limits reads,
  // shared-pool writes and tenants beyond the configured count
  function automatic void build_limits_burst();
    logic [15:0] others[$];
    int tenant;
    int length;
    int slot_end;
    tenant   = $urandom_range(0, NumTenants - 1);
    length   = $urandom_range(3, 10);
    slot_end = (RegCntBase - RegTenantBase) / RegTenantStride;
    foreach (model.tdefs[a]) begin
      if (model.tdefs[a].access == AccRW && limits_kind(a) < 0) others.push_back(a);
    end
    for (int i = 0; i < length; i++) begin
      apb_xfer_t x = new();
      int pick;
      int slot;
      logic [15:0] offset;
      pick = $urandom_range(0, 19);
      if (NumTenants > 1) tenant = (tenant + $urandom_range(1, NumTenants - 1)) % NumTenants;
      slot   = (pick == 19) ? $urandom_range(NumTenants, slot_end - 1) : tenant;
      offset = 16'(RegTBlkLimits + 4 * $urandom_range(0, 2));
      if (pick >= 14 && pick < 17) offset = others[$urandom_range(0, others.size()-1)];
      x.addr = RegTenantBase + 16'(slot * RegTenantStride) + offset;
      if (pick == 17) x.addr = RegBlkShared + 16'(4 * $urandom_range(0, 2));
      x.write  = (pick != 18);
      x.data   = $urandom();
      x.strb   = ($urandom_range(0, 5) == 0) ? 4'($urandom_range(0, 15)) : 4'hF;
      x.gap    = 0;
      x.is_cmd = 0;
      burst_list.push_back(x);
    end
  endfunction

  // MODEL STEP
  // Applies what the DUT sampled at the edge just past. Counter events take
  // one more cycle, the specification's two-cycle counter latency.
  task automatic model_step(apb_xfer_t access_xfer, bit access_ok);
    logic [3:0] set;
    logic [31:0] w1c;
    longint due;
    logic [NumTenants-1:0] stop_take;
    model.irq_expect = |(model.irq_status & 4'(model.gword[RegIrqEnable]));

    // Counter events of the previous iteration enter reads set up three
    // iterations after it
    model.settle(now);
    due = now + 2;
    for (int c = 0; c < 4; c++) begin
      if (cnt_valid_prev[c]) model.count(cnt_tenant_prev[c], c, cnt_amount_prev[c], due);
    end
    if (cpl_fire_prev && cpl_beat_prev == 0) cpl_beat0_prev = cpl_beat0_t'(cpl_data_prev);
    if (cpl_fire_prev && cpl_beat_prev == 1) cpl_beat1_prev = cpl_beat1_t'(cpl_data_prev);
    if (cpl_fire_prev && cpl_last_prev) begin
      cpl_beat2_t b2;
      int t;
      b2 = cpl_beat2_t'(cpl_data_prev);
      t  = int'(cpl_beat0_prev.tenant);
      model.count(t, hdr.addr("IMD_CNT_NO_RECORD") / 8, cpl_beat0_prev.unrec, due);
      if (cpl_beat0_prev.status == StOk) model.count(t, hdr.addr("IMD_CNT_BYTES") / 8, b2.len, due);
      model.count(t, hdr.addr("IMD_CNT_WRITTEN") / 8, cpl_beat1_prev.n_reports, due);
      model.count(t, hdr.addr("IMD_CNT_DROPPED") / 8, cpl_beat1_prev.n_drops, due);
      model.count(t, hdr.addr("IMD_CNT_STATUS0") / 8 + int'(cpl_beat0_prev.status), 1, due);
    end
    if (cmd_done_prev && model.cmd_expect.op == CmdLoad) begin
      model.count(int'(model.cmd_expect.tenant), (cmd_result_prev == CmdOk) ? hdr.addr(
                  "IMD_CNT_LOADS") / 8 : hdr.addr("IMD_CNT_LOAD_ERRS") / 8, 1, due);
    end

    // Stops enter one per cycle from the pending set, lowest tenant first
    stop_take = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (model.stop_pending[t]) stop_take = NumTenants'(1) << t;
    end
    for (int t = 0; t < NumTenants; t++) begin
      if (stop_take[t]) model.count(t, hdr.addr("IMD_CNT_STOPS") / 8, 1, due);
    end
    model.stop_pending = (model.stop_pending & ~stop_take) | (tenant_stop & ~stop_before);
    stop_before = tenant_stop;

    set                 = '0;
    set[IrqCmdDone]     = cmd_done_prev;
    set[IrqStopped]     = irq_stopped_prev;
    set[IrqSlotFree]    = irq_slot_free_prev;
    set[IrqRingErr]     = |(ring_err & ~model.ring_err_prev);
    model.ring_err_prev = ring_err;

    w1c                 = '0;
    if (access_xfer != null && access_ok && access_xfer.write) begin
      if (access_xfer.addr == RegIrqStatus) begin
        w1c = model.merge('0, access_xfer.data, access_xfer.strb);
      end else if (access_xfer.is_cmd) begin
        model.cmd_expect = model.command(model.merge('0, access_xfer.data, access_xfer.strb));
        model.cmd_valid  = 1'b1;
        model.busy       = 1'b1;
      end else begin
        model.write(access_xfer.addr, access_xfer.data, access_xfer.strb);
      end
    end
    model.irq_status = (model.irq_status & ~4'(w1c)) | set;

    if (cmd_fire_prev) model.cmd_valid = 1'b0;
    if (cmd_done_prev) begin
      model.busy        = 1'b0;
      model.last_result = cmd_result_prev;
    end
  endtask

  // READ-BACK SWEEP
  function automatic void sweep_read(logic [15:0] addr);
    apb_xfer_t x = new();
    x.addr   = addr;
    x.write  = 0;
    x.data   = '0;
    x.strb   = '0;
    x.is_cmd = 0;
    x.gap    = 0;
    sweep_list.push_back(x);
  endfunction

  task automatic build_sweep();
    sweep_list.delete();
    foreach (model.gdefs[a]) sweep_read(a);
    for (int t = 0; t < NumTenants; t++) begin
      foreach (model.tdefs[a]) sweep_read(RegTenantBase + 16'(t * RegTenantStride) + a);
      // Low word then high word of every counter
      foreach (model.cdefs[a]) begin
        sweep_read(hdr.addr("IMD_CNT_BASE") + 16'(t * hdr.addr("IMD_CNT_STRIDE")) + a);
      end
    end
    sweep_index = 0;
  endtask

  function automatic void check_const(string name, int unsigned value);
    if (hdr.addr(name) != value) begin
      fail($sformatf("header %s is 0x%0h, imd_pkg gives 0x%0h", name, hdr.addr(name), value));
    end
  endfunction

  function automatic void check_mask(string name, int unsigned value);
    if (hdr.mask(name) != value) begin
      fail($sformatf("header %s mask is 0x%0h, imd_pkg gives 0x%0h", name, hdr.mask(name), value));
    end
  endfunction

  // Each record field of the header, set alone in its beat type
  function automatic void check_record_field(string name, logic [63:0] beat, string shift,
                                             string mask);
    logic [63:0] expect_beat;
    expect_beat = 64'(hdr.addr(mask)) << hdr.addr(shift);
    if (beat != expect_beat) begin
      fail($sformatf("header places %s at 0x%016h, imd_pkg at 0x%016h", name, expect_beat, beat));
    end
  endfunction

  function automatic void check_record_fields();
    cpl_beat1_t b1;
    cpl_beat2_t b2;
    b1           = '0;
    b1.n_reports = '1;
    check_record_field("written", b1, "IMD_CPL_WRITTEN_SHIFT", "IMD_CPL_COUNT_MASK");
    b1         = '0;
    b1.n_drops = '1;
    check_record_field("dropped", b1, "IMD_CPL_DROPPED_SHIFT", "IMD_CPL_COUNT_MASK");
    b2     = '0;
    b2.len = '1;
    check_record_field("length", b2, "IMD_CPL_LEN_SHIFT", "IMD_CPL_LEN_MASK");
    b2      = '0;
    b2.head = '1;
    check_record_field("head", b2, "IMD_CPL_HEAD_SHIFT", "IMD_CPL_HEAD_MASK");
    check_const("IMD_CPL_BEATS", 3);
  endfunction

  // MAIN LOOP
  int reset_at[$];
  int first_access_after_reset;
  int sweeps_done;

  initial begin
    apb_xfer_t access_xfer;
    bit access_ok;
    int touched_tenant;

    drive_idle_inputs();
    model = new();

    // Header against the package
    check_const("IMD_REG_ID", RegId);
    check_const("IMD_REG_CFG0", RegCfg0);
    check_const("IMD_REG_CFG1", RegCfg1);
    check_const("IMD_REG_STATUS", RegStatus);
    check_const("IMD_REG_CTRL", RegCtrl);
    check_const("IMD_REG_IRQ_STATUS", RegIrqStatus);
    check_const("IMD_REG_IRQ_ENABLE", RegIrqEnable);
    check_const("IMD_REG_BLK_SHARED", RegBlkShared);
    check_const("IMD_REG_REC_SHARED", RegRecShared);
    check_const("IMD_REG_PIECE_SHARED", RegPieceShared);
    check_const("IMD_REG_CMD", RegCmd);
    check_const("IMD_REG_CMD_HOST_LO", RegCmdHostLo);
    check_const("IMD_REG_CMD_HOST_HI", RegCmdHostHi);
    check_const("IMD_REG_CMD_REGION", RegCmdRegion);
    check_const("IMD_REG_CMD_STATUS", RegCmdStatus);
    check_const("IMD_REG_BAD_TENANT", RegBadTenant);
    check_const("IMD_REG_STOPPED_LO", RegStoppedLo);
    check_const("IMD_REG_STOPPED_HI", RegStoppedHi);
    check_const("IMD_REG_RING_ERR_LO", RegRingErrLo);
    check_const("IMD_REG_RING_ERR_HI", RegRingErrHi);
    check_const("IMD_TENANT_BASE", RegTenantBase);
    check_const("IMD_TENANT_STRIDE", RegTenantStride);
    check_const("IMD_T_CTRL", RegTCtrl);
    check_const("IMD_T_STATUS", RegTStatus);
    check_const("IMD_T_READ_QUANTUM", RegTReadQuantum);
    check_const("IMD_T_RPT_QUANTUM", RegTRptQuantum);
    check_const("IMD_T_CTX_LIMITS", RegTCtxLimits);
    check_const("IMD_T_BLK_LIMITS", RegTBlkLimits);
    check_const("IMD_T_REC_LIMITS", RegTRecLimits);
    check_const("IMD_T_PIECE_LIMITS", RegTPieceLimits);
    check_const("IMD_T_FLOW_MAX", RegTFlowMax);
    check_const("IMD_T_RING_BASE_LO", RegTRingBaseLo);
    check_const("IMD_T_RING_BASE_HI", RegTRingBaseHi);
    check_const("IMD_T_RING_SIZE", RegTRingSize);
    check_const("IMD_T_RING_TAIL", RegTRingTail);
    check_const("IMD_T_RING_HEAD", RegTRingHead);
    check_const("IMD_T_SLOT0", RegTSlot0);
    check_const("IMD_T_SLOT1", RegTSlot1);
    check_const("IMD_T_SLOT_REGION0", RegTSlotRegion0);
    check_const("IMD_T_SLOT_REGION1", RegTSlotRegion1);
    check_const("IMD_REG_VERSION", RegVersion);
    check_const("IMD_REG_CFG2", RegCfg2);
    check_const("IMD_REG_CFG3", RegCfg3);
    check_const("IMD_VERSION_IMAGE", ImageVersion);
    check_const("IMD_VERSION_MAP", RegMapVersion);
    check_const("IMD_CNT_BASE", RegCntBase);
    check_const("IMD_CNT_STRIDE", RegCntStride);
    check_const("IMD_CNT_NUM", RegCntNum);
    check_const("IMD_CNT_SEGS", RegCntSegs);
    check_const("IMD_CNT_PIECES", RegCntPieces);
    check_const("IMD_CNT_READS", RegCntReads);
    check_const("IMD_CNT_REPORTS", RegCntReports);
    check_const("IMD_CNT_NO_RECORD", RegCntNoRecord);
    check_const("IMD_CNT_BYTES", RegCntBytes);
    check_const("IMD_CNT_WRITTEN", RegCntWritten);
    check_const("IMD_CNT_DROPPED", RegCntDropped);
    check_const("IMD_CNT_STATUS0", RegCntStatus0);
    check_const("IMD_CNT_STOPS", RegCntStops);
    check_const("IMD_CNT_LOADS", RegCntLoads);
    check_const("IMD_CNT_LOAD_ERRS", RegCntLoadErrs);
    check_const("CNT_REG_5_STATUS9_HI", RegCntBase + 5 * RegCntStride + RegCntStatus0 + 9 * 8 + 4);
    check_const("T_REG_3_RING_TAIL", RegTenantBase + 3 * RegTenantStride + RegTRingTail);
    check_const("FIELD_GET_TENANT", 'h16);
    check_const("FIELD_SET_LIMIT", 'h1ABC_0000);
    check_const("IMD_ID_VALUE", ImageMagic);
    check_const("IMD_CMD_OP_NONE", CmdNone);
    check_const("IMD_CMD_OP_LOAD", CmdLoad);
    check_const("IMD_CMD_OP_ACTIVATE", CmdActivate);
    check_const("IMD_CMD_OP_ATTACH", CmdAttach);
    check_const("IMD_CMD_OP_DRAIN", CmdDrain);
    check_const("IMD_CMD_OP_RESET", CmdReset);
    check_const("IMD_CMD_OK", CmdOk);
    check_const("IMD_CMD_SLOT_BUSY", CmdSlotBusy);
    check_const("IMD_CMD_OVERLAP", CmdOverlap);
    check_const("IMD_CMD_BAD_REGION", CmdBadRegion);
    check_const("IMD_CMD_DMA_ERR", CmdDmaErr);
    check_const("IMD_CMD_BAD_HEADER", CmdBadHeader);
    check_const("IMD_CMD_NOT_READY", CmdNotReady);
    check_const("IMD_CMD_BAD_OP", CmdBadOp);
    check_const("IMD_CMD_RESET_BUSY", CmdResetBusy);
    check_const("IMD_SLOT_FREE", SlotFree);
    check_const("IMD_SLOT_LOADING", SlotLoading);
    check_const("IMD_SLOT_READY", SlotReady);
    check_const("IMD_SLOT_ACTIVE", SlotActive);
    check_const("IMD_SLOT_DRAINING", SlotDraining);
    check_const("IMD_SLOT_FAILED", SlotFailed);
    check_mask("IMD_IRQ_CMD_DONE", 1 << IrqCmdDone);
    check_mask("IMD_IRQ_STOPPED", 1 << IrqStopped);
    check_mask("IMD_IRQ_RING_ERR", 1 << IrqRingErr);
    check_mask("IMD_IRQ_SLOT_FREE", 1 << IrqSlotFree);
    check_record_fields();

    // One reset in each middle quarter, so that the read-back sweep after
    // each one completes before the next.
    for (int r = 1; r <= 3; r++) begin
      reset_at.push_back($urandom_range(r * NumCycles / 4 - 2000, r * NumCycles / 4 + 2000));
    end
    reset_at.sort();

    repeat (3) @(negedge clk);
    rst_ni             = 1'b1;
    cur                = null;
    phase              = 0;
    gap_left           = 0;
    done_pending       = 0;
    cmd_done_prev      = 0;
    irq_stopped_prev   = 0;
    irq_slot_free_prev = 0;
    cmd_fire_prev      = 0;
    for (int c = 0; c < 4; c++) cnt_valid_prev[c] = 0;
    cpl_fire_prev      = 0;
    cpl_beat           = 0;
    stop_before        = '0;
    carry_mode         = 0;
    stop_focus_until   = 0;
    last_limits_cycle  = -8;
    last_limits_tenant = -1;
    for (int b = 0; b < 4; b++) irq_collisions[b] = 0;
    first_access_after_reset = 0;
    sweep_mode               = 1;
    build_sweep();

    for (int cycle = 0; cycle < NumCycles + CarryCycles; cycle++) begin
      @(negedge clk);
      touched_tenant = -1;
      now            = cycle;
      carry_mode     = (cycle >= NumCycles);
      // Read everything back once more after the counters have carried
      if (cycle == NumCycles + CarryCycles - 30000) begin
        sweep_mode = 1;
        build_sweep();
      end

      // Reset in mid-traffic, asserted between edges and released on a
      // falling edge, so the next transfer's setup phase is the first cycle.
      if (reset_at.size() != 0 && cycle == reset_at[0]) begin
        void'(reset_at.pop_front());
        #2 rst_ni = 1'b0;
        drive_idle_inputs();
        repeat ($urandom_range(
            1, 3
        )) begin
          @(negedge clk);
          if (irq !== 1'b0 || cmd_valid !== 1'b0 || apb_rsp.pready !== 1'b0 ||
              tail_write !== '0 || limits_write !== 1'b0) begin
            fail("outputs not idle in reset");
          end
        end
        rst_ni = 1'b1;
        model.reset();
        cur                = null;
        phase              = 0;
        gap_left           = 0;
        done_pending       = 0;
        cmd_done_prev      = 0;
        irq_stopped_prev   = 0;
        irq_slot_free_prev = 0;
        cmd_fire_prev      = 0;
        for (int c = 0; c < 4; c++) cnt_valid_prev[c] = 0;
        cpl_fire_prev = 0;
        cpl_beat      = 0;
        stop_before   = '0;
        first_access_after_reset++;
        sweep_mode = 1;
        build_sweep();
        check_outputs(1, -1);
      end else begin
        // Effects of the previous cycle
        access_ok = (phase == 2) && (cur != null) && !cur.expect_err &&
                    !(cur.is_cmd && cur.write && model.busy);
        access_xfer = (phase == 2) ? cur : null;
        begin
          logic [NumTenants-1:0] expected;
          expected = expected_tail_write(access_xfer, access_ok);
          if (tail_write !== expected) begin
            fail($sformatf("tail_write_o 0x%0h, expected 0x%0h", tail_write, expected));
          end
        end
        begin
          int limits_expected;
          limits_expected = expected_limits_write(access_xfer, access_ok, cycle);
          if (limits_write !== (limits_expected >= 0)) begin
            fail($sformatf("limits_write_o %0b, expected %0b", limits_write, limits_expected >= 0));
          end else if (limits_expected >= 0 && limits_tenant !== tenant_t'(limits_expected)) begin
            fail($sformatf("limits_tenant_o %0d, expected %0d", limits_tenant, limits_expected));
          end
        end
        model_step(access_xfer, access_ok);
        if (phase == 2 && cur.write && access_ok && !cur.is_cmd) begin
          int t;
          void'(model.lookup(cur.addr, t));
          touched_tenant = t;
        end
        check_outputs((cycle % 64) == 0, touched_tenant);
        if (phase == 2) begin
          phase    = 0;
          gap_left = cur.gap;
          cur      = null;
        end
      end

      // Other ports: command agent, events, status inputs
      // A command that ends in the access cycle of a write to RegIrqStatus
      // meets the clear of its own cause
      if (irq_clear_next() && done_pending && $urandom_range(0, 1) == 0) done_delay = 0;
      cmd_done = 1'b0;
      if (done_pending) begin
        if (done_delay == 0) begin
          cmd_done     = 1'b1;
          cmd_result   = cmd_result_e'($urandom_range(0, 7));
          done_pending = 0;
        end else begin
          done_delay--;
        end
      end
      cmd_ready = cmd_valid && ($urandom_range(0, 3) == 0);
      if (cmd_valid && cmd_ready) begin
        done_pending = 1;
        done_delay   = $urandom_range(0, 12);
      end
      cmd_fire_prev      = cmd_valid && cmd_ready;
      cmd_done_prev      = cmd_done;
      cmd_result_prev    = cmd_result;

      irq_stopped        = ($urandom_range(0, 199) == 0);
      irq_slot_free      = ($urandom_range(0, 199) == 0);
      if ($urandom_range(0, 299) == 0) ring_err[$urandom_range(0, NumTenants-1)] = 1'b1;
      if ($urandom_range(0, 499) == 0) ring_err = '0;
      if (irq_clear_next() && $urandom_range(0, 1) == 0) begin
        irq_stopped = 1'b1;
        irq_slot_free = 1'b1;
        ring_err[$urandom_range(0, NumTenants-1)] = 1'b1;
      end
      irq_stopped_prev   = irq_stopped;
      irq_slot_free_prev = irq_slot_free;
      if (phase == 1 && cur.write && cur.addr == RegIrqStatus && !cur.expect_err) begin
        logic [31:0] w1c;
        logic [ 3:0] set;
        w1c              = model.merge('0, cur.data, cur.strb);
        set[IrqCmdDone]  = cmd_done;
        set[IrqStopped]  = irq_stopped;
        set[IrqRingErr]  = |(ring_err & ~model.ring_err_prev);
        set[IrqSlotFree] = irq_slot_free;
        for (int b = 0; b < 4; b++) begin
          if (w1c[b] && set[b]) irq_collisions[b]++;
        end
      end

      // Several stops may rise at once. A stop rises only when its earlier
      // rise is no longer pending, as a stop needs a tenant reset command in
      // between.
      if ($urandom_range(0, 999) == 0) begin
        stop_focus_until = now + 2 * NumTenants + 8;
        for (int t = 0; t < NumTenants; t++) begin
          if (!model.stop_pending[t]) tenant_stop[t] = $urandom_range(0, 1);
        end
      end
      if ($urandom_range(0, 99) == 0) begin
        int t;
        t                                  = $urandom_range(0, NumTenants - 1);
        if (!model.stop_pending[t]) tenant_stop[t] = $urandom_range(0, 1);
        cur_valid[t]                       = $urandom_range(0, 1);
        cur_slot[t]                        = $urandom_range(0, 1);
        ring_head[t]                       = 16'($urandom());
        slot_info[t][$urandom_range(0, 1)] = slot_info_t'($urandom());
        bad_tenant_count                   = bad_tenant_count + 1;
        init_done                          = 1'b1;
      end
      // Counter events, one per source and cycle, tenants out of range too
      for (int c = 0; c < 4; c++) begin
        cnt_valid[c]  = ($urandom_range(0, 2) != 0);
        cnt_tenant[c] = tenant_t'($urandom_range(0, (NumTenants < 64) ? NumTenants + 1 : 63));
        if ($urandom_range(0, 3) == 0) cnt_tenant[c] = cnt_tenant[0];
      end
      read_amount = 9'($urandom());
      for (int c = 0; c < 4; c++) begin
        cnt_valid_prev[c]  = cnt_valid[c];
        cnt_tenant_prev[c] = cnt_tenant[c];
      end
      cnt_amount_prev[0] = 1;
      cnt_amount_prev[1] = 1;
      cnt_amount_prev[2] = read_amount;
      cnt_amount_prev[3] = 1;

      // Completion records, beats 0 to 2
      cpl_fire = carry_mode || ($urandom_range(0, 2) != 0);
      cpl_last = (cpl_beat == 2);
      if (cpl_beat == 0) begin
        cpl_beat0_t b0;
        b0        = cpl_beat0_t'({$urandom(), $urandom()});
        b0.tenant = tenant_t'($urandom_range(0, (NumTenants < 64) ? NumTenants + 1 : 63));
        if ($urandom_range(0, 1) == 0) b0.tenant = cnt_tenant[0];
        b0.status = status_e'($urandom_range(0, 9));
        if (carry_mode) begin
          b0.tenant = tenant_t'(CarryTenant);
          b0.status = StOk;
          b0.unrec  = '1;
        end
        cpl_data = b0;
      end else begin
        cpl_data = {$urandom(), $urandom()};
        if (carry_mode) cpl_data = '1;
      end
      if (!cpl_fire) cpl_data = {$urandom(), $urandom()};
      cpl_beat_prev = cpl_beat;
      if (cpl_fire) cpl_beat = (cpl_beat + 1) % 3;
      cpl_fire_prev = cpl_fire;
      cpl_last_prev = cpl_last;
      cpl_data_prev = cpl_data;

      // APB master
      if (phase == 1) begin
        phase           = 2;
        apb_req.penable = 1'b1;
        // access phase: the response is visible now
        #1;
        if (apb_rsp.pready !== 1'b1) fail("PREADY low");
        if (apb_rsp.pslverr !== (cur.expect_err || (cur.is_cmd && cur.write && model.busy))) begin
          fail($sformatf(
               "PSLVERR %0b at 0x%04h write %0b, expected %0b",
               apb_rsp.pslverr,
               cur.addr,
               cur.write,
               cur.expect_err || (cur.is_cmd && cur.write && model.busy)
               ));
        end
        if (!cur.write && !cur.expect_err && apb_rsp.prdata !== cur.expect_data) begin
          fail($sformatf(
               "read 0x%04h gave 0x%08h, expected 0x%08h", cur.addr, apb_rsp.prdata, cur.expect_data
               ));
        end
        transfers++;
        if (cur.expect_err || (cur.is_cmd && cur.write && model.busy)) errors_seen++;
        if (cur.is_cmd && cur.write) begin
          if (model.busy) cmds_refused++;
          else cmds_started++;
        end
      end else if (phase == 0 && gap_left > 0) begin
        gap_left--;
        apb_req = '0;
      end else if (phase == 0) begin
        if (sweep_mode) begin
          cur = sweep_list[sweep_index];
          sweep_index++;
          if (sweep_index == sweep_list.size()) begin
            sweep_mode = 0;
            sweeps_done++;
          end
        end else begin
          if (burst_list.size() == 0 && $urandom_range(0, 39) == 0) build_limits_burst();
          if (burst_list.size() != 0) cur = burst_list.pop_front();
          else cur = random_xfer(model);
        end
        phase = 1;
        begin
          reg_def_t d;
          int t;
          d               = model.lookup(cur.addr, t);
          cur.expect_err  = model.setup_error(cur.addr, cur.write, cur.data, cur.strb);
          cur.expect_data = (d != null && !cur.write) ? model.read_value(d, t) : '0;
        end
        apb_req.psel    = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.pwrite  = cur.write;
        apb_req.paddr   = cur.addr;
        apb_req.pwdata  = cur.data;
        apb_req.pstrb   = cur.strb;
        apb_req.pprot   = 3'($urandom());
      end
    end

    $display(
        "regs: %0d transfers, %0d error responses, %0d commands, %0d refused while busy, %0d sweeps",
        transfers, errors_seen, cmds_started, cmds_refused, sweeps_done);
    $display("regs: W1C collisions with a raised cause %0d %0d %0d %0d, carry tenant bytes 0x%0h",
             irq_collisions[0], irq_collisions[1], irq_collisions[2], irq_collisions[3],
             model.counters[CarryTenant][hdr.addr("IMD_CNT_BYTES")/8]);
    $display("regs: %0d tail writes, %0d without byte strobes, %0d with the value unchanged",
             tail_writes, tail_writes_no_strobe, tail_writes_same);
    $display("regs: limits writes %0d %0d %0d, %0d without byte strobes, %0d refused",
             limits_writes[0], limits_writes[1], limits_writes[2], limits_writes_no_strobe,
             limits_refused);
    $display("regs: %0d limits writes two cycles after another tenant's, %0d other tenant writes",
             limits_runs, tenant_writes_other);
    if (first_access_after_reset != 3) fail("not every reset was applied");
    if (limits_writes[0] < 100 || limits_writes[1] < 100 || limits_writes[2] < 100 ||
        limits_runs < 100 || limits_refused < 10 || tenant_writes_other < 100) begin
      fail("too few limits writes to check the limits write strobe");
    end
    if (tail_writes < 100 || tail_writes_no_strobe == 0 || tail_writes_same == 0) begin
      fail("too few tail writes to check the tail write strobe");
    end
    if (cmds_started < 50 || cmds_refused < 10 || errors_seen < 100 || sweeps_done != 5) begin
      fail("traffic too thin to cover the register map");
    end
    for (int b = 0; b < 4; b++) begin
      if (irq_collisions[b] < 3) fail($sformatf("cause %0d never met its own clear", b));
    end
    if (model.counters[CarryTenant][hdr.addr("IMD_CNT_BYTES")/8][63:32] == 0) begin
      fail("the byte counter never carried into its high word");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
