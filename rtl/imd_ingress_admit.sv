// Per-tenant admission of one resource against a floor, a shared pool and a cap.
module imd_ingress_admit #(
    parameter  int unsigned NumTenants = 64,
    parameter  int unsigned CountW     = 11,
    parameter  int unsigned ReqW       = 5,
    localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    CountW-1:0] floor_i     [NumTenants],
    input  logic [    CountW-1:0] cap_i       [NumTenants],
    input  logic [    CountW-1:0] shared_i,
    // request of req_units_i units, granted or not in the same cycle
    input  logic [TenantIdxW-1:0] req_tenant_i,
    input  logic [      ReqW-1:0] req_units_i,
    output logic                  grant_o,
    input  logic                  take_i,
    // one unit returned
    input  logic                  ret_valid_i,
    input  logic [TenantIdxW-1:0] ret_tenant_i
);

  localparam int unsigned SumW = CountW + 1;

  typedef logic [SumW-1:0] sum_t;

  logic [CountW-1:0] held_q[NumTenants];
  logic [CountW-1:0] pool_q;

  // GRANT
  // Units below the floor come from the floor, the rest from the shared pool.
  sum_t held;
  sum_t floor_units;
  sum_t pool_units;
  sum_t held_after;
  sum_t floor_room;

  assign held = sum_t'(held_q[req_tenant_i]);
  assign held_after = held + sum_t'(req_units_i);
  assign floor_room  = (held < sum_t'(floor_i[req_tenant_i])) ?
                       sum_t'(floor_i[req_tenant_i]) - held : '0;
  assign floor_units = (sum_t'(req_units_i) < floor_room) ? sum_t'(req_units_i) : floor_room;
  assign pool_units = sum_t'(req_units_i) - floor_units;
  assign grant_o     = (pool_units == '0)
                    || ((held_after <= sum_t'(cap_i[req_tenant_i]))
                        && (sum_t'(pool_q) + pool_units <= sum_t'(shared_i)));

  // COUNTS
  // A returned unit goes back to the pool while the tenant, counting a grant in
  // the same cycle, is above its floor. The pool then stays the sum over tenants
  // of the units held above the floor.
  logic              pool_ret;
  sum_t              ret_held;
  logic [CountW-1:0] pool_next;

  assign pool_next = pool_q + ((take_i && grant_o) ? CountW'(pool_units) : '0);

  assign ret_held = sum_t'(held_q[ret_tenant_i])
                  + ((take_i && (req_tenant_i == ret_tenant_i)) ? sum_t'(req_units_i) : '0);
  assign pool_ret = ret_valid_i && (ret_held > sum_t'(floor_i[ret_tenant_i]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= '0;
      end
      pool_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= held_q[t]
                   + ((take_i && (32'(req_tenant_i) == t)) ? CountW'(req_units_i) : '0)
                   - CountW'(ret_valid_i && (32'(ret_tenant_i) == t));
      end
      pool_q <= pool_next - CountW'(pool_ret && (pool_next != '0));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> grant_o);
  ret_held_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> (ret_held != '0))
  else $error("imd_ingress_admit: return by tenant %0d that holds nothing", ret_tenant_i);
  pool_ret_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_ret |-> (pool_next != '0));
`endif

endmodule
