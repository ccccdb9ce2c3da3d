// Proof harness of the flop FIFO at a power-of-two and an odd depth.
module imd_formal_fifo (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] flush_i,
    input logic [1:0] in_valid_i,
    input logic [3:0] in_data_i  [2],
    input logic [1:0] out_ready_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar f = 0; f < 2; f++) begin : g_fifo
    logic [3:0] out_data;
    logic       in_ready;
    logic       out_valid;

    imd_fifo #(
        .data_t(logic [3:0]),
        .Depth (4 - f)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i[f]),
        .in_valid_i (in_valid_i[f]),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i[f]),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i[f]),
        .out_data_o (out_data),
        .count_o    ()
    );
  end

endmodule
