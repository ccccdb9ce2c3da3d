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

`ifdef IMD_FAKERAM
  // FAKERAM MACROS
  // A 256-deep array becomes fakeram7_256x256 macros side by side. Other
  // shapes keep the model.
  if ((Depth == 256) && (Width % 256 == 0)) begin : g_macro
    for (genvar m = 0; m < Width / 256; m++) begin : g_col
      fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[m*256+:256]),
        .rd_out (rdata_o[m*256+:256])
      );
    end
  end else begin : g_model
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
  end
`else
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

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  addr_in_range: assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
    else $error("imd_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
