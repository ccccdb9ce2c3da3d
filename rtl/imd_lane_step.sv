// Pass result of a lane context: bitmap lookup, chained compare and next step, RANK1 to NEXT.
module imd_lane_step
  import imd_pkg::*;
#(
    parameter int unsigned NumBytes = 4,  // chain bytes compared per pass
    parameter type rank1_t = logic,
    parameter type next_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input rank1_t r1_i,  // RANK1
    input logic rsp_err_i,  // line out of region, no read made
    input logic [LineBits-1:0] rsp_data_i,
    input logic [LineBits-1:0] cache_i,  // cached path line of the context
    output next_t next_o  // NEXT
);

  localparam int unsigned PathBytes = NumBytes;
  localparam int unsigned FieldW = 224;  // low part of a line, every field but the bitmap or bytes
  localparam int unsigned UsedW = $clog2(PathBytes + 1);
  localparam int unsigned RankW = 9;

  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t node;
  // verilator lint_on UNUSEDSIGNAL

  assign node = bitmap_node_t'(rsp_data_i);

  // RANK1
  logic                        path_pass;  // pass along a chain, without a read
  logic         [LineBits-1:0] line_data;
  logic         [       255:0] node_bm;
  logic         [         7:0] ext_byte;
  logic                        root_pass;

  // The cached root stands in for the line of a pass without a read.
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t                root_node;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    root_node       = '0;
    root_node.kind  = LineBitmap;
    root_node.child = r1_i.root_child;
    root_node.fail  = line_t'(RootLine);
    path_pass       = r1_i.inject && (r1_i.step == StepPath);
    line_data       = path_pass ? cache_i : rsp_data_i;
    root_pass       = r1_i.inject && !path_pass;
    node_bm         = root_pass ? r1_i.root_bm : node.bitmap;
  end

  // rank units, RANK1 to RANK2
  logic                          node_hit;
  logic [  RankW-1:0]            node_rank;
  logic [PathBytes:0]            root_hit;
  logic [PathBytes:0][RankW-1:0] root_rank;

  imd_lane_rank #(
      .NumBytes(PathBytes)
  ) u_rank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .node_bm_i  (node_bm),
      .root_bm_i  (r1_i.root_bm),
      .bytes_i    (r1_i.data_bytes),
      .ext_byte_i (ext_byte),
      .node_hit_o (node_hit),
      .node_rank_o(node_rank),
      .root_hit_o (root_hit),
      .root_rank_o(root_rank)
  );

  // chained compare, RANK1 to RANK2
  logic                               p_line_bad;
  logic                               p_pos_bad;
  logic       [           DepthW-1:0] p_depth;
  logic                               p_here_out;
  path_out_t                          p_here;
  logic                               p_miss;
  logic                               p_next;
  logic                               p_out;
  logic       [$clog2(PathBytes)-1:0] p_stop_at;
  logic       [            UsedW-1:0] p_used;
  logic       [             PosW-1:0] p_cpos;
  fail_code_e                         p_miss_code;
  line_t                              p_miss_ptr;
  logic       [           DepthW-1:0] p_miss_depth;
  path_out_t                          p_out_list;
  logic       [           DepthW-1:0] p_out_depth;
  line_t                              p_next_line;
  logic       [           DepthW-1:0] p_next_depth;

  imd_lane_path #(
      .NumBytes(PathBytes)
  ) u_path (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .line_i      (line_data),
      .cpos_i      (r1_i.cpos),
      .bytes_i     (r1_i.data_bytes),
      .avail_i     (r1_i.avail),
      .owned_i     (r1_i.owned_at),
      .ext_byte_o  (ext_byte),
      .line_bad_o  (p_line_bad),
      .pos_bad_o   (p_pos_bad),
      .depth_o     (p_depth),
      .here_out_o  (p_here_out),
      .here_o      (p_here),
      .miss_o      (p_miss),
      .next_o      (p_next),
      .out_o       (p_out),
      .stop_at_o   (p_stop_at),
      .used_o      (p_used),
      .cpos_o      (p_cpos),
      .miss_code_o (p_miss_code),
      .miss_ptr_o  (p_miss_ptr),
      .miss_depth_o(p_miss_depth),
      .out_list_o  (p_out_list),
      .out_depth_o (p_out_depth),
      .next_line_o (p_next_line),
      .next_depth_o(p_next_depth)
  );

  typedef struct packed {
    logic              valid;
    ctx_t              ctx;
    logic              list;
    lane_step_e        step;
    line_t             line;
    logic [PosW-1:0]   cpos;
    logic [DepthW-1:0] exp;
    logic              err;
    logic [FieldW-1:0] fields;
    line_t             root_child;
    logic              at_last;
    logic              next_last;
    logic [UsedW-1:0]  avail;
    logic              ends;
    logic              owned;
    off_t              offset;
    logic              stopped;
    ac_state_t         start;
    tenant_t           tenant;
  } rank2_t;

  rank2_t r2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_q <= '0;
    end else begin
      r2_q.valid      <= r1_i.valid;
      r2_q.ctx        <= r1_i.ctx;
      r2_q.list       <= r1_i.list;
      r2_q.step       <= r1_i.step;
      r2_q.line       <= root_pass ? line_t'(RootLine) : r1_i.line;
      r2_q.cpos       <= r1_i.cpos;
      r2_q.exp        <= r1_i.exp;
      r2_q.err        <= !r1_i.inject && rsp_err_i;
      r2_q.fields     <= root_pass ? root_node[FieldW-1:0] : line_data[FieldW-1:0];
      r2_q.root_child <= r1_i.root_child;
      r2_q.at_last    <= r1_i.at_last;
      r2_q.next_last  <= r1_i.next_last;
      r2_q.avail      <= r1_i.avail;
      r2_q.ends       <= r1_i.ends;
      r2_q.owned      <= r1_i.owned;
      r2_q.offset     <= r1_i.offset;
      r2_q.stopped    <= r1_i.stopped;
      r2_q.start      <= r1_i.start;
      r2_q.tenant     <= r1_i.tenant;
    end
  end

  // RANK2
  // verilator lint_off UNUSEDSIGNAL
  bitmap_node_t fields_node;
  // verilator lint_on UNUSEDSIGNAL
  line_t        node_child;
  line_t        root_child;
  logic         is_root;
  logic         is_path;
  logic         read_pass;
  logic         bad;
  logic         output_hit;


  next_t        next_d;
  next_t        next_q;

  // Output of a path state, in the fields of a bitmap node. An implicit
  // output names the depth-1 node of its last byte as its first line.
  function automatic logic [FieldW-1:0] path_output(path_out_t found, line_t implicit_line,
                                                    logic [DepthW-1:0] depth);
    // verilator lint_off UNUSEDSIGNAL
    bitmap_node_t out_fields;
    // verilator lint_on UNUSEDSIGNAL
    out_fields          = '0;
    out_fields.kind     = LineBitmap;
    out_fields.depth    = depth;
    out_fields.out      = 1'b1;
    out_fields.n_inline = 4'(found.n_ids);
    for (int unsigned i = 0; i < PathSlots; i++) begin
      out_fields.ids[i] = found.ids[i];
    end
    out_fields.list_vld = found.list_vld || found.implicit;
    out_fields.list     = found.implicit ? implicit_line : found.list;
    return out_fields[FieldW-1:0];
  endfunction

  always_comb begin
    logic             ran_out;
    logic [UsedW-1:0] fail_unit;
    logic [RankW-1:0] fail_rank;
    logic             fail_hit;
    logic [UsedW-1:0] out_unit;
    logic [  LineW:0] out_sum;
    logic [  LineW:0] child_sum;
    logic [  LineW:0] root_sum;
    logic [  LineW:0] fail_sum;
    logic [  LineW:0] stop_sum;
    logic [  LineW:0] here_sum;
    fields_node = bitmap_node_t'({(LineBits - FieldW)'(0), r2_q.fields});

    // Lines formed from a child base and a rank carry a 14th bit, which
    // puts them past every region.
    child_sum   = (LineW + 1)'(fields_node.child) + (LineW + 1)'(node_rank);
    root_sum    = (LineW + 1)'(r2_q.root_child) + (LineW + 1)'(root_rank[0]);
    node_child  = child_sum[LineW-1:0];
    root_child  = root_sum[LineW-1:0];
    is_root     = (r2_q.line == line_t'(RootLine));
    is_path     = (fields_node.kind == LinePath);
    read_pass   = (r2_q.step != StepRoot) && (r2_q.step != StepPath);
    ran_out     = r2_q.ends && (p_used == r2_q.avail);

    // The consumed byte of a code-1 failure is the byte before the
    // mismatch, or the byte that led to the pass's first state.
    fail_unit   = (p_stop_at == '0) ? UsedW'(PathBytes) : UsedW'(p_stop_at - 1'b1);
    fail_rank   = root_rank[fail_unit];
    fail_hit    = root_hit[fail_unit];
    fail_sum    = (LineW + 1)'(r2_q.root_child) + (LineW + 1)'(fail_rank);
    stop_sum    = (LineW + 1)'(r2_q.root_child) + (LineW + 1)'(root_rank[UsedW'(p_stop_at)]);

    // The last byte of an implicit output's state is the byte consumed last,
    // or the byte that led to s_0 for an output on arrival.
    out_unit    = UsedW'(p_used - 1'b1);
    out_sum     = (LineW + 1)'(r2_q.root_child) + (LineW + 1)'(root_rank[out_unit]);
    here_sum    = (LineW + 1)'(r2_q.root_child) + (LineW + 1)'(root_rank[PathBytes]);

    // image checks
    bad         = r2_q.err;
    if (is_path) begin
      bad = bad || (read_pass && p_line_bad) || (r2_q.step == StepRootLoad) ||
          ((r2_q.step == StepStart) && p_pos_bad);
    end else begin
      bad = bad || (fields_node.kind != LineBitmap) || (fields_node.n_inline > 4'(InlineIds)) ||
          (fields_node.depth > DepthW'(MaxDepth)) ||
          ((r2_q.step == StepStart) && (r2_q.cpos != '0));
    end
    unique case (r2_q.step)
      StepRootLoad: bad = bad || (fields_node.depth != '0);
      StepStart: bad = bad || (fields_node.depth == '0);
      StepGoto: bad = bad || (fields_node.depth != r2_q.exp);
      StepFail:
      bad = bad || (fields_node.depth >= r2_q.exp) || ((fields_node.depth == '0) && !is_root);
      default: ;
    endcase
    output_hit = (r2_q.step == StepGoto) && r2_q.owned && (is_path ? p_here_out : fields_node.out);

    next_d = '0;
    next_d.valid = r2_q.valid;
    next_d.ctx = r2_q.ctx;
    next_d.list = r2_q.list;
    next_d.err = r2_q.err;
    next_d.stopped = r2_q.stopped;
    next_d.fields = r2_q.fields;
    next_d.offset = r2_q.offset;
    next_d.tenant = r2_q.tenant;
    next_d.st_line = r2_q.line;
    next_d.st_depth = fields_node.depth;
    if (r2_q.list) begin
      next_d.step = StepEnd;
    end else if (r2_q.stopped) begin
      next_d.step = StepEnd;
    end else if (bad) begin
      next_d.bad  = 1'b1;
      next_d.step = StepEnd;
    end else if ((r2_q.step == StepRootLoad) && (r2_q.start.line != line_t'(RootLine))) begin
      next_d.step   = StepStart;
      next_d.line   = r2_q.start.line;
      next_d.cpos   = r2_q.start.pos;
      next_d.st_upd = 1'b1;
    end else if (is_path) begin
      // An output on arrival at s_0 takes the pass, and the chain is
      // compared from the next pass on.
      next_d.st_upd   = 1'b1;
      next_d.st_pos   = r2_q.cpos;
      next_d.st_depth = p_depth;
      next_d.line     = r2_q.line;
      next_d.cpos     = r2_q.cpos;
      if (output_hit) begin
        next_d.output_hit = 1'b1;
        next_d.implicit   = p_here.implicit;
        next_d.fields     = path_output(p_here, here_sum[LineW-1:0], p_depth);
        next_d.step       = r2_q.at_last ? StepEnd : StepPath;
        if (p_here.implicit && (!root_hit[PathBytes] || here_sum[LineW])) begin
          next_d.output_hit = 1'b0;
          next_d.bad        = 1'b1;
          next_d.step       = StepEnd;
        end
      end else if (r2_q.at_last) begin
        next_d.step = StepEnd;
      end else if (p_miss) begin
        next_d.pos_add = UsedW'(p_stop_at);
        // A depth-1 failure whose byte has no child at the root fails to
        // the root, so a line can hold states of both kinds without slots.
        unique case ((p_miss_code == FailDepth1 && !fail_hit) ? FailRoot : p_miss_code)
          FailRoot: begin
            next_d.pos_add = UsedW'(p_stop_at) + 1'b1;
            next_d.cpos    = '0;
            if (root_hit[UsedW'(p_stop_at)]) begin
              next_d.step = stop_sum[LineW] ? StepEnd : StepGoto;
              next_d.bad  = stop_sum[LineW];
              next_d.line = stop_sum[LineW-1:0];
              next_d.exp  = DepthW'(1);
            end else begin
              next_d.step     = (r2_q.ends && (32'(p_stop_at) + 1 == 32'(r2_q.avail))) ?
                    StepEnd : StepRoot;
              next_d.line = line_t'(RootLine);
              next_d.st_line = line_t'(RootLine);
              next_d.st_pos = '0;
              next_d.st_depth = '0;
            end
          end
          FailDepth1: begin
            next_d.bad  = fail_sum[LineW];
            next_d.step = next_d.bad ? StepEnd : StepFail;
            next_d.line = fail_sum[LineW-1:0];
            next_d.exp  = p_miss_depth;
            next_d.cpos = '0;
          end
          FailPtr: begin
            next_d.step = StepFail;
            next_d.line = p_miss_ptr;
            next_d.exp  = p_miss_depth;
            next_d.cpos = '0;
          end
          default: begin
            next_d.bad  = 1'b1;
            next_d.step = StepEnd;
          end
        endcase
      end else if (p_next) begin
        next_d.pos_add = p_used;
        next_d.step    = StepGoto;
        next_d.line    = p_next_line;
        next_d.exp     = p_next_depth;
        next_d.cpos    = '0;
      end else begin
        // ran along the chain, maybe onto a state with an owned output
        next_d.pos_add    = p_used;
        next_d.cpos       = p_cpos;
        next_d.st_pos     = p_cpos;
        next_d.st_depth   = p_out_depth;
        next_d.step       = ran_out ? StepEnd : StepPath;
        next_d.output_hit = p_out;
        next_d.implicit   = p_out_list.implicit;
        next_d.fields     = path_output(p_out_list, out_sum[LineW-1:0], p_out_depth);
        next_d.offset     = r2_q.offset + off_t'(p_used);
        if (p_out && p_out_list.implicit && (!root_hit[out_unit] || out_sum[LineW])) begin
          next_d.output_hit = 1'b0;
          next_d.bad        = 1'b1;
          next_d.step       = StepEnd;
        end
      end
    end else begin
      next_d.output_hit = output_hit;
      next_d.st_upd     = 1'b1;
      if (r2_q.at_last) begin
        next_d.step = StepEnd;
      end else if (node_hit) begin
        next_d.step    = child_sum[LineW] ? StepEnd : StepGoto;
        next_d.bad     = child_sum[LineW];
        next_d.line    = node_child;
        next_d.exp     = fields_node.depth + 1'b1;
        next_d.pos_add = UsedW'(1);
      end else if (is_root || (fields_node.fail == line_t'(RootLine))) begin
        // failure to the root, resolved with the cached root rank
        next_d.pos_add = UsedW'(1);
        if (!is_root && root_hit[0]) begin
          next_d.step = root_sum[LineW] ? StepEnd : StepGoto;
          next_d.bad  = root_sum[LineW];
          next_d.line = root_child;
          next_d.exp  = DepthW'(1);
        end else begin
          next_d.step     = r2_q.next_last ? StepEnd : StepRoot;
          next_d.line     = line_t'(RootLine);
          next_d.st_line  = line_t'(RootLine);
          next_d.st_depth = '0;
        end
      end else begin
        next_d.step = StepFail;
        next_d.line = fields_node.fail;
        next_d.exp  = fields_node.depth;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end

  assign next_o = next_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  path_pass_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r1_i.valid && path_pass |-> (line_data[3:0] == LinePath))
  else $error("imd_lane_step: pass along a chain without its path line");

  state_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_q.valid && next_q.st_upd |-> (next_q.st_depth <= DepthW'(MaxDepth)));

  no_output_on_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_q.valid && next_q.list |-> !next_q.output_hit);
`endif

endmodule
