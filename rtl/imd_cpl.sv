// Segment records, per-tenant completion order and the completion stream.
module imd_cpl
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter type cpl_req_t = imd_pkg::cpl_req_t,
    parameter type cpl_rsp_t = imd_pkg::cpl_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic rc_valid_i,
    input rec_create_t rc_i,
    output logic rc_ready_o,
    input logic sdone_valid_i,
    input rec_t sdone_rec_i,
    output logic sdone_ready_o,
    input logic pend_valid_i,
    input piece_end_t pend_i,
    output logic pend_ready_o,
    input logic drop_valid_i,
    input rpt_drop_t drop_i,
    output logic drop_ready_o,
    output logic drop_done_valid_o,
    output rpt_drop_t drop_done_o,
    input rptcnt_t acked_i[Cfg.NumTenants],
    input logic [Cfg.NumTenants-1:0] ring_err_i,
    input rgen_t tenant_rgen_i[Cfg.NumTenants],  // generation of new segments
    output cpl_req_t m_cpl_req_o,
    input cpl_rsp_t m_cpl_rsp_i,
    output logic rec_free_valid_o,
    output rec_t rec_free_rec_o,
    output tenant_t rec_free_tenant_o,
    output logic rec_free_half_o,  // generation MSB of the record
    output logic retire_valid_o,
    output tenant_t retire_tenant_o,
    output logic retire_slot_o,
    output logic retire_hold_o  // migrated, releases the other slot
);

  localparam int unsigned NumT = Cfg.NumTenants;
  localparam int unsigned NumR = Cfg.NumRecords;
  localparam int unsigned TIdxW = clog2_min1(NumT);
  localparam int unsigned RIdxW = clog2_min1(NumR);
  localparam int unsigned ListCntW = $clog2(NumR + 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  typedef logic [TIdxW-1:0] tidx_t;
  typedef logic [RIdxW-1:0] ridx_t;
  typedef logic [ListCntW-1:0] lcnt_t;

  typedef enum logic [2:0] {
    OpCreate = 3'd0,
    OpPend   = 3'd1,
    OpSdone  = 3'd2,
    OpLoad   = 3'd3,
    OpEmit   = 3'd4
  } op_e;

  // Requesters of the shared record pipeline after record creation
  localparam int unsigned ReqLoad = 0;
  localparam int unsigned ReqEmit = 1;
  localparam int unsigned ReqPend = 2;
  localparam int unsigned ReqSdone = 3;

  typedef struct packed {
    tenant_t           tenant;
    flow_t flow;
    seq_t              seq;
    rgen_t             rgen;
    rec_len_t          len;          // record length field
    status_e           status;
    logic [7:0]        flags;
    logic [UnrecW-1:0] unrec;
    logic [SlotW-1:0]  slot;
    logic              slot_vld;
    logic              no_pieces;
    logic              need_state;
    logic [4:0]        open_pieces;  // pieces whose marker has not passed
    logic              sdone;
    logic              piece_err;    // a piece ended with an error status
    logic              trunc;        // a piece dropped reports for a hold
    count_t            n_reports;
    count_t            n_drops;
    rptcnt_t           snapshot;
  } rec_word_t;

  typedef struct packed {
    cpl_beat0_t       beat0;
    cpl_beat1_t       beat1;
    cpl_beat2_t       beat2;
    rec_t             rec;
    tenant_t          tenant;
    rgen_t            rgen;
    logic [SlotW-1:0] slot;
    logic             slot_vld;
  } out_rec_t;

  // RESET AND INIT
  // Every table entry is written before it is read, so no sweep is needed.
  logic init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
    end else begin
      init_q <= 1'b1;
    end
  end

  assign init_done_o = init_q;

  // TENANT HEADS
  lcnt_t              list_cnt_q                                               [NumT];
  ridx_t              head_rec_q                                               [NumT];
  ridx_t              tail_rec_q                                               [NumT];
  rptcnt_t            snap_q                                                   [NumT];
  logic    [NumT-1:0] loaded_q;  // head flags below are valid
  logic    [NumT-1:0] done_q;  // every piece of the head ended
  logic    [NumT-1:0] sdone_ok_q;
  logic    [NumT-1:0] nosnap_q;  // head has no pieces, no acknowledgement wait
  logic    [NumT-1:0] ack_ok_q;
  logic    [NumT-1:0] need_load_q;
  logic    [NumT-1:0] busy_q;  // head record in the emit pipeline
  logic    [NumT-1:0] ready;

  always_comb begin
    for (int unsigned t = 0; t < NumT; t++) begin
      ready[t] = loaded_q[t] && done_q[t] && sdone_ok_q[t] && (nosnap_q[t] || ack_ok_q[t])
                 && !busy_q[t];
    end
  end

  // OP SELECTION
  logic                p1_valid_q;
  op_e                 p1_op_q;
  logic                out_room;
  logic  [OutCntW-1:0] out_count;

  logic                load_pick;
  tidx_t               load_pick_idx;
  logic                load_cand;
  tidx_t               load_cand_tenant;
  ridx_t               load_cand_rec;
  logic                emit_pick;
  tidx_t               emit_pick_idx;
  logic                emit_cand;
  tidx_t               emit_cand_tenant;
  ridx_t               emit_cand_rec;
  logic  [        3:0] op_req;
  logic  [        3:0] op_gnt;
  logic  [        1:0] op_idx;
  logic                op_any;
  logic                take_rc;
  logic                take_other;
  logic                take_load;
  logic                take_emit;

  assign out_room = (32'(out_count) + 32'(p1_valid_q && p1_op_q == OpEmit)) < OutDepth;

  // The tenant heads to load and to emit are chosen one cycle ahead of the
  // op and held, so the round-robin search and the head mux stay off the
  // table address. A held head stays valid until its op, because only that
  // op moves it and the flags that made it eligible stay set until then.
  imd_cpl_pick #(
      .N      (NumT),
      .RecIdxW(RIdxW)
  ) u_load_pick (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (init_q),
      .req_i     (need_load_q),
      .head_i    (head_rec_q),
      .take_i    (take_load),
      .pick_o    (load_pick),
      .pick_idx_o(load_pick_idx),
      .valid_o   (load_cand),
      .idx_o     (load_cand_tenant),
      .rec_o     (load_cand_rec)
  );

  imd_cpl_pick #(
      .N      (NumT),
      .RecIdxW(RIdxW)
  ) u_emit_pick (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (init_q),
      .req_i     (ready),
      .head_i    (head_rec_q),
      .take_i    (take_emit),
      .pick_o    (emit_pick),
      .pick_idx_o(emit_pick_idx),
      .valid_o   (emit_cand),
      .idx_o     (emit_cand_tenant),
      .rec_o     (emit_cand_rec)
  );

  // Piece ends and state hand-offs wait in slots of two entries, so their
  // ready outputs are registered counts and never wait on the op arbitration.
  logic             pend_slot_valid;
  piece_end_t       pend_slot;
  logic             pend_slot_ready;
  logic             pend_take;
  logic       [1:0] pend_slot_count;
  logic             sdone_slot_valid;
  rec_t             sdone_slot;
  logic             sdone_slot_ready;
  logic             sdone_take;
  logic       [1:0] sdone_slot_count;

  imd_fifo #(
      .data_t(piece_end_t),
      .Depth (2)
  ) u_pend_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pend_valid_i && pend_ready_o),
      .in_ready_o (pend_slot_ready),
      .in_data_i  (pend_i),
      .out_valid_o(pend_slot_valid),
      .out_ready_i(pend_take),
      .out_data_o (pend_slot),
      .count_o    (pend_slot_count)
  );

  imd_fifo #(
      .data_t(rec_t),
      .Depth (2)
  ) u_sdone_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sdone_valid_i && sdone_ready_o),
      .in_ready_o (sdone_slot_ready),
      .in_data_i  (sdone_rec_i),
      .out_valid_o(sdone_slot_valid),
      .out_ready_i(sdone_take),
      .out_data_o (sdone_slot),
      .count_o    (sdone_slot_count)
  );

  assign pend_ready_o  = init_q && pend_slot_ready;
  assign sdone_ready_o = init_q && sdone_slot_ready;

  assign op_req[ReqLoad]  = init_q && load_cand;
  assign op_req[ReqEmit]  = init_q && emit_cand && out_room;
  assign op_req[ReqPend]  = init_q && pend_slot_valid;
  assign op_req[ReqSdone] = init_q && sdone_slot_valid;

  // Record creation has fixed priority so a record always exists before
  // any piece end or state hand-off that names it.
  assign take_rc    = init_q && rc_valid_i;
  assign take_other = !take_rc && op_any;
  assign take_load  = take_other && op_gnt[ReqLoad];
  assign take_emit  = take_other && op_gnt[ReqEmit];

  imd_rr_arb #(
      .N(4)
  ) u_op_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (op_req),
      .accept_i(take_other),
      .gnt_o   (op_gnt),
      .idx_o   (op_idx),
      .valid_o (op_any)
  );

  assign rc_ready_o = init_q;
  assign pend_take  = take_other && op_gnt[ReqPend];
  assign sdone_take = take_other && op_gnt[ReqSdone];

  // STAGE 0, table reads
  op_e   p0_op;
  ridx_t p0_rec;
  tidx_t p0_tenant;
  logic  p0_valid;
  logic  p0_read;

  always_comb begin
    p0_valid  = take_rc || take_other;
    p0_op     = OpCreate;
    p0_rec    = ridx_t'(rc_i.rec);
    p0_tenant = tidx_t'(rc_i.tenant);
    if (!take_rc) begin
      case (op_idx)
        2'(ReqLoad): begin
          p0_op     = OpLoad;
          p0_rec    = load_cand_rec;
          p0_tenant = load_cand_tenant;
        end
        2'(ReqEmit): begin
          p0_op     = OpEmit;
          p0_rec    = emit_cand_rec;
          p0_tenant = emit_cand_tenant;
        end
        2'(ReqPend): begin
          p0_op     = OpPend;
          p0_rec    = ridx_t'(pend_slot.rec);
          p0_tenant = tidx_t'(pend_slot.tenant);
        end
        default: begin
          p0_op     = OpSdone;
          p0_rec    = ridx_t'(sdone_slot);
          p0_tenant = '0;
        end
      endcase
    end
  end

  assign p0_read = p0_valid && (p0_op != OpCreate);

  // DROPPED QUEUED REPORTS
  // Cleared when the record is created, read and cleared when it leaves, both
  // in the cycle of the record table access.
  count_t drop_count;

  imd_cpl_drop #(
      .Cfg(Cfg)
  ) u_drop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drop_valid_i(drop_valid_i),
      .drop_i      (drop_i),
      .drop_ready_o(drop_ready_o),
      .done_valid_o(drop_done_valid_o),
      .done_o      (drop_done_o),
      .fetch_i     (p0_valid && ((p0_op == OpCreate) || (p0_op == OpEmit))),
      .fetch_rec_i (p0_rec),
      .count_o     (drop_count)
  );

  ridx_t       p1_rec_q;
  tidx_t       p1_tenant_q;
  rec_create_t p1_rc_q;
  piece_end_t  p1_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p1_op_q     <= OpCreate;
      p1_rec_q    <= '0;
      p1_tenant_q <= '0;
      p1_rc_q     <= '0;
      p1_pend_q   <= '0;
    end else begin
      p1_valid_q <= p0_valid;
      if (p0_valid) begin
        p1_op_q     <= p0_op;
        p1_rec_q    <= p0_rec;
        p1_tenant_q <= p0_tenant;
      end
      if (take_rc) begin
        p1_rc_q <= rc_i;
      end
      if (pend_take) begin
        p1_pend_q <= pend_slot;
      end
    end
  end

  // RECORD AND LINK TABLES
  logic      rec_we;
  rec_word_t rec_wdata;
  rec_word_t rec_rdata;
  logic      next_we;
  ridx_t     next_waddr;
  ridx_t     next_rdata;

  imd_ram_1r1w #(
      .Depth(NumR),
      .Width($bits(rec_word_t))
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (rec_we),
      .waddr_i(p1_rec_q),
      .wdata_i(rec_wdata),
      .re_i   (p0_read),
      .raddr_i(p0_rec),
      .rdata_o(rec_rdata)
  );

  imd_ram_1r1w #(
      .Depth(NumR),
      .Width(RIdxW)
  ) u_next_ram (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(p1_rec_q),
      .re_i   (take_emit),
      .raddr_i(emit_cand_rec),
      .rdata_o(next_rdata)
  );

  // A table read in the cycle of a write to the same entry returns the old
  // word, so the last write is kept one cycle and forwarded.
  logic      rec_fwd_q;
  ridx_t     rec_fwd_addr_q;
  rec_word_t rec_fwd_data_q;
  logic      next_fwd_q;
  ridx_t     next_fwd_addr_q;
  ridx_t     next_fwd_data_q;
  rec_word_t word;
  ridx_t     next_rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_fwd_q       <= 1'b0;
      rec_fwd_addr_q  <= '0;
      rec_fwd_data_q  <= '0;
      next_fwd_q      <= 1'b0;
      next_fwd_addr_q <= '0;
      next_fwd_data_q <= '0;
    end else begin
      rec_fwd_q  <= rec_we;
      next_fwd_q <= next_we;
      if (rec_we) begin
        rec_fwd_addr_q <= p1_rec_q;
        rec_fwd_data_q <= rec_wdata;
      end
      if (next_we) begin
        next_fwd_addr_q <= next_waddr;
        next_fwd_data_q <= p1_rec_q;
      end
    end
  end

  assign word     = (rec_fwd_q && rec_fwd_addr_q == p1_rec_q) ? rec_fwd_data_q : rec_rdata;
  assign next_rec = (next_fwd_q && next_fwd_addr_q == p1_rec_q) ? next_fwd_data_q : next_rdata;

  // STAGE 1, record update
  tidx_t     p1_tenant;
  logic      pend_last;
  logic      is_head;
  rec_word_t fresh;
  rec_word_t pended;

  always_comb begin
    fresh              = '0;
    fresh.tenant       = p1_rc_q.tenant;
    fresh.flow         = p1_rc_q.flow;
    fresh.seq          = p1_rc_q.seq;
    fresh.rgen         = p1_rc_q.rgen;
    fresh.len          = p1_rc_q.len;
    fresh.status       = p1_rc_q.status;
    fresh.flags        = p1_rc_q.flags;
    fresh.unrec        = p1_rc_q.unrec;
    fresh.slot         = p1_rc_q.slot;
    fresh.slot_vld     = p1_rc_q.slot_vld;
    fresh.no_pieces    = (p1_rc_q.n_pieces == '0);
    fresh.need_state   = p1_rc_q.need_state;
    fresh.open_pieces  = p1_rc_q.n_pieces;

    pended             = word;
    pended.open_pieces = word.open_pieces - 5'd1;
    pended.n_reports   = word.n_reports + p1_pend_q.n_reports;
    pended.n_drops     = word.n_drops + p1_pend_q.n_drops;
    pended.piece_err   = word.piece_err || (p1_pend_q.status != StOk);
    pended.trunc       = word.trunc || p1_pend_q.trunc;
    // The snapshot of the piece end that completes the count is the one
    // the record waits on, whichever piece that is.
    pend_last          = (pended.open_pieces == '0);
    if (pend_last) begin
      pended.snapshot = p1_pend_q.snapshot;
    end
  end

  always_comb begin
    case (p1_op_q)
      OpCreate: p1_tenant = tidx_t'(p1_rc_q.tenant);
      OpPend:   p1_tenant = tidx_t'(p1_pend_q.tenant);
      OpSdone:  p1_tenant = tidx_t'(word.tenant);
      default:  p1_tenant = p1_tenant_q;
    endcase
  end

  assign is_head = loaded_q[p1_tenant] && (head_rec_q[p1_tenant] == p1_rec_q);

  always_comb begin
    rec_we    = 1'b0;
    rec_wdata = word;
    if (p1_valid_q) begin
      case (p1_op_q)
        OpCreate: begin
          rec_we    = 1'b1;
          rec_wdata = fresh;
        end
        OpPend: begin
          rec_we    = 1'b1;
          rec_wdata = pended;
        end
        OpSdone: begin
          rec_we          = 1'b1;
          rec_wdata.sdone = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  assign next_we    = p1_valid_q && (p1_op_q == OpCreate) && (list_cnt_q[p1_tenant] != '0);
  assign next_waddr = tail_rec_q[p1_tenant];

  // Completion record
  out_rec_t        out_in;
  logic            out_push;
  logic     [15:0] out_head;

  assign out_push = p1_valid_q && (p1_op_q == OpEmit);
  // A record without pieces takes the tenant's acknowledged count as its head
  assign out_head = word.no_pieces ? acked_i[p1_tenant][15:0] : word.snapshot[15:0];

  always_comb begin
    out_in = '0;
    out_in.beat0.unrec = word.unrec;
    out_in.beat0.flags = word.flags;
    out_in.beat0.flags[FlagTrunc] = word.flags[FlagTrunc] || word.trunc;
    out_in.beat0.flags[FlagRingErr] = word.flags[FlagRingErr] || ring_err_i[p1_tenant];
    out_in.beat0.status = (word.status == StOk && word.piece_err) ? StImageErr : word.status;
    out_in.beat0.flow = word.flow;
    out_in.beat0.tenant = word.tenant;
    out_in.beat0.seq = word.seq;
    out_in.beat1.n_drops = word.n_drops + drop_count;
    out_in.beat1.n_reports = word.n_reports - drop_count;
    out_in.beat2.head = out_head;
    out_in.beat2.len = word.len;
    out_in.rec = rec_t'(p1_rec_q);
    out_in.tenant = word.tenant;
    out_in.rgen = word.rgen;
    out_in.slot = word.slot;
    out_in.slot_vld = word.slot_vld;
  end

  // HEAD UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumT; t++) begin
        list_cnt_q[t] <= '0;
        head_rec_q[t] <= '0;
        tail_rec_q[t] <= '0;
        snap_q[t]     <= '0;
      end
      loaded_q    <= '0;
      done_q      <= '0;
      sdone_ok_q  <= '0;
      nosnap_q    <= '0;
      ack_ok_q    <= '0;
      need_load_q <= '0;
      busy_q      <= '0;
    end else begin
      for (int unsigned t = 0; t < NumT; t++) begin
        ack_ok_q[t] <= ($signed(acked_i[t] - snap_q[t]) >= 0);
      end

      if (load_pick) begin
        need_load_q[load_pick_idx] <= 1'b0;
      end
      if (emit_pick) begin
        busy_q[emit_pick_idx] <= 1'b1;
      end

      if (p1_valid_q) begin
        case (p1_op_q)
          OpCreate: begin
            if (list_cnt_q[p1_tenant] == '0) begin
              head_rec_q[p1_tenant] <= p1_rec_q;
              loaded_q[p1_tenant]   <= 1'b1;
              done_q[p1_tenant]     <= (p1_rc_q.n_pieces == '0);
              sdone_ok_q[p1_tenant] <= !p1_rc_q.need_state;
              nosnap_q[p1_tenant]   <= (p1_rc_q.n_pieces == '0);
            end
            tail_rec_q[p1_tenant] <= p1_rec_q;
            list_cnt_q[p1_tenant] <= list_cnt_q[p1_tenant] + lcnt_t'(1);
          end
          OpPend: begin
            if (is_head && pend_last) begin
              done_q[p1_tenant]   <= 1'b1;
              snap_q[p1_tenant]   <= p1_pend_q.snapshot;
              ack_ok_q[p1_tenant] <= 1'b0;
            end
          end
          OpSdone: begin
            if (is_head) begin
              sdone_ok_q[p1_tenant] <= 1'b1;
            end
          end
          OpLoad: begin
            loaded_q[p1_tenant]   <= 1'b1;
            done_q[p1_tenant]     <= (word.open_pieces == '0);
            sdone_ok_q[p1_tenant] <= word.sdone || !word.need_state;
            nosnap_q[p1_tenant]   <= word.no_pieces;
            snap_q[p1_tenant]     <= word.snapshot;
            ack_ok_q[p1_tenant]   <= 1'b0;
          end
          default: begin
            loaded_q[p1_tenant]   <= 1'b0;
            busy_q[p1_tenant]     <= 1'b0;
            list_cnt_q[p1_tenant] <= list_cnt_q[p1_tenant] - lcnt_t'(1);
            if (list_cnt_q[p1_tenant] != lcnt_t'(1)) begin
              head_rec_q[p1_tenant]  <= next_rec;
              need_load_q[p1_tenant] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // COMPLETION STREAM
  localparam logic [1:0] LastBeat = 2'd2;

  logic           out_valid;
  out_rec_t       out_rec;
  logic           out_ready;
  logic     [1:0] beat_q;
  logic           beat_fire;
  logic           last_fire;

  imd_fifo #(
      .data_t(out_rec_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(last_fire),
      .out_data_o (out_rec),
      .count_o    (out_count)
  );

  assign beat_fire = out_valid && m_cpl_rsp_i.tready;
  assign last_fire = beat_fire && (beat_q == LastBeat);

  // Tenant reset check
  // The generation is compared in the first cycle beat 0 is presented and
  // the outcome is held until the last beat is taken, so the record stays
  // stable while TREADY is low and a reset lands.
  logic       shown_q;  // record at the output has been presented
  logic       shown_reset_q;
  logic       reset_flag;
  cpl_beat0_t beat0;
  cpl_beat2_t beat2;

  assign reset_flag = shown_q ? shown_reset_q
                    : (out_rec.rgen != tenant_rgen_i[tidx_t'(out_rec.tenant)]);

  always_comb begin
    beat0 = out_rec.beat0;
    beat2 = out_rec.beat2;
    if (reset_flag) begin
      beat0.flags[FlagReset]   = 1'b1;
      beat0.flags[FlagRingErr] = 1'b0;
      beat2.head               = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q       <= 1'b0;
      shown_reset_q <= 1'b0;
    end else begin
      shown_q       <= out_valid && !last_fire;
      shown_reset_q <= out_valid && reset_flag;
    end
  end

  always_comb begin
    m_cpl_req_o        = '0;
    m_cpl_req_o.tvalid = out_valid;
    case (beat_q)
      2'd0:    m_cpl_req_o.tdata = beat0;
      2'd1:    m_cpl_req_o.tdata = out_rec.beat1;
      default: m_cpl_req_o.tdata = beat2;
    endcase
    m_cpl_req_o.tlast = (beat_q == LastBeat);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q            <= '0;
      rec_free_valid_o  <= 1'b0;
      rec_free_rec_o    <= '0;
      rec_free_tenant_o <= '0;
      rec_free_half_o   <= 1'b0;
      retire_valid_o    <= 1'b0;
      retire_tenant_o   <= '0;
      retire_slot_o     <= 1'b0;
      retire_hold_o     <= 1'b0;
    end else begin
      if (beat_fire) begin
        beat_q <= (beat_q == LastBeat) ? '0 : beat_q + 2'd1;
      end
      rec_free_valid_o  <= last_fire;
      rec_free_rec_o    <= out_rec.rec;
      rec_free_tenant_o <= out_rec.tenant;
      rec_free_half_o   <= out_rec.rgen[RgenW-1];
      retire_valid_o    <= last_fire && out_rec.slot_vld;
      retire_tenant_o   <= out_rec.tenant;
      retire_slot_o     <= out_rec.slot;
      retire_hold_o     <= out_rec.beat0.flags[FlagMigrate];
    end
  end

  logic unused;
  assign unused = ^{
    out_ready, p1_rc_q.rec, p1_pend_q.rec, sdone_slot, pend_slot_count, sdone_slot_count
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumR-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (take_rc) begin
        live_q[ridx_t'(rc_i.rec)] <= 1'b1;
      end
      if (out_push) begin
        live_q[p1_rec_q] <= 1'b0;
      end
    end
  end

  create_free_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_rc |-> !live_q[ridx_t'(rc_i.rec)] && 32'(rc_i.tenant) < NumT && 32'(rc_i.rec) < NumR);
  pend_live_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_take |-> live_q[ridx_t'(pend_slot.rec)]);
  sdone_live_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdone_take |-> live_q[ridx_t'(sdone_slot)]);
  // Each slot takes only entries of records that exist
  pend_slot_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_valid_i && pend_ready_o |-> live_q[ridx_t'(pend_i.rec)]);
  sdone_slot_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sdone_valid_i && sdone_ready_o |-> live_q[ridx_t'(sdone_rec_i)]);
  pend_tenant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q && p1_op_q == OpPend |-> word.tenant == p1_pend_q.tenant
                                         && word.open_pieces != '0);
  drop_live_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_valid_i && drop_ready_o |-> live_q[ridx_t'(drop_i.rec)]);
  drops_within_reports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> drop_count <= word.n_reports);
  sdone_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q && p1_op_q == OpSdone |-> !word.sdone);
  out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);
  emit_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> list_cnt_q[p1_tenant] != '0 && word.open_pieces == '0);
  tvalid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !m_cpl_rsp_i.tready |=> out_valid && $stable(
      beat_q
  ) && $stable(
      out_rec
  ));
  load_cand_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_cand |-> !loaded_q[load_cand_tenant] && list_cnt_q[load_cand_tenant] != '0
                    && head_rec_q[load_cand_tenant] == load_cand_rec);
  emit_cand_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_cand |-> loaded_q[emit_cand_tenant] && busy_q[emit_cand_tenant]
                    && done_q[emit_cand_tenant] && sdone_ok_q[emit_cand_tenant]
                    && head_rec_q[emit_cand_tenant] == emit_cand_rec);
  one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_rc, pend_take, sdone_take}
  ));
  beat_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q <= LastBeat);
  tdata_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_cpl_req_o.tvalid && !m_cpl_rsp_i.tready |=> $stable(
      m_cpl_req_o.tdata
  ));
  shown_reset_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shown_q |-> out_valid && reset_flag == shown_reset_q);

  // A reset advances its tenant's generation by one. The last value is kept
  // in flops because Verilator takes no $past of an unpacked array element.
  rgen_t rgen_last_q[NumT];

  always_ff @(posedge clk_i) begin
    rgen_last_q <= tenant_rgen_i;
  end

  for (genvar t = 0; t < NumT; t++) begin : g_rgen_step
    rgen_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tenant_rgen_i[t] == rgen_last_q[t] || tenant_rgen_i[t] == rgen_last_q[t] + rgen_t'(1));
  end
`endif

endmodule
