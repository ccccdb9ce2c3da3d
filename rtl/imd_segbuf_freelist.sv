// Free list of identifiers in a two-port RAM, filled by a sweep after reset.
module imd_segbuf_freelist #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 10,
    parameter  int unsigned TagW  = 1,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             init_done_o,
    // allocation
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_i,
    // return
    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    input  logic [ TagW-1:0] push_tag_i,
    // a returned entry can be popped from now on
    output logic             seen_valid_o,
    output logic [ TagW-1:0] seen_tag_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  logic               sweep_q;
  logic [   PtrW-1:0] sweep_ptr_q;
  logic               done_q;
  logic [   PtrW-1:0] wr_ptr_q;
  logic [   PtrW-1:0] rd_ptr_q;
  logic [   CntW-1:0] ram_cnt_q;  // entries written and readable
  logic               rd_pend_q;  // read data arrives this cycle

  logic               ram_we;
  logic [   PtrW-1:0] ram_waddr;
  logic [  Width-1:0] ram_wdata;
  logic               ram_re;
  logic [  Width-1:0] ram_rdata;
  logic [OutCntW-1:0] out_cnt;
  logic               out_in_ready;

  // SWEEP AND POINTERS
  // Reads are started from registered state only. Three entries in the output
  // FIFO or on their way keep one pop per cycle sustained.
  assign ram_re = !sweep_q && (ram_cnt_q != '0) && (32'(out_cnt) + 32'(rd_pend_q) < OutDepth - 1);

  always_comb begin
    ram_we    = push_i;
    ram_waddr = wr_ptr_q;
    ram_wdata = push_data_i;
    if (sweep_q) begin
      ram_we    = 1'b1;
      ram_waddr = sweep_ptr_q;
      ram_wdata = Width'(sweep_ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_ptr_q <= '0;
      done_q      <= 1'b0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_cnt_q   <= '0;
      rd_pend_q   <= 1'b0;
    end else begin
      rd_pend_q <= ram_re;
      if (sweep_q) begin
        sweep_ptr_q <= sweep_ptr_q + 1'b1;
        if (32'(sweep_ptr_q) == Depth - 1) begin
          sweep_q   <= 1'b0;
          ram_cnt_q <= CntW'(Depth);
        end
      end else begin
        if (push_i) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
        end
        if (ram_re) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        ram_cnt_q <= ram_cnt_q + CntW'(push_i) - CntW'(ram_re);
      end
      if (!sweep_q && pop_valid_o) begin
        done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = done_q;

  // STORAGE
  imd_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // OUTPUT FIFO
  imd_fifo #(
      .data_t(logic [Width-1:0]),
      .Depth (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pend_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(pop_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (pop_data_o),
      .count_o    (out_cnt)
  );

  // RETURN NOTICE
  // A push reaches the output FIFO three cycles later at the earliest, so the
  // notice waits as long. An admission granted on it then always finds an entry.
  localparam int unsigned SeenDelay = 3;

  logic [SeenDelay-1:0]           seen_valid_q;
  logic [SeenDelay-1:0][TagW-1:0] seen_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= '0;
      seen_tag_q   <= '0;
    end else begin
      seen_valid_q <= {seen_valid_q[SeenDelay-2:0], push_i && !sweep_q};
      seen_tag_q   <= {seen_tag_q[SeenDelay-2:0], push_tag_i};
    end
  end

  assign seen_valid_o = seen_valid_q[SeenDelay-1];
  assign seen_tag_o   = seen_tag_q[SeenDelay-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == (1 << PtrW))
    else $fatal(1, "imd_segbuf_freelist: Depth must be a power of two");
  end

  // Identifiers handed out and not yet returned
  logic [Depth-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (pop_i && pop_valid_o) begin
        out_q[PtrW'(pop_data_o)] <= 1'b1;
      end
      if (push_i) begin
        out_q[PtrW'(push_data_i)] <= 1'b0;
      end
    end
  end

  pop_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pop_i && pop_valid_o) || !out_q[PtrW'(pop_data_o)])
  else $error("imd_segbuf_freelist: entry %0d handed out twice", pop_data_o);
  push_is_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_i || out_q[PtrW'(push_data_i)])
  else $error("imd_segbuf_freelist: entry %0d returned while free", push_data_i);
  no_push_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sweep_q && push_i));
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !push_i || (32'(ram_cnt_q) + 32'(out_cnt) + 32'(rd_pend_q) < Depth));
  out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_pend_q || out_in_ready);
  pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || pop_valid_o);
`endif

endmodule
