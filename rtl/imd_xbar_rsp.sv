// Rule-memory response crossbar, half outputs to lanes in two registered stages.
module imd_xbar_rsp
  import imd_pkg::*;
#(
    parameter  imd_cfg_t    Cfg       = ImdCfgFull,
    localparam int unsigned NumLanes  = Cfg.NumLanes,
    localparam int unsigned NumHalves = 2 * Cfg.NumBanks,
    localparam int unsigned HalfW     = $clog2(NumHalves)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic    [NumLanes-1:0] tag_valid_i,             // granted in the last ARB cycle
    input  ctx_t                   tag_ctx_i  [ NumLanes],
    input  logic    [NumLanes-1:0] tag_err_i,
    input  logic    [   HalfW-1:0] tag_half_i [ NumLanes],
    input  logic    [LineBits-1:0] rdata_i    [NumHalves],
    output rm_rsp_t                rsp_o      [ NumLanes]
);

  typedef logic [NumHalves-1:0] halves_t;

  // MEM: TAG AND HALF SELECT
  logic    [NumLanes-1:0] mem_valid_q;
  logic    [NumLanes-1:0] mem_err_q;
  ctx_t                   mem_ctx_q   [NumLanes];
  halves_t                mem_sel_q   [NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= '0;
    end else begin
      mem_valid_q <= tag_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mem_err_q <= tag_err_i;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      mem_ctx_q[l] <= tag_ctx_i[l];
      mem_sel_q[l] <= '0;
      // an out-of-region response selects no half and returns zero data
      if (tag_valid_i[l] && !tag_err_i[l]) begin
        mem_sel_q[l][tag_half_i[l]] <= 1'b1;
      end
    end
  end

  // RSP1: HALF TO LANE MUX
  logic [LineBits-1:0] rsp1_data[NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rsp1_data[l] = '0;
      for (int unsigned h = 0; h < NumHalves; h++) begin
        rsp1_data[l] = rsp1_data[l] | (rdata_i[h] & {LineBits{mem_sel_q[l][h]}});
      end
    end
  end

  // RSP1 AND RSP2 REGISTERS
  logic [NumLanes-1:0] rsp1_valid_q;
  logic [NumLanes-1:0] rsp1_err_q;
  ctx_t                rsp1_ctx_q   [NumLanes];
  logic [LineBits-1:0] rsp1_data_q  [NumLanes];
  logic [NumLanes-1:0] rsp2_valid_q;
  logic [NumLanes-1:0] rsp2_err_q;
  ctx_t                rsp2_ctx_q   [NumLanes];
  logic [LineBits-1:0] rsp2_data_q  [NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp1_valid_q <= '0;
      rsp2_valid_q <= '0;
    end else begin
      rsp1_valid_q <= mem_valid_q;
      rsp2_valid_q <= rsp1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp1_err_q <= mem_err_q;
    rsp2_err_q <= rsp1_err_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rsp1_ctx_q[l]  <= mem_ctx_q[l];
      rsp1_data_q[l] <= rsp1_data[l];
      rsp2_ctx_q[l]  <= rsp1_ctx_q[l];
      rsp2_data_q[l] <= rsp1_data_q[l];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rsp_o[l].valid = rsp2_valid_q[l];
      rsp_o[l].ctx   = rsp2_ctx_q[l];
      rsp_o[l].err   = rsp2_err_q[l];
      rsp_o[l].data  = rsp2_data_q[l];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumLanes-1:0] sel_bad;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      sel_bad[l] = ((mem_sel_q[l] & (mem_sel_q[l] - 1'b1)) != '0)
          || ((mem_sel_q[l] != '0) && !(mem_valid_q[l] && !mem_err_q[l]));
    end
  end

  one_half_per_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_bad == '0);
`endif

endmodule
