// Report offers of the lanes and takes of the report path, kept per cycle for top_tenant_reset_offers.
module imd_tb_offer_probe
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfgFull
) (
  input logic                      clk_i,
  input logic                      rpt_valid_i [Cfg.NumLanes],
  input lane_rpt_t                 rpt_i       [Cfg.NumLanes],
  input logic                      rpt_take_i  [Cfg.NumLanes],
  input logic [Cfg.NumTenants-1:0] rebase_i
);
  import imd_tb_tests_pkg::*;

  logic      offer_vld_q [Cfg.NumLanes];
  lane_rpt_t offer_q     [Cfg.NumLanes];

  // The history is written with the values of the cycle that ends at the
  // edge, under the number the AXI slave gives that cycle.
  always_ff @(posedge clk_i) begin
    automatic int slot;
    probe_cycle++;
    slot = int'(probe_cycle % ProbeDepth);
    if (probe_on) begin
      for (int t = 0; t < Cfg.NumTenants; t++) begin
        probe_offers[slot][t] = '0;
        probe_takes[slot][t] = '0;
      end
      for (int l = 0; l < Cfg.NumLanes; l++) begin
        if (rpt_valid_i[l] === 1'b1 && rpt_i[l].kind == RptEntry && int'(rpt_i[l].tenant) < Cfg.NumTenants)
          probe_offers[slot][rpt_i[l].tenant][l] = 1'b1;

        // A take names the offer of the cycle before
        if (rpt_take_i[l] === 1'b1) begin
          if (!offer_vld_q[l]) probe_stray_takes++;
          else if (offer_q[l].kind == RptEntry && int'(offer_q[l].tenant) < Cfg.NumTenants)
            probe_takes[slot][offer_q[l].tenant][l] = 1'b1;
        end
      end
      probe_rebase[slot] = 64'(rebase_i);
      for (int t = 0; t < Cfg.NumTenants; t++) if (probe_offers[slot][t] != 0) probe_offer_cycles[t]++;
    end
    for (int l = 0; l < Cfg.NumLanes; l++) begin
      offer_vld_q[l] <= rpt_valid_i[l] === 1'b1;
      offer_q[l]     <= rpt_i[l];
    end
  end
endmodule

bind imd_top imd_tb_offer_probe #(
  .Cfg(Cfg)
) u_tb_offer_probe (
  .clk_i      (clk_i),
  .rpt_valid_i(rpt_valid),
  .rpt_i      (rpt),
  .rpt_take_i (rpt_take),
  .rebase_i   (u_report.rebase_q)
);
