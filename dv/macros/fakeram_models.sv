// Simulation models of the ASAP7 fakeram and fakeregfile macros behind the RAM wrappers.

// SINGLE-PORT MACRO
// A read registers the addressed word, and the output holds until the next
// read. A write leaves the output as it was.
module imd_tb_fakeram #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

// REGISTER FILE MACRO
// One write port with a bit mask and one registered read port. A read of the
// word written in the same cycle returns the old word.
module imd_tb_fakeregfile #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 46,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

// MACRO NAMES
`define IMD_TB_FAKERAM(name, depth, addr_w, width) \
module name ( \
    input  logic               clk, \
    input  logic               ce_in, \
    input  logic               we_in, \
    input  logic [addr_w-1:0]  addr_in, \
    input  logic [ width-1:0]  wd_in, \
    output logic [ width-1:0]  rd_out \
); \
  imd_tb_fakeram #(.Depth(depth), .Width(width)) u_model (.*); \
endmodule

`define IMD_TB_FAKEREGFILE(name, depth, addr_w, width) \
module name ( \
    input  logic               rclk, \
    input  logic               wclk, \
    input  logic               ren_in, \
    input  logic [addr_w-1:0]  raddr_in, \
    output logic [ width-1:0]  rdata_out, \
    input  logic               wen_in, \
    input  logic [addr_w-1:0]  waddr_in, \
    input  logic [ width-1:0]  wdata_in, \
    input  logic [ width-1:0]  wmask_in \
); \
  imd_tb_fakeregfile #(.Depth(depth), .Width(width)) u_model (.*); \
endmodule

`IMD_TB_FAKERAM(fakeram7_64x256, 64, 6, 256)
`IMD_TB_FAKERAM(fakeram7_256x256, 256, 8, 256)
`IMD_TB_FAKERAM(fakeram7_2048x39, 2048, 11, 39)
`IMD_TB_FAKEREGFILE(fakeregfile_32x46, 32, 5, 46)
`IMD_TB_FAKEREGFILE(fakeregfile_64x64, 64, 6, 64)
`IMD_TB_FAKEREGFILE(fakeregfile_128x64, 128, 7, 64)

`undef IMD_TB_FAKERAM
`undef IMD_TB_FAKEREGFILE
