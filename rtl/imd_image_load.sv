// Image loader: streams host reads into rule-memory lines and checks the header.
module imd_image_load
  import imd_pkg::*;
#(
  parameter imd_cfg_t Cfg = ImdCfgFull
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                start_i,          // one-cycle pulse while idle
  input  logic         [63:0] host_addr_i,
  input  line_t               base_i,
  input  line_t               limit_i,
  output logic                busy_o,
  output logic                done_o,           // one-cycle pulse
  output cmd_result_e         result_o,         // valid with done_o
  output logic                rd_req_valid_o,
  output dma_rd_req_t         rd_req_o,
  input  logic                rd_req_ready_i,
  input  logic                rd_data_valid_i,
  input  dma_rd_data_t        rd_data_i,
  output logic                rd_data_ready_o,
  output logic                wr_valid_o,
  output rm_wr_t              wr_o,
  input  logic                wr_ready_i
);

  localparam int unsigned BeatsPerLine = LineBits / 128;
  localparam int unsigned BeatCntW = LineW + 2;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned PageW = 52;
  localparam int unsigned OffsetW = 8;  // 16-byte beats within a 4 KiB page
  localparam int unsigned OutW = $clog2(AxiMaxRdOut + 1);

  typedef logic [BeatCntW-1:0] beat_cnt_t;

  // STATE
  logic busy_q;
  logic fail_q;
  cmd_result_e fail_result_q;
  beat_cnt_t beats_left_q;  // beats not yet requested
  logic [PageW-1:0] page_q;
  logic [PageW-1:0] page_next_q;
  logic [OffsetW-1:0] offset_q;
  logic req_valid_q;
  dma_rd_req_t req_q;
  logic [OutW-1:0] out_q;  // requests accepted, last beat not seen
  logic [1:0] beat_idx_q;
  logic [2:0][127:0] beat_q;
  logic first_line_q;
  line_t wr_line_q;
  logic done_q;
  cmd_result_e result_q;

  // BURST SIZE
  // Bursts stop at the 4 KiB page end. The address is 64-byte aligned, so
  // every burst is a whole number of lines.
  logic [OffsetW:0] to_page;
  logic [4:0] burst;
  logic load_req;
  logic [OffsetW:0] offset_sum;

  always_comb begin
    to_page = (OffsetW + 1)'(1 << OffsetW) - {1'b0, offset_q};
    burst   = 5'(MaxBurst);
    if (beats_left_q < beat_cnt_t'(burst)) begin
      burst = 5'(beats_left_q);
    end
    if (to_page < (OffsetW + 1)'(burst)) begin
      burst = 5'(to_page);
    end
  end

  assign load_req   = busy_q && !fail_q && !req_valid_q && (beats_left_q != '0) &&
                      (out_q < OutW'(AxiMaxRdOut));
  assign offset_sum = {1'b0, offset_q} + (OffsetW + 1)'(burst);

  // REQUESTS
  logic req_fire;
  logic beat_fire;
  logic last_fire;

  assign req_fire  = req_valid_q && rd_req_ready_i;
  assign beat_fire = rd_data_valid_i && rd_data_ready_o;
  assign last_fire = beat_fire && rd_data_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_left_q <= '0;
      page_q       <= '0;
      page_next_q  <= '0;
      offset_q     <= '0;
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      out_q        <= '0;
    end else begin
      if (start_i) begin
        beats_left_q <= beat_cnt_t'({limit_i, 2'b00});
        page_q       <= host_addr_i[63:12];
        page_next_q  <= host_addr_i[63:12] + 1'b1;
        offset_q     <= {host_addr_i[11:6], 2'b00};
      end else if (load_req) begin
        beats_left_q <= beats_left_q - beat_cnt_t'(burst);
        offset_q     <= offset_sum[OffsetW-1:0];
        if (offset_sum[OffsetW]) begin
          page_q      <= page_next_q;
          page_next_q <= page_next_q + 1'b1;
        end
      end

      if (load_req) begin
        req_valid_q <= 1'b1;
        req_q.addr  <= {page_q, offset_q, 4'h0};
        req_q.len   <= 4'(burst - 5'd1);
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end

      out_q <= out_q + OutW'(req_fire) - OutW'(last_fire);
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  // HEADER CHECK
  // The header fields sit in the first beat of line 0.
  // Reserved header fields and the pattern count are not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  header_line_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic header_bad;

  assign header = header_line_t'({384'b0, rd_data_i.data});
  assign header_bad = (header.kind != LineHeader) || (header.magic != ImageMagic) ||
                      (header.version != ImageVersion) || (header.n_lines == '0) ||
                      (header.n_lines > 16'(limit_i));

  // LINE ASSEMBLY
  logic line_in_ready;
  logic line_push;
  rm_wr_t line_in;
  logic line_out_valid;
  logic fifo_empty;
  logic beat_err;
  logic beat_header_bad;
  logic [1:0] line_count;

  assign beat_err = beat_fire && !fail_q && rd_data_i.err;
  assign beat_header_bad = beat_fire && !fail_q && !rd_data_i.err && first_line_q &&
                           (beat_idx_q == '0) && header_bad;
  assign line_push = beat_fire && !fail_q && !rd_data_i.err && (beat_idx_q == 2'(BeatsPerLine - 1));
  assign line_in.line = wr_line_q;
  assign line_in.data = {rd_data_i.data, beat_q[2], beat_q[1], beat_q[0]};

  // After a failure the remaining beats are taken and dropped.
  assign rd_data_ready_o = busy_q && (fail_q || (beat_idx_q != 2'(BeatsPerLine - 1)) ||
                                      line_in_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_idx_q   <= '0;
      first_line_q <= 1'b0;
      wr_line_q    <= '0;
    end else if (start_i) begin
      beat_idx_q   <= '0;
      first_line_q <= 1'b1;
      wr_line_q    <= base_i;
    end else if (beat_fire && !fail_q && !rd_data_i.err && !beat_header_bad) begin
      beat_idx_q <= beat_idx_q + 1'b1;
      if (line_push) begin
        first_line_q <= 1'b0;
        wr_line_q    <= wr_line_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && (beat_idx_q != 2'(BeatsPerLine - 1))) begin
      beat_q[beat_idx_q] <= rd_data_i.data;
    end
  end

  imd_fifo #(
      .data_t(rm_wr_t),
      .Depth (2)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (line_push),
      .in_ready_o (line_in_ready),
      .in_data_i  (line_in),
      .out_valid_o(line_out_valid),
      .out_ready_i(wr_ready_i),
      .out_data_o (wr_o),
      .count_o    (line_count)
  );

  assign wr_valid_o = line_out_valid;
  assign fifo_empty = (line_count == '0);

  // COMPLETION
  logic finish;

  assign finish = busy_q && !req_valid_q && !load_req && (out_q == '0) && fifo_empty &&
                  (fail_q || (beats_left_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      fail_q        <= 1'b0;
      fail_result_q <= CmdOk;
      done_q        <= 1'b0;
      result_q      <= CmdOk;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q        <= 1'b1;
        fail_q        <= 1'b0;
        fail_result_q <= CmdOk;
      end else if (finish) begin
        busy_q   <= 1'b0;
        done_q   <= 1'b1;
        result_q <= fail_q ? fail_result_q : CmdOk;
      end else if (beat_err) begin
        fail_q        <= 1'b1;
        fail_result_q <= CmdDmaErr;
      end else if (beat_header_bad) begin
        fail_q        <= 1'b1;
        fail_result_q <= CmdBadHeader;
      end
    end
  end

  // Bits below the line size are ignored, the source is always line aligned.
  logic unused_addr;

  assign unused_addr = ^host_addr_i[5:0];

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign result_o    = result_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q && (limit_i != '0));
  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  req_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (13'(rd_req_o.addr[11:0]) + ((13'(rd_req_o.len) + 13'd1) << 4)) <= 13'h1000);
  req_whole_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (rd_req_o.len[1:0] == 2'b11) && (rd_req_o.addr[5:0] == '0));
  out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_q <= OutW'(AxiMaxRdOut));
  data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_i |-> (out_q != '0));
  wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
  wr_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_push |-> (wr_line_q - base_i) < limit_i);
  region_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (32'(base_i) + 32'(limit_i)) <= Cfg.NumBanks * 512);
`endif

endmodule
