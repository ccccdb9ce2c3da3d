// Flow context store: ownership, offsets and the per-flow chain of segments.
module imd_flowctx
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,
    input logic [Cfg.NumTenants-1:0] cur_valid_i,  // tenant has an active image
    input logic [Cfg.NumTenants-1:0] cur_slot_i,  // its slot
    input slot_info_t slot_info_i[Cfg.NumTenants][2],
    input logic [Cfg.NumTenants-1:0][1:0] slot_retired_i,  // drained by command
    // from ingress
    input logic hdr_valid_i,
    input seg_hdr_t hdr_i,
    output logic hdr_ready_o,
    input logic piece_valid_i,
    input piece_t piece_i,
    output logic piece_ready_o,
    // bridge pieces: record admission at ingress, block-0 references
    output logic bridge_ask_next_o,  // ingress takes no beat
    output logic bridge_ask_o,
    output tenant_t bridge_ask_tenant_o,
    input logic bridge_grant_i,  // registered at ingress, the cycle after the ask
    output logic bridge_take_o,
    output logic bridge_rel_valid_o,  // block 0 of a segment that does not migrate
    output bridge_rel_t bridge_rel_o,
    input logic bridge_rel_ready_i,
    // to the scheduler
    output logic sp_valid_o,
    output sched_piece_t sp_o,
    input logic sp_ready_i,
    output logic sgo_valid_o,
    output state_go_t sgo_o,
    input logic sgo_ready_i,
    // to the completion unit
    output logic rc_valid_o,
    output rec_create_t rc_o,
    input logic rc_ready_i,
    output logic sdone_valid_o,  // final state of rec consumed
    output rec_t sdone_rec_o,
    input logic sdone_ready_i,
    // final states from the lanes
    input logic fstate_valid_i[Cfg.NumLanes],
    input fstate_t fstate_i[Cfg.NumLanes],
    output logic fstate_ready_o[Cfg.NumLanes],
    // pinned-flow counts to image update
    output logic pin_valid_o,
    output tenant_t pin_tenant_o,
    output logic pin_slot_o,
    output logic pin_inc_o,  // 1 pins, 0 unpins
    // segment counts to image update, never behind the pin events of its frame
    output logic seg_cnt_valid_o,
    output tenant_t seg_cnt_tenant_o,
    output logic seg_cnt_slot_o
);

  localparam int unsigned NumFlows = Cfg.NumFlows;
  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned FlowIdxW = clog2_min1(NumFlows);
  localparam int unsigned LaneIdxW = clog2_min1(NumLanes);
  localparam int unsigned TenIdxW = clog2_min1(NumTenants);
  localparam int unsigned FlowCntW = 15;
  localparam int unsigned GenW = Cfg.GenW;
  localparam int unsigned EpochW = Cfg.EpochW;

  typedef logic [GenW-1:0] gen_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [FlowIdxW-1:0] flow_idx_t;
  typedef logic [TenIdxW-1:0] ten_idx_t;

  typedef struct packed {
    logic      open;
    tenant_t   owner;
    gen_t      gen;
    logic      pinned;       // counts on slot, cleared when the sweep leaves a drained slot
    logic      slot;
    epoch_t    epoch;        // image of the saved state
    ac_state_t state;
    logic      state_valid;
    logic      gap;
    logic      pend_valid;
    rec_t      pend;
    off_t      next_off;
  } ctx_t;

  localparam int unsigned CtxBits = $bits(ctx_t);

  typedef enum logic [1:0] {
    PhHdrRead   = 2'd0,  // header op reads its context
    PhSideRead  = 2'd1,  // header op computes, final-state or sweep op reads
    PhHdrWrite  = 2'd2,  // header op writes, side op computes
    PhSideWrite = 2'd3   // side op writes, tenant resets apply
  } phase_e;

  typedef enum logic [1:0] {
    SideNone   = 2'd0,
    SideFstate = 2'd1,
    SideSweep  = 2'd2
  } side_e;

  // PHASE AND INIT
  phase_e    phase_q;
  logic      init_busy_q;
  flow_idx_t init_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PhHdrRead;
      init_busy_q <= 1'b1;
      init_idx_q  <= '0;
    end else begin
      phase_q <= phase_e'(phase_q + 2'd1);
      if (init_busy_q) begin
        init_idx_q <= init_idx_q + 1'b1;
        if (32'(init_idx_q) == NumFlows - 1) begin
          init_busy_q <= 1'b0;
        end
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // TENANT STATE
  gen_t                     cur_gen                          [NumTenants];
  logic      [FlowCntW-1:0] flows                            [NumTenants];
  logic                     reset_blocked;

  // CONTEXT RAM
  logic                     ram_req;  // set up a cycle ahead
  logic                     ram_we;
  flow_idx_t                ram_addr;
  ctx_t                     ram_wdata;
  ctx_t                     ram_rdata;

  imd_ram_sp #(
      .Depth(NumFlows),
      .Width(CtxBits)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // OUTPUT QUEUES
  logic        [1:0] unused_rc_count;
  logic        [1:0] unused_sgo_count;
  logic        [1:0] unused_sdone_count;
  logic              rc_push;
  rec_create_t       rc_data;
  logic              rc_in_ready;
  logic              stamp_push;
  seg_stamp_t        stamp_data;
  logic              stamp_in_ready;
  logic              sgo_push;
  state_go_t         sgo_data;
  logic              sgo_in_ready;
  logic              sdone_push;
  rec_t              sdone_data;
  logic              sdone_in_ready;
  logic              rel_push;
  bridge_rel_t       rel_data;
  logic              rel_in_ready;
  logic        [1:0] unused_rel_count;

  imd_fifo #(
      .data_t(rec_create_t),
      .Depth (2)
  ) u_rc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rc_push),
      .in_ready_o (rc_in_ready),
      .in_data_i  (rc_data),
      .out_valid_o(rc_valid_o),
      .out_ready_i(rc_ready_i),
      .out_data_o (rc_o),
      .count_o    (unused_rc_count)
  );

  imd_fifo #(
      .data_t(state_go_t),
      .Depth (2)
  ) u_sgo_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sgo_push),
      .in_ready_o (sgo_in_ready),
      .in_data_i  (sgo_data),
      .out_valid_o(sgo_valid_o),
      .out_ready_i(sgo_ready_i),
      .out_data_o (sgo_o),
      .count_o    (unused_sgo_count)
  );

  imd_fifo #(
      .data_t(rec_t),
      .Depth (2)
  ) u_sdone_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sdone_push),
      .in_ready_o (sdone_in_ready),
      .in_data_i  (sdone_data),
      .out_valid_o(sdone_valid_o),
      .out_ready_i(sdone_ready_i),
      .out_data_o (sdone_rec_o),
      .count_o    (unused_sdone_count)
  );

  imd_fifo #(
      .data_t(bridge_rel_t),
      .Depth (2)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rel_push),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_data),
      .out_valid_o(bridge_rel_valid_o),
      .out_ready_i(bridge_rel_ready_i),
      .out_data_o (bridge_rel_o),
      .count_o    (unused_rel_count)
  );

  imd_flowctx_stamp u_stamp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_valid_i(stamp_push),
      .stamp_i      (stamp_data),
      .stamp_ready_o(stamp_in_ready),
      .piece_valid_i(piece_valid_i),
      .piece_i      (piece_i),
      .piece_ready_o(piece_ready_o),
      .sp_valid_o   (sp_valid_o),
      .sp_o         (sp_o),
      .sp_ready_i   (sp_ready_i)
  );

  // HEADER OP REGISTERS
  logic      [NumTenants-1:0] draining_q;  // a slot drains after an activation
  logic                       a_cand_q;
  logic                       bridge_ask_q;
  logic                       bridge_hold_q;
  logic                       bridge_take_q;
  logic                       a_bridge_ref_q;  // block 0 holds a bridge reference
  logic                       a_valid_q;  // header op in flight this frame
  seg_hdr_t                   a_hdr_q;
  logic                       a_done_q;  // computed, waiting for its write
  logic                       a_park_q;
  rec_t                       a_park_pred_q;  // predecessor the segment parks behind

  // SIDE OP REGISTERS
  side_e                      b_kind_q;
  fstate_t                    b_fs_q;
  flow_idx_t                  b_flow_q;
  logic                       b_succ_v_q;
  flow_idx_t                  sweep_idx_q;

  // ISSUE
  // Every RAM access is set up one cycle ahead in flops, because the macro
  // pins load each net many times over. So the header is taken in the last
  // cycle of the frame before, and the final state is chosen in the header
  // read cycle and taken in the side read cycle. A lane holds its final state
  // until it is taken. Each FIFO takes at most one entry per frame and only
  // drains in between, so space seen at issue is still there at the push.
  logic                       hdr_issue;
  logic                       side_take_fstate;
  logic                       side_take_sweep;
  logic      [  NumLanes-1:0] fs_req;
  logic      [  NumLanes-1:0] fs_gnt;
  logic      [  LaneIdxW-1:0] fs_idx;
  logic                       fs_any;
  logic                       fs_pick;
  logic      [  NumLanes-1:0] fs_gnt_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fs_req[l] = fstate_valid_i[l];
    end
  end

  imd_rr_arb #(
      .N(NumLanes)
  ) u_fs_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (fs_req),
      .accept_i(fs_pick),
      .gnt_o   (fs_gnt),
      .idx_o   (fs_idx),
      .valid_o (fs_any)
  );

  // Ready never waits for the header valid, so no path from ingress returns to it.
  assign hdr_ready_o = (phase_q == PhSideWrite) && !init_busy_q && !reset_blocked
                       && rc_in_ready && stamp_in_ready && rel_in_ready;
  assign hdr_issue = hdr_ready_o && hdr_valid_i;
  assign fs_pick = (phase_q == PhHdrRead) && !init_busy_q && fs_any && sgo_in_ready
                   && sdone_in_ready;
  assign side_take_fstate = (phase_q == PhSideRead) && (b_kind_q == SideFstate);
  assign side_take_sweep = (phase_q == PhSideRead) && (b_kind_q == SideSweep);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      fstate_ready_o[l] = side_take_fstate && fs_gnt_q[l];
    end
  end

  // SUCCESSOR TABLE
  logic [Cfg.NumRecords-1:0] succ_valid_q;
  rec_t                      succ_rdata;

  imd_ram_1r1w #(
      .Depth(Cfg.NumRecords),
      .Width(RecW)
  ) u_succ_ram (
      .clk_i  (clk_i),
      .we_i   (a_done_q && a_park_q),
      .waddr_i(a_park_pred_q[clog2_min1(Cfg.NumRecords)-1:0]),
      .wdata_i(a_hdr_q.rec),
      .re_i   (side_take_fstate),
      .raddr_i(b_fs_q.rec[clog2_min1(Cfg.NumRecords)-1:0]),
      .rdata_o(succ_rdata)
  );

  // HEADER OP
  // Computed in the cycle after the read from the RAM's registered output.
  ctx_t            a_cur;
  ctx_t            a_next;
  tenant_t         a_tenant;
  logic            a_compute;
  logic            a_accept;
  logic            a_has_pieces;
  logic            a_park;
  status_e         a_status;
  logic      [7:0] a_flags;
  off_t            a_seg_off;
  ac_state_t       a_start;
  logic            a_start_gap;
  pin_evt_t        a_pins       [3];
  logic      [2:0] a_pin_v;
  logic            a_flow_inc;
  logic            a_flow_dec;
  logic            a_migrate;

  assign a_cur        = ram_rdata;
  assign a_tenant     = a_hdr_q.tenant;
  assign a_compute    = (phase_q == PhSideRead) && a_valid_q;
  assign a_has_pieces = (a_hdr_q.n_pieces != '0);

  imd_flowctx_hdr #(
      .Cfg     (Cfg),
      .ctx_t   (ctx_t),
      .FlowCntW(FlowCntW)
  ) u_hdr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (a_compute),
      .hdr_i         (a_hdr_q),
      .ctx_i         (a_cur),
      .tenant_cfg_i  (tenant_cfg_i),
      .tenant_stop_i (tenant_stop_i),
      .cur_valid_i   (cur_valid_i),
      .cur_slot_i    (cur_slot_i),
      .slot_info_i   (slot_info_i),
      .slot_retired_i(slot_retired_i),
      .cur_gen_i     (cur_gen),
      .flows_i       (flows),
      .bridge_ok_i   (a_cand_q && bridge_grant_i),
      .ctx_o         (a_next),
      .accept_o      (a_accept),
      .status_o      (a_status),
      .flags_o       (a_flags),
      .seg_off_o     (a_seg_off),
      .start_o       (a_start),
      .start_gap_o   (a_start_gap),
      .park_o        (a_park),
      .pin_valid_o   (a_pin_v),
      .pins_o        (a_pins),
      .flow_inc_o    (a_flow_inc),
      .flow_dec_o    (a_flow_dec),
      .migrate_o     (a_migrate)
  );

  // SIDE OP
  // A header op of the same frame on the same flow wrote its context after
  // the side op's read, so its result is forwarded.
  ctx_t      b_cur;
  ctx_t      b_next;
  logic      b_fwd;
  logic      b_succ_hit;
  rec_t      b_succ_rec;
  logic      b_live;
  logic      b_save;
  logic      b_stale;
  logic      b_leave;
  ac_state_t b_state;

  assign b_fwd   = a_done_q && (flow_idx_t'(a_hdr_q.flow) == b_flow_q);
  assign b_cur   = b_fwd ? ram_wdata : ram_rdata;
  assign b_state = b_fs_q.ok ? b_fs_q.state : RootState;

  always_comb begin
    b_live = b_cur.open && (b_cur.gen == cur_gen[ten_idx_t'(b_cur.owner)]);
    b_succ_hit = b_succ_v_q || (a_done_q && a_park_q && (a_park_pred_q == b_fs_q.rec));
    b_succ_rec = (a_done_q && a_park_q && (a_park_pred_q == b_fs_q.rec)) ? a_hdr_q.rec : succ_rdata;
    b_save     = (b_kind_q == SideFstate) && !b_succ_hit && b_live
                 && (b_cur.owner == b_fs_q.tenant) && b_cur.pend_valid
                 && (b_cur.pend == b_fs_q.rec);
    b_stale = (b_kind_q == SideSweep) && b_cur.open && (b_cur.gen != cur_gen[ten_idx_t'(b_cur.owner)]);
    b_leave = (b_kind_q == SideSweep) && b_live && b_cur.pinned && b_cur.state_valid
              && slot_retired_i[ten_idx_t'(b_cur.owner)][b_cur.slot];
    b_next = b_cur;
    if (b_save) begin
      b_next.state       = b_state;
      b_next.state_valid = 1'b1;
      b_next.gap         = !b_fs_q.ok;
      b_next.pend_valid  = 1'b0;
    end
    if (b_stale) begin
      b_next.open = 1'b0;
    end
    if (b_leave) begin
      b_next.pinned = 1'b0;
    end
  end

  // RAM PORT
  // Set up in the cycle before the access. The write data register holds the
  // header op's result through its write cycle, where the side op reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req  <= 1'b0;
      ram_we   <= 1'b0;
      ram_addr <= '0;
    end else if (init_busy_q) begin
      ram_req  <= 1'b1;
      ram_we   <= 1'b1;
      ram_addr <= init_idx_q;
    end else begin
      unique case (phase_q)
        PhSideWrite: begin
          ram_req  <= hdr_issue;
          ram_we   <= 1'b0;
          ram_addr <= flow_idx_t'(hdr_i.flow);
        end
        PhHdrRead: begin
          ram_req  <= 1'b1;
          ram_we   <= 1'b0;
          ram_addr <= fs_pick ? flow_idx_t'(fstate_i[fs_idx].flow) : sweep_idx_q;
        end
        PhSideRead: begin
          ram_req  <= a_valid_q;
          ram_we   <= 1'b1;
          ram_addr <= flow_idx_t'(a_hdr_q.flow);
        end
        default: begin
          ram_req  <= b_save || b_stale || b_leave;
          ram_we   <= 1'b1;
          ram_addr <= b_flow_q;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_busy_q) begin
      ram_wdata <= '0;
    end else if (phase_q == PhSideRead) begin
      ram_wdata <= a_next;
    end else if (phase_q == PhHdrWrite) begin
      ram_wdata <= b_next;
    end
  end

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q   <= 1'b0;
      a_done_q    <= 1'b0;
      a_park_q    <= 1'b0;
      b_kind_q    <= SideNone;
      b_succ_v_q  <= 1'b0;
      sweep_idx_q <= '0;
      fs_gnt_q    <= '0;
    end else begin
      unique case (phase_q)
        PhHdrRead: begin
          b_kind_q <= fs_pick ? SideFstate : !init_busy_q ? SideSweep : SideNone;
          fs_gnt_q <= fs_gnt;
        end
        PhSideRead: begin
          a_done_q <= a_valid_q;
          a_park_q <= a_valid_q && a_park;
          a_valid_q <= 1'b0;
          b_succ_v_q <= side_take_fstate && succ_valid_q[b_fs_q.rec[clog2_min1(
              Cfg.NumRecords
          )-1:0]];
          if (side_take_sweep) begin
            sweep_idx_q <= (32'(sweep_idx_q) == NumFlows - 1) ? '0 : sweep_idx_q + 1'b1;
          end
        end
        PhSideWrite: begin
          a_valid_q <= hdr_issue;
          a_done_q  <= 1'b0;
          a_park_q  <= 1'b0;
          b_kind_q  <= SideNone;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_issue) begin
      a_hdr_q <= hdr_i;
    end
    if (fs_pick) begin
      b_fs_q <= fstate_i[fs_idx];
    end
    if (phase_q == PhHdrRead) begin
      b_flow_q <= fs_pick ? flow_idx_t'(fstate_i[fs_idx].flow) : sweep_idx_q;
    end
    if (phase_q == PhSideRead) begin
      a_park_pred_q <= a_cur.pend;
    end
  end

  // HEADER RESULTS
  // Pushed in the write cycle from the values held since the compute cycle.
  rec_create_t a_rc_q;
  seg_stamp_t  a_stamp_q;

  always_ff @(posedge clk_i) begin
    if (phase_q == PhSideRead) begin
      a_rc_q.rec         <= a_hdr_q.rec;
      a_rc_q.tenant      <= a_hdr_q.tenant;
      a_rc_q.flow        <= a_hdr_q.flow;
      a_rc_q.seq         <= a_hdr_q.seq;
      a_rc_q.rgen        <= a_hdr_q.rgen;
      a_rc_q.len         <= (a_hdr_q.len > off_t'({RecLenW{1'b1}})) ? '1 : rec_len_t'(a_hdr_q.len);
      a_rc_q.status      <= a_status;
      a_rc_q.flags       <= a_flags;
      a_rc_q.n_pieces    <= a_hdr_q.n_pieces + 5'(a_migrate);
      a_rc_q.need_state  <= a_accept && a_has_pieces;
      a_rc_q.unrec       <= a_hdr_q.unrec;
      a_rc_q.slot        <= a_accept ? a_next.slot : 1'b0;
      a_rc_q.slot_vld    <= a_accept;
      a_stamp_q.refused  <= !a_accept;
      a_stamp_q.migrate  <= a_migrate;
      a_stamp_q.old_slot <= a_cur.slot;
      a_stamp_q.slot     <= a_next.slot;
      a_stamp_q.seg_off  <= a_seg_off;
      a_stamp_q.start    <= a_start;
      a_stamp_q.gap      <= a_start_gap;
      a_stamp_q.park     <= a_park;
      a_stamp_q.n_pieces <= a_hdr_q.n_pieces;
      a_stamp_q.block0   <= a_hdr_q.block0;
      a_stamp_q.tenant   <= a_hdr_q.tenant;
      a_stamp_q.flow     <= a_hdr_q.flow;
      a_stamp_q.rec      <= a_hdr_q.rec;
      a_stamp_q.seq      <= a_hdr_q.seq;
      a_stamp_q.rgen     <= a_hdr_q.rgen;
    end
  end

  assign rc_push    = (phase_q == PhHdrWrite) && a_done_q && a_hdr_q.rec_vld;
  assign rc_data    = a_rc_q;
  assign stamp_push = (phase_q == PhHdrWrite) && a_done_q && (a_hdr_q.n_pieces != '0);
  assign stamp_data = a_stamp_q;
  assign rel_push   = (phase_q == PhHdrWrite) && a_done_q && a_bridge_ref_q && !a_stamp_q.migrate;
  assign rel_data   = '{tenant: a_hdr_q.tenant, block0: a_hdr_q.block0};

  // BRIDGE PIECE RECORDS
  // A segment of a tenant with a draining image asks ingress for a piece
  // record in its read cycle. Ingress registers the grant, which the compute
  // cycle uses, and the record is taken in the write cycle. Ingress takes no
  // beat in the read and compute cycles, so nothing else is taken from the
  // piece admission between the grant and the take. Every signal to ingress
  // leaves from a flop.
  logic bridge_cand;

  assign bridge_cand = hdr_issue && (hdr_i.n_pieces != '0) && (hdr_i.len >= off_t'(BridgeMin))
                       && draining_q[ten_idx_t'(hdr_i.tenant)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q     <= '0;
      a_cand_q       <= 1'b0;
      a_bridge_ref_q <= 1'b0;
      bridge_ask_q   <= 1'b0;
      bridge_hold_q  <= 1'b0;
      bridge_take_q  <= 1'b0;
    end else begin
      bridge_ask_q  <= (phase_q == PhSideWrite) && bridge_cand;
      bridge_hold_q <= ((phase_q == PhSideWrite) && bridge_cand) || bridge_ask_q;
      bridge_take_q <= a_compute && a_cand_q && a_migrate;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic other;
        other = !cur_slot_i[t];
        draining_q[t] <= cur_valid_i[t] && (slot_info_i[t][other].state == SlotDraining)
                         && !slot_retired_i[t][other];
      end
      if (phase_q == PhSideWrite) begin
        a_bridge_ref_q <= hdr_issue && (hdr_i.n_pieces != '0) && (hdr_i.len >= off_t'(BridgeMin));
        a_cand_q       <= bridge_cand;
      end
    end
  end

  assign bridge_ask_next_o   = bridge_hold_q;
  assign bridge_ask_o        = bridge_ask_q;
  assign bridge_ask_tenant_o = a_hdr_q.tenant;
  assign bridge_take_o       = bridge_take_q;

  // FINAL-STATE RESULTS
  assign sgo_push            = (phase_q == PhHdrWrite) && (b_kind_q == SideFstate) && b_succ_hit;
  assign sgo_data.tenant     = b_fs_q.tenant;
  assign sgo_data.rec        = b_succ_rec;
  assign sgo_data.state      = b_state;
  assign sgo_data.gap        = !b_fs_q.ok;
  assign sgo_data.discard    = tenant_stop_i[ten_idx_t'(b_fs_q.tenant)];
  assign sdone_push          = (phase_q == PhHdrWrite) && (b_kind_q == SideFstate);
  assign sdone_data          = b_fs_q.rec;

  // SUCCESSOR VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      succ_valid_q <= '0;
    end else begin
      if ((phase_q == PhSideRead) && a_valid_q && a_park) begin
        succ_valid_q[a_cur.pend[clog2_min1(Cfg.NumRecords)-1:0]] <= 1'b1;
      end
      if (sgo_push) begin
        succ_valid_q[b_fs_q.rec[clog2_min1(Cfg.NumRecords)-1:0]] <= 1'b0;
      end
    end
  end

  // FLOW COUNTS, GENERATIONS AND SWEEP WINDOW
  logic sweep_first;
  logic sweep_last;

  assign sweep_first = side_take_sweep && (sweep_idx_q == '0);
  assign sweep_last  = (phase_q == PhHdrWrite) && (b_kind_q == SideSweep)
                       && (32'(b_flow_q) == NumFlows - 1);

  imd_flowctx_gen #(
      .Cfg     (Cfg),
      .FlowCntW(FlowCntW)
  ) u_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tenant_reset_i (tenant_reset_i),
      .reset_slot_i   (phase_q == PhSideWrite),
      .count_i        (a_compute),
      .count_tenant_i (a_tenant),
      .flow_inc_i     (a_flow_inc),
      .flow_dec_i     (a_flow_dec),
      .sweep_first_i  (sweep_first),
      .sweep_last_i   (sweep_last),
      .cur_gen_o      (cur_gen),
      .flows_o        (flows),
      .reset_blocked_o(reset_blocked)
  );

  // PIN EVENTS AND SEGMENT COUNTS
  logic     a_counted;
  logic     sweep_unpin;
  pin_evt_t sweep_pin;

  assign a_counted        = a_accept && a_hdr_q.rec_vld;
  assign sweep_unpin      = (phase_q == PhHdrWrite) && ((b_stale && b_cur.pinned) || b_leave);
  assign sweep_pin.tenant = b_cur.owner;
  assign sweep_pin.slot   = b_cur.slot;
  assign sweep_pin.inc    = 1'b0;

  imd_flowctx_pins u_pins (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hdr_valid_i     (a_compute),
      .hdr_pin_valid_i (a_pin_v),
      .hdr_pin_i       (a_pins),
      .seg_valid_i     (a_counted),
      .seg_tenant_i    (a_tenant),
      .seg_slot_i      (a_next.slot),
      .sweep_valid_i   (sweep_unpin),
      .sweep_pin_i     (sweep_pin),
      .pin_valid_o     (pin_valid_o),
      .pin_tenant_o    (pin_tenant_o),
      .pin_slot_o      (pin_slot_o),
      .pin_inc_o       (pin_inc_o),
      .seg_cnt_valid_o (seg_cnt_valid_o),
      .seg_cnt_tenant_o(seg_cnt_tenant_o),
      .seg_cnt_slot_o  (seg_cnt_slot_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  hdr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hdr_valid_i && !hdr_ready_o |=> hdr_valid_i && $stable(
      hdr_i
  ));
  park_has_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q == PhSideRead) && a_valid_q && a_park |-> a_cur.pend_valid)
  else $error("imd_flowctx: segment parks with no pending predecessor");
  one_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q == PhSideRead) && a_valid_q && a_park
      |-> !succ_valid_q[a_cur.pend[clog2_min1(
      Cfg.NumRecords
  )-1:0]])
  else $error("imd_flowctx: predecessor already has a successor");
  fs_flow_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    side_take_fstate |-> (32'(b_fs_q.flow) < NumFlows));
  for (genvar l = 0; l < NumLanes; l++) begin : g_fs_held
    fs_pick_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_take_fstate && fs_gnt_q[l] |-> fstate_valid_i[l] && (fstate_i[l] == b_fs_q))
    else $error("imd_flowctx: final state of lane %0d changed after its choice", l);
  end
  rc_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rc_push |-> rc_in_ready);
  sgo_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sgo_push |-> sgo_in_ready);
  sdone_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sdone_push |-> sdone_in_ready);
  seg_cnt_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_cnt_valid_o |-> (phase_q == PhHdrWrite) && rc_push && rc_data.slot_vld);
  bridge_ask_in_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_ask_o |-> (phase_q == PhHdrRead) && a_cand_q && bridge_ask_next_o);
  bridge_hold_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_ask_o |=> bridge_ask_next_o && !bridge_ask_o ##1 !bridge_ask_next_o);
  bridge_grant_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_grant_i && (phase_q == PhSideRead) |-> a_cand_q);
  bridge_take_on_migrate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_take_o |-> (phase_q == PhHdrWrite) && a_done_q && a_stamp_q.migrate);
  no_ops_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_q |-> !hdr_ready_o && !side_take_fstate);
`endif

endmodule
