// Ring-write responses, records of reports in flight and dropped reports to the completion unit.
module imd_report_drop
  import imd_pkg::*;
#(
    parameter int unsigned MaxBurst = 16,
    parameter int unsigned WrCap = AxiMaxWrOut
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // reports read out of a queue by a discard burst
    input  logic               disc_drop_valid_i,
    input  tenant_t            disc_drop_tenant_i,
    input  rec_t               disc_drop_rec_i,
    output logic         [2:0] disc_drop_count_o,
    // record of each report read for a ring write, in beat order
    input  logic               flight_push_i,
    input  rec_t               flight_rec_i,
    // DMA write responses
    input  logic               wr_done_valid_i,
    input  dma_wr_done_t       wr_done_i,
    // processed responses, a response waits while resp_hold_i is set
    output logic               resp_valid_o,
    output tenant_t            resp_tenant_o,
    input  logic               resp_hold_i,
    output logic               resp_ok_valid_o,
    output logic         [4:0] resp_ok_beats_o,
    output logic               resp_pop_o,
    output logic               fail_issue_o,
    // piece ends from the collection
    input  logic               mark_valid_i,
    input  piece_end_t         mark_i,
    output logic               mark_ready_o,
    output logic         [2:0] mark_count_o,
    // completion unit
    output logic               pend_valid_o,
    output piece_end_t         pend_o,
    input  logic               pend_ready_i,
    output logic               drop_valid_o,
    output rpt_drop_t          drop_o,
    input  logic               drop_ready_i
);

  localparam int unsigned DropDepth = 4;
  localparam int unsigned MarkDepth = 4;
  localparam int unsigned FlightDepth = WrCap * MaxBurst;
  localparam int unsigned FlightW = $clog2(FlightDepth);
  localparam int unsigned RespDepth = WrCap;
  localparam int unsigned CntW = 3;

  typedef logic [FlightW:0] fptr_t;

  // IN-FLIGHT RECORDS
  fptr_t flight_wr_q;
  fptr_t flight_rd_q;
  logic flight_re;
  logic [FlightW-1:0] flight_raddr;
  rec_t flight_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_wr_q <= '0;
    end else if (flight_push_i) begin
      flight_wr_q <= flight_wr_q + fptr_t'(1);
    end
  end

  imd_ram_1r1w #(
      .Depth(FlightDepth),
      .Width($bits(rec_t))
  ) u_flight_ram (
      .clk_i  (clk_i),
      .we_i   (flight_push_i),
      .waddr_i(flight_wr_q[FlightW-1:0]),
      .wdata_i(flight_rec_i),
      .re_i   (flight_re),
      .raddr_i(flight_raddr),
      .rdata_o(flight_rdata)
  );

  // RESPONSES
  // An OKAY response retires its beats in one cycle. A failed burst reads
  // its records back one per cycle and sends a drop message for each. The
  // first beat of a response waits while resp_hold_i is set, so that drops
  // of an earlier failed burst of its tenant are counted first.
  logic                                   resp_valid;
  dma_wr_done_t                           resp;
  logic                                   resp_pop;
  logic                                   resp_in_ready;
  logic         [$clog2(RespDepth+1)-1:0] resp_count;
  logic         [                    4:0] err_beat_q;
  logic                                   err_last;
  logic                                   err_issue;
  logic                                   err_pending_q;
  tenant_t                                err_tenant_q;
  logic                                   fail_push;
  logic                                   fail_ready;
  logic         [               CntW-1:0] fail_count;

  imd_fifo #(
      .data_t(dma_wr_done_t),
      .Depth (RespDepth)
  ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_done_valid_i),
      .in_ready_o (resp_in_ready),
      .in_data_i  (wr_done_i),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_pop),
      .out_data_o (resp),
      .count_o    (resp_count)
  );

  logic resp_go;

  assign resp_go      = resp_valid && ((err_beat_q != '0) || !resp_hold_i);
  assign err_last     = (err_beat_q == resp.beats - 5'd1);
  assign err_issue    = resp_go && resp.err && ((32'(fail_count) + 32'(err_pending_q)) < DropDepth);
  assign resp_pop     = resp_go && (!resp.err || (err_issue && err_last));
  assign flight_re    = err_issue;
  assign flight_raddr = flight_rd_q[FlightW-1:0] + FlightW'(err_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_rd_q   <= '0;
      err_beat_q    <= '0;
      err_pending_q <= 1'b0;
      err_tenant_q  <= '0;
    end else begin
      if (resp_pop) begin
        flight_rd_q <= flight_rd_q + fptr_t'(resp.beats);
      end
      if (err_issue) begin
        err_beat_q <= err_last ? '0 : err_beat_q + 5'd1;
      end
      err_pending_q <= err_issue;
      err_tenant_q  <= resp.tenant;
    end
  end

  assign resp_valid_o    = resp_valid;
  assign resp_tenant_o   = resp.tenant;
  assign resp_ok_valid_o = resp_valid && !resp.err;
  assign resp_ok_beats_o = resp.beats;
  assign resp_pop_o      = resp_pop;
  assign fail_issue_o    = err_issue;
  assign fail_push       = err_pending_q;

  // MARKERS
  imd_fifo #(
      .data_t(piece_end_t),
      .Depth (MarkDepth)
  ) u_mark_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mark_valid_i),
      .in_ready_o (mark_ready_o),
      .in_data_i  (mark_i),
      .out_valid_o(pend_valid_o),
      .out_ready_i(pend_ready_i),
      .out_data_o (pend_o),
      .count_o    (mark_count_o)
  );

  // DROPPED REPORTS
  // Discards and failed bursts each queue their record indexes and share the
  // drop port round robin.
  localparam int unsigned SrcDisc = 0;
  localparam int unsigned SrcFail = 1;

  logic      [1:0] src_valid;
  logic      [1:0] src_pop;
  rpt_drop_t       src_drop   [2];
  logic            disc_ready;
  rpt_drop_t       disc_in;
  rpt_drop_t       fail_in;

  assign disc_in = '{tenant: disc_drop_tenant_i, rec: disc_drop_rec_i, fail: 1'b0};
  assign fail_in = '{tenant: err_tenant_q, rec: flight_rdata, fail: 1'b1};

  imd_fifo #(
      .data_t(rpt_drop_t),
      .Depth (DropDepth)
  ) u_disc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (disc_drop_valid_i),
      .in_ready_o (disc_ready),
      .in_data_i  (disc_in),
      .out_valid_o(src_valid[SrcDisc]),
      .out_ready_i(src_pop[SrcDisc]),
      .out_data_o (src_drop[SrcDisc]),
      .count_o    (disc_drop_count_o)
  );

  imd_fifo #(
      .data_t(rpt_drop_t),
      .Depth (DropDepth)
  ) u_fail_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fail_push),
      .in_ready_o (fail_ready),
      .in_data_i  (fail_in),
      .out_valid_o(src_valid[SrcFail]),
      .out_ready_i(src_pop[SrcFail]),
      .out_data_o (src_drop[SrcFail]),
      .count_o    (fail_count)
  );

  logic [1:0] src_gnt;
  logic       src_idx;
  logic       src_any;

  imd_rr_arb #(
      .N(2)
  ) u_src_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (src_valid),
      .accept_i(drop_ready_i),
      .gnt_o   (src_gnt),
      .idx_o   (src_idx),
      .valid_o (src_any)
  );

  assign src_pop      = drop_ready_i ? src_gnt : '0;
  assign drop_valid_o = src_any;
  assign drop_o       = src_drop[src_idx];

  logic unused;
  assign unused = ^{resp_in_ready, resp_count, disc_ready, fail_ready};

  // ASSERTIONS
`ifndef SYNTHESIS
  resp_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_done_valid_i || resp_in_ready);
  disc_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !disc_drop_valid_i || disc_ready);
  fail_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fail_push || fail_ready);
  // The records of a burst are written as its entries are read, before its
  // first W beat leaves, and imd_dma checks that every B follows the last W
  // beat of its burst. Whatever reset a tenant went through, a response then
  // finds the records of its own burst at the read pointer.
  flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resp_valid || (32'(fptr_t'(flight_wr_q - flight_rd_q)) >= 32'(resp.beats)))
  else
    $error(
        "imd_report_drop: response of %0d beats with %0d records in flight",
        resp.beats,
        fptr_t'(flight_wr_q - flight_rd_q)
    );
  flight_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flight_push_i || (32'(fptr_t'(flight_wr_q - flight_rd_q)) < FlightDepth));
  resp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resp_valid || ((resp.beats != '0) && (32'(resp.beats) <= MaxBurst)));
`endif

endmodule
