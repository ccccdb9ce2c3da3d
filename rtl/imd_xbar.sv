// Rule-memory request crossbar with two request-grant-accept iterations and the region check.
module imd_xbar
  import imd_pkg::*;
#(
    parameter  imd_cfg_t    Cfg       = ImdCfgFull,
    localparam int unsigned NumLanes  = Cfg.NumLanes,
    localparam int unsigned NumHalves = 2 * Cfg.NumBanks,
    localparam int unsigned HalfW     = $clog2(NumHalves),
    localparam int unsigned RowW      = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input rm_req_t req_i[NumLanes][CandPerLane],
    input logic [NumHalves-1:0] hold_i,  // half grants no read to this offer
    output logic [CandPerLane-1:0] gnt_o[NumLanes],
    output logic [NumHalves-1:0] rd_o,  // read issued by this ARB cycle
    output logic [RowW-1:0] row_o[NumHalves],
    output logic [NumLanes-1:0] tag_valid_o,
    output ctx_t tag_ctx_o[NumLanes],
    output logic [NumLanes-1:0] tag_err_o,
    output logic [HalfW-1:0] tag_half_o[NumLanes]
);

  localparam int unsigned NumCand = CandPerLane;
  localparam int unsigned MemLines = NumHalves << RowW;

  typedef logic [NumLanes-1:0] lanes_t;
  typedef logic [NumHalves-1:0] halves_t;
  typedef logic [NumCand-1:0] cands_t;

  // Round robin over lanes: the lanes above the last winner come first.
  function automatic lanes_t rr_pick(lanes_t req, lanes_t mask);
    logic [2*NumLanes-1:0] both;
    logic [2*NumLanes-1:0] seen;
    logic [2*NumLanes-1:0] first;
    both = {req, req & mask};
    seen = both;
    for (int unsigned step = 1; step < 2 * NumLanes; step = step * 2) begin
      seen = seen | (seen << step);
    end
    first = both & ~(seen << 1);
    return first[NumLanes-1:0] | first[2*NumLanes-1:NumLanes];
  endfunction

  // Inclusive prefix OR, low index first
  function automatic lanes_t lanes_from(lanes_t onehot);
    lanes_t seen;
    seen = onehot;
    for (int unsigned step = 1; step < NumLanes; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return seen;
  endfunction

  // Candidate 0 is the lane's oldest
  function automatic cands_t first_cand(cands_t gnt);
    cands_t pick;
    pick = '0;
    for (int c = NumCand - 1; c >= 0; c--) begin
      if (gnt[c]) begin
        pick = '0;
        pick[c] = 1'b1;
      end
    end
    return pick;
  endfunction

  // REQ: DECODE AND REGION CHECK
  // The lane sends the bank half it computed beside the line, so the
  // decode needs no add. The sum is only registered for the row and the
  // region check, which take effect in ARB, where a refused candidate still
  // takes its grant but no read.
  logic    [  LineW:0] abs_sum  [NumLanes][NumCand];
  logic    [HalfW-1:0] half     [NumLanes][NumCand];
  halves_t             dec      [NumLanes][NumCand];
  logic                in_region[NumLanes][NumCand];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        abs_sum[l][c] = {1'b0, req_i[l][c].base} + {1'b0, req_i[l][c].line};
        half[l][c] = req_i[l][c].half[HalfW-1:0];
        dec[l][c] = '0;
        dec[l][c][half[l][c]] = req_i[l][c].valid;
        in_region[l][c] = (req_i[l][c].line < req_i[l][c].limit) && (32'(abs_sum[l][c]) < MemLines);
      end
    end
  end

  // REQ: ITERATION 1
  lanes_t  mask_q     [NumHalves];
  lanes_t  req_vec    [NumHalves];
  lanes_t  grant1     [NumHalves];
  halves_t gnt_col1   [ NumLanes];
  cands_t  cand_gnt1  [ NumLanes];
  cands_t  accept1    [ NumLanes];
  lanes_t  lane_done1;

  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        req_vec[h][l] = 1'b0;
        for (int unsigned c = 0; c < NumCand; c++) begin
          req_vec[h][l] = req_vec[h][l] | dec[l][c][h];
        end
      end
      grant1[h] = rr_pick(req_vec[h] & {NumLanes{!hold_i[h]}}, mask_q[h]);
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        gnt_col1[l][h] = grant1[h][l];
      end
      for (int unsigned c = 0; c < NumCand; c++) begin
        cand_gnt1[l][c] = |(dec[l][c] & gnt_col1[l]);
      end
      accept1[l]    = first_cand(cand_gnt1[l]);
      lane_done1[l] = |gnt_col1[l];
    end
  end

  // REQ TO ARB REGISTERS
  logic    [NumCand-1:0] valid1_q     [ NumLanes];
  logic    [  HalfW-1:0] half1_q      [ NumLanes] [NumCand];
  logic    [   RowW-1:0] row1_q       [ NumLanes] [NumCand];
  logic    [NumCand-1:0] ok1_q        [ NumLanes];
  ctx_t                  ctx1_q       [ NumLanes] [NumCand];
  lanes_t                req_vec_q    [NumHalves];
  cands_t                accept1_q    [ NumLanes];
  lanes_t                lane_done1_q;
  halves_t               hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        valid1_q[l]  <= '0;
        accept1_q[l] <= '0;
      end
      for (int unsigned h = 0; h < NumHalves; h++) begin
        req_vec_q[h] <= '0;
      end
      lane_done1_q <= '0;
      hold_q       <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          valid1_q[l][c] <= req_i[l][c].valid;
        end
        accept1_q[l] <= accept1[l];
      end
      for (int unsigned h = 0; h < NumHalves; h++) begin
        req_vec_q[h] <= req_vec[h];
      end
      lane_done1_q <= lane_done1;
      hold_q       <= hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        half1_q[l][c] <= half[l][c];
        row1_q[l][c]  <= abs_sum[l][c][HalfW+:RowW];
        ok1_q[l][c]   <= in_region[l][c];
        ctx1_q[l][c]  <= req_i[l][c].ctx;
      end
    end
  end

  // ARB: ITERATION 2
  halves_t dec2       [ NumLanes] [NumCand];
  lanes_t  win1       [NumHalves];
  halves_t half_done1;
  lanes_t  req2       [NumHalves];
  lanes_t  grant2     [NumHalves];
  halves_t gnt_col2   [ NumLanes];
  cands_t  cand_gnt2  [ NumLanes];
  cands_t  accept     [ NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        dec2[l][c] = '0;
        dec2[l][c][half1_q[l][c]] = valid1_q[l][c];
      end
    end

    for (int unsigned h = 0; h < NumHalves; h++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        win1[h][l] = 1'b0;
        for (int unsigned c = 0; c < NumCand; c++) begin
          win1[h][l] = win1[h][l] | (accept1_q[l][c] && dec2[l][c][h]);
        end
      end
      half_done1[h] = (|win1[h]) || hold_q[h];
      req2[h] = req_vec_q[h] & ~lane_done1_q & {NumLanes{!half_done1[h]}};
      grant2[h] = rr_pick(req2[h], mask_q[h]);
    end

    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        gnt_col2[l][h] = grant2[h][l];
      end
      for (int unsigned c = 0; c < NumCand; c++) begin
        cand_gnt2[l][c] = |(dec2[l][c] & gnt_col2[l]);
      end
      accept[l] = accept1_q[l] | first_cand(cand_gnt2[l]);
    end
  end

  // POINTERS
  // A pointer moves only past a first-iteration match. It is updated from
  // ARB, one offer late, to keep the update off the REQ path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        mask_q[h] <= '1;
      end
    end else begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        if (|win1[h]) begin
          mask_q[h] <= lanes_from(win1[h]) << 1;
        end
      end
    end
  end

  // ARB: HALF SELECT
  // Every accepted candidate sits on a half of its own, so an AND-OR over
  // all candidates picks the row without a priority chain.
  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      rd_o[h]  = 1'b0;
      row_o[h] = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          if (accept[l][c] && dec2[l][c][h]) begin
            rd_o[h]  = rd_o[h] | ok1_q[l][c];
            row_o[h] = row_o[h] | row1_q[l][c];
          end
        end
      end
    end
  end

  // ARB: GRANTS AND RESPONSE TAGS
  logic [NumLanes-1:0] tag_valid_d;
  logic [NumLanes-1:0] tag_err_d;
  ctx_t                tag_ctx_d   [NumLanes];
  logic [   HalfW-1:0] tag_half_d  [NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      tag_valid_d[l] = |accept[l];
      tag_err_d[l]   = !(|(accept[l] & ok1_q[l]));
      tag_ctx_d[l]   = '0;
      tag_half_d[l]  = '0;
      for (int unsigned c = 0; c < NumCand; c++) begin
        if (accept[l][c]) begin
          tag_ctx_d[l]  = tag_ctx_d[l] | ctx1_q[l][c];
          tag_half_d[l] = tag_half_d[l] | half1_q[l][c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        gnt_o[l] <= '0;
      end
      tag_valid_o <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        gnt_o[l] <= accept[l];
      end
      tag_valid_o <= tag_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_err_o <= tag_err_d;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      tag_ctx_o[l]  <= tag_ctx_d[l];
      tag_half_o[l] <= tag_half_d[l];
    end
  end

  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        unused_bits = unused_bits ^ (^req_i[l][c].tenant) ^ (^req_i[l][c].half) ^ (^abs_sum[l][c][HalfW-1:0]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Request fields kept one cycle for the region monitor
  line_t line1_q [NumLanes][NumCand];
  line_t base1_q [NumLanes][NumCand];
  line_t limit1_q[NumLanes][NumCand];

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        line1_q[l][c]  <= req_i[l][c].line;
        base1_q[l][c]  <= req_i[l][c].base;
        limit1_q[l][c] <= req_i[l][c].limit;
      end
    end
  end

  // Read row and half rebuilt from the accepted request of each half
  logic [NumHalves-1:0] read_in_region;

  always_comb begin
    for (int unsigned h = 0; h < NumHalves; h++) begin
      read_in_region[h] = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          if (accept[l][c] && (32'(half1_q[l][c]) == h)
              && (line1_q[l][c] < limit1_q[l][c])
              && (32'(base1_q[l][c]) + 32'(line1_q[l][c]) < MemLines)
              && ((32'(row_o[h]) << HalfW) + h == 32'(base1_q[l][c]) + 32'(line1_q[l][c]))) begin
            read_in_region[h] = 1'b1;
          end
        end
      end
    end
  end

  // Accepted in-region candidates checked against their request fields
  logic [NumLanes*NumCand-1:0] accept_outside;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned c = 0; c < NumCand; c++) begin
        accept_outside[l*NumCand+c] = accept[l][c] && ok1_q[l][c]
            && !((line1_q[l][c] < limit1_q[l][c])
                 && (32'(base1_q[l][c]) + 32'(line1_q[l][c]) < MemLines)
                 && (32'({row1_q[l][c], half1_q[l][c]})
                     == 32'(base1_q[l][c]) + 32'(line1_q[l][c])));
      end
    end
  end

  // Cycles a lane has offered and waited for a grant. With two lanes each
  // half's pointer moves past the other lane at most twice before it reaches
  // this one, and a write hold costs one more cycle. With three or more lanes
  // no bound holds: a lane that wins a half in the first iteration but takes
  // an older candidate elsewhere leaves that half's pointer in place, and the
  // second iteration then serves the same lane ahead of the waiting one in
  // every cycle. The check stays as a simulation watchdog at every size.
  localparam int unsigned GrantWaitMax = 2 * NumHalves * (NumLanes - 1) + 2;
  localparam int unsigned GrantWaitW = $clog2(GrantWaitMax + 2);

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_sva
    logic [GrantWaitW-1:0] grant_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        grant_wait_q <= '0;
      end else if ((valid1_q[l] == '0) || (accept[l] != '0)) begin
        grant_wait_q <= '0;
      end else if (32'(grant_wait_q) <= GrantWaitMax) begin
        grant_wait_q <= grant_wait_q + 1'b1;
      end
    end

    grant_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(grant_wait_q) <= GrantWaitMax)
    else $error("imd_xbar: lane %0d offered for %0d cycles without a grant", l, grant_wait_q);
    one_grant_per_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (accept[l] & (accept[l] - 1'b1)) == '0);
    grant_only_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (accept[l] & ~valid1_q[l]) == '0);
    for (genvar c = 0; c < NumCand; c++) begin : g_cand_sva
      for (genvar d = c + 1; d < NumCand; d++) begin : g_pair_sva
        one_cand_per_half :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(req_i[l][c].valid && req_i[l][d].valid && (half[l][c] == half[l][d])))
        else $error("imd_xbar: lane %0d offers two candidates on half %0d", l, half[l][c]);
      end
      half_of_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_i[l][c].valid
          || (32'(req_i[l][c].half) == (32'(req_i[l][c].base) + 32'(req_i[l][c].line)) % NumHalves))
      else
        $error(
            "imd_xbar: lane %0d offers half %0d for line %0d", l, req_i[l][c].half, req_i[l][c].line
        );
      accept_in_region :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_outside[l*NumCand+c])
      else $error("imd_xbar: lane %0d read outside its region", l);
    end
  end

  for (genvar h = 0; h < NumHalves; h++) begin : g_half_sva
    logic [31:0] takers;
    always_comb begin
      takers = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < NumCand; c++) begin
          takers = takers + 32'(accept[l][c] && dec2[l][c][h]);
        end
      end
    end
    one_grant_per_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) takers <= 1);
    read_only_in_region :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_o[h] || read_in_region[h])
    else $error("imd_xbar: half %0d read row %0d outside the reader's region", h, row_o[h]);
    hold_blocks_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_q[h] || !rd_o[h]);
  end
`endif

endmodule
