// Bank of per-tenant event counters in RAM, one update per cycle and one read port.
module imd_counter_bank #(
    parameter  int unsigned NumRows   = 64,
    parameter  int unsigned NumFields = 1,
    parameter  int unsigned CountW    = 64,
    parameter  int unsigned AmountW   = 16,
    localparam int unsigned RowW      = (NumRows > 1) ? $clog2(NumRows) : 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ev_valid_i,
    input  logic [     RowW-1:0]              ev_row_i,
    input  logic [NumFields-1:0][AmountW-1:0] ev_amount_i,
    input  logic                              rd_en_i,
    input  logic [     RowW-1:0]              rd_row_i,
    output logic [NumFields-1:0][ CountW-1:0] rd_data_o     // the cycle after rd_en_i
);

  localparam int unsigned RamW = NumFields * CountW;

  typedef logic [NumFields-1:0][CountW-1:0] row_t;

  // ROW STATE
  // A row reads as zero until its first write, so the RAM needs no clearing
  // sweep after reset and no event is lost while one would run.
  logic [  NumRows-1:0]              live_q;

  // STAGE A: READ
  logic                              a_valid_q;
  logic [     RowW-1:0]              a_row_q;
  logic [NumFields-1:0][AmountW-1:0] a_amount_q;
  logic                              a_live_q;
  row_t                              upd_rdata;
  row_t                              sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      a_row_q    <= '0;
      a_amount_q <= '0;
      a_live_q   <= 1'b0;
    end else begin
      a_valid_q <= ev_valid_i;
      if (ev_valid_i) begin
        a_row_q    <= ev_row_i;
        a_amount_q <= ev_amount_i;
        a_live_q   <= live_q[ev_row_i];
      end
    end
  end

  imd_ram_1r1w #(
      .Depth(NumRows),
      .Width(RamW)
  ) u_update_copy (
      .clk_i  (clk_i),
      .we_i   (a_valid_q),
      .waddr_i(a_row_q),
      .wdata_i(sum),
      .re_i   (ev_valid_i),
      .raddr_i(ev_row_i),
      .rdata_o(upd_rdata)
  );

  // STAGE B: ADD AND WRITE
  // The read of an event made in the cycle the previous event writes the
  // same row returns the old row, so the previous sum is forwarded.
  logic            last_valid_q;
  logic [RowW-1:0] last_row_q;
  row_t            last_sum_q;
  row_t            base;

  always_comb begin
    if (last_valid_q && (last_row_q == a_row_q)) begin
      base = last_sum_q;
    end else if (a_live_q) begin
      base = upd_rdata;
    end else begin
      base = '0;
    end
    for (int unsigned f = 0; f < NumFields; f++) begin
      sum[f] = base[f] + CountW'(a_amount_q[f]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_row_q   <= '0;
      last_sum_q   <= '0;
      live_q       <= '0;
    end else begin
      last_valid_q <= a_valid_q;
      if (a_valid_q) begin
        last_row_q      <= a_row_q;
        last_sum_q      <= sum;
        live_q[a_row_q] <= 1'b1;
      end
    end
  end

  // READ COPY
  // Software reads go to a second copy written in step with the first, so a
  // read never takes a cycle from the update pipeline.
  row_t read_rdata;
  logic rd_live_q;

  imd_ram_1r1w #(
      .Depth(NumRows),
      .Width(RamW)
  ) u_read_copy (
      .clk_i  (clk_i),
      .we_i   (a_valid_q),
      .waddr_i(a_row_q),
      .wdata_i(sum),
      .re_i   (rd_en_i),
      .raddr_i(rd_row_i),
      .rdata_o(read_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_live_q <= live_q[rd_row_i];
    end
  end

  assign rd_data_o = rd_live_q ? read_rdata : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  ev_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_i |-> (32'(ev_row_i) < NumRows));
  rd_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> (32'(rd_row_i) < NumRows));
  live_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a_valid_q |=> live_q[$past(a_row_q)]);
`endif

endmodule
