// Per-record count of queued reports dropped by the report path.
module imd_cpl_drop
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    localparam int unsigned RIdxW = clog2_min1(Cfg.NumRecords)
) (
    input logic clk_i,
    input logic rst_ni,
    // dropped reports from the report path
    input logic drop_valid_i,
    input rpt_drop_t drop_i,
    output logic drop_ready_o,
    // applied, back to the report path's acknowledged count
    output logic done_valid_o,
    output rpt_drop_t done_o,
    // read and clear at the emission, count one cycle later
    input logic fetch_i,
    input logic [RIdxW-1:0] fetch_rec_i,
    output count_t count_o
);

  localparam int unsigned InDepth = 2;

  typedef logic [RIdxW-1:0] ridx_t;

  // INPUT
  // Nothing is taken in the cycles of reset.
  logic                              live_q;
  logic                              in_ready;
  logic                              in_valid;
  rpt_drop_t                         in_drop;
  logic                              in_pop;
  logic      [$clog2(InDepth+1)-1:0] in_count;

  imd_fifo #(
      .data_t(rpt_drop_t),
      .Depth (InDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_valid_i && live_q),
      .in_ready_o (in_ready),
      .in_data_i  (drop_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_pop),
      .out_data_o (in_drop),
      .count_o    (in_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign drop_ready_o = in_ready && live_q;

  // The emission's read and clear goes first, an increment waits a cycle.
  assign in_pop = in_valid && !fetch_i;

  // STAGE A, table read
  logic      a_valid;
  ridx_t     a_rec;
  logic      b_valid_q;
  logic      b_fetch_q;
  ridx_t     b_rec_q;
  rpt_drop_t b_drop_q;

  assign a_valid = fetch_i || in_pop;
  assign a_rec   = fetch_i ? fetch_rec_i : ridx_t'(in_drop.rec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_fetch_q <= 1'b0;
      b_rec_q   <= '0;
      b_drop_q  <= '0;
    end else begin
      b_valid_q <= a_valid;
      b_fetch_q <= fetch_i;
      if (a_valid) begin
        b_rec_q  <= a_rec;
        b_drop_q <= in_drop;
      end
    end
  end

  // STAGE B, count update
  // A read in the cycle of a write to the same entry returns the old count,
  // so the last write is kept one cycle and forwarded.
  logic   we;
  count_t wdata;
  count_t rdata;
  count_t cur;
  logic   fwd_q;
  ridx_t  fwd_rec_q;
  count_t fwd_data_q;

  imd_ram_1r1w #(
      .Depth(Cfg.NumRecords),
      .Width($bits(count_t))
  ) u_count_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(b_rec_q),
      .wdata_i(wdata),
      .re_i   (a_valid),
      .raddr_i(a_rec),
      .rdata_o(rdata)
  );

  assign cur   = (fwd_q && (fwd_rec_q == b_rec_q)) ? fwd_data_q : rdata;
  assign we    = b_valid_q;
  assign wdata = b_fetch_q ? '0 : cur + count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q      <= 1'b0;
      fwd_rec_q  <= '0;
      fwd_data_q <= '0;
    end else begin
      fwd_q <= we;
      if (we) begin
        fwd_rec_q  <= b_rec_q;
        fwd_data_q <= wdata;
      end
    end
  end

  assign count_o      = cur;
  assign done_valid_o = b_valid_q && !b_fetch_q;
  assign done_o       = b_drop_q;

  logic unused;
  assign unused = ^in_count;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q && !b_fetch_q |-> cur != '1)
  else $error("imd_cpl_drop: drop count of record %0d overflows", b_rec_q);
`endif

endmodule
