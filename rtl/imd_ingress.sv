// Segment ingress: stream slave, admission, buffer writes and cutting into pieces.
module imd_ingress
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter type seg_req_t = imd_pkg::seg_req_t,
    parameter type seg_rsp_t = imd_pkg::seg_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,  // every other unit's sweep has ended
    input global_cfg_t global_cfg_i,
    input tenant_cfg_t tenant_cfg_i[Cfg.NumTenants],
    input logic limits_write_i,  // limits of limits_tenant_i written in the cycle before
    input tenant_t limits_tenant_i,
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,  // stopped by a malformed image
    input logic [Cfg.NumTenants-1:0] tenant_reset_i,  // one-cycle pulse
    output rgen_t tenant_rgen_o[Cfg.NumTenants],  // generation of new segments
    output logic [Cfg.NumTenants-1:0] reset_alias_o,  // a reset now would reuse a live generation
    // segment stream
    input seg_req_t s_seg_req_i,
    output seg_rsp_t s_seg_rsp_o,
    // segment buffer: block allocation and reference counts
    input logic alloc_valid_i,  // free list not empty
    input block_t alloc_block_i,
    output logic alloc_take_o,
    output tenant_t alloc_tenant_o,
    output logic ref_valid_o,  // final reference count of a block
    output block_t ref_block_o,
    output logic [1:0] ref_count_o,  // 0 frees the block at once
    output logic ref_release_o,  // one reference less instead of a count
    input logic ref_ready_i,
    input logic freed_valid_i,  // a block returned to the free list
    input tenant_t freed_tenant_i,
    // segment buffer: data writes, one 32-byte chunk
    output logic wr_valid_o,
    output chunk_t wr_chunk_o,
    output logic [255:0] wr_data_o,
    input logic wr_ready_i,
    // to the flow context store
    output logic hdr_valid_o,
    output seg_hdr_t hdr_o,
    input logic hdr_ready_i,
    output logic piece_valid_o,
    output piece_t piece_o,  // flow-store fields zero
    input logic piece_ready_i,
    // record and piece returns
    input logic rec_free_valid_i,  // from the completion unit
    input rec_t rec_free_rec_i,
    input tenant_t rec_free_tenant_i,
    input logic rec_free_half_i,  // generation MSB of the record
    input logic piece_free_valid_i,  // from the scheduler
    input tenant_t piece_free_tenant_i,
    // bridge pieces, from the flow store
    input logic bridge_ask_next_i,  // no beat is taken this cycle
    input logic bridge_ask_i,  // piece record for a migrating segment
    input tenant_t bridge_ask_tenant_i,
    output logic bridge_grant_o,  // registered, the cycle after the ask
    input logic bridge_take_i,  // two cycles after a granted ask
    input logic bridge_rel_valid_i,  // block 0 of a segment that does not migrate
    input bridge_rel_t bridge_rel_i,
    output logic bridge_rel_ready_o,
    // counters
    output logic [31:0] bad_tenant_count_o,
    output logic seg_count_valid_o,  // one segment accepted on the stream
    output tenant_t seg_count_tenant_o
);

  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned TenantIdxW = clog2_min1(NumTenants);
  localparam int unsigned RecIdxW = $clog2(Cfg.NumRecords);
  localparam int unsigned AdmitW = 11;
  localparam int unsigned PieceCntW = 5;
  localparam int unsigned BeatW = LenW - 4;  // beat index, saturating
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned BlockBytes = 64;

  localparam int unsigned SegLimit = Cfg.MaxSegBytes;
  localparam int unsigned SegBlocksW = 8;  // blocks of one segment, up to 144

  // Block list ring, every block of the segments not yet cut
  localparam int unsigned RingDepth = 512;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned SegQueueDepth = 4;
  localparam int unsigned WrQueueDepth = 4;
  localparam int unsigned RelQueueDepth = 4;

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [BeatW-1:0] beat_idx_t;
  typedef logic [AdmitW-1:0] admit_t;

  localparam int unsigned WrCountW = 12;
  typedef logic [WrCountW-1:0] wr_count_t;

  typedef struct packed {
    seg_hdr_t              hdr;
    wr_count_t             wr_mark;   // chunk writes pushed up to its last beat
    logic [SegBlocksW-1:0] n_blocks;
    logic [RingW-1:0]      first;     // ring entry of block 0
  } seg_entry_t;

  typedef struct packed {
    chunk_t       chunk;
    logic [255:0] data;
  } wr_entry_t;

  // PIECE RULES
  function automatic logic [PieceCntW-1:0] piece_count(len_t n);
    return PieceCntW'(({1'b0, n} + (LenW + 1)'(PieceBytes - 1)) >> 9)
         + PieceCntW'(n > len_t'(StateThreshold));
  endfunction

  // INIT AND RECORD LIST
  logic                      rec_init_done;
  logic                      rec_avail;
  logic        [RecIdxW-1:0] rec_id;
  logic                      rec_take;
  logic                      rec_ret_valid;  // returned record id can be taken again
  tenant_idx_t               rec_ret_tenant;
  logic                      init_q;

  imd_segbuf_freelist #(
      .Depth(Cfg.NumRecords),
      .Width(RecIdxW),
      .TagW (TenantIdxW)
  ) u_rec_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (rec_init_done),
      .pop_valid_o (rec_avail),
      .pop_data_o  (rec_id),
      .pop_i       (rec_take),
      .push_i      (rec_free_valid_i),
      .push_data_i (RecIdxW'(rec_free_rec_i)),
      .push_tag_i  (tenant_idx_t'(rec_free_tenant_i)),
      .seen_valid_o(rec_ret_valid),
      .seen_tag_o  (rec_ret_tenant)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
    end else begin
      init_q <= init_done_i && rec_init_done;
    end
  end

  // QUEUES
  logic                                     ring_push;
  logic       [                  RingW-1:0] ring_next;
  logic       [                    RingW:0] ring_used;

  logic                                     segq_push;
  seg_entry_t                               segq_in;
  logic                                     segq_in_ready;
  logic                                     segq_valid;
  seg_entry_t                               segq_out;
  logic                                     segq_pop;
  logic       [$clog2(SegQueueDepth+1)-1:0] segq_count;

  logic                                     wrq_push;
  wr_entry_t                                wrq_in;
  logic                                     wrq_in_ready;
  wr_entry_t                                wrq_out;
  logic       [ $clog2(WrQueueDepth+1)-1:0] wrq_count;

  imd_fifo #(
      .data_t(seg_entry_t),
      .Depth (SegQueueDepth)
  ) u_segq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (segq_push),
      .in_ready_o (segq_in_ready),
      .in_data_i  (segq_in),
      .out_valid_o(segq_valid),
      .out_ready_i(segq_pop),
      .out_data_o (segq_out),
      .count_o    (segq_count)
  );

  imd_fifo #(
      .data_t(wr_entry_t),
      .Depth (WrQueueDepth)
  ) u_wrq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wrq_push),
      .in_ready_o (wrq_in_ready),
      .in_data_i  (wrq_in),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .out_data_o (wrq_out),
      .count_o    (wrq_count)
  );

  assign wr_chunk_o = wrq_out.chunk;
  assign wr_data_o  = wrq_out.data;

  // STREAM INPUT
  // TREADY looks only at registered queue counts. Two entries are kept free
  // for the beat in the processing stage and the beat taken this cycle. No
  // beat is taken in the two cycles the flow store holds the stream for a
  // bridge piece record, so the processing stage makes no request between
  // the grant and the take.
  logic              tready;
  logic              beat_take;
  logic              in_seg_q;
  tenant_t           in_tenant_q;
  logic              beat_valid_q;
  logic              beat_first_q;
  logic              beat_last_q;
  logic      [ 15:0] beat_keep_q;
  logic      [127:0] beat_data_q;
  seg_user_t         beat_user_q;
  tenant_t           beat_tenant_q;

  assign tready = init_q
               && (32'(ring_used) + 2 <= RingDepth)
               && (32'(segq_count) + 2 <= SegQueueDepth)
               && (32'(wrq_count) + 2 <= WrQueueDepth)
               && !bridge_ask_next_i;
  assign beat_take = tready && s_seg_req_i.tvalid;

  always_comb begin
    s_seg_rsp_o        = '0;
    s_seg_rsp_o.tready = tready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seg_q      <= 1'b0;
      in_tenant_q   <= '0;
      beat_valid_q  <= 1'b0;
      beat_first_q  <= 1'b0;
      beat_last_q   <= 1'b0;
      beat_keep_q   <= '0;
      beat_user_q   <= '0;
      beat_tenant_q <= '0;
    end else begin
      beat_valid_q <= beat_take;
      if (beat_take) begin
        in_seg_q     <= !s_seg_req_i.tlast;
        beat_first_q <= !in_seg_q;
        beat_last_q  <= s_seg_req_i.tlast;
        beat_keep_q  <= s_seg_req_i.tkeep;
        if (!in_seg_q) begin
          in_tenant_q   <= s_seg_req_i.tuser.tenant;
          beat_user_q   <= s_seg_req_i.tuser;
          beat_tenant_q <= s_seg_req_i.tuser.tenant;
        end else begin
          beat_tenant_q <= in_tenant_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_data_q <= s_seg_req_i.tdata;
    end
  end

  // ADMISSION
  admit_t                      blk_floor                                               [NumTenants];
  admit_t                      blk_cap                                                 [NumTenants];
  admit_t                      rec_floor                                               [NumTenants];
  admit_t                      rec_cap                                                 [NumTenants];
  admit_t                      piece_floor                                             [NumTenants];
  admit_t                      piece_cap                                               [NumTenants];
  tenant_idx_t                 beat_tidx;
  tenant_idx_t                 limits_tidx;
  logic                        blk_grant;
  logic                        rec_grant;
  logic                        piece_grant;
  logic                        blk_take;
  logic                        piece_take;
  tenant_idx_t                 piece_req_tenant;
  logic        [PieceCntW-1:0] piece_req_units;
  logic        [PieceCntW-1:0] piece_units;  // pieces of the segment if it is accepted
  logic                        piece_ok;
  logic                        bridge_probe;  // one piece record free for the bridge tenant
  logic                        blk_probe_unused;
  logic                        rec_probe_unused;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      blk_floor[t]   = tenant_cfg_i[t].blk_floor;
      blk_cap[t]     = tenant_cfg_i[t].blk_cap;
      rec_floor[t]   = tenant_cfg_i[t].rec_floor;
      rec_cap[t]     = tenant_cfg_i[t].rec_cap;
      piece_floor[t] = tenant_cfg_i[t].piece_floor;
      piece_cap[t]   = tenant_cfg_i[t].piece_cap;
    end
  end

  assign beat_tidx   = tenant_idx_t'(beat_tenant_q);
  assign limits_tidx = tenant_idx_t'(limits_tenant_i);

  imd_ingress_admit #(
      .NumTenants(NumTenants),
      .CountW    (AdmitW),
      .ReqW      (1)
  ) u_blk_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .floor_i       (blk_floor),
      .cap_i         (blk_cap),
      .shared_i      (global_cfg_i.blk_shared),
      .floor_wr_i    (limits_write_i),
      .floor_tenant_i(limits_tidx),
      .req_tenant_i  (beat_tidx),
      .req_units_i   (1'b1),
      .grant_o       (blk_grant),
      .take_i        (blk_take),
      .probe_tenant_i('0),
      .probe_o       (blk_probe_unused),
      .ret_valid_i   (freed_valid_i),
      .ret_tenant_i  (tenant_idx_t'(freed_tenant_i))
  );

  imd_ingress_admit #(
      .NumTenants(NumTenants),
      .CountW    (AdmitW),
      .ReqW      (1)
  ) u_rec_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .floor_i       (rec_floor),
      .cap_i         (rec_cap),
      .shared_i      (global_cfg_i.rec_shared),
      .floor_wr_i    (limits_write_i),
      .floor_tenant_i(limits_tidx),
      .req_tenant_i  (beat_tidx),
      .req_units_i   (1'b1),
      .grant_o       (rec_grant),
      .take_i        (rec_take),
      .probe_tenant_i('0),
      .probe_o       (rec_probe_unused),
      .ret_valid_i   (rec_ret_valid),
      .ret_tenant_i  (rec_ret_tenant)
  );

  imd_ingress_admit #(
      .NumTenants(NumTenants),
      .CountW    (AdmitW),
      .ReqW      (PieceCntW)
  ) u_piece_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .floor_i       (piece_floor),
      .cap_i         (piece_cap),
      .shared_i      (global_cfg_i.piece_shared),
      .floor_wr_i    (limits_write_i),
      .floor_tenant_i(limits_tidx),
      .req_tenant_i  (piece_req_tenant),
      .req_units_i   (piece_req_units),
      .grant_o       (piece_grant),
      .take_i        (piece_take || bridge_take_i),
      .probe_tenant_i(tenant_idx_t'(bridge_ask_tenant_i)),
      .probe_o       (bridge_probe),
      .ret_valid_i   (piece_free_valid_i),
      .ret_tenant_i  (tenant_idx_t'(piece_free_tenant_i))
  );

  // BRIDGE PIECE RECORDS
  // The ask is judged on the probe and the grant leaves from a flop. The take
  // comes two cycles later on the port, which the processing stage leaves
  // free then, with the tenant held since the ask.
  logic        bridge_grant_q;
  logic        bridge_port_q;  // take cycle of a granted ask
  tenant_idx_t bridge_tenant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bridge_grant_q  <= 1'b0;
      bridge_port_q   <= 1'b0;
      bridge_tenant_q <= '0;
    end else begin
      bridge_grant_q <= bridge_ask_i && bridge_probe;
      bridge_port_q  <= bridge_grant_q;
      if (bridge_ask_i) begin
        bridge_tenant_q <= tenant_idx_t'(bridge_ask_tenant_i);
      end
    end
  end

  assign bridge_grant_o   = bridge_grant_q;
  assign piece_req_tenant = bridge_port_q ? bridge_tenant_q : beat_tidx;
  assign piece_req_units  = bridge_port_q ? PieceCntW'(1) : piece_units;

  // SEGMENT STATE
  logic                       seg_drop_q;  // tenant out of range, no header
  status_e                    seg_status_q;
  logic                       seg_rec_vld_q;
  rec_t                       seg_rec_q;
  seq_t                       seg_seq_q;
  rgen_t                      seg_rgen_q;
  logic      [    UnrecW-1:0] seg_unrec_q;
  len_t                       seg_len_q;  // saturating, for the piece rules
  off_t                       seg_bytes_q;  // modulo 2^32, for the header
  beat_idx_t                  seg_beat_q;  // index of the next beat
  logic      [SegBlocksW-1:0] seg_n_blocks_q;
  logic      [     RingW-1:0] seg_first_q;
  block_t                     cur_block_q;
  logic      [         127:0] low_half_q;

  seq_t                       seq_q                                         [NumTenants];
  rgen_t                      rgen_q                                        [NumTenants];
  logic      [    UnrecW-1:0] unrec_q                                       [NumTenants];
  logic      [          31:0] bad_tenant_q;

  assign tenant_rgen_o = rgen_q;

  // BEAT PROCESSING
  logic                       tenant_ok;
  logic                       tenant_on;
  logic                       keep_full;
  logic                       keep_packed;
  logic                       keep_bad;
  logic                       keep_any;
  beat_idx_t                  beat_idx;
  logic                       drop;
  status_e                    status_in;
  status_e                    status_out;
  logic                       rec_vld;
  len_t                       len_next;
  off_t                       bytes_next;
  logic      [           4:0] beat_bytes;
  logic                       need_block;
  block_t                     beat_block;
  logic                       stored;
  logic      [SegBlocksW-1:0] n_blocks_next;
  logic                       seg_end;

  assign tenant_ok = 32'(beat_tenant_q) < NumTenants;
  assign tenant_on = global_cfg_i.enable && tenant_cfg_i[beat_tidx].enable;
  assign keep_full = (beat_keep_q == 16'hFFFF);
  assign keep_any = (beat_keep_q != '0);
  assign keep_packed = keep_any && ((beat_keep_q & (beat_keep_q + 1'b1)) == '0);
  assign keep_bad = beat_last_q ? !(keep_packed || (beat_first_q && !keep_any)) : !keep_full;
  assign beat_idx = beat_first_q ? '0 : seg_beat_q;
  assign drop = beat_first_q ? !tenant_ok : seg_drop_q;
  assign rec_vld = beat_first_q ? (rec_grant && rec_avail) : seg_rec_vld_q;
  assign rec_take = beat_valid_q && beat_first_q && tenant_ok && rec_grant && rec_avail;
  assign beat_bytes = 5'($countones(beat_keep_q));
  assign len_next = beat_first_q ? len_t'(beat_bytes) :
      ((32'(seg_len_q) + 32'(beat_bytes) > 32'({LenW{1'b1}})) ? '1 : seg_len_q + len_t'(beat_bytes));
  assign bytes_next = (beat_first_q ? '0 : seg_bytes_q) + off_t'(beat_bytes);
  assign seg_end = beat_valid_q && beat_last_q && !drop;

  // Refusals in order of precedence, the first one found stays
  always_comb begin
    status_in = beat_first_q ? StOk : seg_status_q;
    if (beat_first_q) begin
      if (!tenant_on) begin
        status_in = StTenantOff;
      end else if (tenant_stop_i[beat_tidx]) begin
        status_in = StImageErr;
      end else if (!rec_vld) begin
        status_in = StNoBuffer;
      end
    end

    status_out = status_in;
    need_block = 1'b0;
    if (status_in == StOk) begin
      if (keep_bad) begin
        status_out = StBadKeep;
      end else if (keep_any && (32'(beat_idx) * BeatBytes >= SegLimit)) begin
        status_out = StTooLong;
      end else if (keep_any && (beat_idx[1:0] == 2'd0)) begin
        need_block = 1'b1;
        if (!(blk_grant && alloc_valid_i)) begin
          status_out = StNoBuffer;
        end
      end
    end
  end

  assign blk_take       = beat_valid_q && !drop && need_block && (status_out == StOk);
  assign alloc_take_o   = blk_take;
  assign alloc_tenant_o = beat_tenant_q;
  assign beat_block     = (beat_idx[1:0] == 2'd0) ? alloc_block_i : cur_block_q;
  assign stored         = beat_valid_q && !drop && keep_any && (status_out == StOk);
  assign n_blocks_next  = (beat_first_q ? '0 : seg_n_blocks_q) + SegBlocksW'(blk_take);

  // Pieces are admitted at the last beat, all of the segment's at once. The
  // request is made whatever the beat's status, and the status only gates the
  // take, so the piece admission runs beside the block admission.
  assign piece_units    = piece_count(len_next);
  assign piece_ok       = (status_out == StOk);
  assign piece_take     = seg_end && piece_ok && (piece_units != '0) && piece_grant;

  // Blocks and chunk writes
  assign ring_push      = blk_take;

  assign wrq_push       = stored && (beat_idx[0] || beat_last_q);
  assign wrq_in.chunk   = {beat_block, beat_idx[1]};
  assign wrq_in.data    = beat_idx[0] ? {beat_data_q, low_half_q} : {128'b0, beat_data_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_drop_q     <= 1'b0;
      seg_status_q   <= StOk;
      seg_rec_vld_q  <= 1'b0;
      seg_rec_q      <= '0;
      seg_seq_q      <= '0;
      seg_rgen_q     <= '0;
      seg_unrec_q    <= '0;
      seg_len_q      <= '0;
      seg_bytes_q    <= '0;
      seg_beat_q     <= '0;
      seg_n_blocks_q <= '0;
      seg_first_q    <= '0;
      cur_block_q    <= '0;
      bad_tenant_q   <= '0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        seq_q[t]   <= '0;
        rgen_q[t]  <= '0;
        unrec_q[t] <= '0;
      end
    end else begin
      if (beat_valid_q) begin
        seg_drop_q     <= drop;
        seg_status_q   <= status_out;
        seg_len_q      <= len_next;
        seg_bytes_q    <= bytes_next;
        seg_beat_q     <= (beat_idx == '1) ? beat_idx : beat_idx + 1'b1;
        seg_n_blocks_q <= n_blocks_next;
        if (blk_take) begin
          cur_block_q <= alloc_block_i;
        end
        if (beat_first_q) begin
          seg_first_q <= ring_next;
        end
        if (beat_first_q) begin
          seg_rec_vld_q <= rec_vld;
          seg_rec_q     <= rec_vld ? rec_t'(rec_id) : '0;
          seg_seq_q     <= seq_q[beat_tidx];
          seg_rgen_q    <= rgen_q[beat_tidx];
          seg_unrec_q   <= rec_vld ? unrec_q[beat_tidx] : '0;
          if (!tenant_ok) begin
            bad_tenant_q <= bad_tenant_q + 1'b1;
          end
        end
      end

      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (tenant_reset_i[t]) begin
          seq_q[t]  <= '0;
          rgen_q[t] <= rgen_q[t] + 1'b1;
        end else if (beat_valid_q && beat_first_q && tenant_ok && (32'(beat_tidx) == t)) begin
          seq_q[t] <= seq_q[t] + 1'b1;
        end
        if (beat_valid_q && beat_first_q && tenant_ok && (32'(beat_tidx) == t)) begin
          if (rec_vld) begin
            unrec_q[t] <= '0;
          end else if (unrec_q[t] != '1) begin
            unrec_q[t] <= unrec_q[t] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stored && !beat_idx[0]) begin
      low_half_q <= beat_data_q;
    end
  end

  assign bad_tenant_count_o = bad_tenant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_count_valid_o  <= 1'b0;
      seg_count_tenant_o <= '0;
    end else begin
      seg_count_valid_o  <= beat_valid_q && beat_first_q && tenant_ok;
      seg_count_tenant_o <= beat_tenant_q;
    end
  end

  // SEGMENTS IN FLIGHT PER GENERATION HALF
  // A segment that takes a record counts in the half of its generation until
  // the completion unit reports the record gone. A tenant holds at most
  // NumRecords records, so the counts cannot wrap. The count goes up one
  // cycle after the record take, to keep the counters off the admission path.
  localparam int unsigned FlightW = $clog2(Cfg.NumRecords + 1);

  typedef logic [FlightW-1:0] flight_t;

  logic                  taken_q;  // a segment took a record last cycle
  tenant_idx_t           taken_tenant_q;
  logic                  taken_half_q;
  flight_t               flight_q    [NumTenants][2];
  logic                  flight_up   [NumTenants][2];
  logic                  flight_down [NumTenants][2];
  logic                  flight_left [NumTenants][2];  // some remain after this cycle's returns
  rgen_t                 rgen_next   [NumTenants];
  logic [NumTenants-1:0] alias_next;
  logic [NumTenants-1:0] alias_q;

  // The alias bit is registered from next-cycle values so that it agrees
  // with the counts in every cycle. Only the returns are looked at. A
  // segment numbered in the last two cycles is counted late, but its
  // generation lies at most two resets back, never in the half checked.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      rgen_next[t] = tenant_reset_i[t] ? rgen_q[t] + 1'b1 : rgen_q[t];
      for (int unsigned h = 0; h < 2; h++) begin
        flight_up[t][h]   = taken_q && (32'(taken_tenant_q) == t) && (taken_half_q == 1'(h));
        flight_down[t][h] = rec_free_valid_i && (32'(rec_free_tenant_i) == t)
                            && (rec_free_half_i == 1'(h));
        flight_left[t][h] = (flight_q[t][h] > flight_t'(flight_down[t][h]));
      end
      alias_next[t] = (rgen_next[t][RgenW-2:0] == '1) && flight_left[t][!rgen_next[t][RgenW-1]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= 1'b0;
      taken_tenant_q <= '0;
      taken_half_q   <= 1'b0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        flight_q[t][0] <= '0;
        flight_q[t][1] <= '0;
      end
      alias_q <= '0;
    end else begin
      taken_q        <= rec_take;
      taken_tenant_q <= beat_tidx;
      taken_half_q   <= rgen_q[beat_tidx][RgenW-1];
      for (int unsigned t = 0; t < NumTenants; t++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          flight_q[t][h] <= flight_q[t][h] + flight_t'(flight_up[t][h])
                            - flight_t'(flight_down[t][h]);
        end
      end
      alias_q <= alias_next;
    end
  end

  assign reset_alias_o = alias_q;

  // WRITE PROGRESS
  wr_count_t wr_push_cnt_q;
  wr_count_t wr_done_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_push_cnt_q <= '0;
      wr_done_cnt_q <= '0;
    end else begin
      wr_push_cnt_q <= wr_push_cnt_q + wr_count_t'(wrq_push);
      wr_done_cnt_q <= wr_done_cnt_q + wr_count_t'(wr_valid_o && wr_ready_i);
    end
  end

  // SEGMENT RECORD
  status_e status_final;

  assign status_final = (piece_ok && !piece_grant) ? StNoBuffer : status_out;

  always_comb begin
    segq_in              = '0;
    segq_in.hdr.tenant   = beat_user_q.tenant;
    segq_in.hdr.flow     = beat_user_q.flow;
    segq_in.hdr.open     = beat_user_q.open;
    segq_in.hdr.close    = beat_user_q.close;
    segq_in.hdr.len      = bytes_next;
    segq_in.hdr.status   = status_final;
    segq_in.hdr.rec_vld  = rec_vld;
    segq_in.hdr.rec      = beat_first_q ? (rec_vld ? rec_t'(rec_id) : '0) : seg_rec_q;
    segq_in.hdr.seq      = beat_first_q ? seq_q[beat_tidx] : seg_seq_q;
    segq_in.hdr.rgen     = beat_first_q ? rgen_q[beat_tidx] : seg_rgen_q;
    segq_in.hdr.unrec    = beat_first_q ? (rec_vld ? unrec_q[beat_tidx] : '0) : seg_unrec_q;
    segq_in.hdr.n_pieces = (status_final == StOk) ? piece_units : '0;
    segq_in.wr_mark      = wr_push_cnt_q + wr_count_t'(wrq_push);
    segq_in.n_blocks     = n_blocks_next;
    segq_in.first        = beat_first_q ? ring_next : seg_first_q;
  end

  assign segq_push = seg_end;

  // CUTTING
  // The head segment is cut only once its chunk writes have reached the banks.
  // Otherwise a refused segment could free a block that a queued write then
  // overwrites after it was handed to the next segment.
  logic      writes_done;
  wr_count_t wr_behind;

  assign wr_behind   = wr_done_cnt_q - segq_out.wr_mark;
  assign writes_done = !wr_behind[WrCountW-1];

  // BRIDGE RELEASES
  // Block 0 of a segment that does not migrate loses its bridge reference on
  // the count port in a cycle the cutter does not ask for it, because a
  // count that waits slows the cutter on short segments. The cutter asks at
  // most once per block of four beats, so a release waits a few cycles at
  // most. An offer the port has not taken is held.
  logic                               rel_sel;
  logic                               cut_wait_q;  // cutter offered, not taken
  logic                               rel_wait_q;  // release offered, not taken
  logic                               cut_ref_valid;
  block_t                             cut_ref_block;
  logic [1:0]                         cut_ref_count;
  logic                               cut_ref_ready;
  logic                               rel_valid;
  bridge_rel_t                        rel_head;
  logic [$clog2(RelQueueDepth+1)-1:0] rel_count;

  imd_fifo #(
      .data_t(bridge_rel_t),
      .Depth (RelQueueDepth)
  ) u_relq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bridge_rel_valid_i),
      .in_ready_o (bridge_rel_ready_o),
      .in_data_i  (bridge_rel_i),
      .out_valid_o(rel_valid),
      .out_ready_i(rel_sel && ref_ready_i),
      .out_data_o (rel_head),
      .count_o    (rel_count)
  );

  assign rel_sel       = rel_valid && !cut_wait_q && (rel_wait_q || !cut_ref_valid);
  assign ref_valid_o   = rel_sel || cut_ref_valid;
  assign ref_block_o   = rel_sel ? rel_head.block0 : cut_ref_block;
  assign ref_count_o   = rel_sel ? 2'd0 : cut_ref_count;
  assign ref_release_o = rel_sel;
  assign cut_ref_ready = ref_ready_i && !rel_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_wait_q <= 1'b0;
      rel_wait_q <= 1'b0;
    end else begin
      cut_wait_q <= cut_ref_valid && !cut_ref_ready && !rel_sel;
      rel_wait_q <= rel_sel && !ref_ready_i;
    end
  end

  imd_ingress_cut #(
      .RingDepth (RingDepth),
      .SegBlocksW(SegBlocksW)
  ) u_cut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_push_i   (ring_push),
      .ring_block_i  (alloc_block_i),
      .ring_next_o   (ring_next),
      .ring_used_o   (ring_used),
      .seg_valid_i   (segq_valid && writes_done),
      .seg_hdr_i     (segq_out.hdr),
      .seg_n_blocks_i(segq_out.n_blocks),
      .seg_first_i   (segq_out.first),
      .seg_pop_o     (segq_pop),
      .ref_valid_o   (cut_ref_valid),
      .ref_block_o   (cut_ref_block),
      .ref_count_o   (cut_ref_count),
      .ref_ready_i   (cut_ref_ready),
      .hdr_valid_o   (hdr_valid_o),
      .hdr_o         (hdr_o),
      .hdr_ready_i   (hdr_ready_i),
      .piece_valid_o (piece_valid_o),
      .piece_o       (piece_o),
      .piece_ready_i (piece_ready_i)
  );

  logic unused;
  assign unused = ^{rel_count, rel_head.tenant, bridge_ask_tenant_i, limits_tenant_i, blk_probe_unused,
                    rec_probe_unused};

  // ASSERTIONS
`ifndef SYNTHESIS
  no_beat_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_q |-> !tready);
  segq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) segq_push |-> segq_in_ready);
  wrq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrq_push |-> wrq_in_ready);
  take_when_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_take_o |-> alloc_valid_i);
  segment_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    segq_push |-> (32'(segq_in.n_blocks) <= (SegLimit + BlockBytes - 1) / BlockBytes));
  returns_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!freed_valid_i || (32'(freed_tenant_i) < NumTenants))
    && (!piece_free_valid_i || (32'(piece_free_tenant_i) < NumTenants))
    && (!rec_free_valid_i || ((32'(rec_free_tenant_i) < NumTenants)
                              && (32'(rec_free_rec_i) < Cfg.NumRecords))));
  bridge_ask_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_ask_i |-> bridge_ask_next_i ##1 bridge_ask_next_i);
  bridge_grant_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bridge_grant_q || bridge_port_q) |-> !beat_valid_q);
  bridge_take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bridge_take_i |-> bridge_port_q);
  bridge_ask_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_ask_i |-> !bridge_grant_q && !bridge_port_q);
  rel_tenant_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bridge_rel_valid_i |-> 32'(bridge_rel_i.tenant) < NumTenants);
  for (genvar t = 0; t < NumTenants; t++) begin : g_flight_assert
    for (genvar h = 0; h < 2; h++) begin : g_half
      flight_no_wrap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(flight_up[t][h] && !flight_down[t][h] && (32'(flight_q[t][h]) >= Cfg.NumRecords))
        && !(flight_down[t][h] && !flight_up[t][h] && (flight_q[t][h] == '0)));
    end
    alias_matches_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alias_q[t] == ((rgen_q[t][RgenW-2:0] == '1) && (flight_q[t][!rgen_q[t][RgenW-1]] != '0)));
    // A reset never moves the generation into a half that still has a
    // segment in flight.
    reset_no_alias :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tenant_reset_i[t] && (rgen_q[t][RgenW-2:0] == '1) |-> flight_q[t][!rgen_q[t][RgenW-1]] == '0);
  end
  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_seg_req_i.tvalid && !tready |=> s_seg_req_i.tvalid);
`endif

endmodule
