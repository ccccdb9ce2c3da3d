// Cutting of a buffered segment: block counts, header and pieces.
module imd_ingress_cut
  import imd_pkg::*;
#(
    parameter  int unsigned RingDepth  = 512,
    parameter  int unsigned SegBlocksW = 8,
    localparam int unsigned RingW      = $clog2(RingDepth)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // block list of the buffered segments, in arrival order
    input  logic                      ring_push_i,
    input  block_t                    ring_block_i,
    output logic     [     RingW-1:0] ring_next_o,
    output logic     [       RingW:0] ring_used_o,
    // head segment, valid once its chunk writes are done
    input  logic                      seg_valid_i,
    input  seg_hdr_t                  seg_hdr_i,
    input  logic     [SegBlocksW-1:0] seg_n_blocks_i,
    input  logic     [     RingW-1:0] seg_first_i,     // ring entry of block 0
    output logic                      seg_pop_o,
    // block counts
    output logic                      ref_valid_o,
    output block_t                    ref_block_o,
    output logic     [           1:0] ref_count_o,
    input  logic                      ref_ready_i,
    // to the flow context store
    output logic                      hdr_valid_o,
    output seg_hdr_t                  hdr_o,
    input  logic                      hdr_ready_i,
    output logic                      piece_valid_o,
    output piece_t                    piece_o,
    input  logic                      piece_ready_i
);

  localparam int unsigned BlockBytes = 64;

  // PIECE RULES
  // Reference count of segment block i of an accepted segment of n bytes.
  function automatic logic [1:0] block_refs(len_t n, len_t i);
    len_t scan_pieces;
    len_t state_first;
    logic [1:0] refs;
    scan_pieces = (n + len_t'(PieceBytes - 1)) >> 9;
    state_first = (n - len_t'(BlockBytes)) >> 6;
    refs = 2'd1;
    if ((i[2:0] == 3'd7) && ((i >> 3) + 1 < scan_pieces)) begin
      refs += 2'd1;
    end
    if ((n > len_t'(StateThreshold)) && (i >= state_first)) begin
      refs += 2'd1;
    end
    // Block 0 keeps a reference for a bridge piece until the flow store
    // knows whether the segment migrates.
    if ((i == '0) && (n >= len_t'(BridgeMin))) begin
      refs += 2'd1;
    end
    return refs;
  endfunction

  // Scan piece k of a segment of n bytes. The block window starts at the
  // block holding the piece's first byte.
  function automatic piece_t scan_piece(len_t n, logic [4:0] k,
                                        block_t [MaxPieceBlocks-1:0] window);
    piece_t result;
    len_t   piece_end;
    len_t   first_block;
    len_t   end_block;
    result          = '0;
    result.kind     = PieceScan;
    result.index    = k;
    result.dep      = (k == '0);
    result.own      = len_t'(k) << 9;
    result.first    = (k == '0) ? '0 : result.own - len_t'(OverlapBytes);
    piece_end       = result.own + len_t'(PieceBytes);
    result.last     = (n < piece_end) ? n : piece_end;
    result.final_st = (n <= len_t'(StateThreshold)) && (result.last == n);
    first_block     = result.first >> 6;
    end_block       = (result.last + len_t'(BlockBytes - 1)) >> 6;
    result.n_blocks = 4'(end_block - first_block);
    for (int unsigned i = 0; i < MaxPieceBlocks; i++) begin
      result.blocks[i] = (i < 32'(result.n_blocks)) ? window[i] : '0;
    end
    return result;
  endfunction

  // State piece of a segment longer than the threshold, over its last 64 bytes
  function automatic piece_t state_piece(len_t n, block_t [1:0] window);
    piece_t result;
    len_t   first_block;
    len_t   end_block;
    result           = '0;
    result.kind      = PieceState;
    result.final_st  = 1'b1;
    result.first     = n - len_t'(BlockBytes);
    result.last      = n;
    result.own       = n;
    first_block      = result.first >> 6;
    end_block        = (n + len_t'(BlockBytes - 1)) >> 6;
    result.n_blocks  = 4'(end_block - first_block);
    result.blocks[0] = window[0];
    result.blocks[1] = (result.n_blocks == 4'd2) ? window[1] : '0;
    return result;
  endfunction

  // BLOCK RING
  logic   [  RingW:0] ring_wr_q;  // one wrap bit above the entry
  logic   [  RingW:0] ring_base_q;
  logic               ring_re;
  logic   [RingW-1:0] ring_raddr;
  block_t             ring_rdata;

  imd_ram_1r1w #(
      .Depth(RingDepth),
      .Width(BlockW)
  ) u_ring (
      .clk_i  (clk_i),
      .we_i   (ring_push_i),
      .waddr_i(ring_wr_q[RingW-1:0]),
      .wdata_i(ring_block_i),
      .re_i   (ring_re),
      .raddr_i(ring_raddr),
      .rdata_o(ring_rdata)
  );

  assign ring_used_o = ring_wr_q - ring_base_q;
  assign ring_next_o = ring_wr_q[RingW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q   <= '0;
      ring_base_q <= '0;
    end else begin
      if (ring_push_i) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (seg_pop_o) begin
        ring_base_q <= ring_base_q + (RingW + 1)'(seg_n_blocks_i);
      end
    end
  end

  // SEQUENCER
  // Every block of the head segment gets its count before the pieces leave, so
  // no lane can release a block whose count is not yet set. The header of a
  // segment with pieces is queued together with the last count. A segment
  // with blocks and without pieces queues its header a cycle later to keep
  // its pop off the count grant.
  // The count walk also captures the block windows of scan piece 0 and of the
  // state piece. Windows of scan pieces k >= 1 are read from the ring before
  // each of them.
  // Block 0 of the next segment is read ahead once the head segment needs no
  // more ring reads, or as soon as it is written while no segment is ready,
  // so a one-block segment takes three cycles and 64-byte segments keep up
  // with the stream across a count update lost to a lane release. The
  // read-ahead entry follows the head segment's blocks in the ring and is
  // read only once it has been written. A segment without blocks leaves the
  // entry held for the one after it.
  typedef enum logic [2:0] {
    OutRefs  = 3'd0,
    OutHdr   = 3'd1,
    OutState = 3'd2,
    OutScan  = 3'd3,
    OutLoad  = 3'd4
  } out_state_e;

  typedef logic [SegBlocksW-1:0] seg_block_t;

  out_state_e                      out_state_q;
  logic       [               4:0] scan_idx_q;
  seg_block_t                      rd_idx_q;  // next block of the walk
  seg_block_t                      rd_start_q;
  seg_block_t                      rd_end_q;
  logic                            data_valid_q;  // ring_rdata holds block data_idx_q
  seg_block_t                      data_idx_q;
  block_t     [MaxPieceBlocks-1:0] first_window_q;
  block_t     [MaxPieceBlocks-1:0] window_q;
  block_t     [               1:0] state_window_q;

  logic                            head_ok;
  logic                            walking;
  logic                            seg_has_blocks;
  logic                            walk_re;
  logic                            last_loads_done;
  logic                            ahead_re;
  logic                            ahead_held;
  logic                            idle_re;
  seg_block_t                      walk_end;
  logic                            consume;
  logic                            walk_done;
  len_t                            head_len;
  logic       [               4:0] scan_count;
  logic                            has_state;
  seg_block_t                      state_first;
  seg_block_t                      next_first;
  seg_block_t                      next_end;
  logic                            hdr_valid;
  seg_hdr_t                        hdr_data;
  logic                            hdr_done;
  logic                            piece_valid;
  piece_t                          piece_data;
  logic                            piece_done;

  assign head_ok        = (seg_hdr_i.status == StOk);
  assign head_len       = len_t'(seg_hdr_i.len);  // an accepted segment fits
  assign scan_count     = 5'(({1'b0, head_len} + (LenW + 1)'(PieceBytes - 1)) >> 9);
  assign has_state      = head_len > len_t'(StateThreshold);
  assign state_first    = seg_block_t'((head_len - len_t'(BlockBytes)) >> 6);
  assign seg_has_blocks = (seg_n_blocks_i != '0);

  // Block walk over the ring, one read per cycle
  assign walking       = seg_valid_i && ((out_state_q == OutRefs) || (out_state_q == OutLoad));
  assign walk_end      = (out_state_q == OutRefs) ? seg_n_blocks_i : rd_end_q;
  assign consume       = walking && data_valid_q &&
                         ((out_state_q == OutRefs) ? (ref_ready_i && seg_has_blocks) : 1'b1);
  assign walk_re       = walking && (rd_idx_q < walk_end) && (!data_valid_q || consume);
  assign walk_done     = walking && (((rd_idx_q == walk_end) && (!data_valid_q || consume)) ||
                                     ((out_state_q == OutRefs) && !seg_has_blocks));

  // Read ahead of the next segment's block 0
  assign last_loads_done = (scan_idx_q + 1'b1 == scan_count) || (seg_hdr_i.n_pieces == '0);
  assign ahead_re        = seg_valid_i && !data_valid_q && last_loads_done &&
                           (32'(ring_used_o) > 32'(seg_n_blocks_i)) &&
                           ((out_state_q == OutHdr) || (out_state_q == OutState) ||
                            (out_state_q == OutScan));
  assign ahead_held      = (data_valid_q && !consume) || ahead_re;

  // Read of the first buffered block while no segment is ready to be cut
  assign idle_re         = !seg_valid_i && (out_state_q == OutRefs) && !data_valid_q &&
                           (ring_used_o != '0);

  assign ring_re       = walk_re || ahead_re || idle_re;
  assign ring_raddr    = idle_re ? ring_base_q[RingW-1:0] :
                         seg_first_i + RingW'(walking ? rd_idx_q : seg_n_blocks_i);

  assign ref_valid_o   = data_valid_q && (out_state_q == OutRefs) && seg_valid_i && seg_has_blocks;
  assign ref_block_o   = ring_rdata;
  assign ref_count_o   = head_ok ? block_refs(head_len, len_t'(data_idx_q)) : 2'd0;

  // Header and pieces
  assign hdr_valid   = seg_valid_i && ((out_state_q == OutHdr) ||
                                       ((out_state_q == OutRefs) && walk_done &&
                                        ((seg_hdr_i.n_pieces != '0) || !seg_has_blocks)));
  assign piece_valid = seg_valid_i && ((out_state_q == OutState) || (out_state_q == OutScan));

  // Block 0 of a one-block segment is still in the read data when the header
  // is queued with its count.
  always_comb begin
    hdr_data        = seg_hdr_i;
    hdr_data.block0 = ((out_state_q == OutRefs) && (data_idx_q == '0)) ? ring_rdata : first_window_q[0];
  end

  always_comb begin
    if (out_state_q == OutState) begin
      piece_data = state_piece(head_len, state_window_q);
    end else begin
      piece_data = scan_piece(head_len, scan_idx_q, (scan_idx_q == '0) ? first_window_q : window_q);
    end
    piece_data.tenant = seg_hdr_i.tenant;
    piece_data.flow   = seg_hdr_i.flow;
    piece_data.rec    = seg_hdr_i.rec;
    piece_data.seq    = seg_hdr_i.seq;
    piece_data.rgen   = seg_hdr_i.rgen;
  end

  // OUTPUT QUEUES
  // The flow store takes a segment's pieces only after it has stamped the
  // header, which comes a frame after it took the header. The queues let the
  // cutter pop the segment and offer the next header meanwhile. A piece is
  // offered only once its header has been taken, from a count of segments
  // whose header has left and whose last piece has not.
  localparam int unsigned OutDepth = 2;

  typedef struct packed {
    piece_t piece;
    logic   last;  // last piece of its segment
  } piece_entry_t;

  logic                          hdr_in_ready;
  logic                          piece_in_ready;
  logic [$clog2(OutDepth+1)-1:0] unused_hdr_count;
  logic [$clog2(OutDepth+1)-1:0] unused_piece_count;
  piece_entry_t                  piece_in;
  piece_entry_t                  piece_head;
  logic                          piece_head_valid;
  logic [                   1:0] hdr_ahead_q;  // segments with header out, pieces to come
  logic                          hdr_out_done;
  logic                          last_out_done;

  imd_fifo #(
      .data_t(seg_hdr_t),
      .Depth (OutDepth)
  ) u_hdr_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_valid),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (hdr_data),
      .out_valid_o(hdr_valid_o),
      .out_ready_i(hdr_ready_i),
      .out_data_o (hdr_o),
      .count_o    (unused_hdr_count)
  );

  assign piece_in.piece = piece_data;
  assign piece_in.last  = (out_state_q == OutScan) && (scan_idx_q + 1'b1 == scan_count);

  imd_fifo #(
      .data_t(piece_entry_t),
      .Depth (OutDepth)
  ) u_piece_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (piece_valid),
      .in_ready_o (piece_in_ready),
      .in_data_i  (piece_in),
      .out_valid_o(piece_head_valid),
      .out_ready_i(piece_ready_i && (hdr_ahead_q != '0)),
      .out_data_o (piece_head),
      .count_o    (unused_piece_count)
  );

  assign piece_valid_o = piece_head_valid && (hdr_ahead_q != '0);
  assign piece_o       = piece_head.piece;
  assign hdr_out_done  = hdr_valid_o && hdr_ready_i && (hdr_o.n_pieces != '0);
  assign last_out_done = piece_valid_o && piece_ready_i && piece_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_ahead_q <= '0;
    end else begin
      hdr_ahead_q <= hdr_ahead_q + 2'(hdr_out_done) - 2'(last_out_done);
    end
  end

  assign hdr_done   = hdr_valid && hdr_in_ready;
  assign piece_done = piece_valid && piece_in_ready;

  assign next_first = seg_block_t'({scan_idx_q + 1'b1, 3'b000}) - 1'b1;
  assign next_end   = (seg_block_t'({scan_idx_q + 1'b1, 3'b000}) + 8 < seg_n_blocks_i) ?
                      seg_block_t'({scan_idx_q + 1'b1, 3'b000}) + 8 : seg_n_blocks_i;

  assign seg_pop_o = (hdr_done && (seg_hdr_i.n_pieces == '0))
                 || (piece_done && (out_state_q == OutScan) && (scan_idx_q + 1'b1 == scan_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_state_q  <= OutRefs;
      scan_idx_q   <= '0;
      rd_idx_q     <= '0;
      rd_start_q   <= '0;
      rd_end_q     <= '0;
      data_valid_q <= 1'b0;
      data_idx_q   <= '0;
    end else begin
      if (walk_re) begin
        rd_idx_q     <= rd_idx_q + 1'b1;
        data_valid_q <= 1'b1;
        data_idx_q   <= rd_idx_q;
      end else if (consume) begin
        data_valid_q <= 1'b0;
      end

      unique case (out_state_q)
        OutRefs: begin
          if (walk_done) begin
            out_state_q <= OutHdr;
          end
          if (hdr_done && (seg_hdr_i.n_pieces != '0)) begin
            out_state_q <= has_state ? OutState : OutScan;
          end
        end
        OutHdr: begin
          if (hdr_done && (seg_hdr_i.n_pieces != '0)) begin
            out_state_q <= has_state ? OutState : OutScan;
            scan_idx_q  <= '0;
          end
        end
        OutState: begin
          if (piece_done) begin
            out_state_q <= OutScan;
          end
        end
        OutScan: begin
          if (piece_done && (scan_idx_q + 1'b1 != scan_count)) begin
            out_state_q <= OutLoad;
            scan_idx_q  <= scan_idx_q + 1'b1;
            rd_idx_q    <= next_first;
            rd_start_q  <= next_first;
            rd_end_q    <= next_end;
          end
        end
        OutLoad: begin
          if (walk_done) begin
            out_state_q <= OutScan;
          end
        end
        default: begin
          out_state_q <= OutRefs;
        end
      endcase

      if (ahead_re) begin
        data_valid_q <= 1'b1;
      end
      if (idle_re) begin
        data_valid_q <= 1'b1;
        rd_idx_q     <= seg_block_t'(1);
        data_idx_q   <= '0;
      end

      if (seg_pop_o) begin
        out_state_q  <= OutRefs;
        scan_idx_q   <= '0;
        rd_idx_q     <= seg_block_t'(ahead_held);
        data_valid_q <= ahead_held;
        data_idx_q   <= '0;
      end
    end
  end

  // Windows need no reset, each entry is written before a piece uses it.
  always_ff @(posedge clk_i) begin
    if (consume && (out_state_q == OutRefs)) begin
      if (32'(data_idx_q) < MaxPieceBlocks) begin
        first_window_q[data_idx_q] <= ring_rdata;
      end
      if ((data_idx_q >= state_first) && (data_idx_q - state_first < 2)) begin
        state_window_q[1'(data_idx_q-state_first)] <= ring_rdata;
      end
    end
    if (consume && (out_state_q == OutLoad)) begin
      window_q[data_idx_q-rd_start_q] <= ring_rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_push_i |-> (32'(ring_used_o) < RingDepth));
  piece_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_pop_o && !hdr_done
      |-> (5'(scan_count) + 5'(has_state) == seg_hdr_i.n_pieces));
  hdr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hdr_valid_o && !hdr_ready_i |=> hdr_valid_o && $stable(
      hdr_o
  ));
  piece_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_valid_o && !piece_ready_i |=> piece_valid_o && $stable(
      piece_o
  ));
  hdr_ahead_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(hdr_out_done && !last_out_done && (hdr_ahead_q == '1)));
  accepted_len_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i && head_ok |-> (seg_hdr_i.len <= off_t'({LenW{1'b1}})));
  // ring entry behind the held read data, for the checks below
  logic [RingW-1:0] held_addr_q;
  always_ff @(posedge clk_i) begin
    if (ring_re) begin
      held_addr_q <= ring_raddr;
    end
  end
  count_block_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_o |-> (held_addr_q == seg_first_i + RingW'(data_idx_q)));
  head_at_ring_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_valid_i |-> (seg_first_i == ring_base_q[RingW-1:0]));
  idle_read_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_re |-> (rd_idx_q == '0));
  ahead_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_re |-> !walking);
  ref_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_valid_o && !ref_ready_i |=> ref_valid_o && $stable(
      ref_block_o
  ) && $stable(
      ref_count_o
  ));
`endif

endmodule
