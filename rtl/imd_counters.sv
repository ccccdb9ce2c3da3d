// Per-tenant statistics counters, fed by every unit and read over APB.
module imd_counters
  import imd_pkg::*;
#(
    parameter  imd_cfg_t    Cfg        = ImdCfgFull,
    localparam int unsigned TenantIdxW = clog2_min1(Cfg.NumTenants),
    localparam int unsigned CounterW   = clog2_min1(RegCntNum)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // stream events
    input  logic                         seg_valid_i,
    input  tenant_t                      seg_tenant_i,
    input  logic                         piece_valid_i,
    input  tenant_t                      piece_tenant_i,
    input  logic                         read_valid_i,
    input  tenant_t                      read_tenant_i,
    input  logic    [               8:0] read_count_i,
    input  logic                         rpt_valid_i,
    input  tenant_t                      rpt_tenant_i,
    // completion records
    input  logic                         cpl_fire_i,
    input  logic    [              63:0] cpl_data_i,
    input  logic                         cpl_last_i,
    // image events
    input  logic    [Cfg.NumTenants-1:0] tenant_stop_i,
    input  logic                         load_valid_i,
    input  tenant_t                      load_tenant_i,
    input  logic                         load_ok_i,
    // read port
    input  logic                         rd_en_i,
    input  logic    [    TenantIdxW-1:0] rd_tenant_i,
    input  logic    [      CounterW-1:0] rd_counter_i,
    output logic    [       RegCntW-1:0] rd_data_o        // the cycle after rd_en_i
);

  localparam int unsigned NumTenants = Cfg.NumTenants;
  localparam int unsigned AmountW = 16;
  localparam int unsigned RecAmountW = CountW;  // report counts of a record
  localparam int unsigned NumStatus = 10;
  localparam int unsigned RecFields = 4 + NumStatus;

  // Record bank fields, in counter order from RegCntNoRecord
  localparam int unsigned RecNoRecord = 0;
  localparam int unsigned RecBytes = 1;
  localparam int unsigned RecWritten = 2;
  localparam int unsigned RecDropped = 3;
  localparam int unsigned RecStatus = 4;

  typedef logic [AmountW-1:0] amount_t;
  typedef logic [RecAmountW-1:0] rec_amount_t;
  typedef logic [RegCntW-1:0] counter_t;

  function automatic logic in_range(tenant_t tenant);
    return 32'(tenant) < NumTenants;
  endfunction

  function automatic int unsigned index(logic [7:0] offset);
    return 32'(offset) / 8;
  endfunction

  // INPUT REGISTERS
  // Each source brings at most one event per cycle and has its own bank, so
  // events of one cycle never compete for a RAM port.
  localparam int unsigned NumSimple = 4;

  logic                     simple_valid   [NumSimple];
  tenant_t                  simple_tenant  [NumSimple];
  amount_t                  simple_amount  [NumSimple];
  logic                     simple_valid_q [NumSimple];
  logic    [TenantIdxW-1:0] simple_row_q   [NumSimple];
  amount_t                  simple_amount_q[NumSimple];

  assign simple_valid[0]  = seg_valid_i;
  assign simple_tenant[0] = seg_tenant_i;
  assign simple_amount[0] = amount_t'(1);
  assign simple_valid[1]  = piece_valid_i;
  assign simple_tenant[1] = piece_tenant_i;
  assign simple_amount[1] = amount_t'(1);
  assign simple_valid[2]  = read_valid_i;
  assign simple_tenant[2] = read_tenant_i;
  assign simple_amount[2] = amount_t'(read_count_i);
  assign simple_valid[3]  = rpt_valid_i;
  assign simple_tenant[3] = rpt_tenant_i;
  assign simple_amount[3] = amount_t'(1);

  for (genvar s = 0; s < NumSimple; s++) begin : g_simple_in
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        simple_valid_q[s]  <= 1'b0;
        simple_row_q[s]    <= '0;
        simple_amount_q[s] <= '0;
      end else begin
        simple_valid_q[s]  <= simple_valid[s] && in_range(simple_tenant[s]);
        simple_row_q[s]    <= TenantIdxW'(simple_tenant[s]);
        simple_amount_q[s] <= simple_amount[s];
      end
    end
  end

  // COMPLETION RECORDS
  // Beats 0 and 1 are kept until the handshake of the last beat, which is
  // the record's event.
  localparam logic [1:0] LastBeat = 2'd2;

  cpl_beat0_t                                  beat0;
  cpl_beat1_t                                  beat1;
  cpl_beat2_t                                  beat2;
  logic       [           1:0]                 beat_q;  // beat of the next handshake
  tenant_t                                     rec_tenant_q;
  status_e                                     rec_status_q;
  logic       [    UnrecW-1:0]                 rec_unrec_q;
  count_t                                      rec_written_q;
  count_t                                      rec_dropped_q;
  logic                                        rec_valid_q;
  logic       [TenantIdxW-1:0]                 rec_row_q;
  logic       [ RecFields-1:0][RecAmountW-1:0] rec_amount_q;
  logic       [ RecFields-1:0][RecAmountW-1:0] rec_amount;
  logic                                        rec_event;

  assign beat0     = cpl_beat0_t'(cpl_data_i);
  assign beat1     = cpl_beat1_t'(cpl_data_i);
  assign beat2     = cpl_beat2_t'(cpl_data_i);
  assign rec_event = cpl_fire_i && cpl_last_i && (beat_q == LastBeat) && in_range(rec_tenant_q);

  always_comb begin
    rec_amount              = '0;
    rec_amount[RecNoRecord] = rec_amount_t'(rec_unrec_q);
    rec_amount[RecWritten]  = rec_amount_t'(rec_written_q);
    rec_amount[RecDropped]  = rec_amount_t'(rec_dropped_q);
    if (rec_status_q == StOk) begin
      rec_amount[RecBytes] = rec_amount_t'(beat2.len);
    end
    for (int unsigned s = 0; s < NumStatus; s++) begin
      if (32'(rec_status_q) == s) begin
        rec_amount[RecStatus+s] = rec_amount_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q        <= '0;
      rec_tenant_q  <= '0;
      rec_status_q  <= StOk;
      rec_unrec_q   <= '0;
      rec_written_q <= '0;
      rec_dropped_q <= '0;
      rec_valid_q   <= 1'b0;
      rec_row_q     <= '0;
      rec_amount_q  <= '0;
    end else begin
      if (cpl_fire_i) begin
        beat_q <= cpl_last_i ? '0 : beat_q + 2'd1;
        if (beat_q == 2'd0) begin
          rec_tenant_q <= beat0.tenant;
          rec_status_q <= beat0.status;
          rec_unrec_q  <= beat0.unrec;
        end
        if (beat_q == 2'd1) begin
          rec_written_q <= beat1.n_reports;
          rec_dropped_q <= beat1.n_drops;
        end
      end
      rec_valid_q <= rec_event;
      if (rec_event) begin
        rec_row_q    <= TenantIdxW'(rec_tenant_q);
        rec_amount_q <= rec_amount;
      end
    end
  end

  // Sequence, flow, flags and head are not counted
  logic unused_record_bits;

  assign unused_record_bits = ^{beat0.seq, beat0.flow, beat0.flags, beat0.rsvd0, beat0.rsvd1,
                                beat2.head, beat2.rsvd};

  // TENANT STOPS
  // Rising stops wait in a pending vector and enter one per cycle, lowest
  // tenant first.
  logic [NumTenants-1:0] stop_q;
  logic [NumTenants-1:0] stop_pending_q;
  logic [NumTenants-1:0] stop_rise;
  logic [NumTenants-1:0] stop_take;
  logic                  stop_any;
  logic [TenantIdxW-1:0] stop_row;
  logic                  stop_valid_q;
  logic [TenantIdxW-1:0] stop_row_q;

  assign stop_rise = tenant_stop_i & ~stop_q;
  assign stop_any  = |stop_pending_q;

  always_comb begin
    stop_row = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (stop_pending_q[t]) begin
        stop_row = TenantIdxW'(t);
      end
    end
  end

  assign stop_take = stop_any ? (NumTenants'(1) << stop_row) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q         <= '0;
      stop_pending_q <= '0;
      stop_valid_q   <= 1'b0;
      stop_row_q     <= '0;
    end else begin
      stop_q         <= tenant_stop_i;
      stop_pending_q <= (stop_pending_q & ~stop_take) | stop_rise;
      stop_valid_q   <= stop_any;
      stop_row_q     <= stop_row;
    end
  end

  // IMAGE LOADS
  logic                               load_valid_q;
  logic [TenantIdxW-1:0]              load_row_q;
  logic [           1:0][AmountW-1:0] load_amount_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q  <= 1'b0;
      load_row_q    <= '0;
      load_amount_q <= '0;
    end else begin
      load_valid_q <= load_valid_i && in_range(load_tenant_i);
      if (load_valid_i) begin
        load_row_q       <= TenantIdxW'(load_tenant_i);
        load_amount_q[0] <= amount_t'(load_ok_i);
        load_amount_q[1] <= amount_t'(!load_ok_i);
      end
    end
  end

  // BANKS
  counter_t count[RegCntNum];

  for (genvar s = 0; s < NumSimple; s++) begin : g_simple
    logic [0:0][RegCntW-1:0] data;

    imd_counter_bank #(
        .NumRows  (NumTenants),
        .NumFields(1),
        .CountW   (RegCntW),
        .AmountW  (AmountW)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .ev_valid_i (simple_valid_q[s]),
        .ev_row_i   (simple_row_q[s]),
        .ev_amount_i(simple_amount_q[s]),
        .rd_en_i    (rd_en_i),
        .rd_row_i   (rd_tenant_i),
        .rd_data_o  (data)
    );

    assign count[s] = data[0];
  end

  logic [RecFields-1:0][RegCntW-1:0] rec_data;

  imd_counter_bank #(
      .NumRows  (NumTenants),
      .NumFields(RecFields),
      .CountW   (RegCntW),
      .AmountW  (RecAmountW)
  ) u_record_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (rec_valid_q),
      .ev_row_i   (rec_row_q),
      .ev_amount_i(rec_amount_q),
      .rd_en_i    (rd_en_i),
      .rd_row_i   (rd_tenant_i),
      .rd_data_o  (rec_data)
  );

  for (genvar f = 0; f < RecFields; f++) begin : g_rec_count
    assign count[index(RegCntNoRecord)+f] = rec_data[f];
  end

  logic [0:0][RegCntW-1:0] stop_data;

  imd_counter_bank #(
      .NumRows  (NumTenants),
      .NumFields(1),
      .CountW   (RegCntW),
      .AmountW  (AmountW)
  ) u_stop_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (stop_valid_q),
      .ev_row_i   (stop_row_q),
      .ev_amount_i(AmountW'(1)),
      .rd_en_i    (rd_en_i),
      .rd_row_i   (rd_tenant_i),
      .rd_data_o  (stop_data)
  );

  assign count[index(RegCntStops)] = stop_data[0];

  logic [1:0][RegCntW-1:0] load_data;

  imd_counter_bank #(
      .NumRows  (NumTenants),
      .NumFields(2),
      .CountW   (RegCntW),
      .AmountW  (AmountW)
  ) u_load_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ev_valid_i (load_valid_q),
      .ev_row_i   (load_row_q),
      .ev_amount_i(load_amount_q),
      .rd_en_i    (rd_en_i),
      .rd_row_i   (rd_tenant_i),
      .rd_data_o  (load_data)
  );

  assign count[index(RegCntLoads)] = load_data[0];
  assign count[index(RegCntLoadErrs)] = load_data[1];

  // The read select relies on this counter order
  if (index(
          RegCntSegs
      ) != 0 || index(
          RegCntPieces
      ) != 1 || index(
          RegCntReads
      ) != 2 || index(
          RegCntReports
      ) != 3 || index(
          RegCntNoRecord
      ) != 4 || index(
          RegCntStatus0
      ) != 4 + RecStatus || index(
          RegCntStops
      ) != 4 + RecFields || index(
          RegCntLoads
      ) != index(
          RegCntStops
      ) + 1 || index(
          RegCntLoadErrs
      ) != index(
          RegCntLoads
      ) + 1 || RegCntNum != index(
          RegCntLoadErrs
      ) + 1) begin : g_bad_order
    $error("imd_counters: counter offsets out of order");
  end

  // READ SELECT
  logic [CounterW-1:0] rd_counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_counter_q <= '0;
    end else if (rd_en_i) begin
      rd_counter_q <= rd_counter_i;
    end
  end

  assign rd_data_o = (32'(rd_counter_q) < RegCntNum) ? count[rd_counter_q] : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  record_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_event |-> (32'(rec_status_q) < NumStatus));
  record_beats_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire_i |-> cpl_last_i == (beat_q == LastBeat));
`endif

endmodule
