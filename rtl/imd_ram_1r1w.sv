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

  // Arrays over MaxFlopBits are built from the platform's macros when
  // IMD_FAKERAM is defined, and are flops otherwise.
`ifdef IMD_FAKERAM
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef IMD_FAKERAM
    // FAKEREGFILE MACROS
    // Arrays over MaxFlopBits are tiled from one register-file shape, chosen
    // by depth. The row of a read is registered with the read.
    localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW+RowW-1:0] waddr_wide;
    logic [MacroAddrW+RowW-1:0] raddr_wide;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] row_rdata[Rows];

    assign waddr_wide = (MacroAddrW + RowW)'(waddr_i);
    assign raddr_wide = (MacroAddrW + RowW)'(raddr_i);
    assign wr_row = (Rows > 1) ? waddr_wide[MacroAddrW+:RowW] : '0;
    assign rd_row = (Rows > 1) ? raddr_wide[MacroAddrW+:RowW] : '0;
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rdata_o = Width'(row_rdata[rd_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wr_row == RowW'(r));
      assign row_re = re_i && (rd_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[MacroAddrW-1:0]),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (row_we),
            .waddr_in (waddr_wide[MacroAddrW-1:0]),
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[MacroAddrW-1:0]),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (row_we),
            .waddr_in (waddr_wide[MacroAddrW-1:0]),
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (raddr_wide[MacroAddrW-1:0]),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wen_in   (row_we),
            .waddr_in (waddr_wide[MacroAddrW-1:0]),
            .wdata_in (wdata_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1)
          );
        end
      end
    end
`endif
  end else begin : g_flops
    // A read of the address written in the same cycle returns the old data,
    // as the register-file macro does. Callers forward around it.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  waddr_in_range: assert property (@(posedge clk_i) !we_i || (32'(waddr_i) < Depth))
    else $error("imd_ram_1r1w: write address %0d out of range", waddr_i);
  raddr_in_range: assert property (@(posedge clk_i) !re_i || (32'(raddr_i) < Depth))
    else $error("imd_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
