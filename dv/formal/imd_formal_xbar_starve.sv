// Proof harness of a request crossbar schedule under which the last lane never wins a grant.
module imd_formal_xbar_starve
  import imd_pkg::*;
#(
    parameter int unsigned NumLanes = 3
) (
    input logic clk_i,
    input logic rst_ni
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
  localparam int unsigned Last = NumLanes - 1;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // SCHEDULE
  // Every cycle lane 0 offers half 1 as its oldest candidate and half 0 as
  // its second, and every other lane offers half 0. Lane 0 wins both halves
  // in the first iteration and takes half 1, so the pointer of half 0 never
  // moves. The second iteration then gives half 0 to lane 1, ahead of the
  // last lane, in every cycle.
  rm_req_t req[NumLanes][CandPerLane];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < CandPerLane; c++) begin
        req[l][c] = '0;
        req[l][c].limit = line_t'(NumHalves);
        req[l][c].ctx = ctx_t'(c);
      end
    end
    req[0][0].valid = 1'b1;
    req[0][0].line  = line_t'(1);
    req[0][0].half  = RmHalfW'(1);
    req[0][1].valid = 1'b1;
    for (int unsigned l = 1; l < NumLanes; l++) begin
      req[l][0].valid = 1'b1;
    end
  end

  logic [CandPerLane-1:0] gnt[NumLanes];

  imd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .hold_i     ('0),
      .gnt_o      (gnt),
      .rd_o       (),
      .row_o      (),
      .tag_valid_o(),
      .tag_ctx_o  (),
      .tag_err_o  (),
      .tag_half_o ()
  );

  // One reset in the first cycle, then the schedule runs without end
  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      last_lane_starves : assert (gnt[Last] == '0);
    end
  end

endmodule
