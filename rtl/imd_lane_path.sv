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
    output logic line_bad_o,  // kind, n, depth or slots
    output logic pos_bad_o,  // s_cpos outside the chain
    output logic [DepthW-1:0] depth_o,  // depth of s_cpos
    output logic here_out_o,  // s_cpos has an output
    output path_out_t here_o,
    output logic miss_o,  // byte stop_at_o differs from the chain
    output logic next_o,  // left by the goto of s_(n-1)
    output logic out_o,  // stopped at a state with an owned output
    output logic [IdxW-1:0] stop_at_o,  // byte of the stop
    output logic [UsedW-1:0] used_o,  // bytes consumed
    output logic [PosW-1:0] cpos_o,  // state after the consumed bytes
    output fail_code_e miss_code_o,
    output line_t miss_ptr_o,
    output logic [DepthW-1:0] miss_depth_o,  // depth of the state that failed
    output path_out_t out_list_o,
    output logic [DepthW-1:0] out_depth_o,
    output line_t next_line_o,
    output logic [DepthW-1:0] next_depth_o
);

  localparam int unsigned StateIdxW = PosW + 1;
  localparam int unsigned NumPos = NumBytes + 1;  // states the pass can name, s_cpos on

  typedef logic [PathStates:0] state_mask_t;

  // Slots found for one state
  typedef struct packed {
    logic       fail;
    line_t      fail_line;
    logic       list;
    line_t      list_line;
    logic       run;
    logic [1:0] run_slot;
    logic [1:0] run_len;
  } pos_slots_t;

  // RANK1
  // verilator lint_off UNUSEDSIGNAL
  path_node_t                      node;
  // verilator lint_on UNUSEDSIGNAL
  logic        [PathStates:0][7:0] ext_bytes;  // byte leading to each state from cpos on
  state_mask_t                     sh_out;
  logic                            line_bad;
  logic        [NumBytes-1:0]      eq;
  logic        [NumBytes-1:0]      last;
  logic        [NumBytes-1:0]      out_next;
  pos_slots_t  [  NumPos-1:0]      pos_slots;

  assign node = path_node_t'(line_i);

  // line checks, over every slot whatever the context's state
  always_comb begin
    logic [PathSlots-1:0] covered;
    logic [PathSlots-1:0] primary;
    logic [PathSlots-1:0][1:0] group;
    logic slots_bad;
    covered[0] = 1'b0;
    covered[1] = (node.slot[0].tag == SlotIds2) || (node.slot[0].tag == SlotIds3);
    covered[2] = (node.slot[0].tag == SlotIds3) ||
        (!covered[1] && ((node.slot[1].tag == SlotIds2) || (node.slot[1].tag == SlotIds3)));
    slots_bad = 1'b0;
    for (int unsigned k = 0; k < PathSlots; k++) begin
      primary[k] = !covered[k] && (node.slot[k].tag != SlotEmpty);
      group[k] = (node.slot[k].tag == SlotFail) ? 2'd0 : (node.slot[k].tag == SlotList) ? 2'd1 : 2'd2;
      slots_bad = slots_bad || (covered[k] && (node.slot[k].tag != SlotEmpty));
      if (primary[k]) begin
        slots_bad = slots_bad || (node.slot[k].tag > SlotIds3) ||
            (node.slot[k].state > node.n) || ((node.slot[k].state == node.n) && !node.leaf) ||
            ((node.slot[k].tag != SlotFail) && !node.out[node.slot[k].state]);
      end
    end
    slots_bad = slots_bad || (primary[1] && (node.slot[1].tag == SlotIds3)) ||
        (primary[2] && ((node.slot[2].tag == SlotIds2) || (node.slot[2].tag == SlotIds3)));
    for (int unsigned k = 0; k < PathSlots; k++) begin
      for (int unsigned m = k + 1; m < PathSlots; m++) begin
        slots_bad = slots_bad || (primary[k] && primary[m] && (group[k] == group[m]) &&
                                  (node.slot[k].state == node.slot[m].state));
      end
    end
    line_bad = (node.kind != LinePath) || (node.n == '0) || (32'(node.n) > PathStates) ||
        ((StateIdxW + 1)'(node.depth) + (StateIdxW + 1)'(node.n) > (StateIdxW + 1)'(MaxDepth)) ||
        slots_bad;
  end

  // slots of the states the pass can stop on
  always_comb begin
    for (int unsigned p = 0; p < NumPos; p++) begin
      logic [StateIdxW-1:0] at;
      at = StateIdxW'(cpos_i) + StateIdxW'(p);
      pos_slots[p] = '0;
      for (int unsigned k = 0; k < PathSlots; k++) begin
        if (StateIdxW'(node.slot[k].state) == at) begin
          unique case (node.slot[k].tag)
            SlotFail: begin
              pos_slots[p].fail      = 1'b1;
              pos_slots[p].fail_line = node.slot[k].value[LineW-1:0];
            end
            SlotList: begin
              pos_slots[p].list      = 1'b1;
              pos_slots[p].list_line = node.slot[k].value[LineW-1:0];
            end
            SlotIds1, SlotIds2, SlotIds3: begin
              pos_slots[p].run      = 1'b1;
              pos_slots[p].run_slot = 2'(k);
              pos_slots[p].run_len  = 2'(node.slot[k].tag - SlotIds1 + 3'd1);
            end
            default: ;
          endcase
        end
      end
    end
  end

  // chain bytes against text bytes
  // The chain is shifted to the context's state once, so every compared
  // position reads a fixed byte. Past the chain the shift reads zeros.
  always_comb begin
    ext_bytes  = {node.bytes, node.lead} >> {cpos_i, 3'd0};
    sh_out     = node.out >> cpos_i;
    ext_byte_o = ext_bytes[0];
    for (int unsigned j = 0; j < NumBytes; j++) begin
      logic [StateIdxW-1:0] at;
      at          = StateIdxW'(cpos_i) + StateIdxW'(j);
      eq[j]       = (at < StateIdxW'(node.n)) && (ext_bytes[j+1] == bytes_i[j]);
      last[j]     = (at + 1'b1 == StateIdxW'(node.n)) && !node.leaf;
      out_next[j] = sh_out[j+1];
    end
  end

  // RANK2
  typedef struct packed {
    logic                            line_bad;
    logic                            pos_bad;
    logic [PosW-1:0]                 cpos;
    logic [DepthW-1:0]               depth;
    logic [5:0]                      n;
    logic                            fdepth1;
    line_t                           next;
    logic [PathSlots-1:0][RuleW-1:0] values;
    logic                            here_out;
    logic [UsedW-1:0]                avail;
    logic [NumBytes-1:0]             owned;
    logic [NumBytes-1:0]             eq;
    logic [NumBytes-1:0]             last;
    logic [NumBytes-1:0]             out_next;
    pos_slots_t [NumPos-1:0]         slots;
  } cmp_t;

  cmp_t cmp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= '0;
    end else begin
      cmp_q.line_bad <= line_bad;
      cmp_q.pos_bad  <= (StateIdxW'(cpos_i) > StateIdxW'(node.n)) ||
          ((StateIdxW'(cpos_i) == StateIdxW'(node.n)) && !node.leaf);
      cmp_q.cpos <= cpos_i;
      cmp_q.depth <= node.depth;
      cmp_q.n <= node.n;
      cmp_q.fdepth1 <= node.fdepth1;
      cmp_q.next <= node.next;
      for (int unsigned k = 0; k < PathSlots; k++) begin
        cmp_q.values[k] <= node.slot[k].value;
      end
      cmp_q.here_out <= sh_out[0];
      cmp_q.avail    <= avail_i;
      cmp_q.owned    <= owned_i;
      cmp_q.eq       <= eq;
      cmp_q.last     <= last;
      cmp_q.out_next <= out_next;
      cmp_q.slots    <= pos_slots;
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

  // Output of a state from its slots: a run of IDs and a list pointer, or
  // neither for an implicit output.
  // verilator lint_off UNUSEDSIGNAL
  function automatic path_out_t output_of(pos_slots_t found,
                                          logic [PathSlots-1:0][RuleW-1:0] values);
    // verilator lint_on UNUSEDSIGNAL
    path_out_t result;
    result          = '0;
    result.implicit = !found.run && !found.list;
    result.list_vld = found.list;
    result.list     = found.list_line;
    result.n_ids    = found.run ? found.run_len : 2'd0;
    unique case (found.run_slot)
      2'd1:    result.ids = {RuleW'(0), values[2], values[1]};
      2'd2:    result.ids = {RuleW'(0), RuleW'(0), values[2]};
      default: result.ids = values;
    endcase
    return result;
  endfunction

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    pos_slots_t missed;
    // verilator lint_on UNUSEDSIGNAL
    missed     = cmp_q.slots[stop_at_o];
    line_bad_o = cmp_q.line_bad;
    pos_bad_o  = cmp_q.pos_bad;
    depth_o    = cmp_q.depth + DepthW'(cmp_q.cpos);
    here_out_o = cmp_q.here_out;
    here_o     = output_of(cmp_q.slots[0], cmp_q.values);
    cpos_o     = cmp_q.cpos + PosW'(used_o);
    // A failure slot that holds the root line fails to the root without a read.
    if (missed.fail) begin
      miss_code_o = (missed.fail_line == line_t'(RootLine)) ? FailRoot : FailPtr;
    end else begin
      miss_code_o = cmp_q.fdepth1 ? FailDepth1 : FailRoot;
    end
    miss_ptr_o   = missed.fail_line;
    miss_depth_o = depth_o + DepthW'(stop_at_o);
    out_list_o   = output_of(cmp_q.slots[used_o], cmp_q.values);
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
