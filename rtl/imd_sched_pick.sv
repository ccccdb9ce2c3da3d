// Tree choice of the valid entry with the smallest key, the lowest index on a tie.
module imd_sched_pick #(
    parameter  int unsigned N     = 16,
    parameter  int unsigned KeyW  = 4,
    parameter  int unsigned DataW = 1,
    localparam int unsigned IdxW  = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] valid_i,
    input  logic [ KeyW-1:0] key_i  [N],
    input  logic [DataW-1:0] data_i [N],
    output logic             valid_o,
    output logic [ IdxW-1:0] idx_o,
    output logic [DataW-1:0] data_o
);

  localparam int unsigned Leaves = 1 << IdxW;

  // Heap order: node n has children 2n and 2n+1, the leaves sit at Leaves + i.
  // The data rides with the index, so the winner's data needs no mux after the tree.
  logic             node_valid[2 * Leaves];
  logic [ KeyW-1:0] node_key  [2 * Leaves];
  logic [ IdxW-1:0] node_idx  [2 * Leaves];
  logic [DataW-1:0] node_data [2 * Leaves];

  always_comb begin
    node_valid[0] = 1'b0;
    node_key[0]   = '0;
    node_idx[0]   = '0;
    node_data[0]  = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      node_valid[Leaves+i] = (i < N) ? valid_i[i] : 1'b0;
      node_key[Leaves+i]   = (i < N) ? key_i[i] : '0;
      node_idx[Leaves+i]   = IdxW'(i);
      node_data[Leaves+i]  = (i < N) ? data_i[i] : '0;
    end

    for (int n = Leaves - 1; n >= 1; n--) begin
      logic take_right;
      take_right    = node_valid[2 * n + 1]
                   && (!node_valid[2 * n] || (node_key[2 * n + 1] < node_key[2 * n]));
      node_valid[n] = node_valid[2 * n] || node_valid[2 * n + 1];
      node_key[n]   = take_right ? node_key[2 * n + 1] : node_key[2 * n];
      node_idx[n]   = take_right ? node_idx[2 * n + 1] : node_idx[2 * n];
      node_data[n]  = take_right ? node_data[2 * n + 1] : node_data[2 * n];
    end
  end

  assign valid_o = node_valid[1];
  assign idx_o   = node_idx[1];
  assign data_o  = node_data[1];

endmodule
