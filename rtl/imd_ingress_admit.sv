// Per-tenant admission of one resource against a floor, a shared pool and a cap.
module imd_ingress_admit #(
    parameter  int unsigned NumTenants = 64,
    parameter  int unsigned CountW     = 11,
    parameter  int unsigned ReqW       = 5,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    CountW-1:0] floor_i       [NumTenants],
    input  logic [    CountW-1:0] cap_i         [NumTenants],
    input  logic [    CountW-1:0] shared_i,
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

  logic      [CountW-1:0] held_q                          [NumTenants];
  logic      [CountW-1:0] pool_q;

  // GRANT
  // Units below the floor come from the floor, the rest from the shared pool.
  // The pool's share is max(held_after, floor) - max(held, floor), so the
  // pool test is done as pool + held_after <= shared + max(held, floor),
  // with both sides summed in parallel instead of after the floor split.
  sum_t                   held;
  sum_t                   floor_sel;
  sum_t                   held_after;
  sum_t                   held_floor;  // max(held, floor)
  logic      [CountW-1:0] pool_units;
  pool_sum_t              pool_need;
  pool_sum_t              pool_room;
  logic                   no_pool;

  assign held = sum_t'(held_q[req_tenant_i]);
  assign floor_sel = sum_t'(floor_i[req_tenant_i]);
  assign held_after = held + sum_t'(req_units_i);
  assign held_floor = (held < floor_sel) ? floor_sel : held;
  assign no_pool = (req_units_i == '0) || (held_after <= floor_sel);
  assign pool_units = no_pool ? '0 : CountW'(held_after - held_floor);
  assign pool_need = pool_sum_t'(pool_q) + pool_sum_t'(held_after);
  assign pool_room = pool_sum_t'(shared_i) + pool_sum_t'(held_floor);
  assign grant_o      = no_pool
                     || ((held_after <= sum_t'(cap_i[req_tenant_i])) && (pool_need <= pool_room));

  // COUNTS
  // A returned unit goes back to the pool while the tenant, counting a grant in
  // the same cycle, is above its floor. The pool then stays the sum over tenants
  // of the units held above the floor. Both outcomes of the grant are prepared
  // ahead of it, so the grant only selects.
  logic              taken;
  logic              ret_same;
  sum_t              ret_held;
  logic              ret_above_take;
  logic              ret_above_keep;
  logic [CountW-1:0] pool_take;
  logic [CountW-1:0] pool_take_next;
  logic [CountW-1:0] pool_keep_next;
  logic [CountW-1:0] held_take_next;

  assign taken = take_i && grant_o;
  assign ret_same = ret_valid_i && (req_tenant_i == ret_tenant_i);
  assign ret_held = sum_t'(held_q[ret_tenant_i]);
  assign ret_above_take = ret_held + ((req_tenant_i == ret_tenant_i) ? sum_t'(req_units_i) : '0)
                        > sum_t'(floor_i[ret_tenant_i]);
  assign ret_above_keep = ret_held > sum_t'(floor_i[ret_tenant_i]);

  assign pool_take = pool_q + pool_units;
  assign pool_take_next = pool_take - CountW'(ret_valid_i && ret_above_take && (pool_take != '0));
  assign pool_keep_next = pool_q - CountW'(ret_valid_i && ret_above_keep && (pool_q != '0));
  assign held_take_next = CountW'(held_after) - CountW'(ret_same);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= '0;
      end
      pool_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (taken && (32'(req_tenant_i) == t)) begin
          held_q[t] <= held_take_next;
        end else begin
          held_q[t] <= held_q[t] - CountW'(ret_valid_i && (32'(ret_tenant_i) == t));
        end
      end
      pool_q <= taken ? pool_take_next : pool_keep_next;
    end
  end

  // PROBE
  // For one unit the rule reduces to held < floor, or held < cap with the pool
  // below the shared size. Both outcomes of this cycle's take are judged in
  // parallel and the take selects. Returns of this cycle are left out, which
  // can only refuse early, never grant a unit that is not there.
  sum_t      probe_held;
  sum_t      probe_held_take;
  sum_t      probe_floor;
  sum_t      probe_cap;
  logic      probe_keep;
  logic      probe_take;
  pool_sum_t pool_after_take;

  assign probe_held = sum_t'(held_q[probe_tenant_i]);
  assign probe_floor = sum_t'(floor_i[probe_tenant_i]);
  assign probe_cap = sum_t'(cap_i[probe_tenant_i]);
  assign probe_held_take = (req_tenant_i == probe_tenant_i) ? held_after : probe_held;
  assign pool_after_take = pool_sum_t'(pool_q) + pool_sum_t'(pool_units);

  assign probe_keep = (probe_held < probe_floor)
                   || ((probe_held < probe_cap) && (pool_q < shared_i));
  assign probe_take = (probe_held_take < probe_floor)
                   || ((probe_held_take < probe_cap) && (pool_after_take < pool_sum_t'(shared_i)));
  assign probe_o = taken ? probe_take : probe_keep;

  // ASSERTIONS
`ifndef SYNTHESIS
  take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> grant_o);
  ret_held_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i |-> (ret_held + ((take_i && ret_same) ? sum_t'(req_units_i) : '0)) != '0)
  else $error("imd_ingress_admit: return by tenant %0d that holds nothing", ret_tenant_i);
  pool_ret_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i && (taken ? ret_above_take : ret_above_keep) |-> (taken ? (pool_take != '0) : (pool_q != '0)));
`endif

endmodule
