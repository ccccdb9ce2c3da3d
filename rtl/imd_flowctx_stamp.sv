// Piece stamping of the flow context store: slot, offset and start of each piece.
module imd_flowctx_stamp
  import imd_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // segment stamps from the header op, one per segment with pieces
    input  logic         stamp_valid_i,
    input  seg_stamp_t   stamp_i,
    output logic         stamp_ready_o,
    // pieces from ingress, in segment order
    input  logic         piece_valid_i,
    input  piece_t       piece_i,
    output logic         piece_ready_o,
    // to the scheduler
    output logic         sp_valid_o,
    output sched_piece_t sp_o,
    input  logic         sp_ready_i
);

  // QUEUES
  logic         [2:0] unused_stamp_count;
  logic         [1:0] unused_sp_count;
  logic               stamp_valid;
  seg_stamp_t         stamp_head;
  logic               stamp_pop;
  logic               sp_push;
  sched_piece_t       sp_data;
  logic               sp_in_ready;

  imd_fifo #(
      .data_t(seg_stamp_t),
      .Depth (4)
  ) u_stamp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stamp_valid_i),
      .in_ready_o (stamp_ready_o),
      .in_data_i  (stamp_i),
      .out_valid_o(stamp_valid),
      .out_ready_i(stamp_pop),
      .out_data_o (stamp_head),
      .count_o    (unused_stamp_count)
  );

  imd_fifo #(
      .data_t(sched_piece_t),
      .Depth (2)
  ) u_sp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sp_push),
      .in_ready_o (sp_in_ready),
      .in_data_i  (sp_data),
      .out_valid_o(sp_valid_o),
      .out_ready_i(sp_ready_i),
      .out_data_o (sp_o),
      .count_o    (unused_sp_count)
  );

  // STAMPING
  // The bridge piece of a migrating segment goes ahead of the segment's first
  // piece, so it is parked before any hand-off of its start state can come.
  logic [4:0] piece_cnt_q;
  logic       piece_last;
  logic       piece_push;
  logic       bridge_now;
  logic       bridge_sent_q;

  assign bridge_now    = stamp_valid && stamp_head.migrate && !bridge_sent_q;
  assign piece_ready_o = stamp_valid && sp_in_ready && !bridge_now;
  assign piece_push    = piece_valid_i && piece_ready_o;
  assign sp_push       = piece_push || (bridge_now && sp_in_ready);
  assign piece_last    = (piece_cnt_q + 5'd1 == stamp_head.n_pieces);
  assign stamp_pop     = piece_push && piece_last;

  always_comb begin
    sp_data               = '0;
    sp_data.piece         = piece_i;
    sp_data.piece.slot    = stamp_head.slot;
    sp_data.piece.seg_off = stamp_head.seg_off;
    sp_data.piece.start   = RootState;
    sp_data.piece.gap     = 1'b0;
    if (bridge_now) begin
      // bytes 0 to 62 on the old image, from the saved state
      sp_data.piece           = '0;
      sp_data.piece.tenant    = stamp_head.tenant;
      sp_data.piece.flow      = stamp_head.flow;
      sp_data.piece.rec       = stamp_head.rec;
      sp_data.piece.seq       = stamp_head.seq;
      sp_data.piece.rgen      = stamp_head.rgen;
      sp_data.piece.kind      = PieceBridge;
      sp_data.piece.dep       = 1'b1;
      sp_data.piece.last      = len_t'(OverlapBytes);
      sp_data.piece.n_blocks  = 4'd1;
      sp_data.piece.blocks[0] = stamp_head.block0;
      sp_data.piece.slot      = stamp_head.old_slot;
      sp_data.piece.seg_off   = stamp_head.seg_off;
      sp_data.piece.start     = stamp_head.start;
      sp_data.piece.gap       = stamp_head.gap;
      sp_data.park            = stamp_head.park;
    end else if (stamp_head.refused) begin
      // Emptied piece, the lane only releases its blocks
      sp_data.piece.last     = piece_i.first;
      sp_data.piece.own      = piece_i.first;
      sp_data.piece.dep      = 1'b0;
      sp_data.piece.final_st = 1'b0;
    end else if (piece_i.dep && stamp_head.migrate) begin
      sp_data.piece.dep = 1'b0;
      sp_data.piece.own = len_t'(OverlapBytes);
    end else if (piece_i.dep) begin
      sp_data.piece.start = stamp_head.start;
      sp_data.piece.gap   = stamp_head.gap;
      sp_data.park        = stamp_head.park;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_cnt_q   <= '0;
      bridge_sent_q <= 1'b0;
    end else begin
      if (piece_push) begin
        piece_cnt_q <= piece_last ? '0 : piece_cnt_q + 5'd1;
      end
      if (stamp_pop) begin
        bridge_sent_q <= 1'b0;
      end else if (bridge_now && sp_in_ready) begin
        bridge_sent_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  piece_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_valid_i && !piece_ready_o |=> piece_valid_i && $stable(
      piece_i
  ));
  piece_rec_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_push |-> (piece_i.rec == sp_data.piece.rec));
  no_bridge_from_ingress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_valid_i |-> (piece_i.kind != PieceBridge));
  bridge_not_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stamp_valid && stamp_head.migrate |-> !stamp_head.refused);
  stamp_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_valid_i |-> stamp_ready_o);
`endif

endmodule
