// Bitmap ranks of a lane pass, partial popcounts in RANK1 and sums in RANK2.
module imd_lane_rank
  import imd_pkg::*;
#(
    parameter int unsigned NumBytes = 4,  // text bytes looked up in the cached root
    localparam int unsigned NumRoot = NumBytes + 1,  // the last unit takes the consumed byte
    localparam int unsigned RankW = 9
) (
    input logic clk_i,
    input logic rst_ni,
    // RANK1
    input logic [255:0] node_bm_i,
    input logic [255:0] root_bm_i,
    input logic [NumBytes-1:0][7:0] bytes_i,
    input logic [7:0] ext_byte_i,  // byte consumed to reach the path state
    // RANK2
    output logic node_hit_o,
    output logic [RankW-1:0] node_rank_o,
    output logic [NumRoot-1:0] root_hit_o,
    output logic [NumRoot-1:0][RankW-1:0] root_rank_o
);

  localparam int unsigned PartW = 6;  // popcount of 32 bits
  localparam int unsigned NumParts = 8;

  typedef logic [NumParts-1:0][PartW-1:0] parts_t;

  // RANK1
  logic   [NumRoot-1:0][7:0] root_bytes;
  parts_t                    node_parts;
  parts_t [NumRoot-1:0]      root_parts;
  logic   [NumRoot-1:0]      root_hit;

  assign root_bytes = {ext_byte_i, bytes_i};

  always_comb begin
    logic [255:0] below;
    for (int unsigned i = 0; i < 256; i++) begin
      below[i] = (8'(i) < bytes_i[0]);
    end
    for (int unsigned p = 0; p < NumParts; p++) begin
      node_parts[p] = '0;
      for (int unsigned i = 0; i < 32; i++) begin
        node_parts[p] = node_parts[p] + PartW'(node_bm_i[32*p+i] && below[32*p+i]);
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < NumRoot; u++) begin
      logic [255:0] below;
      for (int unsigned i = 0; i < 256; i++) begin
        below[i] = (8'(i) < root_bytes[u]);
      end
      for (int unsigned p = 0; p < NumParts; p++) begin
        root_parts[u][p] = '0;
        for (int unsigned i = 0; i < 32; i++) begin
          root_parts[u][p] = root_parts[u][p] + PartW'(root_bm_i[32*p+i] && below[32*p+i]);
        end
      end
      root_hit[u] = root_bm_i[root_bytes[u]];
    end
  end

  // RANK2
  parts_t               node_parts_q;
  parts_t [NumRoot-1:0] root_parts_q;
  logic                 node_hit_q;
  logic   [NumRoot-1:0] root_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_parts_q <= '0;
      root_parts_q <= '0;
      node_hit_q   <= 1'b0;
      root_hit_q   <= '0;
    end else begin
      node_parts_q <= node_parts;
      root_parts_q <= root_parts;
      node_hit_q   <= node_bm_i[bytes_i[0]];
      root_hit_q   <= root_hit;
    end
  end

  always_comb begin
    node_rank_o = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      node_rank_o = node_rank_o + RankW'(node_parts_q[p]);
    end
    for (int unsigned u = 0; u < NumRoot; u++) begin
      root_rank_o[u] = '0;
      for (int unsigned p = 0; p < NumParts; p++) begin
        root_rank_o[u] = root_rank_o[u] + RankW'(root_parts_q[u][p]);
      end
    end
  end

  assign node_hit_o = node_hit_q;
  assign root_hit_o = root_hit_q;

endmodule
