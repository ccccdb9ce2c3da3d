// Reset check of the reduced imd_top netlist, started from X in Icarus.
`timescale 1ns / 10ps

module imd_gls_reset_tb;

  // PORT LAYOUT
  // Icarus cannot read imd_pkg, so the port structs are restated here. The
  // build fails on any port width that differs from the netlist's.
  typedef struct packed {
    logic [5:0]  tenant;
    logic [13:0] flow;
    logic        open;
    logic        close;
  } seg_user_t;

  typedef struct packed {
    logic         tvalid;
    logic [127:0] tdata;
    logic [15:0]  tkeep;
    logic         tlast;
    seg_user_t    tuser;
  } seg_req_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } axi_ax_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi_w_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    logic [3:0]   b_id;
    logic [1:0]   b_resp;
    logic         b_valid;
    logic         ar_ready;
    logic [3:0]   r_id;
    logic [127:0] r_data;
    logic [1:0]   r_resp;
    logic         r_last;
    logic         r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic        tvalid;
    logic [63:0] tdata;
    logic        tlast;
  } cpl_req_t;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [15:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // EXPECTED VALUES
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCfg0 = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegCtrl = 16'h0010;
  localparam logic [31:0] IdValue = 32'h494D_4431;
  localparam logic [31:0] Cfg0Small = {8'd12, 8'd8, 8'd4, 8'd4};  // contexts, tenants, banks, lanes
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned InitLimit = 20000;
  localparam int unsigned RecordLimit = 2000;

  // The segment offered in the first cycle after release: four bytes that
  // open flow 1 of tenant 0, which is still disabled, so its record must
  // carry StTenantOff and FlagOpen.
  localparam logic [13:0] SegFlow = 14'd1;
  localparam logic [15:0] SegBytes = 16'd4;
  localparam logic [3:0] StTenantOff = 4'd4;
  localparam logic [7:0] FlagOpen = 8'h01;

  logic     clk;
  logic     rst_n;
  seg_req_t seg_req;
  logic     seg_tready;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  cpl_req_t cpl_req;
  logic     cpl_tready;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic     irq;
  int       errors = 0;
  int       checks = 0;
  bit       released = 1'b0;
  int       cycles_after_release = 0;
  int       seg_taken_at = -1;
  int       b_taken_at = -1;
  int       r_taken_at = -1;
  int       record_beats = 0;
  logic [63:0] record[3];

  imd_top u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .s_seg_req_i(seg_req),
    .s_seg_rsp_o(seg_tready),
    .m_axi_req_o(axi_req),
    .m_axi_rsp_i(axi_rsp),
    .m_cpl_req_o(cpl_req),
    .m_cpl_rsp_i(cpl_tready),
    .s_apb_req_i(apb_req),
    .s_apb_rsp_o(apb_rsp),
    .irq_o      (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CONTROL OUTPUTS
  function automatic logic [11:0] control();
    return {seg_tready, axi_req.aw_valid, axi_req.w_valid, axi_req.w.last, axi_req.b_ready,
            axi_req.ar_valid, axi_req.r_ready, cpl_req.tvalid, cpl_req.tlast, apb_rsp.pready,
            apb_rsp.pslverr, irq};
  endfunction

  function automatic logic [7:0] accepting();
    return {seg_tready, axi_req.aw_valid, axi_req.w_valid, axi_req.ar_valid, axi_req.b_ready,
            axi_req.r_ready, cpl_req.tvalid, apb_rsp.pready};
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s (control %b)", $time, what, control());
  endtask

  task automatic check_known(input string phase);
    checks++;
    if (^control() === 1'bx) fail({"control output unknown ", phase});
  endtask

  // Every check samples at the falling edge, half a cycle after the outputs
  // change.
  task automatic cycle();
    @(negedge clk);
  endtask

  // APB ACCESS
  // The setup phase is driven just after a rising edge, and the access phase
  // must end at the next edge, because PREADY is high from the first edge
  // after release.
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic slverr);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = 4'hF;
    apb_req.pprot = 3'b000;
    @(posedge clk);
    #1 apb_req.penable = 1'b1;
    cycle();
    check_known("in an APB access");
    if (apb_rsp.pready !== 1'b1) fail($sformatf("PREADY low in the access phase of 0x%03h", addr));
    rdata = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(posedge clk);
    #1 apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, rdata, slverr);
    if (slverr !== 1'b0 || (rdata & mask) !== (expected & mask)) begin
      fail($sformatf("read 0x%03h gave 0x%08h slverr %b, expected 0x%08h", addr, rdata, slverr,
                     expected & mask));
    end
  endtask

  initial begin
    logic [31:0] status;
    logic slverr;
    logic ready_before;
    int status_reads;
    int waited;

    // UNKNOWN START
    // Every input starts at X, and the reset is X for two cycles.
    rst_n = 1'bx;
    seg_req = 'x;
    axi_rsp = 'x;
    cpl_tready = 1'bx;
    apb_req = 'x;
    repeat (2) cycle();

    // IN RESET
    // Every input offers a transfer while the reset is low.
    #1 rst_n = 1'b0;
    seg_req = '1;
    axi_rsp = '1;
    cpl_tready = 1'b1;
    apb_req = '1;
    for (int i = 0; i < ResetCycles; i++) begin
      cycle();
      check_known("in reset");
      if (accepting() !== '0) fail("a port accepts a transfer in reset");
    end

    // RELEASE
    // The reset is released just after a rising edge. In that cycle the
    // first APB access starts, a segment beat is offered, and a B response
    // and an R beat arrive that belong to no transaction, which the master
    // must take and ignore.
    seg_req = '0;
    axi_rsp = '0;
    cpl_tready = 1'b1;
    apb_req = '0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    released = 1'b1;
    seg_req.tvalid = 1'b1;
    seg_req.tdata = 128'h6463_6261;
    seg_req.tkeep = 16'h000F;
    seg_req.tlast = 1'b1;
    seg_req.tuser.flow = SegFlow;
    seg_req.tuser.open = 1'b1;
    axi_rsp.b_valid = 1'b1;
    axi_rsp.r_valid = 1'b1;
    axi_rsp.r_last = 1'b1;
    expect_read(RegId, '1, IdValue);
    expect_read(RegCfg0, '1, Cfg0Small);
    expect_read(RegCtrl, '1, '0);
    apb(1'b1, RegCtrl, 32'h1, status, slverr);
    if (slverr !== 1'b0) fail("write of RegCtrl refused");
    expect_read(RegCtrl, 32'h1, 32'h1);

    // INITIALIZATION
    // TREADY must stay low until RegStatus shows the sweeps ended.
    status_reads = 0;
    status = '0;
    while (status[0] !== 1'b1 && status_reads < InitLimit) begin
      // TREADY is taken in the cycle whose last edge samples the status.
      ready_before = seg_tready;
      apb(1'b0, RegStatus, '0, status, slverr);
      if (status[0] !== 1'b1 && ready_before !== 1'b0) fail("TREADY high before initialization");
      if (^status[1:0] === 1'bx) fail("RegStatus unknown");
      status_reads++;
    end
    if (status[0] !== 1'b1) fail("initialization not done");

    // SERVED
    // The segment offered at release is taken once the sweeps end, and its
    // record follows. The stray B and R beats are taken, and no AXI request
    // follows them.
    waited = 0;
    while (record_beats < 3 && waited < RecordLimit) begin
      cycle();
      waited++;
    end
    if (seg_taken_at < 0) fail("segment offered at release never taken");
    if (b_taken_at < 0) fail("B response offered at release never taken");
    if (r_taken_at < 0) fail("R beat offered at release never taken");
    if (record_beats != 3) begin
      fail($sformatf("%0d record beats for the segment offered at release", record_beats));
    end else begin
      check_record();
    end
    for (int i = 0; i < 64; i++) begin
      cycle();
      check_known("after initialization");
    end
    if (seg_tready !== 1'b1) fail("TREADY low after initialization");
    if (record_beats != 3) fail("more completion beats than the record's three");
    $display("taken at edge %0d (segment beat), %0d (B) and %0d (R) after release",
             seg_taken_at, b_taken_at, r_taken_at);

    $display("%0d checks, %0d status reads, %0d errors", checks, status_reads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  task automatic check_record();
    logic [63:0] expected[3];
    expected[0] = '0;
    expected[0][37:24] = SegFlow;
    expected[0][43:40] = StTenantOff;
    expected[0][51:44] = FlagOpen;
    expected[1] = '0;
    expected[2] = '0;
    expected[2][15:0] = SegBytes;
    for (int b = 0; b < 3; b++) begin
      if (record[b] !== expected[b]) begin
        fail($sformatf("record beat %0d is 0x%016h, expected 0x%016h", b, record[b], expected[b]));
      end
    end
  endtask

  // HANDSHAKES AFTER RELEASE
  // A transfer is seen at the falling edge before the rising edge that
  // takes it, and the offer is withdrawn just after that edge. Edges are
  // counted from the first rising edge after release, edge 1. Outputs stay
  // known on every cycle after release.
  always @(negedge clk) begin
    if (released) begin
      check_known("after release");
      if (axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.ar_valid !== 1'b0) begin
        fail("AXI request after release with nothing configured");
      end
    end
  end

  always @(negedge clk) begin
    if (released && seg_req.tvalid && seg_tready === 1'b1) begin
      seg_taken_at = cycles_after_release + 1;
      @(posedge clk) #1 seg_req.tvalid = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (released && axi_rsp.b_valid && axi_req.b_ready === 1'b1) begin
      b_taken_at = cycles_after_release + 1;
      @(posedge clk) #1 axi_rsp.b_valid = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (released && axi_rsp.r_valid && axi_req.r_ready === 1'b1) begin
      r_taken_at = cycles_after_release + 1;
      @(posedge clk) #1 axi_rsp.r_valid = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (released && cpl_req.tvalid === 1'b1 && cpl_tready) begin
      if (record_beats < 3) begin
        record[record_beats] = cpl_req.tdata;
        if (cpl_req.tlast !== (record_beats == 2)) fail("TLAST not on beat 2 of the record");
      end
      record_beats++;
    end
  end

  always @(posedge clk) begin
    if (released) cycles_after_release++;
  end
endmodule
