// Cover points of the top-level test plan, decoded from the ports of imd_top.
module imd_tb_cover
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfg
) (
  input logic     clk_i,
  input logic     rst_ni,
  input seg_req_t seg_req_i,
  input seg_rsp_t seg_rsp_i,
  input axi_req_t axi_req_i,
  input axi_rsp_t axi_rsp_i,
  input cpl_req_t cpl_req_i,
  input cpl_rsp_t cpl_rsp_i,
  input apb_req_t apb_req_i,
  input apb_rsp_t apb_rsp_i,
  input logic     irq_i
);
  localparam int Tenants = Cfg.NumTenants;
  localparam int TenantW = $clog2(Tenants);

  // PORT EVENTS
  logic seg_fire;
  logic cpl_fire;
  logic aw_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic apb_done;
  logic apb_wr;
  logic apb_rd;
  logic tenant_reg;
  logic [TenantW-1:0] reg_tenant;
  logic [6:0] reg_offset;

  assign seg_fire = seg_req_i.tvalid && seg_rsp_i.tready;
  assign cpl_fire = cpl_req_i.tvalid && cpl_rsp_i.tready;
  assign aw_fire = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign b_fire = axi_rsp_i.b_valid && axi_req_i.b_ready;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last;
  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign apb_wr = apb_done && apb_req_i.pwrite && !apb_rsp_i.pslverr;
  assign apb_rd = apb_done && !apb_req_i.pwrite && !apb_rsp_i.pslverr;
  assign tenant_reg = apb_req_i.paddr >= RegTenantBase &&
                      apb_req_i.paddr < RegTenantBase + 16'(Tenants * RegTenantStride);
  assign reg_tenant = TenantW'((apb_req_i.paddr - RegTenantBase) >> 7);
  assign reg_offset = apb_req_i.paddr[6:0];

  // COMPLETION RECORDS
  logic [1:0] beat;
  cpl_beat0_t beat0;
  cpl_beat1_t beat1;
  logic       rec_vld;
  cpl_beat0_t rec0;
  cpl_beat1_t rec1;
  cpl_beat2_t rec2;

  always @(posedge clk_i) begin
    rec_vld <= 1'b0;
    if (!rst_ni) begin
      beat <= '0;
    end else if (cpl_fire && !cpl_req_i.tlast) begin
      if (beat == 0) beat0 <= cpl_beat0_t'(cpl_req_i.tdata);
      else beat1 <= cpl_beat1_t'(cpl_req_i.tdata);
      beat <= beat + 1;
    end else if (cpl_fire && beat == 2) begin
      rec_vld <= 1'b1;
      rec0 <= beat0;
      rec1 <= beat1;
      rec2 <= cpl_beat2_t'(cpl_req_i.tdata);
      beat <= '0;
    end
  end

  // TENANT STATE SEEN AT THE PORTS
  // A slot counts as live from a successful load, attach or activate until a
  // drain or a swap retires it, so a draining slot is never counted.
  logic [Tenants-1:0]       trunc_mode;
  logic [Tenants-1:0][3:0]  ring_log2;
  logic [Tenants-1:0][15:0] ring_tail;
  logic [Tenants-1:0][15:0] last_head;
  logic [Tenants-1:0][63:0] ring_base;
  logic [Tenants-1:0][15:0] ring_issued;  // entries of the ring bursts issued
  logic [Tenants-1:0]       ring_full;
  logic [Tenants-1:0][1:0]  slot_live;
  logic [Tenants-1:0][31:0] seg_started;
  logic [Tenants-1:0][31:0] seg_closed;
  logic [Tenants-1:0][31:0] reset_records;  // records of segments from before a tenant reset
  logic [Tenants-1:0]       ring_held;      // from a tenant reset's end until the next tail write
  logic [Tenants-1:0]       held_started;   // a segment started while the ring was held
  logic [Tenants-1:0]       held_released;  // such a hold ended, no ring burst since
  logic [3:0]               irq_enable;
  logic                     cmd_pending;
  logic [2:0]               cmd_op;
  logic [TenantW-1:0]       cmd_tenant;
  logic                     cmd_slot;
  logic                     cmd_done;
  logic [3:0]               cmd_result;
  logic                     seg_first;
  logic [31:0]              writes_out;
  logic [31:0]              reads_out;
  logic                     rst_q;
  logic                     irq_q;

  logic [TenantW-1:0] rec_tenant;
  logic               seg_in_range;
  logic [TenantW-1:0] seg_tenant;
  logic               traffic;
  logic               cmd_write;
  logic [2:0]         cmd_write_op;
  logic [TenantW-1:0] cmd_write_tenant;
  logic               aw_ring;
  logic [TenantW-1:0] aw_tenant;
  logic [15:0]        aw_entries;

  // Tenant of a ring burst, by the rings set up over APB
  always_comb begin
    aw_ring = 1'b0;
    aw_tenant = '0;
    for (int t = 0; t < Tenants; t++) begin
      if (ring_log2[t] != 0 && axi_req_i.aw.addr >= ring_base[t] &&
          axi_req_i.aw.addr < ring_base[t] + (64'd16 << ring_log2[t])) begin
        aw_ring = 1'b1;
        aw_tenant = TenantW'(t);
      end
    end
  end
  assign aw_entries = 16'(axi_req_i.aw.len) + 16'd1;

  assign rec_tenant = TenantW'(rec0.tenant);
  assign seg_in_range = int'(seg_req_i.tuser.tenant) < Tenants;
  assign seg_tenant = TenantW'(seg_req_i.tuser.tenant);
  assign traffic = seg_started != seg_closed && (writes_out != 0 || seg_req_i.tvalid);
  assign cmd_write = apb_wr && apb_req_i.paddr == RegCmd;
  assign cmd_write_op = apb_req_i.pwdata[2:0];
  assign cmd_write_tenant = TenantW'(apb_req_i.pwdata[13:8]);
  assign cmd_done = apb_rd && apb_req_i.paddr == RegCmdStatus && !apb_rsp_i.prdata[0] && cmd_pending;
  assign cmd_result = apb_rsp_i.prdata[7:4];

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    irq_q <= irq_i;
    if (!rst_ni) begin
      trunc_mode <= '0;
      ring_log2 <= '0;
      ring_tail <= '0;
      last_head <= '0;
      ring_base <= '0;
      ring_issued <= '0;
      ring_full <= '0;
      slot_live <= '0;
      seg_started <= '0;
      seg_closed <= '0;
      reset_records <= '0;
      ring_held <= '0;
      held_started <= '0;
      held_released <= '0;
      irq_enable <= '0;
      cmd_pending <= 1'b0;
      seg_first <= 1'b1;
      writes_out <= '0;
      reads_out <= '0;
    end else begin
      if (aw_fire && !b_fire) writes_out <= writes_out + 1;
      if (b_fire && !aw_fire && writes_out != 0) writes_out <= writes_out - 1;
      if (ar_fire && !r_fire) reads_out <= reads_out + 1;
      if (r_fire && !ar_fire && reads_out != 0) reads_out <= reads_out - 1;

      if (seg_fire) seg_first <= seg_req_i.tlast;
      if (seg_fire && seg_first && seg_in_range) begin
        seg_started[seg_tenant] <= seg_started[seg_tenant] + 1;
        if (ring_held[seg_tenant]) held_started[seg_tenant] <= 1'b1;
      end

      if (rec_vld) begin
        seg_closed[rec_tenant] <= seg_closed[rec_tenant] + 1 + 32'(rec0.unrec);
        last_head[rec_tenant] <= rec2.head;
      end

      // register writes
      if (apb_wr && tenant_reg && reg_offset == RegTCtrl) trunc_mode[reg_tenant] <= apb_req_i.pwdata[1];
      if (apb_wr && tenant_reg && reg_offset == RegTRingSize) ring_log2[reg_tenant] <= apb_req_i.pwdata[3:0];
      if (apb_wr && tenant_reg && reg_offset == RegTRingTail) begin
        ring_tail[reg_tenant] <= apb_req_i.pwdata[15:0];
        ring_held[reg_tenant] <= 1'b0;
        held_started[reg_tenant] <= 1'b0;
        if (ring_held[reg_tenant] && held_started[reg_tenant]) held_released[reg_tenant] <= 1'b1;
      end
      if (apb_wr && tenant_reg && reg_offset == RegTRingBaseLo)
        ring_base[reg_tenant][31:0] <= {apb_req_i.pwdata[31:6], 6'h0};
      if (apb_wr && tenant_reg && reg_offset == RegTRingBaseHi) ring_base[reg_tenant][63:32] <= apb_req_i.pwdata;

      // A ring burst after the tenant's credit ran out shows that its queue
      // held reports until software returned entries.
      for (int t = 0; t < Tenants; t++) begin
        if (ring_log2[t] != 0 && 16'(ring_issued[t] - ring_tail[t]) >= (16'd1 << ring_log2[t])) ring_full[t] <= 1'b1;
      end
      if (aw_fire && aw_ring) begin
        ring_issued[aw_tenant] <= ring_issued[aw_tenant] + aw_entries;
        ring_full[aw_tenant] <= 1'b0;
        held_released[aw_tenant] <= 1'b0;
      end
      if (apb_wr && apb_req_i.paddr == RegIrqEnable) irq_enable <= apb_req_i.pwdata[3:0];

      // commands
      if (cmd_write) begin
        cmd_pending <= 1'b1;
        cmd_op <= cmd_write_op;
        cmd_tenant <= cmd_write_tenant;
        cmd_slot <= apb_req_i.pwdata[16];
        if (cmd_write_op == CmdReset && int'(apb_req_i.pwdata[13:8]) < Tenants)
          reset_records[cmd_write_tenant] <= seg_started[cmd_write_tenant] - seg_closed[cmd_write_tenant];
      end

      // Records of one tenant leave in arrival order, so the first ones after
      // the reset command belong to the segments that were in flight.
      if (rec_vld && reset_records[rec_tenant] != 0) reset_records[rec_tenant] <= reset_records[rec_tenant] - 1;
      if (cmd_done) begin
        cmd_pending <= 1'b0;
        if (cmd_result == CmdOk) begin
          case (cmd_op)
            CmdLoad, CmdAttach: slot_live[cmd_tenant][cmd_slot] <= 1'b1;
            CmdActivate: slot_live[cmd_tenant] <= cmd_slot ? 2'b10 : 2'b01;
            CmdDrain: slot_live[cmd_tenant][cmd_slot] <= 1'b0;
            CmdReset: begin
              last_head[cmd_tenant] <= '0;
              ring_issued[cmd_tenant] <= '0;
              ring_held[cmd_tenant] <= 1'b1;
              held_started[cmd_tenant] <= 1'b0;
            end
            default: ;
          endcase
        end else if (cmd_result == CmdDmaErr || cmd_result == CmdBadHeader) begin
          slot_live[cmd_tenant][cmd_slot] <= 1'b0;
        end
      end
    end
  end

  // Testbench state, so the first edges in reset cannot look like a release
  initial begin
    rst_q = 1'b0;
    irq_q = 1'b0;
    rec_vld = 1'b0;
  end

  // A tenant reset ends where irq_o rises on the command-done cause alone
  logic tenant_reset_end;
  logic block_reset_end;

  assign tenant_reset_end = irq_i && !irq_q && irq_enable == 4'b0001 && cmd_pending && cmd_op == CmdReset;
  assign block_reset_end = rst_ni && !rst_q;

`ifndef SYNTHESIS
  // PIECE KINDS
  cp_piece_scan: cover property (@(posedge clk_i) rec_vld && rec0.status == StOk && rec2.len != 0);
  cp_piece_state: cover property (@(posedge clk_i)
    rec_vld && rec0.status == StOk && int'(rec2.len) > StateThreshold);
  cp_piece_bridge: cover property (@(posedge clk_i) rec_vld && rec0.status == StOk && rec0.flags[FlagMigrate]);

  // RECORD STATUS
  cp_status_ok: cover property (@(posedge clk_i) rec_vld && rec0.status == StOk);
  cp_status_no_buffer: cover property (@(posedge clk_i) rec_vld && rec0.status == StNoBuffer);
  cp_status_bad_keep: cover property (@(posedge clk_i) rec_vld && rec0.status == StBadKeep);
  cp_status_too_long: cover property (@(posedge clk_i) rec_vld && rec0.status == StTooLong);
  cp_status_tenant_off: cover property (@(posedge clk_i) rec_vld && rec0.status == StTenantOff);
  cp_status_not_owner: cover property (@(posedge clk_i) rec_vld && rec0.status == StNotOwner);
  cp_status_not_open: cover property (@(posedge clk_i) rec_vld && rec0.status == StNotOpen);
  cp_status_flow_quota: cover property (@(posedge clk_i) rec_vld && rec0.status == StFlowQuota);
  cp_status_image_err: cover property (@(posedge clk_i) rec_vld && rec0.status == StImageErr);
  cp_status_no_image: cover property (@(posedge clk_i) rec_vld && rec0.status == StNoImage);

  // REFUSALS WITHOUT A RECORD
  cp_refuse_bad_tenant: cover property (@(posedge clk_i) seg_fire && seg_first && !seg_in_range);
  cp_refuse_no_record: cover property (@(posedge clk_i) rec_vld && rec0.unrec != 0);

  // ERROR RESPONSES AND FLAGS
  cp_ring_write_error: cover property (@(posedge clk_i) rst_ni && b_fire && axi_rsp_i.b.resp != 2'b00);
  cp_image_read_error: cover property (@(posedge clk_i)
    rst_ni && axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.resp != 2'b00);
  cp_apb_error: cover property (@(posedge clk_i) apb_done && apb_rsp_i.pslverr);
  cp_flag_ring_err: cover property (@(posedge clk_i) rec_vld && rec0.flags[FlagRingErr]);
  cp_flag_gap: cover property (@(posedge clk_i) rec_vld && rec0.flags[FlagGap]);
  cp_flag_reset: cover property (@(posedge clk_i) rec_vld && rec0.flags[imd_tb_pkg::FlagResetBit] && rec1.n_drops != 0);
  cp_stopped_irq: cover property (@(posedge clk_i) apb_rd && apb_req_i.paddr == RegIrqStatus &&
                                                    apb_rsp_i.prdata[IrqStopped]);

  // COMMAND RESULTS
  cp_cmd_ok: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdOk);
  cp_cmd_slot_busy: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdSlotBusy);
  cp_cmd_overlap: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdOverlap);
  cp_cmd_bad_region: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdBadRegion);
  cp_cmd_dma_err: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdDmaErr);
  cp_cmd_bad_header: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdBadHeader);
  cp_cmd_not_ready: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdNotReady);
  cp_cmd_bad_op: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdBadOp);
  cp_cmd_reset_busy: cover property (@(posedge clk_i) cmd_done && cmd_result == CmdResetBusy);

  // COMMANDS WITH BOTH SLOTS OF THE TENANT READY OR ACTIVE
  cp_two_live_load: cover property (@(posedge clk_i)
    cmd_write && cmd_write_op == CmdLoad && slot_live[cmd_write_tenant] == 2'b11);
  cp_two_live_activate: cover property (@(posedge clk_i)
    cmd_write && cmd_write_op == CmdActivate && slot_live[cmd_write_tenant] == 2'b11);
  cp_two_live_attach: cover property (@(posedge clk_i)
    cmd_write && cmd_write_op == CmdAttach && slot_live[cmd_write_tenant] == 2'b11);
  cp_two_live_drain: cover property (@(posedge clk_i)
    cmd_write && cmd_write_op == CmdDrain && slot_live[cmd_write_tenant] == 2'b11);
  cp_two_live_reset: cover property (@(posedge clk_i)
    cmd_write && cmd_write_op == CmdReset && slot_live[cmd_write_tenant] == 2'b11);

  // STALL, TRUNCATE AND RING WRAP
  cp_stall_held: cover property (@(posedge clk_i) aw_fire && aw_ring && ring_full[aw_tenant] &&
                                                   !trunc_mode[aw_tenant]);
  cp_trunc_held: cover property (@(posedge clk_i) rec_vld && trunc_mode[rec_tenant] &&
                                                   rec0.flags[FlagTrunc] && rec1.n_drops != 0);
  cp_ring_wrap: cover property (@(posedge clk_i) rec_vld && ring_log2[rec_tenant] != 0 &&
                                                  int'(rec2.head) >= (1 << ring_log2[rec_tenant]));
  cp_head_wrap: cover property (@(posedge clk_i) rec_vld && last_head[rec_tenant] >= 16'hC000 &&
                                                  rec2.head < 16'h4000);
  // The first ring burst after the tail write that ended a reset's hold,
  // of a tenant that started segments while its ring was held
  cp_reset_ring_held: cover property (@(posedge clk_i) aw_fire && aw_ring && held_released[aw_tenant]);

  // RESETS IN MID-TRAFFIC
  cp_block_reset_mid: cover property (@(posedge clk_i) !rst_ni && rst_q && traffic);
  cp_tenant_reset_mid: cover property (@(posedge clk_i) rst_ni && rec_vld && reset_records[rec_tenant] != 0);

  // PORTS IN THE FIRST CYCLE AFTER A RESET
  cp_block_reset_seg: cover property (@(posedge clk_i) block_reset_end && seg_req_i.tvalid);
  cp_block_reset_b: cover property (@(posedge clk_i) block_reset_end && axi_rsp_i.b_valid);
  cp_block_reset_r: cover property (@(posedge clk_i) block_reset_end && axi_rsp_i.r_valid);
  cp_block_reset_cpl: cover property (@(posedge clk_i) block_reset_end && cpl_rsp_i.tready);
  cp_block_reset_apb: cover property (@(posedge clk_i) block_reset_end && apb_req_i.psel);
  cp_tenant_reset_seg: cover property (@(posedge clk_i) tenant_reset_end && seg_req_i.tvalid);
  cp_tenant_reset_b: cover property (@(posedge clk_i) tenant_reset_end && axi_rsp_i.b_valid);
  cp_tenant_reset_cpl: cover property (@(posedge clk_i) tenant_reset_end && cpl_rsp_i.tready);
  cp_tenant_reset_apb: cover property (@(posedge clk_i) tenant_reset_end && apb_req_i.psel);

  // CORNER CASES
  always_ff @(posedge clk_i) begin
    if (rec_vld && rec0.status == StImageErr) imd_tb_cover_pkg::note_stopped(int'(rec_tenant));
  end

  cp_corner_overlap_end: cover property (@(posedge clk_i) imd_tb_cover_pkg::overlap_end != 0);
  cp_corner_three_segments: cover property (@(posedge clk_i) imd_tb_cover_pkg::three_segments != 0);
  cp_corner_deep_to_root: cover property (@(posedge clk_i) imd_tb_cover_pkg::deep_to_root != 0);
  cp_corner_swap_mid: cover property (@(posedge clk_i) imd_tb_cover_pkg::swap_mid != 0);
  cp_corner_fail_loop: cover property (@(posedge clk_i) imd_tb_cover_pkg::fail_loop != 0);
`endif
endmodule
