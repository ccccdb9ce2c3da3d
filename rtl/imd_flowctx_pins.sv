// Pin events and segment counts of the flow context store, one event per cycle.
module imd_flowctx_pins
  import imd_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // header op, in its compute cycle
    input  logic           hdr_valid_i,
    input  logic     [2:0] hdr_pin_valid_i,
    input  pin_evt_t       hdr_pin_i       [3],
    input  logic           seg_valid_i,          // accepted segment with a record
    input  tenant_t        seg_tenant_i,
    input  logic           seg_slot_i,
    // sweep unpin, in the side op's compute cycle
    input  logic           sweep_valid_i,
    input  pin_evt_t       sweep_pin_i,
    // to image update
    output logic           pin_valid_o,
    output tenant_t        pin_tenant_o,
    output logic           pin_slot_o,
    output logic           pin_inc_o,
    output logic           seg_cnt_valid_o,
    output tenant_t        seg_cnt_tenant_o,
    output logic           seg_cnt_slot_o
);

  localparam int unsigned PinEvents = 4;
  localparam int unsigned SweepEntry = 3;

  // PIN EVENTS
  // A frame makes at most four events and four cycles pass between the
  // header op's events, so the staging entries drain before they refill.
  pin_evt_t                 pin_q    [PinEvents];
  logic     [PinEvents-1:0] pin_v_q;
  logic     [PinEvents-1:0] pin_pick;

  assign pin_pick = pin_v_q & (~pin_v_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_v_q <= '0;
    end else begin
      for (int unsigned i = 0; i < PinEvents; i++) begin
        if (pin_pick[i]) begin
          pin_v_q[i] <= 1'b0;
        end
      end
      if (hdr_valid_i) begin
        for (int unsigned i = 0; i < 3; i++) begin
          if (hdr_pin_valid_i[i]) begin
            pin_v_q[i] <= 1'b1;
          end
        end
      end
      if (sweep_valid_i) begin
        pin_v_q[SweepEntry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      for (int unsigned i = 0; i < 3; i++) begin
        pin_q[i] <= hdr_pin_i[i];
      end
    end
    if (sweep_valid_i) begin
      pin_q[SweepEntry] <= sweep_pin_i;
    end
  end

  always_comb begin
    pin_valid_o  = (pin_v_q != '0);
    pin_tenant_o = '0;
    pin_slot_o   = 1'b0;
    pin_inc_o    = 1'b0;
    for (int unsigned i = 0; i < PinEvents; i++) begin
      if (pin_pick[i]) begin
        pin_tenant_o = pin_q[i].tenant;
        pin_slot_o   = pin_q[i].slot;
        pin_inc_o    = pin_q[i].inc;
      end
    end
  end

  // SEGMENT COUNTS
  // An accepted segment counts on its slot in the same cycle as the first pin
  // event of its frame. Counting it later, at record creation, lets a closing
  // segment unpin a draining slot to zero and free it under its own pieces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_cnt_valid_o <= 1'b0;
    end else begin
      seg_cnt_valid_o <= hdr_valid_i && seg_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      seg_cnt_tenant_o <= seg_tenant_i;
      seg_cnt_slot_o   <= seg_slot_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  pin_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hdr_valid_i |-> ((pin_v_q & ~pin_pick & 4'b0111) == '0));
  sweep_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_valid_i |-> !(pin_v_q[SweepEntry] && !pin_pick[SweepEntry]));
`endif

endmodule
