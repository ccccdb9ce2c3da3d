// Cycle watchdog for the unit benches, bound into the unit under test.
module unit_watchdog #(
    parameter int unsigned MaxCycles = 200_000
) (
    input logic clk_i
);

  // The benches' own limits are in simulated time and take hours of wall
  // clock to reach, so a stalled unit is caught here by cycle count.
  int unsigned cycles = 0;

  always_ff @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles == MaxCycles) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", MaxCycles);
      $finish;
    end
  end
endmodule
