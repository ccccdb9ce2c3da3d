// Small flop-based FIFO with valid/ready on both sides.
module imd_fifo #(
  parameter type         data_t = logic [7:0],
  parameter int unsigned Depth  = 2,
  localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CntW  = $clog2(Depth + 1)
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            flush_i,
  input  logic            in_valid_i,
  output logic            in_ready_o,
  input  data_t           in_data_i,
  output logic            out_valid_o,
  input  logic            out_ready_i,
  output data_t           out_data_o,
  output logic [CntW-1:0] count_o
);

  data_t           mem_q [Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CntW-1:0] count_q;
  logic            push;
  logic            pop;

  assign in_ready_o  = (count_q != CntW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CntW'(push) - CntW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CntW'(Depth));
`ifndef FORMAL
  out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
`endif

  // Reference queue that shifts on every pop. Every entry taken must leave
  // exactly once, in order and unchanged.
  data_t           model_q[Depth];
  logic [CntW-1:0] model_cnt_q;
  logic            model_push;
  logic            model_pop;
  data_t           model_head;

  assign model_push = in_valid_i && in_ready_o;
  assign model_pop  = out_valid_o && out_ready_i;
  assign model_head = model_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_cnt_q <= '0;
    end else if (flush_i) begin
      model_cnt_q <= '0;
    end else begin
      model_cnt_q <= model_cnt_q + CntW'(model_push) - CntW'(model_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_pop) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        model_q[i] <= model_q[i+1];
      end
    end
    if (model_push) begin
      model_q[PtrW'(model_cnt_q-CntW'(model_pop))] <= in_data_i;
    end
  end

  count_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == model_cnt_q);
  head_matches: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !out_valid_o || (out_data_o == model_head));
`endif

endmodule
