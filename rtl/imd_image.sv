// Image slots per tenant: commands, slot counts and tenant stop.
module imd_image
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfgFull
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        cmd_valid_i,
  input  cmd_t        cmd_i,
  output logic        cmd_ready_o,
  output logic        cmd_done_o,                    // one-cycle pulse
  output cmd_result_e cmd_result_o,
  output slot_info_t  slot_info_o [Cfg.NumTenants][2],
  output logic [Cfg.NumTenants-1:0][1:0] slot_retired_o,  // drained by command
  output logic [Cfg.NumTenants-1:0] cur_valid_o,
  output logic [Cfg.NumTenants-1:0] cur_slot_o,
  output logic [Cfg.NumTenants-1:0] tenant_stop_o,
  output logic [Cfg.NumTenants-1:0] tenant_reset_o,  // pulse, from CmdReset
  input  logic [Cfg.NumTenants-1:0] reset_alias_i,   // a reset now would reuse a live generation
  output logic        rd_req_valid_o,
  output dma_rd_req_t rd_req_o,
  input  logic        rd_req_ready_i,
  input  logic        rd_data_valid_i,
  input  dma_rd_data_t rd_data_i,
  output logic        rd_data_ready_o,
  output logic        wr_valid_o,
  output rm_wr_t      wr_o,
  input  logic        wr_ready_i,
  input  logic        malformed_valid_i  [Cfg.NumLanes],
  input  tenant_t     malformed_tenant_i [Cfg.NumLanes],
  input  logic        pin_valid_i,
  input  tenant_t     pin_tenant_i,
  input  logic        pin_slot_i,
  input  logic        pin_inc_i,
  input  logic        seg_pin_valid_i,               // segment record created on a slot
  input  tenant_t     seg_pin_tenant_i,
  input  logic        seg_pin_slot_i,
  input  logic        retire_valid_i,                // segment record retired
  input  tenant_t     retire_tenant_i,
  input  logic        retire_slot_i,
  input  logic        retire_hold_i,                 // also releases the other slot's hold
  output logic        irq_stopped_o,                 // pulses
  output logic        irq_slot_free_o
);

  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumSlots = 2 * NumTenants;
  localparam int unsigned TenantIdxW = clog2_min1(NumTenants);
  localparam int unsigned RuleLines = Cfg.NumBanks * 512;
  localparam int unsigned ScanWidth = (NumSlots < 16) ? NumSlots : 16;
  localparam int unsigned ScanSteps = (NumSlots + ScanWidth - 1) / ScanWidth;
  localparam int unsigned ScanW = clog2_min1(ScanSteps);
  localparam int unsigned ScanIdxW = $clog2(ScanSteps * ScanWidth);
  localparam int unsigned FlowCntW = $clog2(Cfg.NumFlows + 1);
  localparam int unsigned SegCntW = $clog2(Cfg.NumRecords + 1);

  // Count sources: the flow store's pins, record creation, retirement and
  // the old-slot hold of a migrated segment, released at its retirement.
  localparam int unsigned NumCountSrc = 4;
  localparam int unsigned EpochW = Cfg.EpochW;
  localparam int unsigned SlotIdxW = TenantIdxW + 1;
  localparam int unsigned LinkW = SlotIdxW + 1;

  typedef logic [EpochW-1:0] epoch_t;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqDecode,
    SeqScan,
    SeqLoad,
    SeqDone
  } cmd_state_e;

  typedef struct packed {
    logic    valid;
    tenant_t tenant;
    logic    slot;
    logic    inc;     // 1 adds, 0 removes
    logic    pinned;  // counts a pinned flow, else a segment
  } count_upd_t;

  // SLOT TABLE
  // Kept in flops, field by field, because every slot is compared at once
  // by the overlap scan and read in parallel by the scheduler.
  slot_state_e state_q[NumTenants][2];
  epoch_t epoch_q[NumTenants][2];
  line_t base_q[NumTenants][2];
  line_t limit_q[NumTenants][2];
  logic [FlowCntW-1:0] flows_q[NumTenants][2];
  logic [SegCntW-1:0] segs_q[NumTenants][2];
  logic [LinkW-1:0] links_q[NumTenants][2];  // attached slots that share this region
  logic retired_q[NumTenants][2];
  logic attached_q[NumTenants][2];
  logic [SlotIdxW-1:0] source_q[NumTenants][2];  // attach source, {tenant, slot}
  epoch_t next_epoch_q[NumTenants];
  logic [NumTenants-1:0] stop_q;
  logic [NumTenants-1:0] reset_pulse_q;

  // COMMAND STATE
  cmd_state_e cmd_state_q;
  logic ready_q;
  cmd_t cmd_q;
  cmd_result_e result_q;
  logic done_q;
  logic [ScanW-1:0] scan_idx_q;
  logic overlap_q;

  // DECODE
  logic tenant_ok;
  logic [TenantIdxW-1:0] cmd_tenant;
  slot_state_e target_state;
  logic [LineW:0] region_end;
  logic region_bad;
  logic op_load;
  logic op_activate;
  logic op_reset;
  logic op_attach;
  logic op_drain;
  logic src_ok;
  logic [TenantIdxW-1:0] src_tenant;
  slot_state_e src_state;

  assign tenant_ok    = 32'(cmd_q.tenant) < NumTenants;
  assign cmd_tenant   = TenantIdxW'(cmd_q.tenant);
  assign target_state = tenant_ok ? state_q[cmd_tenant][cmd_q.slot] : SlotFree;
  assign region_end   = {1'b0, cmd_q.base} + {1'b0, cmd_q.limit};
  assign region_bad   = (cmd_q.limit == '0) || (32'(region_end) > RuleLines);
  assign op_load      = (cmd_q.op == CmdLoad);
  assign op_activate  = (cmd_q.op == CmdActivate);
  assign op_reset     = (cmd_q.op == CmdReset);
  assign op_attach    = (cmd_q.op == CmdAttach);
  assign op_drain     = (cmd_q.op == CmdDrain);
  assign src_ok       = 32'(cmd_q.src_tenant) < NumTenants;
  assign src_tenant   = TenantIdxW'(cmd_q.src_tenant);
  assign src_state    = src_ok ? state_q[src_tenant][cmd_q.src_slot] : SlotFree;

  // OVERLAP SCAN
  // ScanWidth slots per cycle. Free and failed slots hold no live image, so
  // they never block a load (the target slot is one of them).
  logic scan_hit;
  logic scan_last;

  always_comb begin
    scan_hit = 1'b0;
    for (int unsigned j = 0; j < ScanWidth; j++) begin
      logic [ScanIdxW-1:0] index;
      logic [ScanIdxW-2:0] tenant;
      logic slot;
      logic [LineW:0] slot_end;
      index    = ScanIdxW'(scan_idx_q) * ScanIdxW'(ScanWidth) + ScanIdxW'(j);
      tenant   = index[ScanIdxW-1:1];
      slot     = index[0];
      slot_end = '0;
      if (32'(index) < NumSlots) begin
        slot_end = {1'b0, base_q[tenant][slot]} + {1'b0, limit_q[tenant][slot]};
        if ((state_q[tenant][slot] != SlotFree) && (state_q[tenant][slot] != SlotFailed) &&
            ({1'b0, cmd_q.base} < slot_end) && ({1'b0, base_q[tenant][slot]} < region_end)) begin
          scan_hit = 1'b1;
        end
      end
    end
  end

  assign scan_last = (32'(scan_idx_q) == ScanSteps - 1);

  // LOADER
  logic load_start;
  logic load_busy;
  logic load_done;
  cmd_result_e load_result;

  assign load_start = (cmd_state_q == SeqScan) && scan_last && !overlap_q && !scan_hit;

  imd_image_load #(
      .Cfg(Cfg)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (load_start),
      .host_addr_i    (cmd_q.host_addr),
      .base_i         (cmd_q.base),
      .limit_i        (cmd_q.limit),
      .busy_o         (load_busy),
      .done_o         (load_done),
      .result_o       (load_result),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_o       (rd_req_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .rd_data_ready_o(rd_data_ready_o),
      .wr_valid_o     (wr_valid_o),
      .wr_o           (wr_o),
      .wr_ready_i     (wr_ready_i)
  );

  // COMMAND SEQUENCE
  logic activate_now;
  logic reset_now;
  logic reset_busy;
  logic attach_now;
  logic drain_now;
  logic target_open;
  logic src_live;

  assign target_open  = (target_state == SlotFree) || (target_state == SlotFailed);
  assign src_live     = (src_state == SlotReady) || (src_state == SlotActive);
  assign activate_now = (cmd_state_q == SeqDecode) && tenant_ok && op_activate &&
                        (target_state == SlotReady);
  // A reset decided here takes effect at the end of the next cycle. The alias
  // bit of this cycle is safe for it, because the half it looks at can only
  // lose segments until then.
  assign reset_busy = tenant_ok && op_reset && reset_alias_i[cmd_tenant];
  assign reset_now = (cmd_state_q == SeqDecode) && tenant_ok && op_reset && !reset_busy;
  assign attach_now = (cmd_state_q == SeqDecode) && tenant_ok && src_ok && op_attach &&
                      target_open && src_live;
  assign drain_now = (cmd_state_q == SeqDecode) && tenant_ok && op_drain &&
                     (target_state inside {SlotReady, SlotActive, SlotDraining});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= SeqIdle;
      ready_q     <= 1'b0;
      cmd_q       <= '0;
      result_q    <= CmdOk;
      done_q      <= 1'b0;
      scan_idx_q  <= '0;
      overlap_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (cmd_state_q)
        SeqIdle: begin
          ready_q <= 1'b1;
          if (cmd_valid_i && ready_q) begin
            ready_q     <= 1'b0;
            cmd_q       <= cmd_i;
            cmd_state_q <= SeqDecode;
          end
        end
        SeqDecode: begin
          scan_idx_q  <= '0;
          overlap_q   <= 1'b0;
          cmd_state_q <= SeqDone;
          result_q    <= CmdOk;
          if (!tenant_ok || !(op_load || op_activate || op_reset || op_attach || op_drain) ||
              (op_attach && !src_ok)) begin
            result_q <= CmdBadOp;
          end else if (op_activate && (target_state != SlotReady)) begin
            result_q <= CmdNotReady;
          end else if ((op_load || op_attach) && !target_open) begin
            result_q <= CmdSlotBusy;
          end else if (op_attach && !src_live) begin
            result_q <= CmdNotReady;
          end else if (op_drain && !(target_state inside {SlotReady, SlotActive, SlotDraining})) begin
            result_q <= CmdNotReady;
          end else if (reset_busy) begin
            result_q <= CmdResetBusy;
          end else if (op_load && region_bad) begin
            result_q <= CmdBadRegion;
          end else if (op_load) begin
            cmd_state_q <= SeqScan;
          end
        end
        SeqScan: begin
          overlap_q  <= overlap_q || scan_hit;
          scan_idx_q <= scan_idx_q + 1'b1;
          if (scan_last) begin
            if (overlap_q || scan_hit) begin
              result_q    <= CmdOverlap;
              cmd_state_q <= SeqDone;
            end else begin
              cmd_state_q <= SeqLoad;
            end
          end
        end
        SeqLoad: begin
          if (load_done) begin
            result_q    <= load_result;
            cmd_state_q <= SeqDone;
          end
        end
        SeqDone: begin
          done_q      <= 1'b1;
          ready_q     <= 1'b1;
          cmd_state_q <= SeqIdle;
        end
        default: begin
          cmd_state_q <= SeqIdle;
        end
      endcase
    end
  end

  // Ready comes from a flop that is low in reset, so the command port takes
  // nothing until the cycle after reset ends.
  assign cmd_ready_o  = ready_q;
  assign cmd_done_o   = done_q;
  assign cmd_result_o = result_q;

  // COUNT UPDATES
  // Registered once on entry. A tenant reset leaves the pinned-flow counts
  // alone, because the flow store unpins every flow it closes, the stale
  // ones through its background sweep.
  count_upd_t upd_q[NumCountSrc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumCountSrc; k++) begin
        upd_q[k] <= '0;
      end
    end else begin
      upd_q[0] <= '{
          valid: pin_valid_i,
          tenant: pin_tenant_i,
          slot: pin_slot_i,
          inc: pin_inc_i,
          pinned: 1'b1
      };
      upd_q[1] <= '{
          valid: seg_pin_valid_i,
          tenant: seg_pin_tenant_i,
          slot: seg_pin_slot_i,
          inc: 1'b1,
          pinned: 1'b0
      };
      upd_q[2] <= '{
          valid: retire_valid_i,
          tenant: retire_tenant_i,
          slot: retire_slot_i,
          inc: 1'b0,
          pinned: 1'b0
      };
      upd_q[3] <= '{
          valid: retire_valid_i && retire_hold_i,
          tenant: retire_tenant_i,
          slot: !retire_slot_i,
          inc: 1'b0,
          pinned: 1'b1
      };
    end
  end

  // SLOT STATE AND COUNTS
  // At most one slot is freed per cycle, so an attach source loses at most
  // one link per cycle.
  logic [NumSlots-1:0] free_ready;
  logic [NumSlots-1:0] free_pick;
  logic [NumTenants-1:0][1:0] slot_freed;
  logic link_dec;
  logic [SlotIdxW-1:0] link_dec_slot;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        slot_freed[t][s] = free_pick[2*t+s];
      end
    end
  end

  assign free_pick = free_ready & (~free_ready + 1'b1);

  always_comb begin
    link_dec      = 1'b0;
    link_dec_slot = '0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      if (free_pick[i] && attached_q[i/2][i%2]) begin
        link_dec      = 1'b1;
        link_dec_slot = source_q[i/2][i%2];
      end
    end
  end

  logic [NumTenants-1:0] stop_set;
  logic [NumTenants-1:0][1:0] count_inc;
  epoch_t new_epoch[NumTenants];

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    for (genvar s = 0; s < 2; s++) begin : g_slot
      logic cmd_hit;
      logic signed [2:0] flow_delta;
      logic signed [2:0] seg_delta;
      logic [FlowCntW-1:0] flows_next;
      logic [SegCntW-1:0] segs_next;

      logic src_hit;
      logic link_hit;

      assign cmd_hit = (32'(cmd_q.tenant) == t) && (cmd_q.slot == 1'(s));
      assign src_hit = (32'(cmd_q.src_tenant) == t) && (cmd_q.src_slot == 1'(s));
      assign link_hit = link_dec && (link_dec_slot == SlotIdxW'(2 * t + s));

      always_comb begin
        flow_delta      = '0;
        seg_delta       = '0;
        count_inc[t][s] = 1'b0;
        for (int unsigned k = 0; k < NumCountSrc; k++) begin
          if (upd_q[k].valid && (32'(upd_q[k].tenant) == t) && (upd_q[k].slot == 1'(s))) begin
            if (upd_q[k].inc) begin
              count_inc[t][s] = 1'b1;
            end
            if (upd_q[k].pinned) begin
              flow_delta = flow_delta + (upd_q[k].inc ? 3'sd1 : -3'sd1);
            end else begin
              seg_delta = seg_delta + (upd_q[k].inc ? 3'sd1 : -3'sd1);
            end
          end
        end
      end

      // Counts saturate at zero so that a stray release cannot wrap and pin
      // the slot for ever. The assertions below flag it.
      always_comb begin
        flows_next = flows_q[t][s];
        if (flow_delta > 0) begin
          flows_next = flows_q[t][s] + FlowCntW'(flow_delta);
        end else if ((flow_delta < 0) && (flows_q[t][s] != '0)) begin
          flows_next = flows_q[t][s] - 1'b1;
        end
        segs_next = segs_q[t][s];
        if (seg_delta > 0) begin
          segs_next = segs_q[t][s] + SegCntW'(seg_delta);
        end else if ((seg_delta < 0) && (segs_q[t][s] >= SegCntW'(-seg_delta))) begin
          segs_next = segs_q[t][s] - SegCntW'(-seg_delta);
        end else if (seg_delta < 0) begin
          segs_next = '0;
        end
      end

      assign free_ready[2*t+s] = (state_q[t][s] == SlotDraining) && (flows_q[t][s] == '0) &&
                                 (segs_q[t][s] == '0) && (links_q[t][s] == '0) &&
                                 !count_inc[t][s] && !(attach_now && src_hit);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[t][s] <= SlotFree;
          epoch_q[t][s] <= '0;
          base_q[t][s]  <= '0;
          limit_q[t][s] <= '0;
          flows_q[t][s] <= '0;
          segs_q[t][s]  <= '0;
          links_q[t][s] <= '0;
          retired_q[t][s] <= 1'b0;
          attached_q[t][s] <= 1'b0;
          source_q[t][s] <= '0;
        end else begin
          flows_q[t][s] <= flows_next;
          segs_q[t][s]  <= segs_next;
          links_q[t][s] <= links_q[t][s] + LinkW'(attach_now && src_hit) - LinkW'(link_hit);

          if (slot_freed[t][s]) begin
            state_q[t][s]    <= SlotFree;
            retired_q[t][s]  <= 1'b0;
            attached_q[t][s] <= 1'b0;
          end

          if (cmd_hit && attach_now) begin
            state_q[t][s]    <= SlotReady;
            base_q[t][s]     <= base_q[src_tenant][cmd_q.src_slot];
            limit_q[t][s]    <= limit_q[src_tenant][cmd_q.src_slot];
            epoch_q[t][s]    <= new_epoch[t];
            attached_q[t][s] <= 1'b1;
            source_q[t][s]   <= {src_tenant, cmd_q.src_slot};
          end
          if (cmd_hit && drain_now) begin
            state_q[t][s]   <= SlotDraining;
            retired_q[t][s] <= 1'b1;
          end

          if (cmd_hit && load_start) begin
            state_q[t][s] <= SlotLoading;
            base_q[t][s]  <= cmd_q.base;
            limit_q[t][s] <= cmd_q.limit;
          end
          if (cmd_hit && load_done) begin
            state_q[t][s] <= (load_result == CmdOk) ? SlotReady : SlotFailed;
            if (load_result == CmdOk) begin
              epoch_q[t][s] <= new_epoch[t];
            end
          end
          if (cmd_hit && activate_now) begin
            state_q[t][s] <= SlotActive;
          end
          if ((32'(cmd_q.tenant) == t) && (cmd_q.slot != 1'(s)) && activate_now &&
              (state_q[t][s] == SlotActive)) begin
            state_q[t][s] <= SlotDraining;
          end
        end
      end

      assign slot_retired_o[t][s] = retired_q[t][s];
      assign slot_info_o[t][s] = '{
              state: state_q[t][s],
              epoch: 8'(epoch_q[t][s]),
              count: 16'(flows_q[t][s]) + 16'(segs_q[t][s]) + 16'(links_q[t][s]),
              base: base_q[t][s],
              limit: limit_q[t][s]
          };
    end

    // EPOCH, STOP AND RESET
    logic malformed_hit;
    logic reset_hit;

    always_comb begin
      malformed_hit = 1'b0;
      for (int unsigned l = 0; l < Cfg.NumLanes; l++) begin
        if (malformed_valid_i[l] && (32'(malformed_tenant_i[l]) == t)) begin
          malformed_hit = 1'b1;
        end
      end
    end

    assign reset_hit   = reset_now && (32'(cmd_q.tenant) == t);

    // A new epoch skips the number of the tenant's other live slot, so a
    // narrow epoch never names two live images of one tenant.
    logic other_live;

    assign other_live = (state_q[t][!cmd_q.slot] != SlotFree) &&
                        (state_q[t][!cmd_q.slot] != SlotFailed);
    assign new_epoch[t] = (other_live && (epoch_q[t][!cmd_q.slot] == next_epoch_q[t])) ?
                          next_epoch_q[t] + 1'b1 : next_epoch_q[t];

    // A malformed report in the cycle of a reset wins. The tenant stays
    // stopped and the interrupt is raised again.
    assign stop_set[t] = malformed_hit && (!stop_q[t] || reset_hit);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_epoch_q[t]  <= '0;
        stop_q[t]        <= 1'b0;
        reset_pulse_q[t] <= 1'b0;
      end else begin
        if (((load_done && (load_result == CmdOk)) || attach_now) && (32'(cmd_q.tenant) == t)) begin
          next_epoch_q[t] <= new_epoch[t] + 1'b1;
        end
        if (malformed_hit) begin
          stop_q[t] <= 1'b1;
        end else if (reset_hit) begin
          stop_q[t] <= 1'b0;
        end
        reset_pulse_q[t] <= reset_hit;
      end
    end

    assign cur_valid_o[t] = (state_q[t][0] == SlotActive) || (state_q[t][1] == SlotActive);
    assign cur_slot_o[t]  = (state_q[t][1] == SlotActive);
  end

  assign tenant_stop_o  = stop_q;
  assign tenant_reset_o = reset_pulse_q;

  // INTERRUPT PULSES
  logic stopped_q;
  logic freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      freed_q   <= 1'b0;
    end else begin
      stopped_q <= |stop_set;
      freed_q   <= |slot_freed;
    end
  end

  assign irq_stopped_o   = stopped_q;
  assign irq_slot_free_o = freed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar t = 0; t < NumTenants; t++) begin : g_assert_tenant
    one_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((state_q[t][0] == SlotActive) && (state_q[t][1] == SlotActive)));
    for (genvar s = 0; s < 2; s++) begin : g_assert_slot
      no_flow_underflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_tenant[t].g_slot[s].flow_delta < 0) |->
        (flows_q[t][s] != '0) || (g_tenant[t].g_slot[s].flow_delta > 0));
      no_seg_underflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_tenant[t].g_slot[s].seg_delta < 0) |->
        (segs_q[t][s] >= SegCntW'(-g_tenant[t].g_slot[s].seg_delta)));
      no_link_underflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_tenant[t].g_slot[s].link_hit |-> (links_q[t][s] != '0));
      live_region_ok :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state_q[t][s] inside {SlotLoading, SlotReady, SlotActive, SlotDraining}) |->
        (limit_q[t][s] != '0) && ((32'(base_q[t][s]) + 32'(limit_q[t][s])) <= RuleLines));
    end
  end
  one_free_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(free_pick));
  load_only_when_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_busy |-> (cmd_state_q == SeqLoad));
  done_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_done |-> (cmd_state_q == SeqLoad));
  ready_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> (cmd_state_q == SeqIdle));
  cmd_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_o |=> !cmd_done_o);
  rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
`endif

endmodule
