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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pend_q || (32'(wait_q) <= WaitMax + 1))
  else $error("imd_rulemem: load write waited %0d cycles", wait_q);
  write_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pend_q && (32'(wait_q) == WaitMax + 1)) || wr_go);
  // The crossbar's grant bound needs two holds at least five cycles apart
  logic [2:0] hold_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_gap_q <= 3'd5;
    end else if (hold != '0) begin
      hold_gap_q <= 3'd1;
    end else if (hold_gap_q < 3'd5) begin
      hold_gap_q <= hold_gap_q + 1'b1;
    end
  end

  hold_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold == '0) || (hold_gap_q >= 3'd5));
  write_in_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_take || (32'(wr_i.line) < MemLines))
  else $error("imd_rulemem: load write to line %0d past the memory", wr_i.line);
`ifndef FORMAL
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid_i && !wr_ready_o) |=> $stable(
      wr_i
  ) || !wr_valid_i);
`endif

  // RESPONSE SCOREBOARD
  // Context and region verdict of every offered candidate, carried to its
  // grant two cycles later and then to the response three cycles after that.
  // Every grant must give exactly one response on its own lane with its own
  // context.
  localparam int unsigned GrantLag = 2;
  localparam int unsigned RspLag = 3;

  ctx_t                   offer_ctx_q [GrantLag] [NumLanes] [CandPerLane];
  logic [CandPerLane-1:0] offer_err_q [GrantLag] [NumLanes];
  logic [     RspLag-1:0] exp_valid_q [NumLanes];
  logic [     RspLag-1:0] exp_err_q   [NumLanes];
  ctx_t                   exp_ctx_q   [NumLanes] [  RspLag];
  ctx_t                   grant_ctx   [NumLanes];
  logic [   NumLanes-1:0] grant_err;
  logic [   NumLanes-1:0] rsp_matches;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < CandPerLane; c++) begin
        offer_ctx_q[0][l][c] <= req_i[l][c].ctx;
        offer_err_q[0][l][c] <= !((req_i[l][c].line < req_i[l][c].limit)
            && (32'(req_i[l][c].base) + 32'(req_i[l][c].line) < MemLines));
        offer_ctx_q[1][l][c] <= offer_ctx_q[0][l][c];
      end
      offer_err_q[1][l] <= offer_err_q[0][l];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      grant_ctx[l] = '0;
      grant_err[l] = 1'b0;
      for (int unsigned c = 0; c < CandPerLane; c++) begin
        if (gnt_o[l][c]) begin
          grant_ctx[l] = grant_ctx[l] | offer_ctx_q[1][l][c];
          grant_err[l] = grant_err[l] | offer_err_q[1][l][c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        exp_valid_q[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        exp_valid_q[l] <= {exp_valid_q[l][RspLag-2:0], gnt_o[l] != '0};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      exp_err_q[l] <= {exp_err_q[l][RspLag-2:0], grant_err[l]};
      exp_ctx_q[l][0] <= grant_ctx[l];
      for (int unsigned s = 1; s < RspLag; s++) begin
        exp_ctx_q[l][s] <= exp_ctx_q[l][s-1];
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rsp_matches[l] = (rsp_o[l].valid == exp_valid_q[l][RspLag-1])
          && (!rsp_o[l].valid
              || ((rsp_o[l].ctx == exp_ctx_q[l][RspLag-1])
                  && (rsp_o[l].err == exp_err_q[l][RspLag-1])));
    end
  end

  one_response_per_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_matches == '1)
  else $error("imd_rulemem: response does not match its grant (lanes %b)", ~rsp_matches);
`endif

endmodule
