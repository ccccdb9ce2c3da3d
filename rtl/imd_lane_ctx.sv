// Context state of a lane: piece, phase, next read and the state reached.
module imd_lane_ctx
  import imd_pkg::*;
#(
    parameter imd_cfg_t Cfg = ImdCfgFull,
    parameter type next_t = logic,
    localparam int unsigned NumCtx = Cfg.NumCtx,
    localparam int unsigned HalfW = $clog2(Cfg.NumBanks) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumTenants-1:0] tenant_stop_i,
    // dispatch
    input logic [NumCtx-1:0] start_i,
    input dispatch_t disp_i,
    // pass result in NEXT
    // verilator lint_off UNUSEDSIGNAL
    input next_t next_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [HalfW-1:0] next_half_i,
    input logic line_bad_i,  // list line of the pass is malformed
    input logic [NumCtx-1:0] byte_ok_i,  // the chunk of the next byte is in the window
    // root line in RANK1
    input logic [NumCtx-1:0] root_load_i,
    input logic [255:0] root_bm_i,
    input line_t root_child_i,
    // issue
    input logic [NumCtx-1:0] offer_i,
    input logic [NumCtx-1:0] denied_i,
    input logic pass_valid_i,
    input ctx_t pass_ctx_i,
    input logic pass_inject_i,
    // output walker
    input logic [NumCtx-1:0] ow_read_i,
    input line_t ow_read_line_i[NumCtx],
    input logic [NumCtx-1:0] ow_idle_i,
    input logic [NumCtx-1:0] freed_i,
    // context state
    output dispatch_t disp_o[NumCtx],
    output logic [NumCtx-1:0] free_o,
    output logic [NumCtx-1:0] ready_o,  // a read to offer, from its phase or from NEXT
    output logic [NumCtx-1:0] next_ready_o,  // leaves NEXT with a read to offer
    output line_t offer_line_o[NumCtx],
    output logic [HalfW-1:0] offer_half_o[NumCtx],
    output logic [NumCtx-1:0] root_o,  // phase with a pass without a read
    output logic [NumCtx-1:0] flight_o,
    output logic [NumCtx-1:0] end_o,
    output logic [NumCtx-1:0] ow_read_take_o,
    output logic [NumCtx-1:0] enter_o,  // joins the issue age order
    output lane_step_e step_o[NumCtx],
    output line_t line_o[NumCtx],
    output logic [DepthW-1:0] exp_o[NumCtx],
    output logic [NumCtx-1:0] list_o,
    output line_t list_line_o[NumCtx],
    output len_t pos_o[NumCtx],
    output logic [PosW-1:0] cpos_o[NumCtx],
    output line_t st_line_o[NumCtx],
    output logic [PosW-1:0] st_pos_o[NumCtx],
    output logic [DepthW-1:0] st_depth_o[NumCtx],
    output status_e status_o[NumCtx],
    output logic [255:0] root_bm_o[NumCtx],
    output line_t root_child_o[NumCtx]
);

  localparam int unsigned TenIdxW = clog2_min1(Cfg.NumTenants);

  typedef enum logic [2:0] {
    CtxFree,
    CtxReady,    // read to offer
    CtxRoot,     // pass without a read, at the root or on a chain
    CtxOffered,
    CtxFlight,
    CtxOut,      // output walker busy
    CtxEnd
  } ctx_phase_e;

  // verilator lint_off UNUSEDSIGNAL
  dispatch_t disp_q[NumCtx];
  // verilator lint_on UNUSEDSIGNAL
  ctx_phase_e phase_q[NumCtx];
  lane_step_e step_q[NumCtx];
  line_t line_q[NumCtx];  // line of the next read
  logic [DepthW-1:0] exp_q[NumCtx];  // depth the read is checked against
  logic [HalfW-1:0] half_q[NumCtx];
  logic [NumCtx-1:0] list_q;  // the pending read is a list line
  line_t list_line_q[NumCtx];
  logic [HalfW-1:0] list_half_q[NumCtx];
  len_t pos_q[NumCtx];  // next byte to consume
  logic [PosW-1:0] cpos_q[NumCtx];  // state in the path node
  line_t st_line_q[NumCtx];
  logic [PosW-1:0] st_pos_q[NumCtx];
  logic [DepthW-1:0] st_depth_q[NumCtx];
  status_e status_q[NumCtx];
  logic [255:0] root_bm_q[NumCtx];
  line_t root_child_q[NumCtx];

  // PHASE VIEWS
  logic [NumCtx-1:0] next_here;  // pass result for the context in NEXT

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      free_o[c]         = (phase_q[c] == CtxFree);
      ready_o[c]        = (phase_q[c] == CtxReady) || next_ready_o[c];
      root_o[c]         = (phase_q[c] == CtxRoot);
      flight_o[c]       = (phase_q[c] == CtxFlight);
      end_o[c]          = (phase_q[c] == CtxEnd);
      ow_read_take_o[c] = (phase_q[c] == CtxOut) && ow_read_i[c];
      next_here[c]      = next_i.valid && (32'(next_i.ctx) == c);
    end
  end

  // OFFER FROM NEXT
  // A pass that leaves its context with a read is offered in NEXT, so a
  // granted read comes round again in eight cycles. Its byte is known to be
  // ready only when the pass stays in the chunk of the byte it started on,
  // and any other pass becomes ready one cycle later.
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      logic same_chunk;
      same_chunk = (6'(pos_q[c][4:0]) + 6'(next_i.pos_add)) < 6'd32;
      next_ready_o[c] = next_here[c] && !next_i.list && !next_i.output_hit &&
          !(next_i.bad || next_i.stopped) && (phase_of(next_i.step) == CtxReady) && byte_ok_i[c] &&
          same_chunk;
      if (next_ready_o[c]) begin
        offer_line_o[c] = next_i.line;
        offer_half_o[c] = next_half_i;
      end else if (list_q[c]) begin
        offer_line_o[c] = list_line_q[c];
        offer_half_o[c] = list_half_q[c];
      end else begin
        offer_line_o[c] = line_q[c];
        offer_half_o[c] = half_q[c];
      end
    end
  end

  // AGE ORDER ENTRY
  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      enter_o[c] = start_i[c] ||
          (next_here[c] && !next_i.list && !next_i.output_hit &&
           (next_i.step != StepEnd) && !(next_i.bad || next_i.stopped)) ||
          (ow_read_take_o[c]) ||
          ((phase_q[c] == CtxOut) && ow_idle_i[c] && !ow_read_i[c] &&
           (step_q[c] != StepEnd) && !(next_here[c] && next_i.list));
    end
  end

  // CONTEXT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        disp_q[c]       <= '0;
        phase_q[c]      <= CtxFree;
        step_q[c]       <= StepRootLoad;
        line_q[c]       <= '0;
        exp_q[c]        <= '0;
        half_q[c]       <= '0;
        list_line_q[c]  <= '0;
        list_half_q[c]  <= '0;
        pos_q[c]        <= '0;
        cpos_q[c]       <= '0;
        st_line_q[c]    <= '0;
        st_pos_q[c]     <= '0;
        st_depth_q[c]   <= '0;
        status_q[c]     <= StOk;
        root_bm_q[c]    <= '0;
        root_child_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin

        // root cache, written as the root line streams through RANK1
        if (root_load_i[c]) begin
          root_bm_q[c]    <= root_bm_i;
          root_child_q[c] <= root_child_i;
        end

        if (start_i[c]) begin
          disp_q[c] <= disp_i;
          // A piece of a refused segment comes empty and only releases
          // its blocks, so it ends without a rule-memory read.
          phase_q[c]    <= (tenant_stop_i[TenIdxW'(disp_i.piece.tenant)] ||
                            (disp_i.piece.first == disp_i.piece.last)) ? CtxEnd : CtxReady;
          status_q[c] <= tenant_stop_i[TenIdxW'(disp_i.piece.tenant)] ? StImageErr : StOk;
          step_q[c] <= StepRootLoad;
          line_q[c] <= line_t'(RootLine);
          exp_q[c] <= '0;
          half_q[c] <= HalfW'(disp_i.base + line_t'(RootLine));
          list_q[c] <= 1'b0;
          pos_q[c] <= disp_i.piece.first;
          cpos_q[c] <= '0;
          st_line_q[c] <= line_t'(RootLine);
          st_pos_q[c] <= '0;
          st_depth_q[c] <= '0;
        end else if (next_here[c]) begin
          // pass result
          pos_q[c] <= pos_q[c] + len_t'(next_i.pos_add);
          if (next_i.st_upd) begin
            st_line_q[c]  <= next_i.st_line;
            st_pos_q[c]   <= next_i.st_pos;
            st_depth_q[c] <= next_i.st_depth;
          end
          if (next_i.list) begin
            list_q[c] <= 1'b0;
            if (next_i.stopped || line_bad_i) begin
              phase_q[c]  <= CtxEnd;
              status_q[c] <= StImageErr;
            end else begin
              phase_q[c] <= CtxOut;
            end
          end else begin
            step_q[c] <= next_i.step;
            line_q[c] <= next_i.line;
            cpos_q[c] <= next_i.cpos;
            exp_q[c]  <= next_i.exp;
            half_q[c] <= next_half_i;
            if (next_i.bad || next_i.stopped) begin
              phase_q[c]  <= CtxEnd;
              status_q[c] <= StImageErr;
            end else if (next_i.output_hit) begin
              phase_q[c] <= CtxOut;
            end else if (offer_i[c]) begin
              phase_q[c] <= CtxOffered;
            end else begin
              phase_q[c] <= phase_of(next_i.step);
            end
          end
        end else begin
          unique case (phase_q[c])
            CtxReady: begin
              if (offer_i[c]) begin
                phase_q[c] <= CtxOffered;
              end
            end
            CtxRoot: begin
              if (pass_valid_i && pass_inject_i && (32'(pass_ctx_i) == c)) begin
                phase_q[c] <= CtxFlight;
              end
            end
            CtxOffered: begin
              if (pass_valid_i && !pass_inject_i && (32'(pass_ctx_i) == c)) begin
                phase_q[c] <= CtxFlight;
              end else if (denied_i[c]) begin
                phase_q[c] <= offer_i[c] ? CtxOffered : CtxReady;
              end
            end
            CtxOut: begin
              if (ow_read_take_o[c]) begin
                phase_q[c]     <= CtxReady;
                list_q[c]      <= 1'b1;
                list_line_q[c] <= ow_read_line_i[c];
                list_half_q[c] <= HalfW'(disp_q[c].base) + HalfW'(ow_read_line_i[c]);
              end else if (ow_idle_i[c]) begin
                phase_q[c] <= phase_of(step_q[c]);
              end
            end
            CtxEnd: begin
              if (freed_i[c]) begin
                phase_q[c] <= CtxFree;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  function automatic ctx_phase_e phase_of(lane_step_e step);
    unique case (step)
      StepRoot: return CtxRoot;
      StepPath: return CtxRoot;
      StepEnd:  return CtxEnd;
      default:  return CtxReady;
    endcase
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      disp_o[c]       = disp_q[c];
      step_o[c]       = step_q[c];
      line_o[c]       = line_q[c];
      exp_o[c]        = exp_q[c];
      list_line_o[c]  = list_line_q[c];
      pos_o[c]        = pos_q[c];
      cpos_o[c]       = cpos_q[c];
      st_line_o[c]    = st_line_q[c];
      st_pos_o[c]     = st_pos_q[c];
      st_depth_o[c]   = st_depth_q[c];
      status_o[c]     = status_q[c];
      root_bm_o[c]    = root_bm_q[c];
      root_child_o[c] = root_child_q[c];
    end
    list_o = list_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  pass_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_i.valid |-> (phase_q[next_i.ctx] == CtxFlight));

  start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_i & ~free_o) == '0);

  offer_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (offer_i & ~ready_o & ~denied_i) == '0);
`endif

endmodule
