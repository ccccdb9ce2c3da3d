// Proof harness of the round-robin arbiter with three and four requesters.
module imd_formal_arb (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] req3_i,
    input logic [3:0] req4_i,
    input logic [1:0] accept_i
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

  imd_rr_arb #(
      .N(3)
  ) u_arb3 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req3_i),
      .accept_i(accept_i[0]),
      .gnt_o   (),
      .idx_o   (),
      .valid_o ()
  );

  imd_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req4_i),
      .accept_i(accept_i[1]),
      .gnt_o   (),
      .idx_o   (),
      .valid_o ()
  );

endmodule
