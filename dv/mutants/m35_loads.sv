// Counter block with only its image-load port and the load counters read, for the proof of M35.
module imd_m35_loads
  import imd_pkg::*;
#(
    parameter  int unsigned NumTenants = ImdCfgSmall.NumTenants,
    localparam int unsigned TenantIdxW = clog2_min1(NumTenants)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_valid_i,
    input  tenant_t               load_tenant_i,
    input  logic                  load_ok_i,
    input  logic                  rd_en_i,
    input  logic [TenantIdxW-1:0] rd_tenant_i,
    input  logic                  rd_errs_i,
    output logic [   RegCntW-1:0] rd_data_o
);

  function automatic imd_cfg_t config_of(int unsigned tenants);
    imd_cfg_t cfg = ImdCfgSmall;
    cfg.NumTenants = tenants;
    return cfg;
  endfunction

  localparam imd_cfg_t Cfg = config_of(NumTenants);
  localparam int unsigned CounterW = clog2_min1(RegCntNum);

  // Only the loads and failed loads are read
  logic [CounterW-1:0] counter;

  assign counter = rd_errs_i ? CounterW'(RegCntLoadErrs / 8) : CounterW'(RegCntLoads / 8);

  imd_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_valid_i  (1'b0),
      .seg_tenant_i ('0),
      .piece_valid_i(1'b0),
      .piece_tenant_i('0),
      .read_valid_i (1'b0),
      .read_tenant_i('0),
      .read_count_i ('0),
      .rpt_valid_i  (1'b0),
      .rpt_tenant_i ('0),
      .cpl_fire_i   (1'b0),
      .cpl_data_i   ('0),
      .cpl_last_i   (1'b0),
      .tenant_stop_i('0),
      .load_valid_i (load_valid_i),
      .load_tenant_i(load_tenant_i),
      .load_ok_i    (load_ok_i),
      .rd_en_i      (rd_en_i),
      .rd_tenant_i  (rd_tenant_i),
      .rd_counter_i (counter),
      .rd_data_o    (rd_data_o)
  );

endmodule
