// Proof harness of the free list with four identifiers.
module imd_formal_freelist (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       pop_i,
    input logic       push_i,
    input logic [1:0] push_data_i,
    input logic       push_tag_i
);

  localparam int unsigned Depth = 4;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // OWNER SIDE
  // Only an entry that was handed out comes back, and only once.
  logic             pop_valid;
  logic [      2:0] pop_data;
  logic [Depth-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (pop_i && pop_valid) begin
        held_q[pop_data] <= 1'b1;
      end
      if (push_i) begin
        held_q[push_data_i] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (push_i) begin
      assume (held_q[push_data_i]);
    end
    if (pop_i) begin
      assume (pop_valid);
    end
  end

  imd_segbuf_freelist #(
      .Depth(Depth),
      .Width(2),
      .TagW (1)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (),
      .pop_valid_o (pop_valid),
      .pop_data_o  (pop_data),
      .pop_i       (pop_i),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .push_tag_i  (push_tag_i),
      .seen_valid_o(),
      .seen_tag_o  ()
  );

endmodule
