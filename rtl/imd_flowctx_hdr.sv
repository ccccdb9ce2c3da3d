// Header op of the flow context store: checks, ownership, epochs and the chain.
module imd_flowctx_hdr
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter type ctx_t = logic,
    parameter int unsigned FlowCntW = 15
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,  // compute cycle, for the assertions
    input seg_hdr_t hdr_i,
    input ctx_t ctx_i,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,
    input logic [Cfg.NumTenants-1:0] cur_valid_i,
    input logic [Cfg.NumTenants-1:0] cur_slot_i,
    input slot_info_t slot_info_i[Cfg.NumTenants][2],
    input logic [Cfg.NumTenants-1:0][1:0] slot_retired_i,
    input logic [Cfg.GenW-1:0] cur_gen_i[Cfg.NumTenants],
    input logic [FlowCntW-1:0] flows_i[Cfg.NumTenants],
    input logic bridge_ok_i,  // a piece record for a bridge piece is granted
    output ctx_t ctx_o,
    output logic accept_o,
    output status_e status_o,
    output logic [7:0] flags_o,
    output off_t seg_off_o,
    output ac_state_t start_o,
    output logic start_gap_o,
    output logic park_o,  // no saved state yet, the segment parks behind its predecessor
    output logic [2:0] pin_valid_o,
    output pin_evt_t pins_o[3],
    output logic flow_inc_o,
    output logic flow_dec_o,
    output logic migrate_o
);

  localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants);

  typedef logic [Cfg.EpochW-1:0] epoch_t;
  typedef logic [TenIdxW-1:0] ten_idx_t;

  tenant_t tenant;
  logic    live;
  logic    own;
  logic    reopen;
  logic    make_gap;
  logic    has_pieces;
  logic    cur_slot;
  epoch_t  cur_epoch;
  logic    on_old;
  logic    old_live;
  logic    move;

  assign tenant = hdr_i.tenant;

  // EPOCHS
  // A flow on the old image of its tenant migrates with a segment of 64
  // bytes or more while that image drains, if its tenant is granted a piece
  // record for the bridge piece. A drained or unpinned flow moves
  // to the current image with a gap. Shorter segments stay on the old image.
  assign cur_slot = cur_slot_i[ten_idx_t'(tenant)];
  assign cur_epoch = epoch_t'(slot_info_i[ten_idx_t'(tenant)][cur_slot].epoch);
  assign on_old = ctx_i.pinned && (ctx_i.epoch != cur_epoch);
  assign old_live  = (slot_info_i[ten_idx_t'(tenant)][ctx_i.slot].state == SlotDraining)
                       && !slot_retired_i[ten_idx_t'(tenant)][ctx_i.slot]
                       && (epoch_t'(slot_info_i[ten_idx_t'(tenant)][ctx_i.slot].epoch)
                           == ctx_i.epoch);

  always_comb begin
    live               = ctx_i.open && (ctx_i.gen == cur_gen_i[ten_idx_t'(ctx_i.owner)]);
    own                = live && (ctx_i.owner == tenant);
    has_pieces         = (hdr_i.n_pieces != '0);
    accept_o           = 1'b0;
    reopen             = 1'b0;
    make_gap           = 1'b0;
    status_o           = hdr_i.status;
    ctx_o              = ctx_i;
    seg_off_o          = '0;
    start_o            = RootState;
    start_gap_o        = 1'b0;
    park_o             = 1'b0;
    flags_o            = '0;
    flags_o[FlagOpen]  = hdr_i.open;
    flags_o[FlagClose] = hdr_i.close;
    pin_valid_o        = '0;
    flow_inc_o         = 1'b0;
    flow_dec_o         = 1'b0;
    move               = 1'b0;
    migrate_o          = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      pins_o[i] = '0;
    end

    // checks
    if (hdr_i.status != StOk) begin
      make_gap = own;
    end else if (tenant_stop_i[ten_idx_t'(tenant)]) begin
      status_o = StImageErr;
      make_gap = own;
    end else if (!cur_valid_i[ten_idx_t'(tenant)]) begin
      status_o = StNoImage;
      make_gap = own;
    end else if (hdr_i.open) begin
      if (live && !own) begin
        status_o = StNotOwner;
      end else if (!own && (flows_i[ten_idx_t'(tenant)] >= tenant_cfg_i[ten_idx_t'(tenant)].flow_max)) begin
        status_o = StFlowQuota;
      end else begin
        accept_o = 1'b1;
        reopen   = 1'b1;
      end
    end else if (!live) begin
      status_o = StNotOpen;
    end else if (!own) begin
      status_o = StNotOwner;
    end else begin
      accept_o = 1'b1;
    end

    // gap
    if (make_gap) begin
      ctx_o.state       = RootState;
      ctx_o.state_valid = 1'b1;
      ctx_o.gap         = 1'b1;
      ctx_o.pend_valid  = 1'b0;
      ctx_o.next_off    = ctx_i.next_off + hdr_i.len;
    end

    // open
    if (reopen) begin
      if (ctx_i.open && ctx_i.pinned) begin
        pin_valid_o[0]   = 1'b1;
        pins_o[0].tenant = ctx_i.owner;
        pins_o[0].slot   = ctx_i.slot;
        pins_o[0].inc    = 1'b0;
      end
      pin_valid_o[1]    = 1'b1;
      pins_o[1].tenant  = tenant;
      pins_o[1].slot    = cur_slot_i[ten_idx_t'(tenant)];
      pins_o[1].inc     = 1'b1;
      flow_inc_o        = !own;
      ctx_o.open        = 1'b1;
      ctx_o.owner       = tenant;
      ctx_o.gen         = cur_gen_i[ten_idx_t'(tenant)];
      ctx_o.pinned      = 1'b1;
      ctx_o.slot        = cur_slot;
      ctx_o.epoch       = cur_epoch;
      ctx_o.state       = RootState;
      ctx_o.state_valid = 1'b1;
      ctx_o.gap         = 1'b0;
      ctx_o.pend_valid  = 1'b0;
      ctx_o.next_off    = '0;
    end

    // move to the current image
    if (accept_o && !reopen) begin
      move = !ctx_i.pinned || (on_old && !old_live);
      migrate_o = !move && on_old && has_pieces && (hdr_i.len >= off_t'(BridgeMin)) && bridge_ok_i;
    end
    if (move) begin
      if (ctx_i.pinned) begin
        pin_valid_o[0]   = 1'b1;
        pins_o[0].tenant = tenant;
        pins_o[0].slot   = ctx_i.slot;
        pins_o[0].inc    = 1'b0;
      end
      // chain restarts from the root with a gap
      ctx_o.state = RootState;
      {ctx_o.state_valid, ctx_o.gap, ctx_o.pend_valid} = 3'b110;
    end
    if (move || migrate_o) begin
      pin_valid_o[1]   = 1'b1;
      pins_o[1].tenant = tenant;
      pins_o[1].slot   = cur_slot;
      pins_o[1].inc    = 1'b1;
      ctx_o.pinned     = 1'b1;
      ctx_o.slot       = cur_slot;
      ctx_o.epoch      = cur_epoch;
    end
    flags_o[FlagMigrate] = migrate_o;

    // chain member
    if (accept_o) begin
      seg_off_o      = ctx_o.next_off;
      ctx_o.next_off = ctx_o.next_off + hdr_i.len;
      if (has_pieces) begin
        if (ctx_o.state_valid) begin
          start_o          = ctx_o.state;
          start_gap_o      = ctx_o.gap;
          flags_o[FlagGap] = ctx_o.gap;
        end else begin
          park_o = 1'b1;
        end
        ctx_o.gap         = 1'b0;
        ctx_o.state_valid = 1'b0;
        ctx_o.pend_valid  = 1'b1;
        ctx_o.pend        = hdr_i.rec;
      end
    end

    // close
    if (accept_o && hdr_i.close) begin
      ctx_o.open       = 1'b0;
      pin_valid_o[2]   = 1'b1;
      pins_o[2].tenant = tenant;
      pins_o[2].slot   = ctx_o.slot;
      pins_o[2].inc    = 1'b0;
      flow_dec_o       = 1'b1;
    end
  end

  logic unused_hdr;
  assign unused_hdr = ^{hdr_i.flow, hdr_i.rec_vld, hdr_i.seq, hdr_i.rgen, hdr_i.unrec, hdr_i.block0};

  // ASSERTIONS
`ifndef SYNTHESIS
  move_is_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && (move || migrate_o) |-> accept_o && !(move && migrate_o));
  epoch_names_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && own && ctx_i.pinned && cur_valid_i[ten_idx_t'(tenant)]
      |-> ((ctx_i.epoch == cur_epoch) == (ctx_i.slot == cur_slot)))
  else $error("imd_flowctx_hdr: epoch and slot of a pinned flow disagree");
  accepted_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && accept_o |-> ctx_o.pinned);
`endif

endmodule
