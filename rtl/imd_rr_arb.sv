// Round-robin arbiter, one grant per cycle, pointer moves past an accepted grant.
module imd_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [N-1:0]    req_i,
  input  logic            accept_i,   // the grant was taken this cycle
  output logic [N-1:0]    gnt_o,
  output logic [IdxW-1:0] idx_o,
  output logic            valid_o
);

  logic [N-1:0]    mask_q;     // requesters after the last winner
  logic [N-1:0]    masked;
  logic [N-1:0]    masked_first;
  logic [N-1:0]    req_first;
  logic [N-1:0]    one_hot;

  // Both lowest requesters are isolated at once, so the wrap test selects
  // between them instead of sitting in front of the carry chain.
  assign masked       = req_i & mask_q;
  assign masked_first = masked & (~masked + 1'b1);
  assign req_first    = req_i & (~req_i + 1'b1);
  assign one_hot      = (masked != '0) ? masked_first : req_first;
  assign gnt_o        = one_hot;
  assign valid_o      = (req_i != '0);

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (one_hot[i]) begin
        idx_o = IdxW'(i);
      end
    end
  end

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (valid_o && accept_i) begin
      // mask keeps requesters strictly above the winner
      mask_q <= ~((one_hot << 1) - 1'b1);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  onehot_grant: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((gnt_o & (gnt_o - 1'b1)) == '0) && ((gnt_o & ~req_i) == '0));
  grant_when_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i == '0) || (gnt_o != '0));

  // Accepted grants to other requesters while a request waits. The pointer
  // passes each of them at most once, so no request sees more than N-1.
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [IdxW:0] passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!req_i[i] || (gnt_o[i] && accept_i)) begin
        passed_q <= '0;
      end else if (valid_o && accept_i && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    wait_bounded: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(passed_q) <= N - 1);
  end
`endif

endmodule
