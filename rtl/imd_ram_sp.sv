// Single-port RAM wrapper with a registered read port.
module imd_ram_sp #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // BEHAVIOURAL MODEL
  // The layout flow replaces this array by fakeram macros for arrays over
  // 4,096 bits. Read data holds until the next read, as the macro's does.
  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  addr_in_range: assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
    else $error("imd_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
