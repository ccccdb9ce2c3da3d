// Unit testbench of the DMA master against a host-memory AXI slave model.
interface dma_if (
    input logic clk
);
  import imd_pkg::*;
  logic                 rst_ni;
  logic                 wr_req_valid;
  dma_wr_req_t          wr_req;
  logic                 wr_req_ready;
  logic                 wr_data_valid;
  logic         [127:0] wr_data;
  logic                 wr_data_last;
  logic                 wr_data_ready;
  logic                 wr_done_valid;
  dma_wr_done_t         wr_done;
  logic                 rd_req_valid;
  dma_rd_req_t          rd_req;
  logic                 rd_req_ready;
  logic                 rd_data_valid;
  dma_rd_data_t         rd_data;
  logic                 rd_data_ready;
  axi_req_t             axi_req;
  axi_rsp_t             axi_rsp;
endinterface

package tb_dma_pkg;
  import imd_pkg::*;

  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("FAILED: %s", msg);
  endfunction

  function automatic logic [127:0] host_word(logic [63:0] addr);
    return {addr ^ 64'hA5A5_0F0F_3C3C_9696, ~addr};
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  typedef struct {
    tenant_t     tenant;
    logic [63:0] addr;
    int unsigned beats;
  } burst_t;

  // Write requests and beats from the report path side
  class wr_source;
    virtual dma_if vif;
    burst_t req_q[$];  // not yet offered or accepted
    logic [128:0] beat_q[$];  // {last, data}
    burst_t sent_q[$];  // accepted, awaiting their B
    logic [128:0] exp_w_q[$];
    int unsigned bursts_made;
    int unsigned busy_pct;
    bit full_rate;  // every request and beat offered at once
    bit single;  // bursts of one beat

    function new(virtual dma_if vif);
      this.vif = vif;
      busy_pct = 60;
    endfunction

    function void make_burst();
      burst_t b;
      logic [63:0] page;
      int unsigned room;
      b.tenant = tenant_t'($urandom_range(63));
      page     = {$urandom(), $urandom()} & ~64'hFFF;
      b.addr   = page | (64'($urandom_range(255)) << 4);
      room     = 256 - 32'(b.addr[11:4]);
      b.beats  = single ? 1 : $urandom_range(1, (room < 16) ? room : 16);
      req_q.push_back(b);
      for (int unsigned i = 0; i < b.beats; i++) begin
        logic [128:0] beat;
        beat = {(i == b.beats - 1), {$urandom(), $urandom(), $urandom(), $urandom()}};
        beat_q.push_back(beat);
        exp_w_q.push_back(beat);
      end
      bursts_made++;
    endfunction

    function void reset();
      req_q.delete();
      beat_q.delete();
      sent_q.delete();
      exp_w_q.delete();
    endfunction

    function void drive(bit enable);
      if (enable && req_q.size() < 3 && chance(busy_pct)) make_burst();
      vif.wr_req_valid = (req_q.size() != 0) && (full_rate || chance(80) || vif.wr_req_valid);
      if (req_q.size() != 0) begin
        vif.wr_req.tenant = req_q[0].tenant;
        vif.wr_req.addr   = req_q[0].addr;
        vif.wr_req.len    = 4'(req_q[0].beats - 1);
      end
      vif.wr_data_valid = (beat_q.size() != 0) && (full_rate || chance(80) || vif.wr_data_valid);
      if (beat_q.size() != 0) begin
        vif.wr_data      = beat_q[0][127:0];
        vif.wr_data_last = beat_q[0][128];
      end
    endfunction

    function void sample ();
      if (vif.wr_req_valid && vif.wr_req_ready) sent_q.push_back(req_q.pop_front());
      if (vif.wr_data_valid && vif.wr_data_ready) void'(beat_q.pop_front());
    endfunction
  endclass

  // Read requests from the image side and the checker of their data
  class rd_agent;
    virtual dma_if         vif;
    dma_rd_req_t           req_q         [$];
    logic          [128:0] exp_q         [$];  // {last, data}
    bit                    err_q         [$];  // filled by the slave in bus order
    int unsigned           beats_checked;
    bit                    full_rate;

    function new(virtual dma_if vif);
      this.vif = vif;
    endfunction

    function void reset();
      req_q.delete();
      exp_q.delete();
      err_q.delete();
    endfunction

    function void drive(bit enable);
      if (enable && req_q.size() < 2 && chance(30)) begin
        dma_rd_req_t r;
        int unsigned room;
        r.addr = ({$urandom(), $urandom()} & ~64'hFFF) | (64'($urandom_range(255)) << 4);
        room   = 256 - 32'(r.addr[11:4]);
        r.len  = 4'($urandom_range(0, ((room < 16) ? room : 16) - 1));
        req_q.push_back(r);
        for (int unsigned i = 0; i <= 32'(r.len); i++) begin
          exp_q.push_back({(i == 32'(r.len)), host_word(r.addr + 64'(i * 16))});
        end
      end
      vif.rd_req_valid = (req_q.size() != 0) && (chance(80) || vif.rd_req_valid);
      if (req_q.size() != 0) vif.rd_req = req_q[0];
      vif.rd_data_ready = full_rate || chance(70);
    endfunction

    function void sample ();
      if (vif.rd_req_valid && vif.rd_req_ready) void'(req_q.pop_front());
      if (vif.rd_data_valid && vif.rd_data_ready) begin
        if (exp_q.size() == 0 || err_q.size() == 0) begin
          fail("read data with no read outstanding");
        end else begin
          logic [128:0] e;
          bit err;
          e   = exp_q.pop_front();
          err = err_q.pop_front();
          if (vif.rd_data.data != e[127:0] || vif.rd_data.last != e[128]
              || vif.rd_data.err != err) begin
            fail($sformatf(
                 "read beat mismatch: data %h last %0d err %0d, expected %h %0d %0d",
                 vif.rd_data.data,
                 vif.rd_data.last,
                 vif.rd_data.err,
                 e[127:0],
                 e[128],
                 err
                 ));
          end
          beats_checked++;
        end
      end
    endfunction
  endclass

  // Host memory: AXI slave with random stalls, delays and error responses
  class axi_slave;
    virtual dma_if vif;
    wr_source wsrc;
    rd_agent rd;
    int unsigned aw_count;  // AW handshakes
    int unsigned w_bursts;  // W bursts ended with WLAST
    int unsigned b_wait_q[$];  // bursts with W done: cycles until B
    int unsigned wr_open;  // accepted AWs without B
    axi_ax_t ar_q[$];
    int unsigned r_beat;
    int unsigned rd_open;
    int unsigned err_pct;
    bit b_err_now;
    bit r_err_now;
    int unsigned max_wr_open;
    int unsigned max_rd_open;
    int unsigned b_count;
    int unsigned b_errs;
    dma_wr_done_t done_q[$];
    int unsigned stale_b;  // responses of transactions abandoned by a reset
    int unsigned stale_r;
    bit b_is_stale;
    bit r_is_stale;
    int unsigned stale_sent;
    int unsigned stale_delay;  // cycles after release before the late responses
    bit full_rate;  // every ready high, B and R at once
    int unsigned w_beats;
    int unsigned r_refused;  // R beats offered and not taken

    function new(virtual dma_if vif, wr_source wsrc, rd_agent rd);
      this.vif  = vif;
      this.wsrc = wsrc;
      this.rd   = rd;
      err_pct   = 10;
    endfunction

    // The host completes abandoned transactions late, after the block's reset
    function void reset();
      stale_b = b_wait_q.size();
      stale_r = (ar_q.size() != 0) ? 32'(ar_q[0].len) + 1 - r_beat : 0;
      stale_delay = 6;
      b_wait_q.delete();
      ar_q.delete();
      aw_count = 0;
      w_bursts = 0;
      wr_open  = 0;
      rd_open  = 0;
      r_beat   = 0;
    endfunction

    function void drive();
      vif.axi_rsp = '0;
      b_is_stale  = 1'b0;
      r_is_stale  = 1'b0;
      if (vif.rst_ni && (stale_b != 0 || stale_r != 0)) begin
        vif.axi_rsp.w_ready = chance(70);
        if (stale_delay != 0) begin
          stale_delay--;
          return;
        end
        if (stale_b != 0 && chance(60)) begin
          vif.axi_rsp.b_valid = 1'b1;
          vif.axi_rsp.b.id    = AxiIdRing;
          vif.axi_rsp.b.resp  = chance(50) ? 2'b10 : 2'b00;
          b_is_stale          = 1'b1;
        end
        if (stale_r != 0 && chance(60)) begin
          vif.axi_rsp.r_valid = 1'b1;
          vif.axi_rsp.r.id    = AxiIdImage;
          vif.axi_rsp.r.data  = {$urandom(), $urandom(), $urandom(), $urandom()};
          vif.axi_rsp.r.last  = (stale_r == 1);
          vif.axi_rsp.r.resp  = chance(50) ? 2'b10 : 2'b00;
          r_is_stale          = 1'b1;
        end
        return;
      end
      vif.axi_rsp.aw_ready = full_rate || chance(60);
      vif.axi_rsp.w_ready  = full_rate || chance(70);
      vif.axi_rsp.ar_ready = full_rate || chance(60);
      foreach (b_wait_q[i]) if (b_wait_q[i] != 0) b_wait_q[i]--;
      b_err_now = chance(err_pct);
      if (b_wait_q.size() != 0 && b_wait_q[0] == 0 && (full_rate || chance(70))) begin
        vif.axi_rsp.b_valid = 1'b1;
        vif.axi_rsp.b.id    = AxiIdRing;
        vif.axi_rsp.b.resp  = b_err_now ? 2'b10 : 2'b00;
      end
      r_err_now = chance(err_pct / 2);
      if (ar_q.size() != 0 && (full_rate || chance(70))) begin
        vif.axi_rsp.r_valid = 1'b1;
        vif.axi_rsp.r.id    = AxiIdImage;
        vif.axi_rsp.r.data  = host_word(ar_q[0].addr + 64'(r_beat * 16));
        vif.axi_rsp.r.last  = (r_beat == 32'(ar_q[0].len));
        vif.axi_rsp.r.resp  = r_err_now ? 2'b10 : 2'b00;
      end
    endfunction

    function void check_ax(axi_ax_t ax, logic [3:0] id, string name);
      if (ax.id != id || ax.size != 3'd4 || ax.burst != 2'b01 || ax.cache != 4'd0
          || ax.prot != 3'd0 || ax.len > 8'd15) begin
        fail($sformatf("%s fields wrong: %p", name, ax));
      end
      if (32'(ax.addr[11:0]) + (32'(ax.len) + 1) * 16 > 4096) begin
        fail($sformatf("%s crosses 4 KiB: %h len %0d", name, ax.addr, ax.len));
      end
    endfunction

    function void sample ();
      axi_req_t q;
      axi_rsp_t s;
      q = vif.axi_req;
      s = vif.axi_rsp;
      if (b_is_stale && q.b_ready) begin
        stale_b--;
        stale_sent++;
      end
      if (r_is_stale && q.r_ready) begin
        stale_r--;
        stale_sent++;
      end
      if (b_is_stale) s.b_valid = 1'b0;
      if (r_is_stale) s.r_valid = 1'b0;

      // a burst's W beats are never presented before its AW
      if (q.w_valid && w_bursts >= aw_count + 32'(q.aw_valid)) begin
        fail("W presented ahead of its AW");
      end

      // write address
      if (q.aw_valid && s.aw_ready) begin
        burst_t exp;
        check_ax(q.aw, AxiIdRing, "AW");
        if (wsrc.sent_q.size() <= wr_open) begin
          fail("AW with no accepted request");
        end else begin
          exp = wsrc.sent_q[wr_open];
          if (q.aw.addr != exp.addr || 32'(q.aw.len) + 1 != exp.beats) begin
            fail($sformatf(
                 "AW %h len %0d, expected %h beats %0d", q.aw.addr, q.aw.len, exp.addr, exp.beats));
          end
        end
        aw_count++;
        if (aw_count <= w_bursts) b_wait_q.push_back(full_rate ? 0 : $urandom_range(0, 12));
        wr_open++;
        if (wr_open > max_wr_open) max_wr_open = wr_open;
        if (wr_open > AxiMaxWrOut) fail("more than AxiMaxWrOut writes awaiting B");
      end

      // write data
      if (q.w_valid && s.w_ready) begin
        logic [128:0] e;
        w_beats++;
        if (q.w.strb != '1) fail("WSTRB not all ones");
        if (wsrc.exp_w_q.size() == 0) begin
          fail("unexpected W beat");
        end else begin
          e = wsrc.exp_w_q.pop_front();
          if (q.w.data != e[127:0] || q.w.last != e[128]) begin
            fail($sformatf(
                 "W beat %h last %0d, expected %h %0d", q.w.data, q.w.last, e[127:0], e[128]));
          end
        end
        if (q.w.last) begin
          w_bursts++;
          if (w_bursts <= aw_count) b_wait_q.push_back(full_rate ? 0 : $urandom_range(0, 12));
        end
      end

      // write response, error recorded for the done check
      if (s.b_valid && q.b_ready) begin
        void'(b_wait_q.pop_front());
        wr_open--;
        b_count++;
        if (s.b.resp != 2'b00) b_errs++;
        if (wsrc.sent_q.size() == 0) begin
          fail("B with no burst");
        end else begin
          burst_t b;
          b = wsrc.sent_q.pop_front();
          done_q.push_back('{tenant: b.tenant, beats: 5'(b.beats), err: s.b.resp != 2'b00});
        end
      end

      // read address
      if (q.ar_valid && s.ar_ready) begin
        check_ax(q.ar, AxiIdImage, "AR");
        ar_q.push_back(q.ar);
        rd_open++;
        if (rd_open > max_rd_open) max_rd_open = rd_open;
        if (rd_open > AxiMaxRdOut) fail("more than AxiMaxRdOut reads outstanding");
      end

      // read data
      if (s.r_valid && !q.r_ready) r_refused++;
      if (s.r_valid && q.r_ready) begin
        rd.err_q.push_back(s.r.resp != 2'b00);
        if (s.r.last) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          rd_open--;
        end else begin
          r_beat++;
        end
      end
    endfunction

  endclass

  class done_checker;
    virtual dma_if vif;
    axi_slave      slv;
    int unsigned   checked;

    function new(virtual dma_if vif, axi_slave slv);
      this.vif = vif;
      this.slv = slv;
    endfunction

    function void sample ();
      if (vif.wr_done_valid) begin
        if (slv.done_q.size() == 0) begin
          fail("write done with no B");
        end else begin
          dma_wr_done_t e;
          e = slv.done_q.pop_front();
          if (vif.wr_done != e) fail($sformatf("done %p, expected %p", vif.wr_done, e));
          checked++;
        end
      end
    endfunction
  endclass
endpackage

module tb_imd_dma;
  import imd_pkg::*;
  import tb_dma_pkg::*;

  logic clk = 1'b0;
  always #2 clk = ~clk;

  dma_if vif (.clk(clk));

  imd_dma #(
      .Cfg(ImdCfgSmall)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (vif.rst_ni),
      .wr_req_valid_i (vif.wr_req_valid),
      .wr_req_i       (vif.wr_req),
      .wr_req_ready_o (vif.wr_req_ready),
      .wr_data_valid_i(vif.wr_data_valid),
      .wr_data_i      (vif.wr_data),
      .wr_data_last_i (vif.wr_data_last),
      .wr_data_ready_o(vif.wr_data_ready),
      .wr_done_valid_o(vif.wr_done_valid),
      .wr_done_o      (vif.wr_done),
      .rd_req_valid_i (vif.rd_req_valid),
      .rd_req_i       (vif.rd_req),
      .rd_req_ready_o (vif.rd_req_ready),
      .rd_data_valid_o(vif.rd_data_valid),
      .rd_data_o      (vif.rd_data),
      .rd_data_ready_i(vif.rd_data_ready),
      .m_axi_req_o    (vif.axi_req),
      .m_axi_rsp_i    (vif.axi_rsp)
  );

  wr_source    wsrc;
  rd_agent     rd;
  axi_slave    slv;
  done_checker done;

  function automatic logic [4:0] readies();
    return {
      vif.wr_req_ready,
      vif.wr_data_ready,
      vif.rd_req_ready,
      vif.axi_req.b_ready,
      vif.axi_req.r_ready
    };
  endfunction

  // Every ready output comes from a register, so new inputs in mid-cycle
  // must leave them unchanged.
  task automatic step(bit enable);
    logic [4:0] ready_before;
    @(negedge clk);
    ready_before = readies();
    wsrc.drive(enable);
    rd.drive(enable);
    slv.drive();
    #1;
    if (readies() != ready_before) begin
      fail($sformatf("ready outputs %b moved to %b with the inputs", ready_before, readies()));
    end
    if (vif.rst_ni) begin
      wsrc.sample();
      rd.sample();
      slv.sample();
      done.sample();
    end else if (vif.axi_req.aw_valid || vif.axi_req.w_valid || vif.axi_req.ar_valid
                 || vif.wr_done_valid || vif.rd_data_valid || vif.wr_req_ready
                 || vif.wr_data_ready || vif.rd_req_ready) begin
      fail("valid or ready asserted in reset");
    end
  endtask

  // Reset in mid-traffic: the block forgets every transaction, so the
  // host model and the scoreboards forget them too.
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    vif.rst_ni = 1'b0;
    wsrc.reset();
    rd.reset();
    slv.reset();
    slv.done_q.delete();
    repeat (cycles) step(1'b0);
    @(negedge clk);
    vif.rst_ni = 1'b1;
  endtask

  initial begin
    int unsigned seg_cycles;
    wsrc              = new(vif);
    rd                = new(vif);
    slv               = new(vif, wsrc, rd);
    done              = new(vif, slv);
    vif.rst_ni        = 1'b0;
    vif.wr_req_valid  = 1'b0;
    vif.wr_req        = '0;
    vif.wr_data_valid = 1'b0;
    vif.wr_data       = '0;
    vif.wr_data_last  = 1'b0;
    vif.rd_req_valid  = 1'b0;
    vif.rd_req        = '0;
    vif.rd_data_ready = 1'b0;
    vif.axi_rsp       = '0;
    slv.reset();
    repeat (3) step(1'b0);

    // Access in the first cycle after reset
    @(negedge clk);
    vif.rst_ni = 1'b1;
    wsrc.make_burst();

    for (int unsigned phase = 0; phase < 4; phase++) begin
      seg_cycles = 4000;
      slv.err_pct = (phase == 2) ? 40 : 10;
      wsrc.busy_pct = (phase == 1) ? 100 : 60;
      repeat (seg_cycles) step(1'b1);
      if (phase < 3) begin
        apply_reset($urandom_range(1, 4));
        wsrc.make_burst();
      end
    end

    // Full rate: the bus and both sides never stall, first with random
    // burst lengths and then with bursts of one beat each. W must carry a
    // beat in every cycle, and R must never wait on the DMA.
    wsrc.full_rate = 1'b1;
    wsrc.busy_pct  = 100;
    rd.full_rate   = 1'b1;
    slv.full_rate  = 1'b1;
    slv.err_pct    = 0;
    for (int unsigned single = 0; single < 2; single++) begin
      int unsigned w_before;
      int unsigned r_before;
      wsrc.single = single[0];
      repeat (100) step(1'b1);
      w_before = slv.w_beats;
      r_before = slv.r_refused;
      repeat (2000) step(1'b1);
      $display("full rate, %s bursts: %0d W beats in 2000 cycles, %0d R beats refused",
               single ? "single-beat" : "random", slv.w_beats - w_before, slv.r_refused - r_before);
      if (slv.w_beats - w_before != 2000) begin
        fail($sformatf("full rate: %0d W beats in 2000 cycles", slv.w_beats - w_before));
      end
      if (slv.r_refused != r_before) fail("full rate: R beat refused");
    end
    wsrc.full_rate = 1'b0;
    rd.full_rate   = 1'b0;
    slv.full_rate  = 1'b0;

    // drain
    repeat (400) step(1'b0);
    if (wsrc.req_q.size() != 0 || wsrc.sent_q.size() != 0 || slv.done_q.size() != 0
        || rd.exp_q.size() != 0) begin
      fail($sformatf(
           "traffic left over: %0d %0d %0d %0d",
           wsrc.req_q.size(),
           wsrc.sent_q.size(),
           slv.done_q.size(),
           rd.exp_q.size()
           ));
    end
    if (done.checked < 200 || rd.beats_checked < 500 || slv.b_errs == 0) begin
      fail($sformatf(
           "too little traffic: %0d dones, %0d read beats, %0d B errors",
           done.checked,
           rd.beats_checked,
           slv.b_errs
           ));
    end
    if (slv.stale_sent == 0) fail("no late response from before a reset was sent");
    if (slv.max_wr_open != AxiMaxWrOut) begin
      fail($sformatf("write outstanding peaked at %0d", slv.max_wr_open));
    end
    $display(
        "dones %0d (B errors %0d), read beats %0d, peak writes %0d, peak reads %0d, late responses %0d",
        done.checked, slv.b_errs, rd.beats_checked, slv.max_wr_open, slv.max_rd_open,
        slv.stale_sent);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
