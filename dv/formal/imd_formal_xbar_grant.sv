// Proof harness of the request crossbar's grant bounds, with free offers and spaced write holds.
module imd_formal_xbar_grant
  import imd_pkg::*;
#(
    parameter int unsigned NumLanes = 3,
    parameter int unsigned NumCtx   = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i     [NumLanes][CandPerLane],
    input logic [                1:0] half_i      [NumLanes][CandPerLane],
    input logic [$clog2(NumCtx)-1:0]  ctx_i       [NumLanes][CandPerLane],
    input logic [                1:0] hold_half_i,
    input logic                       hold_valid_i
);

  localparam imd_cfg_t Cfg = '{
      NumLanes: NumLanes,
      NumCtx: NumCtx,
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
  localparam int unsigned HoldGap = 5;  // the rule memory keeps holds at least this far apart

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
  // Only the fields that decide grants are free. A lane offers at most one
  // candidate per half, and contexts 0 to NumCtx - 1 are the ones watched.
  rm_req_t req[NumLanes][CandPerLane];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < CandPerLane; c++) begin
        req[l][c]       = '0;
        req[l][c].valid = valid_i[l][c];
        req[l][c].line  = line_t'(half_i[l][c]);
        req[l][c].limit = line_t'(NumHalves);
        req[l][c].half  = RmHalfW'(half_i[l][c]);
        req[l][c].ctx   = ctx_t'(ctx_i[l][c]);
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    for (genvar c = 0; c < CandPerLane; c++) begin : g_cand
      always_comb begin
        assume (!valid_i[l][c] || (32'(ctx_i[l][c]) < NumCtx));
      end
      for (genvar d = c + 1; d < CandPerLane; d++) begin : g_pair
        always_comb begin
          assume (!(valid_i[l][c] && valid_i[l][d] && (half_i[l][c] == half_i[l][d])));
        end
      end
    end
  end

  // WRITE HOLDS
  // One half at a time, and never two holds within HoldGap cycles.
  logic [NumHalves-1:0] hold;
  logic [          2:0] hold_gap_q;

  always_comb begin
    hold = '0;
    hold[hold_half_i] = hold_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_gap_q <= 3'(HoldGap);
    end else if (hold_valid_i) begin
      hold_gap_q <= 3'd1;
    end else if (32'(hold_gap_q) < HoldGap) begin
      hold_gap_q <= hold_gap_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && hold_valid_i) begin
      assume (32'(hold_gap_q) >= HoldGap);
    end
  end

  imd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .hold_i     (hold),
      .gnt_o      (),
      .rd_o       (),
      .row_o      (),
      .tag_valid_o(),
      .tag_ctx_o  (),
      .tag_err_o  (),
      .tag_half_o ()
  );

endmodule
