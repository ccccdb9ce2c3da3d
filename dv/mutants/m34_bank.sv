// Counter bank beside its copy with the reset fault of M34, and the invariant that relates the two.
module imd_m34_bank #(
    parameter  int unsigned NumRows   = 64,
    parameter  int unsigned NumFields = 1,
    parameter  int unsigned CountW    = 64,
    parameter  int unsigned AmountW   = 16,
    localparam int unsigned RowW      = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              ev_valid_i,
    input logic [     RowW-1:0]              ev_row_i,
    input logic [NumFields-1:0][AmountW-1:0] ev_amount_i,
    input logic                              rd_en_i,
    input logic [     RowW-1:0]              rd_row_i,
    input logic [     RowW-1:0]              check_row_i
);

  typedef logic [NumFields-1:0][CountW-1:0] row_t;

  row_t gold_data;
  row_t gate_data;

  imd_counter_bank #(
      .NumRows  (NumRows),
      .NumFields(NumFields),
      .CountW   (CountW),
      .AmountW  (AmountW)
  ) u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid_i),
      .ev_row_i   (ev_row_i),
      .ev_amount_i(ev_amount_i),
      .rd_en_i    (rd_en_i),
      .rd_row_i   (rd_row_i),
      .rd_data_o  (gold_data)
  );

  imd_counter_bank_gate #(
      .NumRows  (NumRows),
      .NumFields(NumFields),
      .CountW   (CountW),
      .AmountW  (AmountW)
  ) u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (ev_valid_i),
      .ev_row_i   (ev_row_i),
      .ev_amount_i(ev_amount_i),
      .rd_en_i    (rd_en_i),
      .rd_row_i   (rd_row_i),
      .rd_data_o  (gate_data)
  );

  // RESET IN THE FIRST CYCLE
  logic first = 1'b1;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_ni);
    end
  end

  // INVARIANT
  imd_bank_pair_check #(
      .NumRows  (NumRows),
      .NumFields(NumFields),
      .CountW   (CountW),
      .AmountW  (AmountW)
  ) u_check (
      .clk_i           (clk_i),
      .rd_en_i         (rd_en_i),
      .rd_row_i        (rd_row_i),
      .check_row       (check_row_i),
      .gold_a_valid    (u_gold.a_valid_q),
      .gold_a_row      (u_gold.a_row_q),
      .gold_a_amount   (u_gold.a_amount_q),
      .gold_a_live     (u_gold.a_live_q),
      .gold_upd_rdata  (u_gold.upd_rdata),
      .gold_last_valid (u_gold.last_valid_q),
      .gold_last_row   (u_gold.last_row_q),
      .gold_last_sum   (u_gold.last_sum_q),
      .gold_live       (u_gold.live_q),
      .gold_upd_mem    (u_gold.u_update_copy.g_flops.mem_q),
      .gold_read_mem   (u_gold.u_read_copy.g_flops.mem_q),
      .gold_rd_live    (u_gold.rd_live_q),
      .gold_read_rdata (u_gold.read_rdata),
      .gold_rd_data    (gold_data),
      .gate_a_valid    (u_gate.a_valid_q),
      .gate_a_row      (u_gate.a_row_q),
      .gate_a_amount   (u_gate.a_amount_q),
      .gate_a_live     (u_gate.a_live_q),
      .gate_upd_rdata  (u_gate.upd_rdata),
      .gate_last_valid (u_gate.last_valid_q),
      .gate_last_row   (u_gate.last_row_q),
      .gate_last_sum   (u_gate.last_sum_q),
      .gate_live       (u_gate.live_q),
      .gate_upd_mem    (u_gate.u_update_copy.g_flops.mem_q),
      .gate_read_mem   (u_gate.u_read_copy.g_flops.mem_q),
      .gate_rd_live    (u_gate.rd_live_q),
      .gate_read_rdata (u_gate.read_rdata),
      .gate_rd_data    (gate_data)
  );

endmodule
