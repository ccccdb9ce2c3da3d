// Region bound checker on the flat ports of the rule-memory netlist.
module imd_gls_rm_check
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgSmall
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic [Cfg.NumLanes*CandPerLane*$bits(rm_req_t)-1:0] req_i,
    input logic [          Cfg.NumLanes*CandPerLane-1:0] gnt_o,
    input logic [      Cfg.NumLanes*$bits(rm_rsp_t)-1:0] rsp_o
);
  localparam int unsigned Lanes = Cfg.NumLanes;
  localparam int unsigned ReqW = $bits(rm_req_t);
  localparam int unsigned RspW = $bits(rm_rsp_t);

  rm_req_t                req      [Lanes][CandPerLane];
  logic [CandPerLane-1:0] gnt      [Lanes];
  rm_rsp_t                rsp      [Lanes];

  // The netlist packs an unpacked array port with element 0 at the top.
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    for (genvar c = 0; c < CandPerLane; c++) begin : g_cand
      assign req[l][c] = req_i[(Lanes*CandPerLane-1-(l*CandPerLane+c))*ReqW+:ReqW];
    end
    assign gnt[l] = gnt_o[(Lanes-1-l)*CandPerLane+:CandPerLane];
    assign rsp[l] = rsp_o[(Lanes-1-l)*RspW+:RspW];
  end

  imd_tb_rm_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req),
      .gnt_o (gnt),
      .rsp_o (rsp)
  );
endmodule

bind imd_rulemem imd_gls_rm_check u_gls_rm_check (.*);
