// Registered round-robin choice of one tenant head in the completion unit.
module imd_cpl_pick #(
    parameter int unsigned N = 64,
    parameter int unsigned RecIdxW = 10,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [N-1:0] req_i,
    input logic [RecIdxW-1:0] head_i[N],
    input logic take_i,  // the held choice is taken this cycle
    output logic pick_o,  // a requester is chosen this cycle
    output logic [IdxW-1:0] pick_idx_o,
    output logic valid_o,
    output logic [IdxW-1:0] idx_o,
    output logic [RecIdxW-1:0] rec_o
);

  logic [N-1:0] gnt;
  logic         any;
  logic         open;

  imd_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .accept_i(pick_o),
      .gnt_o   (gnt),
      .idx_o   (pick_idx_o),
      .valid_o (any)
  );

  assign open   = !valid_o || take_i;
  assign pick_o = enable_i && any && open;

  // HELD CHOICE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      idx_o   <= '0;
      rec_o   <= '0;
    end else begin
      if (open) begin
        valid_o <= pick_o;
      end
      if (pick_o) begin
        idx_o <= pick_idx_o;
        rec_o <= head_i[pick_idx_o];
      end
    end
  end

  logic unused_gnt;
  assign unused_gnt = ^gnt;

  // ASSERTIONS
`ifndef SYNTHESIS
  take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);
`endif

endmodule
