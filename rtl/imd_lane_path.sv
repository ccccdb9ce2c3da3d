// Chained compare of a lane pass on a path-compressed node, RANK1 and RANK2.
module imd_lane_path
  import imd_pkg::*;
#(
    parameter int unsigned NumBytes = 4,  // bytes compared per pass
    localparam int unsigned UsedW = $clog2(NumBytes + 1),
    localparam int unsigned IdxW = $clog2(NumBytes)
) (
    input logic clk_i,
    input logic rst_ni,
    // RANK1
    input logic [LineBits-1:0] line_i,
    input logic [PosW-1:0] cpos_i,  // state s_cpos the pass starts at
    input logic [NumBytes-1:0][7:0] bytes_i,
    input logic [UsedW-1:0] avail_i,  // bytes the pass may consume
    input logic [NumBytes-1:0] owned_i,  // byte j ends at an owned offset
    output logic [7:0] ext_byte_o,  // byte consumed to reach s_cpos
    // RANK2
    output logic line_bad_o,  // kind, n, code 3 or too few pointers
    output logic pos_bad_o,  // s_cpos outside the chain
    output logic [DepthW-1:0] depth_o,  // depth of s_cpos
    output logic here_out_o,  // s_cpos has an output
    output line_t here_list_o,
    output logic miss_o,  // byte stop_at_o differs from the chain
    output logic next_o,  // left by the goto of s_(n-1)
    output logic out_o,  // stopped at a state with an owned output
    output logic [IdxW-1:0] stop_at_o,  // byte of the stop
    output logic [UsedW-1:0] used_o,  // bytes consumed
    output logic [PosW-1:0] cpos_o,  // state after the consumed bytes
    output fail_code_e miss_code_o,
    output line_t miss_ptr_o,
    output logic [DepthW-1:0] miss_depth_o,  // depth of the state that failed
    output line_t out_list_o,
    output logic [DepthW-1:0] out_depth_o,
    output line_t next_line_o,
    output logic [DepthW-1:0] next_depth_o
);

  localparam int unsigned PtrIdxW = 3;  // explicit pointers used so far, 0 to 4
  localparam int unsigned StateIdxW = PosW + 1;

  typedef logic [PathStates-1:0] state_mask_t;

  // RANK1
  // verilator lint_off UNUSEDSIGNAL
  path_node_t                                node;
  // verilator lint_on UNUSEDSIGNAL
  state_mask_t                               live;  // states of the chain
  state_mask_t                               ptr_fail;
  state_mask_t                               ptr_out;
  state_mask_t                               below;  // states before the context's state
  logic        [      PosW-1:0]              n_fail;
  logic        [      PosW-1:0]              n_ptrs;
  logic        [      PosW-1:0]              fail_base;
  logic        [  PathStates:0][        7:0] ext_bytes;  // byte leading to each state from cpos on
  state_mask_t                               sh_out;
  state_mask_t                               sh_fail;
  fail_code_e  [PathStates-1:0]              sh_code;
  logic                                      line_bad;
  logic        [  NumBytes-1:0]              eq;
  logic        [  NumBytes-1:0]              last;
  logic        [  NumBytes-1:0]              out_next;
  fail_code_e  [  NumBytes-1:0]              code;
  logic        [  NumBytes-1:0][PtrIdxW-1:0] fail_idx;
  logic        [  NumBytes-1:0][PtrIdxW-1:0] out_idx;
  logic        [      PosW-1:0]              here_idx;

  assign node = path_node_t'(line_i);

  // Population count as a tree of six-state groups, so that its depth does
  // not grow with the chain length.
  function automatic logic [PosW-1:0] ones(state_mask_t mask);
    logic [5:0][2:0] group;
    logic [PosW-1:0] count;
    count = '0;
    for (int unsigned g = 0; g < 6; g++) begin
      group[g] = '0;
      for (int unsigned k = 0; k < 6; k++) begin
        group[g] = group[g] + 3'(mask[6*g+k]);
      end
      count = count + PosW'(group[g]);
    end
    return count;
  endfunction

  // pointer allocation and line checks
  always_comb begin
    logic code_bad;
    code_bad = 1'b0;
    for (int unsigned k = 0; k < PathStates; k++) begin
      live[k]     = (StateIdxW'(k) < StateIdxW'(node.n));
      below[k]    = (PosW'(k) < cpos_i);
      ptr_fail[k] = live[k] && (node.fcode[k] == FailPtr);
      ptr_out[k]  = live[k] && node.out[k];
      code_bad    = code_bad || (live[k] && (node.fcode[k] == FailBad));
    end
    n_fail = ones(ptr_fail);
    n_ptrs = n_fail + ones(ptr_out);
    line_bad  = (node.kind != LinePath) || (node.n == '0) || (32'(node.n) > PathStates) ||
        code_bad || (32'(n_ptrs) > PathPtrs);
    fail_base = ones(ptr_fail & below);
    here_idx = n_fail + ones(ptr_out & below);
  end

  // chain bytes against text bytes
  // The chain is shifted to the context's state once, so every compared
  // position reads a fixed byte. Past the chain the shift reads zeros.
  always_comb begin
    logic [PosW-1:0] fail_at;
    logic [PosW-1:0] out_at;
    ext_bytes  = {node.bytes, node.lead} >> {cpos_i, 3'd0};
    sh_out     = ptr_out >> cpos_i;
    sh_fail    = ptr_fail >> cpos_i;
    sh_code    = node.fcode >> {cpos_i, 1'b0};
    ext_byte_o = ext_bytes[0];
    fail_at    = fail_base;
    out_at     = here_idx;
    for (int unsigned j = 0; j < NumBytes; j++) begin
      logic [StateIdxW-1:0] at;
      at          = StateIdxW'(cpos_i) + StateIdxW'(j);
      eq[j]       = (32'(at) < PathStates) && (ext_bytes[j+1] == bytes_i[j]);
      last[j]     = (at + 1'b1 == StateIdxW'(node.n));
      out_next[j] = sh_out[j+1];
      code[j]     = sh_code[j];
      fail_idx[j] = PtrIdxW'(fail_at);
      out_at      = out_at + PosW'(sh_out[j]);
      out_idx[j]  = PtrIdxW'(out_at);
      fail_at     = fail_at + PosW'(sh_fail[j]);
    end
  end

  // RANK2
  typedef struct packed {
    logic                             line_bad;
    logic                             pos_bad;
    logic [PosW-1:0]                  cpos;
    logic [DepthW-1:0]                depth;
    logic [5:0]                       n;
    line_t                            next;
    logic [PathPtrs-1:0][LineW-1:0]   ptr;
    logic                             here_out;
    logic [PtrIdxW-1:0]               here_idx;
    logic [UsedW-1:0]                 avail;
    logic [NumBytes-1:0]              owned;
    logic [NumBytes-1:0]              eq;
    logic [NumBytes-1:0]              last;
    logic [NumBytes-1:0]              out_next;
    fail_code_e [NumBytes-1:0]        code;
    logic [NumBytes-1:0][PtrIdxW-1:0] fail_idx;
    logic [NumBytes-1:0][PtrIdxW-1:0] out_idx;
  } cmp_t;

  cmp_t cmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= '0;
    end else begin
      cmp_q.line_bad <= line_bad;
      cmp_q.pos_bad  <= (StateIdxW'(cpos_i) >= StateIdxW'(node.n));
      cmp_q.cpos     <= cpos_i;
      cmp_q.depth    <= node.depth;
      cmp_q.n        <= node.n;
      cmp_q.next     <= node.next;
      cmp_q.ptr      <= node.ptr;
      cmp_q.here_out <= sh_out[0];
      cmp_q.here_idx <= PtrIdxW'(here_idx);
      cmp_q.avail    <= avail_i;
      cmp_q.owned    <= owned_i;
      cmp_q.eq       <= eq;
      cmp_q.last     <= last;
      cmp_q.out_next <= out_next;
      cmp_q.code     <= code;
      cmp_q.fail_idx <= fail_idx;
      cmp_q.out_idx  <= out_idx;
    end
  end

  // first stop among the compared bytes
  always_comb begin
    logic done;
    done      = (cmp_q.avail == '0);
    miss_o    = 1'b0;
    next_o    = 1'b0;
    out_o     = 1'b0;
    stop_at_o = '0;
    used_o    = '0;
    for (int unsigned j = 0; j < NumBytes; j++) begin
      if (!done && (UsedW'(j) < cmp_q.avail)) begin
        stop_at_o = IdxW'(j);
        if (!cmp_q.eq[j]) begin
          miss_o = 1'b1;
          done   = 1'b1;
        end else begin
          used_o = UsedW'(j + 1);
          if (cmp_q.last[j]) begin
            next_o = 1'b1;
            done   = 1'b1;
          end else if (cmp_q.out_next[j] && cmp_q.owned[j]) begin
            out_o = 1'b1;
            done  = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    // Pointer indices stay below PathPtrs on a line that passed its checks.
    // verilator lint_off UNUSEDSIGNAL
    logic [PtrIdxW-1:0] fail_at;
    logic [PtrIdxW-1:0] out_at;
    // verilator lint_on UNUSEDSIGNAL
    fail_at      = cmp_q.fail_idx[stop_at_o];
    out_at       = cmp_q.out_idx[stop_at_o];
    line_bad_o   = cmp_q.line_bad;
    pos_bad_o    = cmp_q.pos_bad;
    depth_o      = cmp_q.depth + DepthW'(cmp_q.cpos);
    here_out_o   = cmp_q.here_out;
    here_list_o  = cmp_q.ptr[cmp_q.here_idx[1:0]];
    cpos_o       = cmp_q.cpos + PosW'(used_o);
    miss_code_o  = cmp_q.code[stop_at_o];
    miss_ptr_o   = cmp_q.ptr[fail_at[1:0]];
    miss_depth_o = depth_o + DepthW'(stop_at_o);
    out_list_o   = cmp_q.ptr[out_at[1:0]];
    out_depth_o  = depth_o + DepthW'(used_o);
    next_line_o  = cmp_q.next;
    next_depth_o = cmp_q.depth + DepthW'(cmp_q.n);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  used_within_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_o <= cmp_q.avail);

  one_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({miss_o, next_o, out_o}));
`endif

endmodule
