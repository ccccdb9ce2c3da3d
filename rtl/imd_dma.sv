// AXI4 master for report-ring bursts and image reads.
module imd_dma
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter type axi_req_t = imd_pkg::axi_req_t,
    parameter type axi_rsp_t = imd_pkg::axi_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 wr_req_valid_i,
    input  dma_wr_req_t          wr_req_i,
    output logic                 wr_req_ready_o,
    input  logic                 wr_data_valid_i,
    input  logic         [127:0] wr_data_i,
    input  logic                 wr_data_last_i,
    output logic                 wr_data_ready_o,
    output logic                 wr_done_valid_o,
    output dma_wr_done_t         wr_done_o,
    input  logic                 rd_req_valid_i,
    input  dma_rd_req_t          rd_req_i,
    output logic                 rd_req_ready_o,
    output logic                 rd_data_valid_o,
    output dma_rd_data_t         rd_data_o,
    input  logic                 rd_data_ready_i,
    output axi_req_t             m_axi_req_o,
    input  axi_rsp_t             m_axi_rsp_i
);

  localparam int unsigned RdOutW = $clog2(AxiMaxRdOut + 1);
  localparam int unsigned WrBusW = $clog2(AxiMaxWrOut + 1);
  localparam logic [2:0] BeatSize = 3'd4;  // 16 bytes
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    tenant_t    tenant;
    logic [3:0] len;
  } wr_track_t;

  // Ports accept nothing until the first cycle after reset has ended
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // WRITE ADDRESS
  // Every channel that passes through the DMA has a skid slot behind its
  // output register, and the ready it gives is the slot's empty flag. No
  // ready of the DMA then waits on a ready from the other side in the same
  // cycle.
  logic                                  aw_valid_q;
  axi_ax_t                               aw_q;
  logic                                  aw_skid_valid_q;
  axi_ax_t                               aw_skid_q;
  logic                                  aw_free;
  logic                                  aw_load;
  axi_ax_t                               aw_in;
  logic                                  wr_req_fire;
  logic                                  btrack_in_ready;
  logic                                  btrack_out_valid;
  wr_track_t                             btrack_out;
  logic                                  btrack_pop;
  logic                                  wlen_in_ready;
  logic                                  wlen_out_valid;
  logic      [                      3:0] wlen_out;
  logic                                  wlen_pop;
  logic      [$clog2(AxiMaxWrOut+1)-1:0] btrack_count;
  logic      [$clog2(AxiMaxWrOut+1)-1:0] wlen_count;

  assign aw_free        = !aw_valid_q || m_axi_rsp_i.aw_ready;
  assign wr_req_ready_o = live_q && !aw_skid_valid_q && btrack_in_ready;
  assign wr_req_fire    = wr_req_valid_i && wr_req_ready_o;
  assign aw_load        = aw_free && (aw_skid_valid_q || wr_req_fire);

  always_comb begin
    aw_in       = '0;
    aw_in.id    = AxiIdRing;
    aw_in.addr  = wr_req_i.addr;
    aw_in.len   = {4'd0, wr_req_i.len};
    aw_in.size  = BeatSize;
    aw_in.burst = BurstIncr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q      <= 1'b0;
      aw_q            <= '0;
      aw_skid_valid_q <= 1'b0;
      aw_skid_q       <= '0;
    end else if (aw_free) begin
      aw_valid_q      <= aw_load;
      aw_skid_valid_q <= 1'b0;
      if (aw_skid_valid_q) begin
        aw_q <= aw_skid_q;
      end else if (wr_req_fire) begin
        aw_q <= aw_in;
      end
    end else if (wr_req_fire) begin
      aw_skid_valid_q <= 1'b1;
      aw_skid_q       <= aw_in;
    end
  end

  // Every accepted burst holds one entry here until its B response, which
  // bounds the bursts awaiting B at AxiMaxWrOut.
  imd_fifo #(
      .data_t(wr_track_t),
      .Depth (AxiMaxWrOut)
  ) u_btrack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_req_fire),
      .in_ready_o (btrack_in_ready),
      .in_data_i  ('{tenant: wr_req_i.tenant, len: wr_req_i.len}),
      .out_valid_o(btrack_out_valid),
      .out_ready_i(btrack_pop),
      .out_data_o (btrack_out),
      .count_o    (btrack_count)
  );

  // A burst's length enters here as its AW reaches the bus register, so no
  // W beat is taken before its AW is presented. It never fills ahead of
  // u_btrack, which holds the same bursts from their acceptance.
  imd_fifo #(
      .data_t(logic [3:0]),
      .Depth (AxiMaxWrOut)
  ) u_wlen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_load),
      .in_ready_o (wlen_in_ready),
      .in_data_i  (aw_skid_valid_q ? aw_skid_q.len[3:0] : wr_req_i.len),
      .out_valid_o(wlen_out_valid),
      .out_ready_i(wlen_pop),
      .out_data_o (wlen_out),
      .count_o    (wlen_count)
  );

  // WRITE DATA
  // WLAST comes from the burst length.
  logic         w_valid_q;
  axi_w_t       w_q;
  logic         w_skid_valid_q;
  axi_w_t       w_skid_q;
  axi_w_t       w_in;
  logic         w_free;
  logic         wr_data_fire;
  logic   [3:0] beat_q;
  logic         beat_last;

  assign w_free          = !w_valid_q || m_axi_rsp_i.w_ready;
  assign wr_data_ready_o = live_q && !w_skid_valid_q && wlen_out_valid;
  assign wr_data_fire    = wr_data_valid_i && wr_data_ready_o;
  assign beat_last       = (beat_q == wlen_out);
  assign wlen_pop        = wr_data_fire && beat_last;
  assign w_in            = '{data: wr_data_i, strb: '1, last: beat_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q      <= 1'b0;
      w_q            <= '0;
      w_skid_valid_q <= 1'b0;
      w_skid_q       <= '0;
      beat_q         <= '0;
    end else begin
      if (w_free) begin
        w_valid_q      <= w_skid_valid_q || wr_data_fire;
        w_skid_valid_q <= 1'b0;
        if (w_skid_valid_q) begin
          w_q <= w_skid_q;
        end else if (wr_data_fire) begin
          w_q <= w_in;
        end
      end else if (wr_data_fire) begin
        w_skid_valid_q <= 1'b1;
        w_skid_q       <= w_in;
      end
      if (wr_data_fire) begin
        beat_q <= beat_last ? '0 : beat_q + 4'd1;
      end
    end
  end

  // WRITE RESPONSE
  // A B response with no burst on the bus belongs to a transaction abandoned
  // by a reset. It is taken and ignored.
  logic                      b_ring;
  logic                      done_valid_q;
  dma_wr_done_t              done_q;
  logic         [WrBusW-1:0] wr_bus_q;  // bursts issued on AW and awaiting B

  assign b_ring     = live_q && m_axi_rsp_i.b_valid && (m_axi_rsp_i.b.id == AxiIdRing);
  assign btrack_pop = b_ring && (wr_bus_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bus_q <= '0;
    end else begin
      wr_bus_q <= wr_bus_q + WrBusW'(aw_valid_q && m_axi_rsp_i.aw_ready) - WrBusW'(btrack_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= btrack_pop;
      if (btrack_pop) begin
        done_q.tenant <= btrack_out.tenant;
        done_q.beats  <= {1'b0, btrack_out.len} + 5'd1;
        done_q.err    <= (m_axi_rsp_i.b.resp != RespOkay);
      end
    end
  end

  assign wr_done_valid_o = done_valid_q;
  assign wr_done_o       = done_q;

  // READ ADDRESS
  logic                 ar_valid_q;
  axi_ax_t              ar_q;
  logic                 ar_skid_valid_q;
  axi_ax_t              ar_skid_q;
  axi_ax_t              ar_in;
  logic                 ar_free;
  logic                 rd_req_fire;
  logic    [RdOutW-1:0] rd_out_q;
  logic                 rd_room;
  logic                 r_fire;
  logic                 r_image;
  logic                 r_done;
  logic    [RdOutW-1:0] rd_bus_q;  // bursts issued on AR and not yet ended

  assign ar_free        = !ar_valid_q || m_axi_rsp_i.ar_ready;
  assign rd_room        = (32'(rd_out_q) < AxiMaxRdOut);
  assign rd_req_ready_o = live_q && !ar_skid_valid_q && rd_room;
  assign rd_req_fire    = rd_req_valid_i && rd_req_ready_o;

  always_comb begin
    ar_in       = '0;
    ar_in.id    = AxiIdImage;
    ar_in.addr  = rd_req_i.addr;
    ar_in.len   = {4'd0, rd_req_i.len};
    ar_in.size  = BeatSize;
    ar_in.burst = BurstIncr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q      <= 1'b0;
      ar_q            <= '0;
      ar_skid_valid_q <= 1'b0;
      ar_skid_q       <= '0;
    end else if (ar_free) begin
      ar_valid_q      <= ar_skid_valid_q || rd_req_fire;
      ar_skid_valid_q <= 1'b0;
      if (ar_skid_valid_q) begin
        ar_q <= ar_skid_q;
      end else if (rd_req_fire) begin
        ar_q <= ar_in;
      end
    end else if (rd_req_fire) begin
      ar_skid_valid_q <= 1'b1;
      ar_skid_q       <= ar_in;
    end
  end

  // READ DATA
  // RREADY is the empty flag of the skid slot, so it never waits on the
  // image unit's ready in the same cycle.
  logic         rd_valid_q;
  dma_rd_data_t rd_q;
  logic         rd_skid_valid_q;
  dma_rd_data_t rd_skid_q;
  dma_rd_data_t rd_in;
  logic         rd_free;
  logic         r_ready;
  logic         r_keep;

  assign r_ready = live_q && !rd_skid_valid_q;
  assign rd_free = !rd_valid_q || rd_data_ready_i;
  assign r_fire = m_axi_rsp_i.r_valid && r_ready;
  // Beats with no burst on the bus are left over from before a reset
  assign r_image = (m_axi_rsp_i.r.id == AxiIdImage) && (rd_bus_q != '0);
  assign r_keep = r_fire && r_image;
  assign r_done = r_keep && m_axi_rsp_i.r.last;
  assign rd_in = '{
          data: m_axi_rsp_i.r.data,
          last: m_axi_rsp_i.r.last,
          err: (m_axi_rsp_i.r.resp != RespOkay)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q      <= 1'b0;
      rd_q            <= '0;
      rd_skid_valid_q <= 1'b0;
      rd_skid_q       <= '0;
      rd_out_q        <= '0;
      rd_bus_q        <= '0;
    end else begin
      if (rd_free) begin
        rd_valid_q      <= rd_skid_valid_q || r_keep;
        rd_skid_valid_q <= 1'b0;
        if (rd_skid_valid_q) begin
          rd_q <= rd_skid_q;
        end else if (r_keep) begin
          rd_q <= rd_in;
        end
      end else if (r_keep) begin
        rd_skid_valid_q <= 1'b1;
        rd_skid_q       <= rd_in;
      end
      rd_out_q <= rd_out_q + RdOutW'(rd_req_fire) - RdOutW'(r_done);
      rd_bus_q <= rd_bus_q + RdOutW'(ar_valid_q && m_axi_rsp_i.ar_ready) - RdOutW'(r_done);
    end
  end

  assign rd_data_valid_o = rd_valid_q;
  assign rd_data_o       = rd_q;

  logic unused;
  assign unused = ^{Cfg.NumLanes, btrack_count, wlen_count, wlen_in_ready};

  // BUS
  always_comb begin
    m_axi_req_o          = '0;
    m_axi_req_o.aw       = aw_q;
    m_axi_req_o.aw_valid = aw_valid_q;
    m_axi_req_o.w        = w_q;
    m_axi_req_o.w_valid  = w_valid_q;
    m_axi_req_o.b_ready  = live_q;
    m_axi_req_o.ar       = ar_q;
    m_axi_req_o.ar_valid = ar_valid_q;
    m_axi_req_o.r_ready  = r_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !m_axi_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_q
  ));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_q && !m_axi_rsp_i.w_ready |=> w_valid_q && $stable(
      w_q
  ));
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !m_axi_rsp_i.ar_ready |=> ar_valid_q && $stable(
      ar_q
  ));
  rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_q && !rd_data_ready_i |=> rd_valid_q && $stable(
      rd_q
  ));
  // Skid slots fill only behind a stalled bus register and hold until it moves
  aw_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_skid_valid_q |-> aw_valid_q);
  aw_skid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_skid_valid_q && !m_axi_rsp_i.aw_ready |=> aw_skid_valid_q && $stable(
      aw_skid_q
  ));
  w_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_skid_valid_q |-> w_valid_q);
  w_skid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_skid_valid_q && !m_axi_rsp_i.w_ready |=> w_skid_valid_q && $stable(
      w_skid_q
  ));
  ar_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_skid_valid_q |-> ar_valid_q);
  ar_skid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_skid_valid_q && !m_axi_rsp_i.ar_ready |=> ar_skid_valid_q && $stable(
      ar_skid_q
  ));
  rd_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_skid_valid_q |-> rd_valid_q);
  rd_skid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_skid_valid_q && !rd_data_ready_i |=> rd_skid_valid_q && $stable(
      rd_skid_q
  ));
  wlen_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> wlen_in_ready);
  wr_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_fire |-> (13'(wr_req_i.addr[11:0]) + ((13'(wr_req_i.len) + 13'd1) << 4)) <= 13'd4096);
  rd_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_fire |-> (13'(rd_req_i.addr[11:0]) + ((13'(rd_req_i.len) + 13'd1) << 4)) <= 13'd4096);
  wr_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_fire |-> wr_req_i.addr[3:0] == 4'd0);
  rd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_fire |-> rd_req_i.addr[3:0] == 4'd0);
  wr_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_fire |-> wr_data_last_i == beat_last);
  b_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btrack_pop |-> btrack_out_valid);
  b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rsp_i.b_valid |-> m_axi_rsp_i.b.id == AxiIdRing);
  r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rsp_i.r_valid |-> m_axi_rsp_i.r.id == AxiIdImage);
  wr_bus_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_bus_q) <= AxiMaxWrOut);
  rd_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_out_q) <= AxiMaxRdOut);

  // ring bursts with the last W beat taken and no B yet
  logic [WrBusW-1:0] w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_done_q <= '0;
    end else begin
      w_done_q <= w_done_q + WrBusW'(w_valid_q && m_axi_rsp_i.w_ready && w_q.last)
                  - WrBusW'(btrack_pop);
    end
  end

  b_after_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btrack_pop |-> w_done_q != '0)
  else $error("imd_dma: B response for a ring burst whose last W beat has not been taken");
`endif

endmodule
