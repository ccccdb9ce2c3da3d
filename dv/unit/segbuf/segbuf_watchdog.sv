// Cycle watchdog for the segment buffer bench, bound into the unit.
module segbuf_watchdog #(
    parameter int unsigned MaxCycles = 200_000
) (
    input logic clk_i
);

  // The bench's own limit is 50 ms of simulated time, billions of cycles,
  // so a stalled free list is caught here. The reduced bench takes about
  // 14k cycles.
  int unsigned cycles = 0;

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles == MaxCycles) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", MaxCycles);
      $finish;
    end
  end
endmodule

bind imd_segbuf segbuf_watchdog u_watchdog (.clk_i(clk_i));
