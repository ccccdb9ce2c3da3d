// Counter block beside its copy with the reset fault of M35, with only the load and read ports free.
module imd_m35_counters
  import imd_pkg::*;
#(
    parameter  int unsigned NumTenants = ImdCfgSmall.NumTenants,
    localparam int unsigned TenantIdxW = clog2_min1(NumTenants)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  load_valid_i,
    input tenant_t               load_tenant_i,
    input logic                  load_ok_i,
    input logic                  rd_en_i,
    input logic [TenantIdxW-1:0] rd_tenant_i,
    input logic                  rd_errs_i,
    input logic [TenantIdxW-1:0] check_row_i
);

  function automatic imd_cfg_t config_of(int unsigned tenants);
    imd_cfg_t cfg = ImdCfgSmall;
    cfg.NumTenants = tenants;
    return cfg;
  endfunction

  localparam imd_cfg_t Cfg = config_of(NumTenants);
  localparam int unsigned CounterW = clog2_min1(RegCntNum);
  localparam logic [CounterW-1:0] Loads = CounterW'(RegCntLoads / 8);
  localparam logic [CounterW-1:0] LoadErrs = CounterW'(RegCntLoadErrs / 8);

  // Only the loads and failed loads are read
  logic [CounterW-1:0] counter;
  logic [ RegCntW-1:0] gold_data;
  logic [ RegCntW-1:0] gate_data;

  assign counter = rd_errs_i ? LoadErrs : Loads;

  imd_counters #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seg_valid_i   (1'b0),
      .seg_tenant_i  ('0),
      .piece_valid_i (1'b0),
      .piece_tenant_i('0),
      .read_valid_i  (1'b0),
      .read_tenant_i ('0),
      .read_count_i  ('0),
      .rpt_valid_i   (1'b0),
      .rpt_tenant_i  ('0),
      .cpl_fire_i    (1'b0),
      .cpl_data_i    ('0),
      .cpl_last_i    (1'b0),
      .tenant_stop_i ('0),
      .load_valid_i  (load_valid_i),
      .load_tenant_i (load_tenant_i),
      .load_ok_i     (load_ok_i),
      .rd_en_i       (rd_en_i),
      .rd_tenant_i   (rd_tenant_i),
      .rd_counter_i  (counter),
      .rd_data_o     (gold_data)
  );

  imd_counters_gate #(
      .Cfg(Cfg)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .seg_valid_i   (1'b0),
      .seg_tenant_i  ('0),
      .piece_valid_i (1'b0),
      .piece_tenant_i('0),
      .read_valid_i  (1'b0),
      .read_tenant_i ('0),
      .read_count_i  ('0),
      .rpt_valid_i   (1'b0),
      .rpt_tenant_i  ('0),
      .cpl_fire_i    (1'b0),
      .cpl_data_i    ('0),
      .cpl_last_i    (1'b0),
      .tenant_stop_i ('0),
      .load_valid_i  (load_valid_i),
      .load_tenant_i (load_tenant_i),
      .load_ok_i     (load_ok_i),
      .rd_en_i       (rd_en_i),
      .rd_tenant_i   (rd_tenant_i),
      .rd_counter_i  (counter),
      .rd_data_o     (gate_data)
  );

  // RESET IN THE FIRST CYCLE
  logic first = 1'b1;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
  end

  // LOAD INPUT STAGE
  // The gate block offers the load bank one zero update of row 0 from reset.
  logic phantom_in;

  assign phantom_in = u_gate.load_valid_q && !u_gold.load_valid_q && (u_gate.load_row_q == '0)
                   && (u_gate.load_amount_q == '0) && !u_gold.u_load_bank.a_valid_q
                   && !u_gate.u_load_bank.a_valid_q && (u_gold.u_load_bank.a_row_q == '0)
                   && (u_gold.u_load_bank.a_amount_q == '0) && (u_gold.u_load_bank.live_q == '0)
                   && (u_gate.u_load_bank.live_q == '0) && !u_gold.u_load_bank.last_valid_q
                   && !u_gate.u_load_bank.last_valid_q && (u_gold.u_load_bank.last_row_q == '0)
                   && (u_gold.u_load_bank.last_sum_q == '0);

  always_comb begin
    if (first) begin
      assume (!rst_ni);
    end

    if ((u_check.rd_row_q == '0) || (u_check.rd_row_q == check_row_i)) begin
      assert (gold_data == gate_data);
    end
    assert (u_gold.load_row_q == u_gate.load_row_q);
    assert (u_gold.load_amount_q == u_gate.load_amount_q);
    assert ((u_gold.load_valid_q == u_gate.load_valid_q) || phantom_in);

    // The first segment counter is read after reset and never counts here
    assert (u_gold.rd_counter_q == u_gate.rd_counter_q);
    assert ((u_gold.rd_counter_q == '0) || (u_gold.rd_counter_q == Loads)
            || (u_gold.rd_counter_q == LoadErrs));
    assert (!u_gold.simple_valid_q[0] && !u_gate.simple_valid_q[0]);
    assert (!u_gold.g_simple[0].u_bank.a_valid_q && !u_gate.g_simple[0].u_bank.a_valid_q);
    assert ((u_gold.g_simple[0].u_bank.live_q == '0) && (u_gate.g_simple[0].u_bank.live_q == '0));
    assert (!u_gold.g_simple[0].u_bank.rd_live_q && !u_gate.g_simple[0].u_bank.rd_live_q);
  end

  // LOAD BANK
  imd_bank_pair_check #(
      .NumRows  (NumTenants),
      .NumFields(2),
      .CountW   (RegCntW),
      .AmountW  (16)
  ) u_check (
      .clk_i           (clk_i),
      .rd_en_i         (rd_en_i),
      .rd_row_i        (rd_tenant_i),
      .check_row       (check_row_i),
      .gold_a_valid    (u_gold.u_load_bank.a_valid_q),
      .gold_a_row      (u_gold.u_load_bank.a_row_q),
      .gold_a_amount   (u_gold.u_load_bank.a_amount_q),
      .gold_a_live     (u_gold.u_load_bank.a_live_q),
      .gold_upd_rdata  (u_gold.u_load_bank.upd_rdata),
      .gold_last_valid (u_gold.u_load_bank.last_valid_q),
      .gold_last_row   (u_gold.u_load_bank.last_row_q),
      .gold_last_sum   (u_gold.u_load_bank.last_sum_q),
      .gold_live       (u_gold.u_load_bank.live_q),
      .gold_upd_mem    (u_gold.u_load_bank.u_update_copy.g_flops.mem_q),
      .gold_read_mem   (u_gold.u_load_bank.u_read_copy.g_flops.mem_q),
      .gold_rd_live    (u_gold.u_load_bank.rd_live_q),
      .gold_read_rdata (u_gold.u_load_bank.read_rdata),
      .gold_rd_data    (u_gold.load_data),
      .gate_a_valid    (u_gate.u_load_bank.a_valid_q),
      .gate_a_row      (u_gate.u_load_bank.a_row_q),
      .gate_a_amount   (u_gate.u_load_bank.a_amount_q),
      .gate_a_live     (u_gate.u_load_bank.a_live_q),
      .gate_upd_rdata  (u_gate.u_load_bank.upd_rdata),
      .gate_last_valid (u_gate.u_load_bank.last_valid_q),
      .gate_last_row   (u_gate.u_load_bank.last_row_q),
      .gate_last_sum   (u_gate.u_load_bank.last_sum_q),
      .gate_live       (u_gate.u_load_bank.live_q),
      .gate_upd_mem    (u_gate.u_load_bank.u_update_copy.g_flops.mem_q),
      .gate_read_mem   (u_gate.u_load_bank.u_read_copy.g_flops.mem_q),
      .gate_rd_live    (u_gate.u_load_bank.rd_live_q),
      .gate_read_rdata (u_gate.u_load_bank.read_rdata),
      .gate_rd_data    (u_gate.load_data)
  );

endmodule
