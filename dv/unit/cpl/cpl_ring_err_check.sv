// Completion-record check that a disabled ring sets FlagRingErr.
module cpl_ring_err_check
  import imd_pkg::*;
#(
    parameter int unsigned NumT = 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [NumT-1:0] ring_err_i,
    input cpl_req_t        m_cpl_req_o,
    input cpl_rsp_t        m_cpl_rsp_i
);

  // A record takes its flag when it is built, a few beats ahead of the
  // stream. The check skips every record whose tenant saw its ring error
  // low within the last HoldCycles, which covers that latency with a wide
  // margin at the lowest TREADY rate of the bench.
  localparam int unsigned HoldCycles = 200;
  localparam int unsigned MinChecks = 20;

  int unsigned held[NumT];
  int unsigned checks = 0;
  int unsigned errors = 0;
  logic        in_record;
  cpl_beat0_t  beat0;

  assign beat0 = cpl_beat0_t'(m_cpl_req_o.tdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumT; t++) held[t] <= 0;
      in_record <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < NumT; t++) begin
        held[t] <= ring_err_i[t] ? ((held[t] < HoldCycles) ? held[t] + 1 : held[t]) : 0;
      end

      if (m_cpl_req_o.tvalid && m_cpl_rsp_i.tready) begin
        in_record <= !m_cpl_req_o.tlast;
        // A record of before a tenant reset never carries the flag.
        if (!in_record && 32'(beat0.tenant) < NumT && held[beat0.tenant] >= HoldCycles
            && !beat0.flags[FlagReset]) begin
          checks <= checks + 1;
          if (!beat0.flags[FlagRingErr]) begin
            errors <= errors + 1;
            $display("FAILED: tenant %0d seq %0d left with its ring disabled but no FlagRingErr",
                     beat0.tenant, beat0.seq);
          end
        end
      end
    end
  end

  final begin
    if (checks < MinChecks) begin
      $display("FAILED: FlagRingErr checked on %0d records, fewer than %0d", checks, MinChecks);
    end else begin
      $display("ring error flag checked on %0d records, %0d errors", checks, errors);
    end
  end
endmodule

bind imd_cpl cpl_ring_err_check #(
    .NumT(NumT)
) u_ring_err_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ring_err_i (ring_err_i),
    .m_cpl_req_o(m_cpl_req_o),
    .m_cpl_rsp_i(m_cpl_rsp_i)
);
