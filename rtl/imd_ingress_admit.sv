// Per-tenant admission of one resource against a floor, a shared pool and a cap.
module imd_ingress_admit #(
    parameter  int unsigned NumTenants = 64,
    parameter  int unsigned CountW     = 11,
    parameter  int unsigned ReqW       = 5,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    CountW-1:0] floor_i        [NumTenants],
    input  logic [    CountW-1:0] cap_i          [NumTenants],
    input  logic [    CountW-1:0] shared_i,
    // floor_i of floor_tenant_i may have changed at the end of last cycle
    input  logic                  floor_wr_i,
    input  logic [TenantIdxW-1:0] floor_tenant_i,
    // request of req_units_i units, granted or not in the same cycle
    input  logic [TenantIdxW-1:0] req_tenant_i,
    input  logic [      ReqW-1:0] req_units_i,
    output logic                  grant_o,
    input  logic                  take_i,
    // one unit for probe_tenant_i, judged on the counts after this cycle's take
    input  logic [TenantIdxW-1:0] probe_tenant_i,
    output logic                  probe_o,
    // one unit returned
    input  logic                  ret_valid_i,
    input  logic [TenantIdxW-1:0] ret_tenant_i
);

  localparam int unsigned SumW = CountW + 1;
  localparam int unsigned PoolW = CountW + 2;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [PoolW-1:0] pool_sum_t;
  typedef logic signed [PoolW:0] room_t;

  // The pool is kept as the sum of the per-tenant terms above_q, each the
  // units of its tenant above the floor when the tenant was last touched. A
  // grant, a return or a floor write of a tenant replaces its term.
  logic [CountW-1:0] held_q  [NumTenants];
  logic [CountW-1:0] above_q [NumTenants];
  logic [CountW-1:0] pool_q;

  function automatic logic [CountW-1:0] above_floor(sum_t held, sum_t floor_units);
    return (held > floor_units) ? CountW'(held - floor_units) : '0;
  endfunction

  // GRANT
  // The pool without the tenant's own term is taken first, so the test is
  // pool - above + held_after <= shared + floor. It holds whether or not the
  // tenant's term already has its current floor.
  sum_t                   held;
  sum_t                   floor_sel;
  sum_t                   held_after;
  logic      [CountW-1:0] above_sel;
  logic      [CountW-1:0] pool_others;  // pool without the tenant's term
  logic      [CountW-1:0] above_after;  // tenant's term after the take
  pool_sum_t              pool_need;
  pool_sum_t              pool_room;
  logic                   no_pool;

  assign held = sum_t'(held_q[req_tenant_i]);
  assign floor_sel = sum_t'(floor_i[req_tenant_i]);
  assign above_sel = above_q[req_tenant_i];
  assign held_after = held + sum_t'(req_units_i);
  assign pool_others = pool_q - above_sel;
  assign above_after = above_floor(held_after, floor_sel);
  assign no_pool = (req_units_i == '0) || (held_after <= floor_sel);
  assign pool_need = pool_sum_t'(pool_others) + pool_sum_t'(held_after);
  assign pool_room = pool_sum_t'(shared_i) + pool_sum_t'(floor_sel);
  assign grant_o      = no_pool
                     || ((held_after <= sum_t'(cap_i[req_tenant_i])) && (pool_need <= pool_room));

  // TERMS
  // Each touched tenant's term is replaced once, the grant before the return
  // before the floor write. Both outcomes of the grant are prepared ahead of
  // it, so the grant only selects.
  logic                    taken;
  logic                    ret_same;
  logic                    floor_same_req;
  logic                    floor_same_ret;
  sum_t                    ret_held;
  logic       [CountW-1:0] ret_above;
  logic       [CountW-1:0] floor_above;
  pool_sum_t               ret_delta;
  pool_sum_t               floor_delta;
  pool_sum_t               delta_keep;  // returns and floor writes without a take
  pool_sum_t               delta_take;  // the same for tenants other than the taker
  logic       [CountW-1:0] above_take_next;
  logic       [CountW-1:0] pool_take;
  pool_sum_t               pool_base_take;  // pool_others with the other tenants' changes
  logic       [CountW-1:0] pool_take_next;
  logic       [CountW-1:0] pool_keep_next;
  logic       [CountW-1:0] held_take_next;

  assign taken = take_i && grant_o;
  assign ret_same = ret_valid_i && (req_tenant_i == ret_tenant_i);
  assign floor_same_req = (floor_tenant_i == req_tenant_i);
  assign floor_same_ret = ret_valid_i && (floor_tenant_i == ret_tenant_i);
  assign ret_held = sum_t'(held_q[ret_tenant_i]) - sum_t'(1);
  assign ret_above = above_floor(ret_held, sum_t'(floor_i[ret_tenant_i]));
  assign floor_above = above_floor(sum_t'(held_q[floor_tenant_i]), sum_t'(floor_i[floor_tenant_i]));
  assign ret_delta = ret_valid_i ? pool_sum_t'(ret_above) - pool_sum_t'(above_q[ret_tenant_i]) : '0;
  assign floor_delta = (floor_wr_i && !floor_same_ret)
                     ? pool_sum_t'(floor_above) - pool_sum_t'(above_q[floor_tenant_i]) : '0;
  assign delta_keep = ret_delta + floor_delta;
  assign delta_take = (ret_same ? '0 : ret_delta) + (floor_same_req ? '0 : floor_delta);

  assign above_take_next = above_after - CountW'(ret_same && (held_after > floor_sel));
  assign pool_take = pool_others + above_after;
  assign pool_base_take = pool_sum_t'(pool_others) + delta_take;
  assign pool_take_next = CountW'(pool_base_take + pool_sum_t'(above_take_next));
  assign pool_keep_next = CountW'(pool_sum_t'(pool_q) + delta_keep);
  assign held_take_next = CountW'(held_after) - CountW'(ret_same);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t]  <= '0;
        above_q[t] <= '0;
      end
      pool_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (taken && (32'(req_tenant_i) == t)) begin
          held_q[t]  <= held_take_next;
          above_q[t] <= above_take_next;
        end else if (ret_valid_i && (32'(ret_tenant_i) == t)) begin
          held_q[t]  <= CountW'(ret_held);
          above_q[t] <= ret_above;
        end else if (floor_wr_i && (32'(floor_tenant_i) == t)) begin
          above_q[t] <= floor_above;
        end
      end
      pool_q <= taken ? pool_take_next : pool_keep_next;
    end
  end

  // PROBE
  // For one unit the rule reduces to held < floor, or held < cap with
  // pool - above + held - floor below the shared size. The part without the
  // pool is prepared from flops. Both outcomes of this cycle's take are
  // judged in parallel and the take selects. Returns of this cycle are left
  // out, which can only refuse early, and floor writes of other tenants are
  // seen a cycle late, as by the grant.
  sum_t      probe_held;
  sum_t      probe_floor;
  sum_t      probe_cap;
  logic      probe_same;
  room_t     probe_room;  // shared + floor - (held - above), negative on a lowered floor
  logic      probe_keep;
  logic      probe_take;

  assign probe_held = sum_t'(held_q[probe_tenant_i]);
  assign probe_floor = sum_t'(floor_i[probe_tenant_i]);
  assign probe_cap = sum_t'(cap_i[probe_tenant_i]);
  assign probe_same = (req_tenant_i == probe_tenant_i);
  assign probe_room = room_t'({1'b0, shared_i}) + room_t'({1'b0, probe_floor})
                    - room_t'({1'b0, probe_held}) + room_t'({1'b0, above_q[probe_tenant_i]});

  assign probe_keep = (probe_held < probe_floor)
                   || ((probe_held < probe_cap) && (room_t'({1'b0, pool_q}) < probe_room));
  assign probe_take = probe_same
                    ? ((held_after < probe_floor)
                       || ((held_after < probe_cap) && (pool_sum_t'(pool_take) < pool_sum_t'(shared_i))))
                    : ((probe_held < probe_floor)
                       || ((probe_held < probe_cap) && (room_t'({1'b0, pool_take}) < probe_room)));
  assign probe_o = taken ? probe_take : probe_keep;

  // ASSERTIONS
`ifndef SYNTHESIS
  pool_sum_t pool_terms;

  always_comb begin
    pool_terms = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      pool_terms = pool_terms + pool_sum_t'(above_q[t]);
    end
  end

  take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_i || grant_o);
  ret_held_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ret_valid_i || ((sum_t'(held_q[ret_tenant_i]) + ((take_i && ret_same) ? sum_t'(req_units_i) : '0)) != '0))
  else $error("imd_ingress_admit: return by tenant %0d that holds nothing", ret_tenant_i);
  pool_is_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_sum_t'(pool_q) == pool_terms);
  for (genvar t = 0; t < NumTenants; t++) begin : g_term_assert
    term_on_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (floor_wr_i && (32'(floor_tenant_i) == t))
      || (above_q[t] == above_floor(sum_t'(held_q[t]), sum_t'(floor_i[t]))))
    else $error("imd_ingress_admit: tenant %0d's pool term does not follow its floor", t);
  end
`endif

endmodule
