// Bank pin monitor, bound into every imd_bank of the rule-memory bench.
module rm_bank_mon
  import imd_pkg::*;
#(
    parameter imd_cfg_t    Cfg     = ImdCfgFull,
    parameter int unsigned BankIdx = 0
) (
    input logic       clk_i,
    input logic [1:0] ram_req,
    input logic [1:0] ram_we,
    input logic [7:0] ram_addr[2]
);

  always @(negedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      if (ram_req[s] === 1'b1) begin
        rm_tb_pkg::ram_access_t a;
        a.cycle = rm_tb_pkg::now;
        a.half  = s * int'(Cfg.NumBanks) + int'(BankIdx);
        a.row   = int'(ram_addr[s]);
        a.we    = ram_we[s];
        rm_tb_pkg::ram_log.push_back(a);
      end
    end
  end

endmodule

bind imd_bank rm_bank_mon #(
    .Cfg    (Cfg),
    .BankIdx(BankIdx)
) u_rm_bank_mon (
    .clk_i   (clk_i),
    .ram_req (ram_req),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);
