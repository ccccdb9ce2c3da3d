// One rule-memory bank: two independent halves, each a 256 x 512-bit RAM with its own pin registers.
module imd_bank
  import imd_pkg::*;
#(
    parameter  imd_cfg_t    Cfg     = ImdCfgFull,
    parameter  int unsigned BankIdx = 0,
    localparam int unsigned RowW    = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [         1:0] rd_i,
    input  logic [    RowW-1:0] rd_row_i[2],
    input  logic [         1:0] wr_i,
    input  logic [    RowW-1:0] wr_row_i,
    input  logic [LineBits-1:0] wdata_i,      // held until the write has passed MEM
    output logic [LineBits-1:0] rdata_o [2]
);

  localparam int unsigned Rows = 1 << RowW;

  // PIN REGISTERS
  logic [     1:0] ram_req;
  logic [     1:0] ram_we;
  logic [RowW-1:0] ram_addr[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req <= '0;
      ram_we  <= '0;
    end else begin
      ram_req <= rd_i | wr_i;
      ram_we  <= wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      ram_addr[s] <= wr_i[s] ? wr_row_i : rd_row_i[s];
    end
  end

  // HALVES
  for (genvar s = 0; s < 2; s++) begin : g_half
    imd_ram_sp #(
        .Depth(Rows),
        .Width(LineBits)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[s]),
        .we_i   (ram_we[s]),
        .addr_i (ram_addr[s]),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o[s])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  read_or_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_i & wr_i) == '0)
  else $error("imd_bank %0d: read and write on one half", BankIdx);
  bank_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) BankIdx < Cfg.NumBanks);
`endif

endmodule
