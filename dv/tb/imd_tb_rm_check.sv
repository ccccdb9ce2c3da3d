// Region bound checker, bound to the ports of imd_rulemem.
module imd_tb_rm_check
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfgFull
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input rm_req_t                req_i [Cfg.NumLanes][CandPerLane],
  input logic [CandPerLane-1:0] gnt_o [Cfg.NumLanes],
  input rm_rsp_t                rsp_o [Cfg.NumLanes]
);
  localparam int unsigned Lanes = Cfg.NumLanes;
  localparam int unsigned RmLines = Cfg.NumBanks * 512;

  // A grant in cycle t+2 belongs to the offer of cycle t, and the response
  // follows three cycles after the grant.
  rm_req_t offer_d1 [Lanes][CandPerLane];
  rm_req_t offer_d2 [Lanes][CandPerLane];
  logic    expect_vld [Lanes][3];
  ctx_t    expect_ctx [Lanes][3];
  logic    expect_err [Lanes][3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int c = 0; c < CandPerLane; c++) begin
          offer_d1[l][c] <= '0;
          offer_d2[l][c] <= '0;
        end
        for (int s = 0; s < 3; s++) expect_vld[l][s] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        automatic int grants = 0;
        automatic logic grant_vld = 1'b0;
        automatic ctx_t grant_ctx = '0;
        automatic logic grant_err = 1'b0;

        // GRANTS
        for (int c = 0; c < CandPerLane; c++) begin
          offer_d1[l][c] <= req_i[l][c];
          offer_d2[l][c] <= offer_d1[l][c];
          if (gnt_o[l][c]) begin
            automatic rm_req_t r = offer_d2[l][c];
            automatic int abs_line = int'(r.base) + int'(r.line);
            automatic logic reads = (r.line < r.limit) && (abs_line < RmLines) && (abs_line < (1 << LineW));
            grants++;
            if (!r.valid) imd_tb_pkg::tb_error($sformatf("rule memory: lane %0d candidate %0d granted without an offer", l, c));
            grant_vld = 1'b1;
            grant_ctx = r.ctx;
            grant_err = !reads;
            imd_tb_pkg::rm_grants++;
            if (reads) imd_tb_pkg::rm_reads[r.tenant]++;
            if (reads) imd_tb_pkg::rm_ctx_reads[r.tenant][16*l+int'(r.ctx)]++;
            if (reads && !imd_tb_pkg::region_holds(int'(r.tenant), abs_line))
              imd_tb_pkg::tb_error($sformatf(
                  "rule memory: tenant %0d reads line %0d (base %0d, line %0d, limit %0d) outside its loaded regions",
                  r.tenant, abs_line, r.base, r.line, r.limit));
          end
        end
        if (grants > 1) imd_tb_pkg::tb_error($sformatf("rule memory: %0d grants to lane %0d in one cycle", grants, l));

        // RESPONSES
        expect_vld[l][0] <= grant_vld;
        expect_ctx[l][0] <= grant_ctx;
        expect_err[l][0] <= grant_err;
        for (int s = 1; s < 3; s++) begin
          expect_vld[l][s] <= expect_vld[l][s-1];
          expect_ctx[l][s] <= expect_ctx[l][s-1];
          expect_err[l][s] <= expect_err[l][s-1];
        end
        if (expect_vld[l][2]) begin
          if (!rsp_o[l].valid || rsp_o[l].ctx != expect_ctx[l][2] || rsp_o[l].err != expect_err[l][2])
            imd_tb_pkg::tb_error($sformatf(
                "rule memory: lane %0d expected a response for context %0d with err %0d, seen valid %0d context %0d err %0d",
                l, expect_ctx[l][2], expect_err[l][2], rsp_o[l].valid, rsp_o[l].ctx, rsp_o[l].err));
        end else if (rsp_o[l].valid) begin
          imd_tb_pkg::tb_error($sformatf("rule memory: lane %0d response without a grant", l));
        end
      end
    end
  end
endmodule
