// Per-context byte windows of a lane: chunk fetch, byte reads and block release.
module imd_lane_window
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter int unsigned NumBytes = 4,  // bytes read per pass
    localparam int unsigned NumCtx = Cfg.NumCtx
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumCtx-1:0] start_i,  // piece dispatched
    input len_t start_first_i,
    input len_t first_i[NumCtx],
    input len_t last_i[NumCtx],
    input logic [3:0] n_blocks_i[NumCtx],
    input block_t [MaxPieceBlocks-1:0] blocks_i[NumCtx],
    input len_t pos_i[NumCtx],
    input logic [NumCtx-1:0] active_i,  // scanning, keep the window filled
    input logic [NumCtx-1:0] ending_i,  // piece over, release the rest
    output logic [NumCtx-1:0] byte_ok_o,  // the chunk of the next byte is in the window
    input logic rd_valid_i,  // byte read for a pass, data the next cycle
    input ctx_t rd_ctx_i,
    output logic [NumBytes-1:0][7:0] rd_bytes_o,  // from the next byte on, within its chunk
    output logic [NumCtx-1:0] fetch_idle_o,
    output logic [NumCtx-1:0] released_o,
    // segment buffer
    output logic fetch_valid_o,
    output fetch_req_t fetch_req_o,
    input logic fetch_ready_i,
    input logic fetch_rsp_valid_i,
    input fetch_rsp_t fetch_rsp_i,
    output logic rel_valid_o,
    output block_t rel_block_o,
    input logic rel_ready_i
);

  localparam int unsigned ChunkNumW = LenW - 4;  // segment chunk number, one spare bit
  localparam int unsigned WinDepth = 2 * NumCtx;
  localparam int unsigned WinAddrW = $clog2(WinDepth);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  typedef logic [ChunkNumW-1:0] chunk_num_t;

  // CONTEXT STATE
  chunk_num_t              fetch_next_q[NumCtx];  // next chunk to fetch
  logic       [       1:0] chunk_vld_q [NumCtx];  // window half holds its chunk
  logic       [       1:0] fetch_out_q [NumCtx];  // fetches in flight
  logic       [       3:0] rel_idx_q   [NumCtx];  // next block to release

  logic       [NumCtx-1:0] fetch_need;
  logic       [NumCtx-1:0] rel_need;
  chunk_num_t              cur_chunk   [NumCtx];
  logic       [NumCtx-1:0] chunk_ready;

  // chunk and block of every context's next fetch
  chunk_t                  fetch_chunk [NumCtx];

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      // verilator lint_off UNUSEDSIGNAL
      logic [8:0] block_rel;
      // verilator lint_on UNUSEDSIGNAL
      logic [8:0] pos_block;
      cur_chunk[c] = chunk_num_t'(pos_i[c][LenW-1:5]);
      block_rel = 9'(fetch_next_q[c][ChunkNumW-1:1]) - 9'(first_i[c][LenW-1:6]);
      fetch_chunk[c] = {blocks_i[c][block_rel[3:0]], fetch_next_q[c][0]};
      fetch_need[c] = active_i[c] && (fetch_out_q[c] != 2'd3) &&
          ({fetch_next_q[c], 5'd0} < (ChunkNumW + 5)'(last_i[c])) &&
          (fetch_next_q[c] <= cur_chunk[c] + 1'b1);
      chunk_ready[c] = (fetch_next_q[c] > cur_chunk[c]) && chunk_vld_q[c][pos_i[c][5]];
      byte_ok_o[c] = chunk_ready[c];
      pos_block = 9'(pos_i[c][LenW-1:6]) - 9'(first_i[c][LenW-1:6]);
      rel_need[c] = (rel_idx_q[c] < n_blocks_i[c]) &&
          ((pos_block > 9'(rel_idx_q[c])) || (ending_i[c] && (fetch_out_q[c] == '0)));
      fetch_idle_o[c] = (fetch_out_q[c] == '0);
    end
  end

  // FETCH REQUESTS
  logic                     fetch_valid_q;
  fetch_req_t               fetch_req_q;
  logic       [ NumCtx-1:0] fetch_gnt;
  logic       [CtxIdxW-1:0] fetch_idx;
  logic                     fetch_any;
  logic                     fetch_load;

  assign fetch_load = !fetch_valid_q || fetch_ready_i;

  imd_rr_arb #(
      .N(NumCtx)
  ) u_fetch_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (fetch_need),
      .accept_i(fetch_load),
      .gnt_o   (fetch_gnt),
      .idx_o   (fetch_idx),
      .valid_o (fetch_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_req_q   <= '0;
    end else if (fetch_load) begin
      fetch_valid_q     <= fetch_any;
      fetch_req_q.chunk <= fetch_chunk[fetch_idx];
      fetch_req_q.ctx   <= ctx_t'(fetch_idx);
      fetch_req_q.sel   <= fetch_next_q[fetch_idx][0];
    end
  end

  assign fetch_valid_o = fetch_valid_q;
  assign fetch_req_o   = fetch_req_q;

  // WINDOW RAM
  // A chunk is never refilled while the next byte lies in it, so a byte read
  // cannot meet a write of the same entry.
  logic [WinAddrW-1:0] win_waddr;
  logic [WinAddrW-1:0] win_raddr;
  logic [       255:0] win_rdata;
  logic [         4:0] rd_idx_q;
  logic                win_read;

  assign win_waddr = WinAddrW'({fetch_rsp_i.ctx, fetch_rsp_i.sel});
  // Reads are enabled only for a context that exists, so pipeline flops that
  // are not yet reset never address past the window.
  assign win_read  = rd_valid_i && (32'(rd_ctx_i) < NumCtx);
  assign win_raddr = WinAddrW'({rd_ctx_i[CtxIdxW-1:0], pos_i[rd_ctx_i][5]});

  imd_ram_1r1w #(
      .Depth(WinDepth),
      .Width(256)
  ) u_window (
      .clk_i  (clk_i),
      .we_i   (fetch_rsp_valid_i),
      .waddr_i(win_waddr),
      .wdata_i(fetch_rsp_i.data),
      .re_i   (win_read),
      .raddr_i(win_raddr),
      .rdata_o(win_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
    end else if (win_read) begin
      rd_idx_q <= pos_i[rd_ctx_i][4:0];
    end
  end

  // Bytes past the end of the chunk read as zero and are never compared.
  // verilator lint_off UNUSEDSIGNAL
  logic [255:0] win_shifted;
  // verilator lint_on UNUSEDSIGNAL

  assign win_shifted = win_rdata >> {rd_idx_q, 3'd0};
  assign rd_bytes_o  = win_shifted[8*NumBytes-1:0];

  // BLOCK RELEASE
  logic                 rel_valid_q;
  block_t               rel_block_q;
  logic   [ NumCtx-1:0] rel_gnt;
  logic   [CtxIdxW-1:0] rel_idx;
  logic                 rel_any;
  logic                 rel_load;

  assign rel_load = !rel_valid_q || rel_ready_i;

  imd_rr_arb #(
      .N(NumCtx)
  ) u_rel_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rel_need),
      .accept_i(rel_load),
      .gnt_o   (rel_gnt),
      .idx_o   (rel_idx),
      .valid_o (rel_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_block_q <= '0;
    end else if (rel_load) begin
      rel_valid_q <= rel_any;
      rel_block_q <= blocks_i[rel_idx][rel_idx_q[rel_idx]];
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_block_o = rel_block_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      released_o[c] = (rel_idx_q[c] == n_blocks_i[c]);
    end
  end

  // CONTEXT UPDATE
  logic [NumCtx-1:0] fetch_take;
  logic [NumCtx-1:0] fetch_back;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      fetch_take[c] = fetch_load && fetch_gnt[c];
      fetch_back[c] = fetch_rsp_valid_i && (32'(fetch_rsp_i.ctx) == c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        fetch_next_q[c] <= '0;
        chunk_vld_q[c]  <= '0;
        fetch_out_q[c]  <= '0;
        rel_idx_q[c]    <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (start_i[c]) begin
          fetch_next_q[c] <= chunk_num_t'(start_first_i >> 5);
          chunk_vld_q[c]  <= '0;
          rel_idx_q[c]    <= '0;
        end else begin
          if (fetch_take[c]) begin
            fetch_next_q[c] <= fetch_next_q[c] + 1'b1;
            chunk_vld_q[c][fetch_next_q[c][0]] <= 1'b0;
          end
          if (fetch_back[c]) begin
            chunk_vld_q[c][fetch_rsp_i.sel] <= 1'b1;
          end
          if (rel_load && rel_gnt[c]) begin
            rel_idx_q[c] <= rel_idx_q[c] + 1'b1;
          end
        end
        fetch_out_q[c] <= fetch_out_q[c] + 2'(fetch_take[c]) - 2'(fetch_back[c]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_req_o
  ));

  rel_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_block_o
  ));

  fetch_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_rsp_valid_i |-> fetch_out_q[fetch_rsp_i.ctx] != '0)
  else
    $error("imd_lane_window: fetch response for context %0d with none in flight", fetch_rsp_i.ctx);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i & ~fetch_idle_o) == '0);
`endif

endmodule
