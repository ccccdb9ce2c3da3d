// Invariant of a counter bank beside a copy that took one extra zero update of row 0 after reset.
module imd_bank_pair_check #(
    parameter  int unsigned NumRows   = 64,
    parameter  int unsigned NumFields = 1,
    parameter  int unsigned CountW    = 64,
    parameter  int unsigned AmountW   = 16,
    localparam int unsigned RowW      = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input logic                              clk_i,
    input logic                              rd_en_i,
    input logic [     RowW-1:0]              rd_row_i,
    input logic [     RowW-1:0]              check_row,     // free, assumed constant
    input logic                              gold_a_valid,
    input logic [     RowW-1:0]              gold_a_row,
    input logic [NumFields-1:0][AmountW-1:0] gold_a_amount,
    input logic                              gold_a_live,
    input logic [NumFields-1:0][ CountW-1:0] gold_upd_rdata,
    input logic                              gold_last_valid,
    input logic [     RowW-1:0]              gold_last_row,
    input logic [NumFields-1:0][ CountW-1:0] gold_last_sum,
    input logic [  NumRows-1:0]              gold_live,
    input logic [NumFields-1:0][ CountW-1:0] gold_upd_mem   [NumRows],
    input logic [NumFields-1:0][ CountW-1:0] gold_read_mem  [NumRows],
    input logic                              gold_rd_live,
    input logic [NumFields-1:0][ CountW-1:0] gold_read_rdata,
    input logic [NumFields-1:0][ CountW-1:0] gold_rd_data,
    input logic                              gate_a_valid,
    input logic [     RowW-1:0]              gate_a_row,
    input logic [NumFields-1:0][AmountW-1:0] gate_a_amount,
    input logic                              gate_a_live,
    input logic [NumFields-1:0][ CountW-1:0] gate_upd_rdata,
    input logic                              gate_last_valid,
    input logic [     RowW-1:0]              gate_last_row,
    input logic [NumFields-1:0][ CountW-1:0] gate_last_sum,
    input logic [  NumRows-1:0]              gate_live,
    input logic [NumFields-1:0][ CountW-1:0] gate_upd_mem   [NumRows],
    input logic [NumFields-1:0][ CountW-1:0] gate_read_mem  [NumRows],
    input logic                              gate_rd_live,
    input logic [NumFields-1:0][ CountW-1:0] gate_read_rdata,
    input logic [NumFields-1:0][ CountW-1:0] gate_rd_data
);

  // The extra update enters stage A only from the reset state. Until a real
  // update of row 0, that row is live in the gate bank alone and holds zero
  // in both of its RAM copies.
  //
  // RAM contents are related only for row 0 and one free row, which is
  // assumed constant. Because that row can be any row, the proof covers
  // every row, and the solver carries two rows of RAM relations instead of all.
  logic phantom_a;
  logic phantom_last;
  logic phantom_row;
  logic [RowW-1:0] rd_row_q;  // row of the last read
  logic [RowW-1:0] check_row_q;

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row_i;
    end
    check_row_q <= check_row;
  end

  function automatic logic tracked(logic [RowW-1:0] row);
    return (row == '0) || (row == check_row);
  endfunction

  assign phantom_a = gate_a_valid && !gold_a_valid && (gate_a_row == '0) && (gate_a_amount == '0)
                  && !gate_a_live && !gate_last_valid && (gold_live == '0) && (gate_live == '0)
                  && (gold_last_row == '0) && (gold_last_sum == '0);
  assign phantom_last = gate_last_valid && !gold_last_valid && (gate_last_row == '0)
                     && (gate_last_sum == '0) && !gold_a_live && !gate_a_live;
  assign phantom_row = gate_live[0] && !gold_live[0];

  always_comb begin
    assume (check_row == check_row_q);

    // Outputs
    if (tracked(rd_row_q)) begin
      assert (gold_rd_data == gate_rd_data);
    end

    // Stage A
    assert (gold_a_row == gate_a_row);
    assert (gold_a_amount == gate_a_amount);
    assert ((gold_a_valid == gate_a_valid) || phantom_a);
    if (gold_a_valid) begin
      assert ((gold_a_live == gate_a_live)
              || ((gold_a_row == '0) && !gold_a_live && gate_a_live && (gate_upd_rdata == '0)));
      if (tracked(gold_a_row)) begin
        assert (!(gold_a_live && gate_a_live) || (gold_upd_rdata == gate_upd_rdata));
      end
    end

    // Stage B
    assert (gold_last_row == gate_last_row);
    assert ((gold_last_valid == gate_last_valid) || phantom_last);
    if (tracked(gold_last_row)) begin
      assert (gold_last_sum == gate_last_sum);
    end

    // Rows
    assert (!gold_live[0] || gate_live[0]);
    for (int unsigned r = 1; r < NumRows; r++) begin
      assert (gold_live[r] == gate_live[r]);
    end
    assert (!phantom_row || ((gate_upd_mem[0] == '0) && (gate_read_mem[0] == '0)));
    if (gold_live[0]) begin
      assert ((gold_upd_mem[0] == gate_upd_mem[0]) && (gold_read_mem[0] == gate_read_mem[0]));
    end
    if (gold_live[check_row]) begin
      assert (gold_upd_mem[check_row] == gate_upd_mem[check_row]);
      assert (gold_read_mem[check_row] == gate_read_mem[check_row]);
    end

    // Read port
    assert ((gold_rd_live == gate_rd_live)
            || (!gold_rd_live && gate_rd_live && (rd_row_q == '0) && (gate_read_rdata == '0)));
    if (tracked(rd_row_q)) begin
      assert (!gold_rd_live || (gold_read_rdata == gate_read_rdata));
    end
  end

endmodule
