// Rule memory at the reduced configuration, for layout.
module imd_rulemem_small
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  rm_req_t                req_i      [Cfg.NumLanes][CandPerLane],
    output logic [CandPerLane-1:0] gnt_o      [Cfg.NumLanes],
    output rm_rsp_t                rsp_o      [Cfg.NumLanes],
    input  logic                   wr_valid_i,
    input  rm_wr_t                 wr_i,
    output logic                   wr_ready_o
);

  imd_rulemem #(
      .Cfg(Cfg)
  ) u_rulemem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .gnt_o(gnt_o),
      .rsp_o(rsp_o),
      .wr_valid_i(wr_valid_i),
      .wr_i(wr_i),
      .wr_ready_o(wr_ready_o)
  );

endmodule
