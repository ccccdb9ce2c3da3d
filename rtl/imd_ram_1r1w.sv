// Two-port RAM wrapper, one write port and one registered read port.
module imd_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old data,
  // as the register-file macro does. Callers forward around it.
  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  waddr_in_range: assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
    else $error("imd_ram_1r1w: write address %0d out of range", waddr_i);
  raddr_in_range: assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
    else $error("imd_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
