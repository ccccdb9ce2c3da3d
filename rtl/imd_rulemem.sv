// Rule memory: banked line store, request crossbar, response crossbar and the load write port.
module imd_rulemem
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  rm_req_t                   req_i     [Cfg.NumLanes][CandPerLane],
    output logic    [CandPerLane-1:0] gnt_o     [Cfg.NumLanes],
    output rm_rsp_t                   rsp_o     [Cfg.NumLanes],
    input  logic                      wr_valid_i,
    input  rm_wr_t                    wr_i,
    output logic                      wr_ready_o
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumBanks = Cfg.NumBanks;
  localparam int unsigned NumHalves = 2 * NumBanks;
  localparam int unsigned HalfW = $clog2(NumHalves);
  localparam int unsigned RowW = 8;
  localparam int unsigned MemLines = NumHalves << RowW;
  localparam int unsigned WaitMax = 16;  // cycles a load write waits before it holds its half
  localparam int unsigned WaitW = $clog2(WaitMax + 2);

  // REQUEST CROSSBAR
  logic [NumHalves-1:0] hold;
  logic [NumHalves-1:0] rd;
  logic [     RowW-1:0] rd_row    [NumHalves];
  logic [ NumLanes-1:0] tag_valid;
  logic [ NumLanes-1:0] tag_err;
  ctx_t                 tag_ctx   [ NumLanes];
  logic [    HalfW-1:0] tag_half  [ NumLanes];

  imd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .hold_i     (hold),
      .gnt_o      (gnt_o),
      .rd_o       (rd),
      .row_o      (rd_row),
      .tag_valid_o(tag_valid),
      .tag_ctx_o  (tag_ctx),
      .tag_err_o  (tag_err),
      .tag_half_o (tag_half)
  );

  // LOAD WRITES
  // One write is buffered. It goes to its half in the first ARB cycle with
  // no read there. After WaitMax cycles it holds the half against the offer
  // of that cycle, whose ARB cycle then has no read on the half. A write
  // taken in cycle a is therefore issued by cycle a+18 and is in the array
  // for reads offered from cycle a+18, and wr_ready_o is low for at most 19
  // cycles after a take.
  logic                 pend_q;
  logic                 issued_q;
  line_t                pend_line_q;
  logic  [LineBits-1:0] pend_data_q;
  logic  [   WaitW-1:0] wait_q;
  logic  [   HalfW-1:0] pend_half;
  logic  [    RowW-1:0] pend_row;
  logic                 wr_take;
  logic                 wr_go;

  assign pend_half  = pend_line_q[HalfW-1:0];
  assign pend_row   = pend_line_q[HalfW+:RowW];
  // the data register must hold through MEM, so no write is taken then
  assign wr_ready_o = !pend_q && !issued_q;
  assign wr_take    = wr_valid_i && wr_ready_o;
  assign wr_go      = pend_q && !rd[pend_half];

  always_comb begin
    hold = '0;
    if (pend_q && (32'(wait_q) == WaitMax)) begin
      hold[pend_half] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= 1'b0;
      issued_q <= 1'b0;
      wait_q   <= '0;
    end else begin
      issued_q <= wr_go;
      if (wr_take) begin
        pend_q <= 1'b1;
        wait_q <= '0;
      end else if (wr_go) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      pend_line_q <= wr_i.line;
      pend_data_q <= wr_i.data;
    end
  end

  // BANKS
  logic [LineBits-1:0] rdata[NumHalves];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [         1:0] bank_rd;
    logic [         1:0] bank_wr;
    logic [    RowW-1:0] bank_row  [2];
    logic [LineBits-1:0] bank_rdata[2];

    // half index {half, bank}
    for (genvar s = 0; s < 2; s++) begin : g_side
      assign bank_rd[s] = rd[s*NumBanks+b];
      assign bank_wr[s] = wr_go && (32'(pend_half) == s * NumBanks + b);
      assign bank_row[s] = rd_row[s*NumBanks+b];
      assign rdata[s*NumBanks+b] = bank_rdata[s];
    end

    imd_bank #(
        .Cfg    (Cfg),
        .BankIdx(b)
    ) u_bank (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .rd_i    (bank_rd),
        .rd_row_i(bank_row),
        .wr_i    (bank_wr),
        .wr_row_i(pend_row),
        .wdata_i (pend_data_q),
        .rdata_o (bank_rdata)
    );
  end

  // RESPONSE CROSSBAR
  imd_xbar_rsp #(
      .Cfg(Cfg)
  ) u_xbar_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tag_valid_i(tag_valid),
      .tag_ctx_i  (tag_ctx),
      .tag_err_i  (tag_err),
      .tag_half_i (tag_half),
      .rdata_i    (rdata),
      .rsp_o      (rsp_o)
  );

  logic unused_line_high;
  assign unused_line_high = ^pend_line_q[LineW-1:HalfW+RowW-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  write_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_q |-> (32'(wait_q) <= WaitMax + 1))
  else $error("imd_rulemem: load write waited %0d cycles", wait_q);
  write_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pend_q && (32'(wait_q) == WaitMax + 1)) |-> wr_go);
  write_in_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take |-> (32'(wr_i.line) < MemLines))
  else $error("imd_rulemem: load write to line %0d past the memory", wr_i.line);
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid_i && !wr_ready_o) |=> $stable(
      wr_i
  ) || !wr_valid_i);
`endif

endmodule
