// Cycle watchdog for the ingress bench, bound into the unit.
module ingress_watchdog #(
    parameter int unsigned MaxCycles = 2_000_000
) (
    input logic clk_i
);

  // The bench's own limit is in simulated time and takes hours of wall
  // clock to reach, so a stalled pipeline is caught here by cycle count.
  // The reduced bench finishes in under 100k cycles.
  int unsigned cycles = 0;

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles == MaxCycles) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", MaxCycles);
      $finish;
    end
  end
endmodule

bind imd_ingress ingress_watchdog u_watchdog (.clk_i(clk_i));
