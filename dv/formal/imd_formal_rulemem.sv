// Proof harness of the rule memory with two banks and two or more lanes.
module imd_formal_rulemem
  import imd_pkg::*;
#(
    parameter int unsigned NumLanes = 2
) (
    input logic    clk_i,
    input logic    rst_ni,
    input rm_req_t req_i     [NumLanes][CandPerLane],
    input logic    wr_valid_i,
    input rm_wr_t  wr_i
);

  localparam imd_cfg_t Cfg = '{
      NumLanes: NumLanes,
      NumCtx: 12,
      NumBanks: 2,
      NumTenants: 2,
      NumFlows: 16,
      NumBlocks: 32,
      NumRecords: 16,
      NumPieces: 16,
      RptQueueDepth: 4,
      MaxSegBytes: 9216,
      GenW: 8,
      EpochW: 8
  };
  localparam int unsigned NumHalves = 2 * Cfg.NumBanks;
  localparam int unsigned MemLines = NumHalves << 8;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // LANE SIDE
  // A lane offers at most one candidate per half, each on the half of its
  // absolute line.
  for (genvar l = 0; l < Cfg.NumLanes; l++) begin : g_lane
    for (genvar c = 0; c < CandPerLane; c++) begin : g_cand
      always_comb begin
        if (req_i[l][c].valid) begin
          assume (32'(req_i[l][c].half)
                  == (32'(req_i[l][c].base) + 32'(req_i[l][c].line)) % NumHalves);
        end
      end
      for (genvar d = c + 1; d < CandPerLane; d++) begin : g_pair
        always_comb begin
          assume (!(req_i[l][c].valid && req_i[l][d].valid
                    && (req_i[l][c].half == req_i[l][d].half)));
        end
      end
    end
  end

  // LOAD SIDE
  // A write stays offered and unchanged until taken, and lies in the memory.
  logic   wr_held_q;
  rm_wr_t wr_prev_q;
  logic   wr_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_held_q <= 1'b0;
    end else begin
      wr_held_q <= wr_valid_i && !wr_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_prev_q <= wr_i;
  end

  always_comb begin
    if (wr_held_q) begin
      assume (wr_valid_i && (wr_i == wr_prev_q));
    end
    if (wr_valid_i) begin
      assume (32'(wr_i.line) < MemLines);
    end
  end

  imd_rulemem #(
      .Cfg(Cfg)
  ) u_rulemem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req_i),
      .gnt_o     (),
      .rsp_o     (),
      .wr_valid_i(wr_valid_i),
      .wr_i      (wr_i),
      .wr_ready_o(wr_ready)
  );

endmodule
