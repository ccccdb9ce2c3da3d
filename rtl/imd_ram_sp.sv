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
    // FAKERAM MACROS
    // Arrays over MaxFlopBits are tiled from one macro shape, chosen by depth.
    // The row of a read is registered with the read, as the macro output is.
    localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 : 2048;
    localparam int unsigned MacroWidth = (Depth <= 256) ? 256 : 39;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW+RowW-1:0] addr_wide;
    logic [RowW-1:0] row;
    logic [RowW-1:0] rd_row_q;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] row_rdata[Rows];

    assign addr_wide = (MacroAddrW + RowW)'(addr_i);
    assign row = (Rows > 1) ? addr_wide[MacroAddrW+:RowW] : '0;
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_row_q <= row;
      end
    end

    assign rdata_o = Width'(row_rdata[rd_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_wide[MacroAddrW-1:0]),
            .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_wide[MacroAddrW-1:0]),
            .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_wide[MacroAddrW-1:0]),
            .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
`endif
  end else begin : g_flops
    // Read data holds until the next read, as the macro's does.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  addr_in_range: assert property (@(posedge clk_i) !req_i || (32'(addr_i) < Depth))
    else $error("imd_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
