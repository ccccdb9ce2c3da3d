// Proof harness of the ingress admission with two tenants and 3-bit counts.
module imd_formal_admit #(
    parameter  int unsigned NumTenants = 2,
    parameter  int unsigned CountW     = 3,
    localparam int unsigned TenantW    = $clog2(NumTenants)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               write_i,
    input logic [TenantW-1:0] write_tenant_i,
    input logic [ CountW-1:0] write_floor_i,
    input logic [ CountW-1:0] write_cap_i,
    input logic [ CountW-1:0] shared_i,
    input logic [TenantW-1:0] req_tenant_i,
    input logic [        1:0] req_units_i,
    input logic               take_i,
    input logic [TenantW-1:0] probe_tenant_i,
    input logic               ret_valid_i,
    input logic [TenantW-1:0] ret_tenant_i
);

  typedef logic [CountW-1:0] count_t;
  typedef logic [CountW+2:0] wide_t;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // REGISTER WRITES
  // The limits change at the end of a write cycle, and the strobe with the
  // tenant follows in the next cycle, as from the register block.
  count_t     floor_q    [NumTenants];
  count_t     floor_old_q[NumTenants];  // floor before the last write
  count_t     cap_q      [NumTenants];
  logic       wr_q;
  logic [TenantW-1:0] wr_tenant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        floor_q[t]     <= '0;
        floor_old_q[t] <= '0;
        cap_q[t]       <= '0;
      end
      wr_q        <= 1'b0;
      wr_tenant_q <= '0;
    end else begin
      if (write_i) begin
        floor_q[write_tenant_i]     <= write_floor_i;
        floor_old_q[write_tenant_i] <= floor_q[write_tenant_i];
        cap_q[write_tenant_i]       <= write_cap_i;
      end
      wr_q        <= write_i;
      wr_tenant_q <= write_tenant_i;
    end
  end

  // UNITS HELD
  // A take is made only when granted and a unit comes back only from a
  // tenant that holds one. The units of all tenants fit the counts.
  logic   grant;
  logic   probe;
  count_t held_q[NumTenants];
  wide_t  held_total;

  always_comb begin
    held_total = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      held_total = held_total + wide_t'(held_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= held_q[t] + ((take_i && (32'(req_tenant_i) == t)) ? count_t'(req_units_i) : '0)
                     - count_t'(ret_valid_i && (32'(ret_tenant_i) == t));
      end
    end
  end

  always_comb begin
    if (take_i) begin
      assume (grant);
      assume (held_total + wide_t'(req_units_i) <= wide_t'({CountW{1'b1}}));
    end
    if (ret_valid_i) begin
      assume (held_q[ret_tenant_i] + ((take_i && (req_tenant_i == ret_tenant_i)) ? count_t'(req_units_i) : '0)
              != '0);
    end
  end

  // REFERENCE RULE
  // The pool is the sum of the units above the floors. A floor written in
  // the last cycle counts for its own tenant's admission at once and for the
  // others' one cycle later.
  function automatic wide_t above(wide_t held, wide_t floor_units);
    return (held > floor_units) ? held - floor_units : '0;
  endfunction

  wide_t floor_seen [NumTenants];
  wide_t held_after [NumTenants];  // after this cycle's take
  wide_t req_held;
  wide_t req_floor;
  wide_t req_others;
  wide_t probe_held;
  wide_t probe_floor;
  wide_t probe_others;
  logic  grant_ref;
  logic  probe_ref;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      floor_seen[t] = (wr_q && (32'(wr_tenant_q) == t)) ? wide_t'(floor_old_q[t]) : wide_t'(floor_q[t]);
      held_after[t] = wide_t'(held_q[t]) + ((take_i && (32'(req_tenant_i) == t)) ? wide_t'(req_units_i) : '0);
    end
    req_held = wide_t'(held_q[req_tenant_i]) + wide_t'(req_units_i);
    req_floor = wide_t'(floor_q[req_tenant_i]);
    probe_held = held_after[probe_tenant_i];
    probe_floor = wide_t'(floor_q[probe_tenant_i]);
    req_others = '0;
    probe_others = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (32'(req_tenant_i) != t) begin
        req_others = req_others + above(wide_t'(held_q[t]), floor_seen[t]);
      end
      if (32'(probe_tenant_i) != t) begin
        probe_others = probe_others + above(held_after[t],
                                            (take_i && (32'(req_tenant_i) == t)) ? wide_t'(floor_q[t]) : floor_seen[t]);
      end
    end
    grant_ref = (req_units_i == '0) || (req_held <= req_floor)
             || ((req_held <= wide_t'(cap_q[req_tenant_i]))
                 && (req_others + req_held - req_floor <= wide_t'(shared_i)));
    probe_ref = (probe_held + 1 <= probe_floor)
             || ((probe_held + 1 <= wide_t'(cap_q[probe_tenant_i]))
                 && (probe_others + probe_held + 1 - probe_floor <= wide_t'(shared_i)));
  end

  // The unit's counts follow the harness, and each pool term counts the
  // units above the floor that the unit has seen. These make the proof
  // inductive.
  held_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_total <= wide_t'({CountW{1'b1}}));
  for (genvar t = 0; t < NumTenants; t++) begin : g_held
    held_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[t] == u_admit.held_q[t]);
    term_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_t'(u_admit.above_q[t]) == above(wide_t'(held_q[t]), floor_seen[t]));
  end

  grant_matches_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant == grant_ref);
  probe_matches_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe == probe_ref);

  imd_ingress_admit #(
      .NumTenants(NumTenants),
      .CountW    (CountW),
      .ReqW      (2)
  ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .floor_i       (floor_q),
      .cap_i         (cap_q),
      .shared_i      (shared_i),
      .floor_wr_i    (wr_q),
      .floor_tenant_i(wr_tenant_q),
      .req_tenant_i  (req_tenant_i),
      .req_units_i   (req_units_i),
      .grant_o       (grant),
      .take_i        (take_i),
      .probe_tenant_i(probe_tenant_i),
      .probe_o       (probe),
      .ret_valid_i   (ret_valid_i),
      .ret_tenant_i  (ret_tenant_i)
  );

endmodule
