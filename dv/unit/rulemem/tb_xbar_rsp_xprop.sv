// Four-state bench of the response crossbar that checks every response line and that it holds no X or Z.
module tb_xbar_rsp_xprop;
  import imd_pkg::*;

  localparam imd_cfg_t Cfg = ImdCfg;
  localparam int NumLanes = Cfg.NumLanes;
  localparam int NumHalves = 2 * Cfg.NumBanks;
  localparam int HalfW = $clog2(NumHalves);
  localparam int RspLag = 3;  // cycles from a tag to its response
  localparam int Depth = 4;  // expected responses kept, a power of two above RspLag

  typedef logic [LineBits-1:0] line_bits_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  logic       [NumLanes-1:0] tag_valid;
  ctx_t                      tag_ctx  [ NumLanes];
  logic       [NumLanes-1:0] tag_err;
  logic       [   HalfW-1:0] tag_half [ NumLanes];
  line_bits_t                rdata    [NumHalves];
  rm_rsp_t                   rsp      [ NumLanes];

  imd_xbar_rsp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tag_valid_i(tag_valid),
      .tag_ctx_i  (tag_ctx),
      .tag_err_i  (tag_err),
      .tag_half_i (tag_half),
      .rdata_i    (rdata),
      .rsp_o      (rsp)
  );

  // MODEL STATE
  logic       [NumLanes-1:0] last_valid;
  ctx_t                      last_ctx     [NumLanes];
  logic       [NumLanes-1:0] last_err;
  logic       [   HalfW-1:0] last_half    [NumLanes];
  logic       [NumLanes-1:0] exp_valid    [   Depth];
  ctx_t                      exp_ctx      [   Depth] [NumLanes];
  logic       [NumLanes-1:0] exp_err      [   Depth];
  line_bits_t                exp_data     [   Depth] [NumLanes];
  int                        cycle = 0;
  int                        errors = 0;
  int                        checked = 0;
  int                        checked_err = 0;
  int                        seed = 1;
  int                        cycles = 3000;

  function automatic line_bits_t random_line();
    line_bits_t line;
    for (int w = 0; w < LineBits / 32; w++) begin
      line[w*32+:32] = $urandom;
    end
    return line;
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // CYCLE STEP
  // Inputs change and outputs are sampled at the falling edge. A half that
  // no lane reads in a cycle carries X, which must never reach a response.
  always @(negedge clk) begin
    rm_rsp_t response;
    int      slot;
    int      pick;
    int      keep;
    int      order[NumHalves];

    slot = cycle % Depth;

    // Responses against the model
    if (rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        response = rsp[l];
        if ($isunknown(response.valid)) begin
          fail($sformatf("lane %0d valid is %b", l, response.valid));
        end else if (response.valid !== exp_valid[slot][l]) begin
          fail($sformatf("lane %0d valid %b, expected %b", l, response.valid, exp_valid[slot][l]));
        end else if (response.valid) begin
          checked++;
          if (exp_err[slot][l]) begin
            checked_err++;
          end
          if ($isunknown(response.data)) begin
            fail($sformatf("lane %0d data holds X or Z: %h", l, response.data));
          end else if (response.data !== exp_data[slot][l]) begin
            fail($sformatf("lane %0d data %h, expected %h", l, response.data, exp_data[slot][l]));
          end
          if ((response.ctx !== exp_ctx[slot][l]) || (response.err !== exp_err[slot][l])) begin
            fail($sformatf("lane %0d ctx %0d err %b, expected ctx %0d err %b", l, response.ctx,
                           response.err, exp_ctx[slot][l], exp_err[slot][l]));
          end
        end
      end
    end

    // Read data for the tags of the last cycle
    for (int h = 0; h < NumHalves; h++) begin
      rdata[h] = 'x;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (last_valid[l] && !last_err[l]) begin
        rdata[last_half[l]] = random_line();
      end
    end

    // Expected response of those tags, RspLag cycles after their own
    // An error response carries zero data, so no line of another region
    // reaches the lane.
    slot = (cycle + RspLag - 1) % Depth;
    for (int l = 0; l < NumLanes; l++) begin
      exp_valid[slot][l] = last_valid[l];
      exp_err[slot][l]   = last_err[l];
      exp_ctx[slot][l]   = last_ctx[l];
      exp_data[slot][l]  = (last_valid[l] && !last_err[l]) ? rdata[last_half[l]] : '0;
    end

    // New tags, each lane on its own half
    for (int h = 0; h < NumHalves; h++) begin
      order[h] = h;
    end
    for (int h = NumHalves - 1; h > 0; h--) begin
      pick        = $urandom % (h + 1);
      keep        = order[h];
      order[h]    = order[pick];
      order[pick] = keep;
    end
    for (int l = 0; l < NumLanes; l++) begin
      tag_valid[l] = rst_n && ($urandom % 8 != 0);
      tag_err[l]   = ($urandom % 5 == 0);
      tag_ctx[l]   = ctx_t'($urandom % Cfg.NumCtx);
      tag_half[l]  = HalfW'(order[l]);
      last_valid[l] = tag_valid[l];
      last_err[l]   = tag_err[l];
      last_ctx[l]   = tag_ctx[l];
      last_half[l]  = tag_half[l];
    end

    if (rst_n) begin
      cycle++;
    end
  end

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    for (int s = 0; s < Depth; s++) begin
      exp_valid[s] = '0;
    end
    last_valid = '0;
    last_err   = '0;
    for (int l = 0; l < NumLanes; l++) begin
      last_ctx[l]  = '0;
      last_half[l] = '0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == cycles);
    @(posedge clk);

    $display("xbar_rsp: %0d lanes, %0d halves, %0d cycles, %0d responses, %0d of them errors", NumLanes,
             NumHalves, cycle, checked, checked_err);
    if ((errors == 0) && (checked > cycles * NumLanes / 2) && (checked_err > 0)) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end
endmodule
