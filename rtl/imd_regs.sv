// APB register block: configuration, commands, status, counters and interrupt.
module imd_regs
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfgFull,
  parameter type apb_req_t = imd_pkg::apb_req_t,
  parameter type apb_rsp_t = imd_pkg::apb_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  apb_req_t    s_apb_req_i,
  output apb_rsp_t    s_apb_rsp_o,
  output logic        irq_o,
  output global_cfg_t global_cfg_o,
  output tenant_cfg_t tenant_cfg_o [Cfg.NumTenants],
  output logic [Cfg.NumTenants-1:0] tail_write_o,  // RegTRingTail written in the cycle before
  output logic        limits_write_o,  // a limits register of limits_tenant_o written in the cycle before
  output tenant_t     limits_tenant_o,
  output logic        cmd_valid_o,
  output cmd_t        cmd_o,
  input  logic        cmd_ready_i,
  input  logic        cmd_done_i,
  input  cmd_result_e cmd_result_i,
  input  logic        init_done_i,
  input  slot_info_t  slot_info_i [Cfg.NumTenants][2],
  input  logic [Cfg.NumTenants-1:0] cur_valid_i,
  input  logic [Cfg.NumTenants-1:0] cur_slot_i,
  input  logic [Cfg.NumTenants-1:0] tenant_stop_i,
  input  logic [Cfg.NumTenants-1:0] ring_err_i,
  input  logic [15:0] ring_head_i [Cfg.NumTenants],
  input  logic [31:0] bad_tenant_count_i,
  input  logic        irq_stopped_i,
  input  logic        irq_slot_free_i,
  // counter events
  input  logic        seg_count_valid_i,
  input  tenant_t     seg_count_tenant_i,
  input  logic        piece_count_valid_i,
  input  tenant_t     piece_count_tenant_i,
  input  logic        read_count_valid_i,
  input  tenant_t     read_count_tenant_i,
  input  logic [8:0]  read_count_i,
  input  logic        rpt_count_valid_i,
  input  tenant_t     rpt_count_tenant_i,
  input  logic        cpl_fire_i,
  input  logic [63:0] cpl_data_i,
  input  logic        cpl_last_i
);

  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned TenantIdxW = clog2_min1(NumTenants);
  localparam int unsigned NumIrq = 4;
  localparam int unsigned CounterW = clog2_min1(RegCntNum);
  localparam logic [31:0] IdValue = 32'h494D_4431;
  localparam int unsigned RmLines = Cfg.NumBanks * 2 * 256;  // two halves of 256 lines a bank

  // RESET VALUES
  localparam int unsigned FairCtx = (Cfg.NumLanes * Cfg.NumCtx) / NumTenants;
  localparam int unsigned CtxMinRst = (FairCtx > 1) ? FairCtx / 2 : 1;
  localparam int unsigned CtxMaxRst = (2 * FairCtx < 255) ? 2 * FairCtx : 255;
  localparam int unsigned BlkFloorRst = Cfg.NumBlocks / NumTenants / 4;
  localparam int unsigned RecFloorRst = Cfg.NumRecords / NumTenants / 4;
  localparam int unsigned PieceFloorRst = Cfg.NumPieces / NumTenants / 4;
  localparam int unsigned RingLog2Min = 4;

  localparam tenant_cfg_t TenantCfgRst = '{
      enable: 1'b0,
      trunc: 1'b0,
      ring_en: 1'b0,
      read_quantum: 16'd256,
      rpt_quantum: 8'd16,
      ctx_min: 8'(CtxMinRst),
      ctx_max: 8'(CtxMaxRst),
      blk_floor: 11'(BlkFloorRst),
      blk_cap: 11'(Cfg.NumBlocks),
      rec_floor: 11'(RecFloorRst),
      rec_cap: 11'(Cfg.NumRecords),
      piece_floor: 11'(PieceFloorRst),
      piece_cap: 11'(Cfg.NumPieces),
      flow_max: 15'(Cfg.NumFlows),
      ring_base: 64'h0,
      ring_log2: 4'(RingLog2Min),
      ring_tail: 16'h0
  };

  // BYTE STROBES
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] value;
    for (int unsigned b = 0; b < 4; b++) begin
      value[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return value;
  endfunction

  // STATE
  logic enable_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  logic [10:0] blk_shared_q;
  logic [10:0] rec_shared_q;
  logic [10:0] piece_shared_q;
  logic [31:6] host_lo_q;
  logic [31:0] host_hi_q;
  line_t region_base_q;
  line_t region_limit_q;
  logic cmd_valid_q;
  cmd_t cmd_q;
  logic busy_q;
  cmd_result_e last_result_q;
  logic [NumTenants-1:0] ring_err_q;
  logic [31:0] count_high_q;

  // ADDRESS DECODE
  // The address is decoded and read data is taken in the setup phase, so
  // the access phase has no wait state and its data comes from a flop.
  apb_req_t apb;
  logic setup;
  logic access;
  logic [15:0] tenant_addr;
  logic sel_global;
  logic sel_tenant;
  logic [TenantIdxW-1:0] tenant_idx;
  logic [6:0] offset;
  logic [15:0] count_addr;
  logic sel_count;
  logic [TenantIdxW-1:0] count_tenant;
  logic [CounterW-1:0] count_index;
  logic count_high;
  logic mapped;
  logic read_only;
  logic write_bad;
  logic [31:0] rdata;

  assign apb         = s_apb_req_i;
  assign setup       = apb.psel && !apb.penable;
  // PREADY is low in reset, so no transfer completes while the block is
  // held. It rises at the first edge after release, ahead of any access phase.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access      = apb.psel && apb.penable && ready_q;
  assign tenant_addr = apb.paddr - RegTenantBase;
  assign sel_global  = (apb.paddr < RegTenantBase);
  assign sel_tenant  = !sel_global && (apb.paddr < RegCntBase) &&
                       (32'(tenant_addr[15:7]) < NumTenants);
  assign tenant_idx  = TenantIdxW'(tenant_addr[15:7]);
  assign offset      = tenant_addr[6:0];

  assign count_addr   = apb.paddr - RegCntBase;
  assign sel_count    = (apb.paddr >= RegCntBase) && (32'(count_addr[15:8]) < NumTenants) &&
                        (32'(count_addr[7:3]) < RegCntNum);
  assign count_tenant = TenantIdxW'(count_addr[15:8]);
  assign count_index  = CounterW'(count_addr[7:3]);
  assign count_high   = count_addr[2];

  // READ MUX
  tenant_cfg_t sel_cfg;
  logic [3:0] new_ring_log2;

  assign sel_cfg       = tenant_cfg_o[tenant_idx];
  assign new_ring_log2 = apb.pstrb[0] ? apb.pwdata[3:0] : sel_cfg.ring_log2;

  always_comb begin
    rdata     = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    write_bad = 1'b0;
    if (apb.paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (sel_global) begin
      unique case (apb.paddr)
        RegId: begin
          rdata     = IdValue;
          read_only = 1'b1;
        end
        RegCfg0: begin
          rdata     = {8'(Cfg.NumCtx), 8'(NumTenants), 8'(Cfg.NumBanks), 8'(Cfg.NumLanes)};
          read_only = 1'b1;
        end
        RegCfg1: begin
          rdata     = {16'(Cfg.NumBlocks), 16'(Cfg.NumFlows)};
          read_only = 1'b1;
        end
        RegStatus: begin
          rdata     = {30'b0, busy_q, init_done_i};
          read_only = 1'b1;
        end
        RegCtrl:        rdata = {31'b0, enable_q};
        RegIrqStatus:   rdata = 32'(irq_status_q);
        RegIrqEnable:   rdata = 32'(irq_enable_q);
        RegBlkShared:   rdata = 32'(blk_shared_q);
        RegRecShared:   rdata = 32'(rec_shared_q);
        RegPieceShared: rdata = 32'(piece_shared_q);
        RegCmd:         rdata = '0;
        RegCmdHostLo:   rdata = {host_lo_q, 6'b0};
        RegCmdHostHi:   rdata = host_hi_q;
        RegCmdRegion:   rdata = {3'b0, region_limit_q, 3'b0, region_base_q};
        RegCmdStatus: begin
          rdata     = {24'b0, last_result_q, 3'b0, busy_q};
          read_only = 1'b1;
        end
        RegBadTenant: begin
          rdata     = bad_tenant_count_i;
          read_only = 1'b1;
        end
        RegStoppedLo: begin
          rdata     = 32'(64'(tenant_stop_i));
          read_only = 1'b1;
        end
        RegStoppedHi: begin
          rdata     = 32'(64'(tenant_stop_i) >> 32);
          read_only = 1'b1;
        end
        RegRingErrLo: begin
          rdata     = 32'(64'(ring_err_i));
          read_only = 1'b1;
        end
        RegRingErrHi: begin
          rdata     = 32'(64'(ring_err_i) >> 32);
          read_only = 1'b1;
        end
        RegVersion: begin
          rdata     = {16'b0, 8'(RegMapVersion), ImageVersion};
          read_only = 1'b1;
        end
        RegCfg2: begin
          rdata     = {16'(Cfg.NumPieces), 16'(Cfg.NumRecords)};
          read_only = 1'b1;
        end
        RegCfg3: begin
          rdata     = {16'(Cfg.MaxSegBytes), 16'(RmLines)};
          read_only = 1'b1;
        end
        default:        mapped = 1'b0;
      endcase
    end else if (sel_tenant) begin
      unique case (offset)
        RegTCtrl:        rdata = {29'b0, sel_cfg.ring_en, sel_cfg.trunc, sel_cfg.enable};
        RegTStatus: begin
          rdata = {
            28'b0,
            cur_slot_i[tenant_idx],
            cur_valid_i[tenant_idx],
            ring_err_i[tenant_idx],
            tenant_stop_i[tenant_idx]
          };
          read_only = 1'b1;
        end
        RegTReadQuantum: rdata = 32'(sel_cfg.read_quantum);
        RegTRptQuantum:  rdata = 32'(sel_cfg.rpt_quantum);
        RegTCtxLimits:   rdata = {16'b0, sel_cfg.ctx_max, sel_cfg.ctx_min};
        RegTBlkLimits:   rdata = {5'b0, sel_cfg.blk_cap, 5'b0, sel_cfg.blk_floor};
        RegTRecLimits:   rdata = {5'b0, sel_cfg.rec_cap, 5'b0, sel_cfg.rec_floor};
        RegTPieceLimits: rdata = {5'b0, sel_cfg.piece_cap, 5'b0, sel_cfg.piece_floor};
        RegTFlowMax:     rdata = 32'(sel_cfg.flow_max);
        RegTRingBaseLo:  rdata = {sel_cfg.ring_base[31:6], 6'b0};
        RegTRingBaseHi:  rdata = sel_cfg.ring_base[63:32];
        RegTRingSize: begin
          rdata     = 32'(sel_cfg.ring_log2);
          write_bad = (new_ring_log2 < 4'(RingLog2Min));
        end
        RegTRingTail:    rdata = 32'(sel_cfg.ring_tail);
        RegTRingHead: begin
          rdata     = 32'(ring_head_i[tenant_idx]);
          read_only = 1'b1;
        end
        RegTSlot0, RegTSlot1: begin
          rdata = {
            slot_info_i[tenant_idx][offset[2]].count,
            slot_info_i[tenant_idx][offset[2]].epoch,
            5'b0,
            slot_info_i[tenant_idx][offset[2]].state
          };
          read_only = 1'b1;
        end
        RegTSlotRegion0, RegTSlotRegion1: begin
          rdata = {
            3'b0,
            slot_info_i[tenant_idx][offset[2]].limit,
            3'b0,
            slot_info_i[tenant_idx][offset[2]].base
          };
          read_only = 1'b1;
        end
        default:         mapped = 1'b0;
      endcase
    end else if (sel_count) begin
      // The low word comes from the counter RAM in the access phase
      rdata     = count_high ? count_high_q : '0;
      read_only = 1'b1;
    end else begin
      mapped = 1'b0;
    end
  end

  // ACCESS PHASE
  logic dec_err_q;
  logic dec_global_q;
  logic [TenantIdxW-1:0] dec_tenant_q;
  logic [7:0] dec_offset_q;
  logic dec_write_q;
  logic [31:0] rdata_q;
  logic setup_seen_q;
  logic dec_count_low_q;
  logic count_rd_en;
  logic [RegCntW-1:0] count_rd_data;
  logic access_err;
  logic wr_en;
  logic [31:0] wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_err_q    <= 1'b0;
      dec_global_q <= 1'b0;
      dec_tenant_q <= '0;
      dec_offset_q <= '0;
      dec_write_q  <= 1'b0;
      rdata_q      <= '0;
      setup_seen_q    <= 1'b0;
      dec_count_low_q <= 1'b0;
    end else begin
      setup_seen_q    <= setup;
      dec_count_low_q <= count_rd_en;
      if (setup) begin
        dec_err_q    <= !mapped || (apb.pwrite && (read_only || write_bad));
        dec_global_q <= sel_global;
        dec_tenant_q <= tenant_idx;
        dec_offset_q <= sel_global ? apb.paddr[7:0] : {1'b0, offset};
        dec_write_q  <= apb.pwrite;
        rdata_q      <= apb.pwrite ? '0 : rdata;
      end
    end
  end

  // A command write while the previous command runs is refused. Busy can
  // only fall between setup and access, so it is checked in the access phase.
  assign access_err = dec_err_q || (dec_global_q && (dec_offset_q == RegCmd[7:0]) &&
                                    dec_write_q && busy_q);
  assign wr_en = access && apb.pwrite && !access_err;
  assign wdata = apb.pwdata;

  // PSLVERR comes from registers alone. With PREADY high the access phase is
  // the cycle after setup, so no APB input reaches it in the same cycle.
  assign s_apb_rsp_o.pready = ready_q;
  assign s_apb_rsp_o.prdata = dec_count_low_q ? count_rd_data[31:0] : rdata_q;
  assign s_apb_rsp_o.pslverr = setup_seen_q && ready_q && access_err;

  logic gwr;
  logic [31:0] old_word;
  logic [31:0] new_word;

  assign gwr = wr_en && dec_global_q;

  // GLOBAL REGISTERS
  always_comb begin
    unique case (dec_offset_q)
      RegCtrl[7:0]:        old_word = {31'b0, enable_q};
      RegIrqEnable[7:0]:   old_word = 32'(irq_enable_q);
      RegBlkShared[7:0]:   old_word = 32'(blk_shared_q);
      RegRecShared[7:0]:   old_word = 32'(rec_shared_q);
      RegPieceShared[7:0]: old_word = 32'(piece_shared_q);
      RegCmdHostLo[7:0]:   old_word = {host_lo_q, 6'b0};
      RegCmdHostHi[7:0]:   old_word = host_hi_q;
      RegCmdRegion[7:0]:   old_word = {3'b0, region_limit_q, 3'b0, region_base_q};
      default:             old_word = '0;
    endcase
  end

  assign new_word = merge(old_word, wdata, apb.pstrb);

  logic [NumIrq-1:0] irq_set;

  assign irq_set[IrqCmdDone]  = cmd_done_i;
  assign irq_set[IrqStopped]  = irq_stopped_i;
  assign irq_set[IrqRingErr]  = |(ring_err_i & ~ring_err_q);
  assign irq_set[IrqSlotFree] = irq_slot_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
      blk_shared_q   <= 11'(Cfg.NumBlocks / 2);
      rec_shared_q   <= 11'(Cfg.NumRecords / 2);
      piece_shared_q <= 11'(Cfg.NumPieces / 2);
      host_lo_q      <= '0;
      host_hi_q      <= '0;
      region_base_q  <= '0;
      region_limit_q <= '0;
      ring_err_q     <= '0;
    end else begin
      ring_err_q   <= ring_err_i;
      irq_q        <= |(irq_status_q & irq_enable_q);

      // A cause that is raised in the cycle software clears it stays set.
      irq_status_q <= irq_status_q | irq_set;
      if (gwr && (dec_offset_q == RegIrqStatus[7:0])) begin
        irq_status_q <= (irq_status_q & ~NumIrq'(merge('0, wdata, apb.pstrb))) | irq_set;
      end

      if (gwr) begin
        unique case (dec_offset_q)
          RegCtrl[7:0]:        enable_q <= new_word[0];
          RegIrqEnable[7:0]:   irq_enable_q <= new_word[NumIrq-1:0];
          RegBlkShared[7:0]:   blk_shared_q <= new_word[10:0];
          RegRecShared[7:0]:   rec_shared_q <= new_word[10:0];
          RegPieceShared[7:0]: piece_shared_q <= new_word[10:0];
          RegCmdHostLo[7:0]:   host_lo_q <= new_word[31:6];
          RegCmdHostHi[7:0]:   host_hi_q <= new_word;
          RegCmdRegion[7:0]: begin
            region_base_q  <= new_word[12:0];
            region_limit_q <= new_word[28:16];
          end
          default:             ;
        endcase
      end
    end
  end

  assign irq_o = irq_q;

  assign global_cfg_o = '{
          enable: enable_q,
          blk_shared: blk_shared_q,
          rec_shared: rec_shared_q,
          piece_shared: piece_shared_q
      };

  // COMMANDS
  logic cmd_write;
  logic [31:0] cmd_word;

  assign cmd_write = gwr && (dec_offset_q == RegCmd[7:0]);
  assign cmd_word  = merge('0, wdata, apb.pstrb);

  // Reserved command bits and the protection type are ignored.
  logic unused_bits;

  assign unused_bits = ^{cmd_word[31], cmd_word[23:17], cmd_word[15:14], cmd_word[7:3], apb.pprot,
                         count_addr[1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '0;
      busy_q        <= 1'b0;
      last_result_q <= CmdOk;
    end else begin
      if (cmd_write) begin
        cmd_valid_q      <= 1'b1;
        busy_q           <= 1'b1;
        cmd_q.op         <= cmd_op_e'(cmd_word[2:0]);
        cmd_q.tenant     <= cmd_word[13:8];
        cmd_q.slot       <= cmd_word[16];
        cmd_q.src_tenant <= cmd_word[29:24];
        cmd_q.src_slot   <= cmd_word[30];
        cmd_q.host_addr  <= {host_hi_q, host_lo_q, 6'b0};
        cmd_q.base       <= region_base_q;
        cmd_q.limit      <= region_limit_q;
      end else if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_done_i) begin
        busy_q        <= 1'b0;
        last_result_q <= cmd_result_i;
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // TENANT REGISTERS
  // Every unit reads every tenant's configuration in parallel, so each
  // tenant has its own register rather than a RAM row.
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    tenant_cfg_t cfg_q;
    logic twr;
    logic [31:0] told;
    logic [31:0] tnew;

    assign twr = wr_en && !dec_global_q && (32'(dec_tenant_q) == t);

    always_comb begin
      unique case (dec_offset_q[6:0])
        RegTCtrl:        told = {29'b0, cfg_q.ring_en, cfg_q.trunc, cfg_q.enable};
        RegTReadQuantum: told = 32'(cfg_q.read_quantum);
        RegTRptQuantum:  told = 32'(cfg_q.rpt_quantum);
        RegTCtxLimits:   told = {16'b0, cfg_q.ctx_max, cfg_q.ctx_min};
        RegTBlkLimits:   told = {5'b0, cfg_q.blk_cap, 5'b0, cfg_q.blk_floor};
        RegTRecLimits:   told = {5'b0, cfg_q.rec_cap, 5'b0, cfg_q.rec_floor};
        RegTPieceLimits: told = {5'b0, cfg_q.piece_cap, 5'b0, cfg_q.piece_floor};
        RegTFlowMax:     told = 32'(cfg_q.flow_max);
        RegTRingBaseLo:  told = cfg_q.ring_base[31:0];
        RegTRingBaseHi:  told = cfg_q.ring_base[63:32];
        RegTRingSize:    told = 32'(cfg_q.ring_log2);
        RegTRingTail:    told = 32'(cfg_q.ring_tail);
        default:         told = '0;
      endcase
    end

    assign tnew = merge(told, wdata, apb.pstrb);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q <= TenantCfgRst;
      end else if (twr) begin
        unique case (dec_offset_q[6:0])
          RegTCtrl: begin
            cfg_q.enable  <= tnew[0];
            cfg_q.trunc   <= tnew[1];
            cfg_q.ring_en <= tnew[2];
          end
          RegTReadQuantum: cfg_q.read_quantum <= tnew[15:0];
          RegTRptQuantum:  cfg_q.rpt_quantum <= tnew[7:0];
          RegTCtxLimits: begin
            cfg_q.ctx_min <= tnew[7:0];
            cfg_q.ctx_max <= tnew[15:8];
          end
          RegTBlkLimits: begin
            cfg_q.blk_floor <= tnew[10:0];
            cfg_q.blk_cap   <= tnew[26:16];
          end
          RegTRecLimits: begin
            cfg_q.rec_floor <= tnew[10:0];
            cfg_q.rec_cap   <= tnew[26:16];
          end
          RegTPieceLimits: begin
            cfg_q.piece_floor <= tnew[10:0];
            cfg_q.piece_cap   <= tnew[26:16];
          end
          RegTFlowMax:     cfg_q.flow_max <= tnew[14:0];
          RegTRingBaseLo:  cfg_q.ring_base[31:6] <= tnew[31:6];
          RegTRingBaseHi:  cfg_q.ring_base[63:32] <= tnew;
          RegTRingSize:    cfg_q.ring_log2 <= tnew[3:0];
          RegTRingTail:    cfg_q.ring_tail <= tnew[15:0];
          default:         ;
        endcase
      end
    end

    assign tenant_cfg_o[t] = cfg_q;

    // Every write access to the tail counts, whatever its byte strobes
    logic tail_write_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_write_q <= 1'b0;
      end else begin
        tail_write_q <= twr && (dec_offset_q[6:0] == RegTRingTail);
      end
    end

    assign tail_write_o[t] = tail_write_q;

`ifndef SYNTHESIS
    ring_size_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_q.ring_log2 >= 4'(RingLog2Min));
`endif
  end

  // LIMIT WRITES
  // Ingress moves the written tenant's units between its floor and the
  // shared pool in the cycle after the write.
  logic    limits_write_q;
  tenant_t limits_tenant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_write_q  <= 1'b0;
      limits_tenant_q <= '0;
    end else begin
      limits_write_q  <= wr_en && !dec_global_q
                         && ((dec_offset_q[6:0] == RegTBlkLimits)
                             || (dec_offset_q[6:0] == RegTRecLimits)
                             || (dec_offset_q[6:0] == RegTPieceLimits));
      limits_tenant_q <= tenant_t'(dec_tenant_q);
    end
  end

  assign limits_write_o  = limits_write_q;
  assign limits_tenant_o = limits_tenant_q;

  // COUNTERS
  logic load_done;

  assign count_rd_en = setup && sel_count && !count_high && !apb.pwrite && (apb.paddr[1:0] == 2'b00);
  assign load_done   = cmd_done_i && (cmd_q.op == CmdLoad);

  imd_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seg_valid_i   (seg_count_valid_i),
      .seg_tenant_i  (seg_count_tenant_i),
      .piece_valid_i (piece_count_valid_i),
      .piece_tenant_i(piece_count_tenant_i),
      .read_valid_i  (read_count_valid_i),
      .read_tenant_i (read_count_tenant_i),
      .read_count_i  (read_count_i),
      .rpt_valid_i   (rpt_count_valid_i),
      .rpt_tenant_i  (rpt_count_tenant_i),
      .cpl_fire_i    (cpl_fire_i),
      .cpl_data_i    (cpl_data_i),
      .cpl_last_i    (cpl_last_i),
      .tenant_stop_i (tenant_stop_i),
      .load_valid_i  (load_done),
      .load_tenant_i (cmd_q.tenant),
      .load_ok_i     (cmd_result_i == CmdOk),
      .rd_en_i       (count_rd_en),
      .rd_tenant_i   (count_tenant),
      .rd_counter_i  (count_index),
      .rd_data_o     (count_rd_data)
  );

  // A low-word read captures the high word for the next high-word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_high_q <= '0;
    end else if (access && dec_count_low_q) begin
      count_high_q <= count_rd_data[63:32];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> setup_seen_q);
  pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_apb_rsp_o.pslverr |-> access);
  apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access && $stable(
      apb.paddr
  ) && $stable(
      apb.pwrite
  ));
  cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ));
  done_when_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_i |-> busy_q && !cmd_valid_q);
  no_write_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_write |-> !busy_q);
`endif

endmodule
