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
  // Each touched tenant's term is replaced once, the grant before the floor
  // write before the return when they meet. A return alone only steps the
  // term down while it is not zero, which is exact because the term has the
  // current floor outside the cycle of a write. Both outcomes of the grant
  // are prepared ahead of it, so the grant only selects.
  logic                    taken;
  logic                    ret_same;  // the return is the requester's
  logic                    ret_step;  // the return leaves the pool
  logic                    floor_same_req;
  logic                    floor_same_ret;
  sum_t                    floor_held;  // after this cycle's return
  logic       [CountW-1:0] floor_above;
  logic                    floor_keep;  // the write's term is replaced without a take
  logic                    floor_take;  // the same beside a take of another tenant
  logic       [CountW-1:0] above_take_next;
  logic       [CountW-1:0] pool_take_next;
  logic       [CountW-1:0] pool_keep_next;
  logic       [CountW-1:0] held_take_next;

  assign taken = take_i && grant_o;
  assign ret_same = ret_valid_i && (req_tenant_i == ret_tenant_i);
  assign ret_step = ret_valid_i && (above_q[ret_tenant_i] != '0);
  assign floor_same_req = (floor_tenant_i == req_tenant_i);
  assign floor_same_ret = ret_valid_i && (floor_tenant_i == ret_tenant_i);
  assign floor_held = sum_t'(held_q[floor_tenant_i]) - sum_t'(floor_same_ret);
  assign floor_above = above_floor(floor_held, sum_t'(floor_i[floor_tenant_i]));
  assign floor_keep = floor_wr_i;
  assign floor_take = floor_wr_i && !floor_same_req;

  // Each new pool is one sum of its terms, so synthesis can add them in one
  // carry-save tree rather than a chain of adders.
  assign above_take_next = above_after - CountW'(ret_same && (held_after > floor_sel));
  assign pool_take_next = pool_others + above_take_next
                        + (floor_take ? floor_above : '0)
                        - (floor_take ? above_q[floor_tenant_i] : '0)
                        + CountW'(floor_take && floor_same_ret && ret_step)
                        - CountW'(ret_step && !ret_same);
  assign pool_keep_next = pool_q
                        + (floor_keep ? floor_above : '0)
                        - (floor_keep ? above_q[floor_tenant_i] : '0)
                        + CountW'(floor_keep && floor_same_ret && ret_step)
                        - CountW'(ret_step);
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
        end else begin
          held_q[t] <= held_q[t] - CountW'(ret_valid_i && (32'(ret_tenant_i) == t));
          if (floor_wr_i && (32'(floor_tenant_i) == t)) begin
            above_q[t] <= floor_above;
          end else if (ret_step && (32'(ret_tenant_i) == t)) begin
            above_q[t] <= above_q[t] - 1'b1;
          end
        end
      end
      pool_q <= taken ? pool_take_next : pool_keep_next;
    end
  end

  // PROBE
  // For one unit the rule reduces to held < floor, or held < cap with
  // pool - above + held - floor below the shared size. The part without the
  // pool is prepared from flops. Both outcomes of this cycle's take are
  // judged in parallel and the take selects. After a take the pool is
  // compared through the grant's own sum pool_need, which keeps the probe one
  // compare behind the grant. Returns of this cycle are left out, which can
  // only refuse early, and floor writes of other tenants are seen a cycle
  // late, as by the grant.
  sum_t      probe_held;
  sum_t      probe_floor;
  sum_t      probe_cap;
  logic      probe_same;
  logic      take_above;  // the take ends above the requester's floor
  room_t     probe_room;  // shared + floor - (held - above), negative on a lowered floor
  room_t     probe_room_above;  // probe_room + floor of the requester
  logic      probe_keep;
  logic      probe_take;

  assign probe_held = sum_t'(held_q[probe_tenant_i]);
  assign probe_floor = sum_t'(floor_i[probe_tenant_i]);
  assign probe_cap = sum_t'(cap_i[probe_tenant_i]);
  assign probe_same = (req_tenant_i == probe_tenant_i);
  assign take_above = (held_after > floor_sel);
  assign probe_room = room_t'({1'b0, shared_i}) + room_t'({1'b0, probe_floor})
                    - room_t'({1'b0, probe_held}) + room_t'({1'b0, above_q[probe_tenant_i]});
  assign probe_room_above = probe_room + room_t'({1'b0, floor_sel});

  assign probe_keep = (probe_held < probe_floor)
                   || ((probe_held < probe_cap) && (room_t'({1'b0, pool_q}) < probe_room));
  assign probe_take = probe_same
                    ? ((held_after < probe_floor)
                       || ((held_after < probe_cap) && (pool_need < pool_room)))
                    : ((probe_held < probe_floor)
                       || ((probe_held < probe_cap)
                           && (take_above ? (room_t'({1'b0, pool_need}) < probe_room_above)
                                          : (room_t'({1'b0, pool_others}) < probe_room))));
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
