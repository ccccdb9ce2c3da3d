// Piece-end ports of a lane: final states, read charges and context release.
module imd_lane_end
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    localparam int unsigned NumCtx = Cfg.NumCtx
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0] start_i,  // piece dispatched
    input logic [NumCtx-1:0] read_i,  // line returned for the context
    input logic [NumCtx-1:0] ending_i,
    input logic [NumCtx-1:0] scanning_i,
    input logic [NumCtx-1:0] final_i,  // piece carries the segment's final state
    input logic [NumCtx-1:0] marker_done_i,
    input logic [NumCtx-1:0] released_i,
    input logic [NumCtx-1:0] fetch_idle_i,
    input tenant_t tenant_i[NumCtx],
    input rec_t rec_i[NumCtx],
    input flow_t flow_i[NumCtx],
    input line_t st_line_i[NumCtx],
    input logic [PosW-1:0] st_pos_i[NumCtx],
    input logic [DepthW-1:0] st_depth_i[NumCtx],
    input status_e status_i[NumCtx],
    output logic [NumCtx-1:0] freed_o,  // final charge taken, context free
    output logic fstate_valid_o,
    output fstate_t fstate_o,
    input logic fstate_ready_i,
    output logic charge_valid_o,
    output charge_t charge_o,
    input logic charge_ready_i
);

  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned ReadsW = 9;
  // A context charges every 32 reads, so that the deficits and read counters
  // trail the grants by little. At full load the 16 lanes then offer about one
  // charge every two cycles, against one per cycle taken by the scheduler.
  localparam int unsigned ChargeEvery = 32;

  logic    [ ReadsW-1:0] reads_q    [NumCtx];  // reads not yet charged
  logic    [ NumCtx-1:0] fs_done_q;

  // FINAL STATE
  logic                  fs_valid_q;
  fstate_t               fs_q;
  ctx_t                  fs_ctx_q;
  logic    [ NumCtx-1:0] fs_req;
  logic    [ NumCtx-1:0] fs_gnt;
  logic    [CtxIdxW-1:0] fs_idx;
  logic                  fs_any;
  logic                  fs_load;

  assign fs_req  = ending_i & final_i & ~fs_done_q;
  assign fs_load = !fs_valid_q || fstate_ready_i;

  imd_rr_arb #(
      .N(NumCtx)
  ) u_fs_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (fs_req),
      .accept_i(fs_load),
      .gnt_o   (fs_gnt),
      .idx_o   (fs_idx),
      .valid_o (fs_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_valid_q <= 1'b0;
      fs_q       <= '0;
      fs_ctx_q   <= '0;
    end else if (fs_load) begin
      fs_valid_q       <= fs_any;
      fs_ctx_q         <= ctx_t'(fs_idx);
      fs_q.tenant      <= tenant_i[fs_idx];
      fs_q.rec         <= rec_i[fs_idx];
      fs_q.flow        <= flow_i[fs_idx];
      fs_q.state.line  <= st_line_i[fs_idx];
      fs_q.state.pos   <= st_pos_i[fs_idx];
      fs_q.state.depth <= st_depth_i[fs_idx];
      fs_q.ok          <= (status_i[fs_idx] == StOk);
    end
  end

  assign fstate_valid_o = fs_valid_q;
  assign fstate_o       = fs_q;

  // CHARGES
  // The final charge waits for the marker, the final state and every block
  // release, so the scheduler never sees a context free before its piece ends.
  logic                  chg_valid_q;
  charge_t               chg_q;
  ctx_t                  chg_ctx_q;
  logic    [ NumCtx-1:0] chg_req;
  logic    [ NumCtx-1:0] chg_final;
  logic    [ NumCtx-1:0] chg_gnt;
  logic    [CtxIdxW-1:0] chg_idx;
  logic                  chg_any;
  logic                  chg_load;
  logic    [ NumCtx-1:0] in_reg;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      in_reg[c] = chg_valid_q && (32'(chg_ctx_q) == c);
      chg_final[c] = ending_i[c] && marker_done_i[c] && (fs_done_q[c] || !final_i[c]) &&
          !(fs_valid_q && (32'(fs_ctx_q) == c)) && released_i[c] && fetch_idle_i[c] && !in_reg[c];
      chg_req[c] = chg_final[c] ||
          (scanning_i[c] && (32'(reads_q[c]) >= ChargeEvery) && !in_reg[c]);
      freed_o[c] = chg_valid_q && charge_ready_i && chg_q.ctx_free && in_reg[c];
    end
  end

  assign chg_load = !chg_valid_q || charge_ready_i;

  imd_rr_arb #(
      .N(NumCtx)
  ) u_chg_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (chg_req),
      .accept_i(chg_load),
      .gnt_o   (chg_gnt),
      .idx_o   (chg_idx),
      .valid_o (chg_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chg_valid_q <= 1'b0;
      chg_q       <= '0;
      chg_ctx_q   <= '0;
    end else if (chg_load) begin
      chg_valid_q    <= chg_any;
      chg_ctx_q      <= ctx_t'(chg_idx);
      chg_q.tenant   <= tenant_i[chg_idx];
      chg_q.reads    <= reads_q[chg_idx];
      chg_q.ctx_free <= chg_final[chg_idx];
    end
  end

  assign charge_valid_o = chg_valid_q;
  assign charge_o       = chg_q;

  // READ COUNTS
  logic [ReadsW-1:0] charged[NumCtx];

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      charged[c] = (chg_load && chg_any && chg_gnt[c]) ? reads_q[c] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_done_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        reads_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (start_i[c]) begin
          reads_q[c]   <= '0;
          fs_done_q[c] <= 1'b0;
        end else begin
          reads_q[c] <= reads_q[c] + ReadsW'(read_i[c]) - charged[c];
          if (fs_load && fs_any && fs_gnt[c]) begin
            fs_done_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  fstate_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fstate_valid_o && !fstate_ready_i |=> fstate_valid_o && $stable(
      fstate_o
  ));

  charge_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    charge_valid_o && !charge_ready_i |=> charge_valid_o && $stable(
      charge_o
  ));

  // a charge before the end of a piece carries a full period of reads
  charge_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    charge_valid_o && !charge_o.ctx_free |-> 32'(charge_o.reads) >= ChargeEvery);

  for (genvar c = 0; c < NumCtx; c++) begin : g_reads
    reads_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_i[c] |-> reads_q[c] != '1);
  end

  start_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start_i & (ending_i | scanning_i)) == '0);
`endif

endmodule
