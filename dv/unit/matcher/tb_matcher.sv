module tb_matcher
  import imd_pkg::*;
  import imd_dpi_pkg::*;
  import matcher_tb_pkg::*;
#(
    parameter int unsigned LaneCtx = ImdCfg.NumCtx  // contexts per lane
);

  localparam imd_cfg_t Cfg = with_contexts(ImdCfg, LaneCtx);
  localparam int Lanes     = Cfg.NumLanes;
  localparam int RmLines   = Cfg.NumBanks * 512;
  localparam int HalfBits  = $clog2(Cfg.NumBanks) + 1;

  // CLOCK AND RESET
  // Reset falls before the first clock edge so that every flop starts reset.
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  initial begin
    #1 rst_ni = 1'b0;
    #2 forever #1 clk_i = ~clk_i;
  end

  // DUT SIGNALS
  logic [Cfg.NumTenants-1:0] tenant_held_i;
  logic [Cfg.NumTenants-1:0] tenant_stop_i;

  logic         disp_valid        [Lanes];
  dispatch_t    disp              [Lanes];
  logic         disp_ready        [Lanes];
  logic [CtxW:0] busy             [Lanes];
  rm_req_t      rm_req            [Lanes][CandPerLane];
  logic [CandPerLane-1:0] rm_gnt  [Lanes];
  rm_rsp_t      rm_rsp            [Lanes];
  logic         fetch_valid       [Lanes];
  fetch_req_t   fetch_req         [Lanes];
  logic         fetch_ready       [Lanes];
  logic         fetch_rsp_valid   [Lanes];
  fetch_rsp_t   fetch_rsp         [Lanes];
  logic         rel_valid         [Lanes];
  block_t       rel_block         [Lanes];
  logic         rel_ready         [Lanes];
  logic         rpt_valid         [Lanes];
  lane_rpt_t    rpt               [Lanes];
  logic         rpt_take          [Lanes];
  logic         fstate_valid      [Lanes];
  fstate_t      fstate            [Lanes];
  logic         fstate_ready      [Lanes];
  logic         charge_valid      [Lanes];
  charge_t      charge            [Lanes];
  logic         charge_ready      [Lanes];
  logic         malformed_valid   [Lanes];
  tenant_t      malformed_tenant  [Lanes];

  logic   wr_valid_i;
  rm_wr_t wr_i;
  logic   wr_ready_o;

  // DUT
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    imd_lane #(.Cfg(Cfg), .LaneIdx(l)) u_lane (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tenant_held_i      (tenant_held_i),
      .tenant_wait_i      ('0),
      .tenant_drop_i      ('0),
      .tenant_stop_i      (tenant_stop_i),
      .tenant_reset_i     ('0),
      .tenant_credit_i    ('0),
      .tenant_debt_i      ('0),
      .disp_valid_i       (disp_valid[l]),
      .disp_stale_i       (1'b0),
      .disp_i             (disp[l]),
      .disp_ready_o       (disp_ready[l]),
      .busy_o             (busy[l]),
      .rm_req_o           (rm_req[l]),
      .rm_gnt_i           (rm_gnt[l]),
      .rm_rsp_i           (rm_rsp[l]),
      .fetch_valid_o      (fetch_valid[l]),
      .fetch_req_o        (fetch_req[l]),
      .fetch_ready_i      (fetch_ready[l]),
      .fetch_rsp_valid_i  (fetch_rsp_valid[l]),
      .fetch_rsp_i        (fetch_rsp[l]),
      .rel_valid_o        (rel_valid[l]),
      .rel_block_o        (rel_block[l]),
      .rel_ready_i        (rel_ready[l]),
      .rpt_valid_o        (rpt_valid[l]),
      .rpt_o              (rpt[l]),
      .rpt_take_i         (rpt_take[l]),
      .fstate_valid_o     (fstate_valid[l]),
      .fstate_o           (fstate[l]),
      .fstate_ready_i     (fstate_ready[l]),
      .charge_valid_o     (charge_valid[l]),
      .charge_o           (charge[l]),
      .charge_ready_i     (charge_ready[l]),
      .malformed_valid_o  (malformed_valid[l]),
      .malformed_tenant_o (malformed_tenant[l])
    );
  end

  // LANE PROBES
  // Read-only views of each lane's issue slot, context phases and pass
  // results, summed over the throughput window.
  localparam int NumPhases = 7;
  logic                 probe_pass     [Lanes];
  logic                 probe_inject   [Lanes];
  logic [Cfg.NumCtx-1:0] probe_ready   [Lanes];
  logic [Cfg.NumCtx-1:0] probe_eligible[Lanes];
  logic [Cfg.NumCtx-1:0] probe_root    [Lanes];
  logic [Cfg.NumCtx-1:0] probe_offer   [Lanes];
  logic [Cfg.NumCtx-1:0] probe_denied  [Lanes];
  logic [2:0]           probe_phase    [Lanes][Cfg.NumCtx];
  logic                 probe_r1_valid [Lanes];
  logic                 probe_r1_inject[Lanes];
  logic                 probe_r1_list  [Lanes];
  lane_step_e           probe_r1_step  [Lanes];
  logic                 probe_next     [Lanes];
  logic [2:0]           probe_pos_add  [Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_probe
    assign probe_pass[l]      = g_lane[l].u_lane.pass_valid;
    assign probe_inject[l]    = g_lane[l].u_lane.pass_inject;
    assign probe_ready[l]     = g_lane[l].u_lane.ready;
    assign probe_eligible[l]  = g_lane[l].u_lane.u_issue.eligible;
    assign probe_root[l]      = g_lane[l].u_lane.root_ready;
    assign probe_offer[l]     = g_lane[l].u_lane.offer;
    assign probe_denied[l]    = g_lane[l].u_lane.denied;
    assign probe_r1_valid[l]  = g_lane[l].u_lane.r1_q.valid;
    assign probe_r1_inject[l] = g_lane[l].u_lane.r1_q.inject;
    assign probe_r1_list[l]   = g_lane[l].u_lane.r1_q.list;
    assign probe_r1_step[l]   = g_lane[l].u_lane.r1_q.step;
    assign probe_next[l]      = g_lane[l].u_lane.next_q.valid && !g_lane[l].u_lane.next_q.list;
    assign probe_pos_add[l]   = 3'(g_lane[l].u_lane.next_q.pos_add);
    for (genvar c = 0; c < Cfg.NumCtx; c++) begin : g_ctx
      assign probe_phase[l][c] = 3'(g_lane[l].u_lane.u_ctx.phase_q[c]);
    end
  end

  imd_rulemem #(.Cfg(Cfg)) u_rulemem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rm_req),
    .gnt_o      (rm_gnt),
    .rsp_o      (rm_rsp),
    .wr_valid_i (wr_valid_i),
    .wr_i       (wr_i),
    .wr_ready_o (wr_ready_o)
  );

  // TESTBENCH OBJECTS
  error_log    log = new();
  reference    ref_model;
  segbuf_model segbuf;
  scoreboard   sb;
  stimulus     stim;
  tenant_item  tenants[$];

  string mode;
  int    paths;
  int    min_len;
  int    max_len;
  bit    one_take_per_cycle;
  int    segments_wanted;
  int    cycle;
  int    last_event;
  int    busy_count[];
  int    accepted[Lanes];
  int    frees_seen[Lanes];

  logic [511:0] mirror [RmLines];
  bit           mirror_valid [RmLines];
  rm_wr_t       writes[$];
  int           spare_base, spare_limit;

  // REPORT TAKE
  // The take is registered and answers the lane's offer of the cycle before,
  // and a lane is never taken in two cycles running.
  logic      take_enable [Lanes];
  int        take_turn;
  logic      take_next   [Lanes];
  lane_rpt_t take_rpt    [Lanes];

  always_comb begin
    int pick;
    pick = -1;
    for (int i = 0; i < Lanes; i++) begin
      int l;
      l = (take_turn + i) % Lanes;
      if (pick < 0 && rpt_valid[l] && take_enable[l] && !rpt_take[l]) pick = l;
    end
    for (int l = 0; l < Lanes; l++)
      take_next[l] = one_take_per_cycle ? (l == pick)
                                        : (rpt_valid[l] && take_enable[l] && !rpt_take[l]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    for (int l = 0; l < Lanes; l++) begin
      if (!rst_ni) begin
        rpt_take[l] <= 1'b0;
      end else begin
        rpt_take[l] <= take_next[l];
        take_rpt[l] <= rpt[l];
      end
    end
  end

  // SETUP
  function automatic tenant_item new_tenant(int id);
    tenant_item t = new(id);
    t.image = imd_dpi_image_new();
    t.naive = imd_dpi_naive_new();
    tenants.push_back(t);
    return t;
  endfunction

  // Lay out every tenant's image one after another and queue the writes.
  // Tenants that share an image take the region of the first one.
  function automatic void place_images(int first_base);
    int base = first_base;
    foreach (tenants[i]) begin
      tenant_item t = tenants[i];
      bit shared = 0;
      for (int j = 0; j < i; j++)
        if (tenants[j].image == t.image) begin
          t.base = tenants[j].base;
          t.limit = tenants[j].limit;
          t.lines = tenants[j].lines;
          shared = 1;
        end
      if (shared) continue;
      t.lines = imd_dpi_image_lines(t.image);
      t.base = base;
      t.limit = t.lines;
      base += t.lines;
      if (base > RmLines) log.fail($sformatf("images need %0d lines, rule memory has %0d", base, RmLines));
    end
    spare_base = base;
    spare_limit = RmLines - base;
  endfunction

  function automatic void queue_image(tenant_item t);
    for (int i = 0; i < t.lines; i++) begin
      rm_wr_t w;
      bit [511:0] data;
      void'(imd_dpi_image_line(t.image, i, data));
      w.line = line_t'(t.base + i);
      w.data = data;
      writes.push_back(w);
    end
  endfunction

  function automatic void build(tenant_item t);
    int result;
    bit [511:0] data;
    header_line_t header;
    bitmap_node_t root;
    void'(imd_dpi_image_set_paths(t.image, paths));
    result = imd_dpi_image_build(t.image);
    if (result != 0) log.fail($sformatf("tenant %0d: image build fails with code %0d", t.id, result));
    $display("tenant %0d: %0d bitmap, %0d path and %0d list lines", t.id,
             imd_dpi_image_count(t.image, 0), imd_dpi_image_count(t.image, 1),
             imd_dpi_image_count(t.image, 2));
    if (paths != 0 && imd_dpi_image_count(t.image, 1) == 0)
      log.fail($sformatf("tenant %0d: no path node in the image", t.id));

    // builder output against the line layouts of imd_pkg
    void'(imd_dpi_image_line(t.image, 0, data));
    header = header_line_t'(data);
    if (header.kind != LineHeader || header.magic != ImageMagic || header.version != ImageVersion ||
        int'(header.n_lines) != imd_dpi_image_lines(t.image))
      log.model($sformatf("tenant %0d: header kind %0d magic %h version %0d lines %0d",
                          t.id, header.kind, header.magic, header.version, header.n_lines));
    void'(imd_dpi_image_line(t.image, int'(RootLine), data));
    root = bitmap_node_t'(data);
    if (root.kind != LineBitmap || root.depth != 0 || root.bitmap == '0)
      log.model($sformatf("tenant %0d: root line kind %0d depth %0d", t.id, root.kind, root.depth));
  endfunction

  function automatic void set_alphabet(tenant_item t, int lo, int count);
    for (int i = 0; i < count; i++) t.alphabet.push_back(byte'(lo + i));
  endfunction

  function automatic void setup_random();
    tenant_item t;

    // small alphabet, deep failure chains and long match lists
    t = new_tenant(0);
    set_alphabet(t, 8'h61, 4);
    stim.random_patterns(t, 120, 2, 10, 1000);
    build(t);

    // any byte, short patterns
    t = new_tenant(1);
    stim.random_patterns(t, 250, 1, 4, 20000);
    build(t);
    t.held_random = 1;

    // two letters, states up to depth 64, truncate mode
    t = new_tenant(2);
    set_alphabet(t, 8'h30, 2);
    stim.random_patterns(t, 14, 20, 64, 300000);
    build(t);
    t.trunc = 1;
    t.held_random = 1;

    // shares the image of tenant 0
    t = new_tenant(3);
    t.image = tenants[0].image;
    t.naive = tenants[0].naive;
    t.alphabet = tenants[0].alphabet;
  endfunction

  function automatic void setup_depth63();
    byte unsigned p64[$], prefix[$], suffix[$], bytes[$];
    tenant_item t;

    p64.push_back(8'h80);
    for (int i = 1; i < 64; i++) p64.push_back(byte'(8'h81 + $urandom % 127));
    prefix = p64[0:62];
    suffix = p64[23:62];

    // depth 63 fails straight to the root
    t = new_tenant(0);
    stim.add_pattern(t, p64, 1);
    stim.add_pattern(t, prefix, 2);
    set_alphabet(t, 8'h00, 8);
    stim.random_patterns(t, 40, 1, 6, 100);
    t.alphabet.push_back(8'h80);
    t.alphabet.push_back(p64[63]);
    t.alphabet.push_back(8'hFF);
    build(t);

    // depth 63 fails to a 40-byte suffix
    t = new_tenant(1);
    stim.add_pattern(t, p64, 1);
    stim.add_pattern(t, prefix, 2);
    stim.add_pattern(t, suffix, 3);
    bytes = suffix;
    bytes.push_back(8'h05);
    stim.add_pattern(t, bytes, 4);
    set_alphabet(t, 8'h00, 8);
    stim.random_patterns(t, 20, 1, 5, 200);
    t.alphabet.push_back(8'h80);
    build(t);

    foreach (tenants[i]) tenants[i].trigger = prefix;
  endfunction

  // With deep set, two 64-byte patterns give the image depth-64 bitmap
  // leaves, and one of them gains a goto to a node of depth 65.
  function automatic void setup_corrupt(int kind, int max_len = 8, bit deep = 0);
    byte unsigned long_bytes[$];
    tenant_item t;
    int result;

    t = new_tenant(0);
    set_alphabet(t, 8'h61, 5);
    stim.random_patterns(t, 100, 1, 8, 1000);
    build(t);

    // damaged image, on a wider alphabet so that some pieces miss the damage
    t = new_tenant(1);
    set_alphabet(t, 8'h61, 26);
    if (deep) begin
      for (int i = 0; i < 64; i++) long_bytes.push_back(byte'(8'h61 + $urandom % 26));
      stim.add_pattern(t, long_bytes, 1);
      long_bytes[63] = byte'(8'h61 + (long_bytes[63] - 8'h61 + 1) % 26);
      stim.add_pattern(t, long_bytes, 2);
    end
    stim.random_patterns(t, 100, 1, max_len, 5000);
    build(t);
    t.corrupt = 1;
    if (deep) result = imd_dpi_image_corrupt_deep(t.image, int'($urandom));
    else result = imd_dpi_image_corrupt(t.image, kind, int'($urandom));
    if (result != 0) log.fail($sformatf("corruption %0d not applied, code %0d", kind, result));
    for (int i = 0; i < imd_dpi_bytes_len(); i++) t.trigger.push_back(imd_dpi_bytes_get(i));
    $display("corrupt image: %s, trigger of %0d bytes",
             deep ? "node deeper than 64" : $sformatf("kind %0d", kind), t.trigger.size());
  endfunction

  // Patterns of every length, so that some end on the first owned byte of
  // a piece and some run from a piece's first byte
  function automatic void setup_overlap();
    tenant_item t = new_tenant(0);
    set_alphabet(t, 8'h61, 4);
    stim.random_patterns(t, 60, 1, 64, 1000);
    stim.random_patterns(t, 20, 64, 64, 2000);
    build(t);
  endfunction

  // Long patterns cut over three segments
  function automatic void setup_span3();
    tenant_item t = new_tenant(0);
    set_alphabet(t, 8'h61, 6);
    stim.random_patterns(t, 80, 3, 64, 1000);
    build(t);

    t = new_tenant(1);
    stim.random_patterns(t, 300, 1, 64, 5000);
    build(t);
  endfunction

  function automatic void setup_throughput(int patterns, int min_len, int max_len);
    tenant_item t = new_tenant(0);
    stim.random_patterns(t, patterns, min_len, max_len, 1);
    build(t);
    for (int i = 1; i < 16 && i < Cfg.NumTenants; i++) begin
      tenant_item other = new_tenant(i);
      imd_dpi_image_free(other.image);
      imd_dpi_naive_free(other.naive);
      other.image = t.image;
      other.naive = t.naive;
    end
  endfunction

  // SEGMENTS
  function automatic int random_length();
    int pick = $urandom % 100;
    if (pick < 60) return 1 + $urandom % 512;
    if (pick < 90) return 513 + $urandom % 512;
    return 1025 + $urandom % 100;
  endfunction

  function automatic void pattern_bytes(tenant_item t, int min_size, ref byte unsigned bytes[$]);
    for (int tries = 0; tries < 1000; tries++) begin
      int j = $urandom % stim.pattern_len.size();
      if (stim.pattern_tenant[j] != t.id || stim.pattern_len[j] < min_size) continue;
      bytes.delete();
      for (int k = 0; k < stim.pattern_len[j]; k++) bytes.push_back(stim.flat[stim.pattern_start[j] + k]);
      return;
    end
    log.fail($sformatf("tenant %0d: no pattern of %0d bytes or more", t.id, min_size));
  endfunction

  // Patterns planted to end on each piece boundary and on the byte before
  function automatic void overlap_segment();
    tenant_item t = tenants[0];
    byte unsigned bytes[$], history[$], plant[$];
    int n = 513 + $urandom % 1500;
    stim.random_text(t, n, bytes);
    for (int k = 1; 512 * k < n; k++) begin
      int end_index = 512 * k - ($urandom % 3 == 0 ? 1 : 0);
      pattern_bytes(t, $urandom % 2 == 0 ? 64 : 1, plant);
      foreach (plant[i]) bytes[end_index - plant.size() + 1 + i] = plant[i];
    end
    stim.segment(t, bytes, history);
  endfunction

  // One pattern over three segments of a flow: the history ends with its
  // head, the middle segment holds a part of it and the last one its tail
  function automatic void span3_segment();
    tenant_item t = tenants[$urandom % tenants.size()];
    byte unsigned pattern[$], head[$], middle[$], tail[$];
    int cut_a, cut_b;
    pattern_bytes(t, 3, pattern);
    cut_a = 1 + $urandom % (pattern.size() - 2);
    cut_b = cut_a + 1 + $urandom % (pattern.size() - cut_a - 1);
    stim.random_text(t, $urandom % 40, head);
    for (int i = 0; i < cut_a; i++) head.push_back(pattern[i]);
    for (int i = cut_a; i < cut_b; i++) middle.push_back(pattern[i]);
    for (int i = cut_b; i < pattern.size(); i++) tail.push_back(pattern[i]);
    repeat ($urandom % 400) tail.push_back(t.random_byte());

    stim.pending.push_back(stim.make(t, middle, head, PieceScan, 0, 1'b1, 1'b1, 0, middle.size(), 0,
                                     $urandom));
    foreach (middle[i]) head.push_back(middle[i]);
    stim.pending.push_back(stim.make(t, tail, head, PieceScan, 0, 1'b1, 1'b1, 0, tail.size(), 0,
                                     $urandom, -middle.size()));
  endfunction

  function automatic void next_segment();
    tenant_item t = tenants[$urandom % tenants.size()];
    byte unsigned bytes[$], history[$];
    int n = random_length();
    int h = $urandom % 3 == 0 ? 0 : $urandom % 80;
    stim.random_text(t, n, bytes);
    stim.random_text(t, h, history);

    // deep start states and depth-63 fallbacks
    if (mode == "depth63" && $urandom % 2 == 0) begin
      history = t.trigger;
      for (int i = 0; i + 64 < n; i += 64 + $urandom % 64) begin
        byte unsigned chunk[$] = t.trigger;
        case ($urandom % 4)
          0: chunk.push_back(8'h80);
          1: chunk.push_back(8'h03);
          2: chunk.push_back(8'hFF);
          default: ;
        endcase
        foreach (chunk[k]) bytes[i + k] = chunk[k];
      end
    end else if (t.corrupt && $urandom % 4 == 0) begin
      history = t.trigger;
    end
    stim.segment(t, bytes, history);
  endfunction

  // DISPATCH
  int        disp_lane = -1;
  piece_item disp_piece;

  // A piece takes the lowest free context of its lane. The free contexts
  // come from the probes, and the contexts that took a piece are checked on
  // the lane's rule-memory requests.
  localparam logic [2:0] PhaseFree = 3'd0;  // CtxFree of imd_lane_ctx
  bit ctx_taken[Lanes][Cfg.NumCtx];

  task automatic track_contexts();
    for (int l = 0; l < Lanes; l++)
      for (int c = 0; c < Cfg.NumCtx; c++)
        if (probe_phase[l][c] == PhaseFree) ctx_taken[l][c] = 0;
  endtask

  task automatic take_context(int lane);
    int lowest = -1;
    for (int c = Cfg.NumCtx - 1; c >= 0; c--) if (probe_phase[lane][c] == PhaseFree) lowest = c;
    if (lowest < 0) log.fail($sformatf("lane %0d takes a piece with no free context", lane));
    else ctx_taken[lane][lowest] = 1;
  endtask

  task automatic drive_dispatch();
    track_contexts();
    if (disp_lane >= 0 && disp_valid[disp_lane] && disp_ready[disp_lane]) begin
      piece_item p = disp_piece;
      p.lane = disp_lane;
      take_context(disp_lane);
      if (sb.by_rec.exists(int'(p.piece.rec))) log.fail($sformatf("record %0d dispatched twice", p.piece.rec));
      sb.by_rec[int'(p.piece.rec)] = p;
      segbuf.hold(p);
      busy_count[disp_lane]++;
      accepted[disp_lane]++;
      if (window_open) feed_taken++;
      if (accepted[disp_lane] - frees_seen[disp_lane] > Cfg.NumCtx)
        log.fail($sformatf("lane %0d takes a piece with %0d contexts held", disp_lane, Cfg.NumCtx));
      p.tenant.dispatched++;
      p.tenant.predicted_reads += p.reads;
      p.tenant.deep_misses += p.deep_misses;
      p.tenant.failure_reads += p.failure_reads;
      if (p.deepest > p.tenant.deepest) p.tenant.deepest = p.deepest;
      if (p.malformed) begin
        p.tenant.predicted_malformed++;
        p.tenant.reads_exact = 0;
      end
      disp_valid[disp_lane] <= 1'b0;
      disp_lane = -1;
      last_event = cycle;
    end

    if (disp_lane < 0 && stim.pending.size() > 0 && (one_take_per_cycle || $urandom % 4 != 0)) begin
      int best = -1;
      // The bench samples disp_ready before the edge that may have filled the
      // lane's last context, so a lane it has filled is skipped by its count.
      for (int l = 0; l < Lanes; l++)
        if (disp_ready[l] && accepted[l] - frees_seen[l] < Cfg.NumCtx &&
            (best < 0 || busy_count[l] < busy_count[best] ||
                              (busy_count[l] == busy_count[best] && $urandom % 2 == 0)))
          best = l;
      if (best >= 0) begin
        int j = one_take_per_cycle ? 0 : $urandom % stim.pending.size();
        dispatch_t d;
        disp_piece = stim.pending[j];
        stim.pending.delete(j);
        d.piece = disp_piece.piece;
        d.base = line_t'(disp_piece.tenant.base);
        d.limit = line_t'(disp_piece.tenant.limit);
        d.trunc = disp_piece.tenant.trunc;
        disp[best] <= d;
        disp_valid[best] <= 1'b1;
        disp_lane = best;
      end
    end
  endtask

  // SEGMENT BUFFER
  typedef struct {
    int         due;
    fetch_rsp_t rsp;
  } fetch_due_t;
  fetch_due_t fetch_queue[Lanes][$];

  task automatic drive_segbuf();
    for (int l = 0; l < Lanes; l++) begin
      if (fetch_valid[l] && fetch_ready[l]) begin
        fetch_due_t f;
        int b = int'(fetch_req[l].chunk) >> 1;
        int due = cycle + 2 + $urandom % 6;
        if (fetch_queue[l].size() > 0 && fetch_queue[l][$].due >= due) due = fetch_queue[l][$].due + 1;
        if (!segbuf.held(l, b))
          log.fail($sformatf("lane %0d fetches chunk %0d of block %0d, which it does not hold",
                             l, fetch_req[l].chunk, b));
        f.due = due;
        f.rsp.ctx = fetch_req[l].ctx;
        f.rsp.sel = fetch_req[l].sel;
        f.rsp.data = segbuf.chunk(b, fetch_req[l].chunk[0]);
        fetch_queue[l].push_back(f);
      end
      if (fetch_queue[l].size() > 0 && fetch_queue[l][0].due <= cycle) begin
        fetch_rsp_valid[l] <= 1'b1;
        fetch_rsp[l] <= fetch_queue[l][0].rsp;
        void'(fetch_queue[l].pop_front());
      end else begin
        fetch_rsp_valid[l] <= 1'b0;
      end
      fetch_ready[l] <= one_take_per_cycle || $urandom % 4 != 0;

      if (rel_valid[l] && rel_ready[l]) begin
        segbuf.release_block(l, int'(rel_block[l]));
        last_event = cycle;
      end
      rel_ready[l] <= $urandom % 3 != 0;
    end
  endtask

  // SINKS
  task automatic drive_sinks();
    for (int l = 0; l < Lanes; l++) begin
      if (rpt_take[l]) begin
        if (window_open && take_rpt[l].kind == RptEntry) reports_window++;
        sb.report(l, take_rpt[l]);
        if (take_rpt[l].kind == RptMarker) sb.settle(l, int'(take_rpt[l].tenant), busy_count);
        last_event = cycle;
      end
      if (fstate_valid[l] && fstate_ready[l]) begin
        sb.fstate(l, fstate[l]);
        last_event = cycle;
      end
      if (charge_valid[l] && charge_ready[l]) begin
        sb.charge(l, charge[l], busy_count);
        if (charge[l].ctx_free) frees_seen[l]++;
        last_event = cycle;
      end
      if (malformed_valid[l]) begin
        if (int'(malformed_tenant[l]) < tenants.size()) tenants[malformed_tenant[l]].malformed_pulses++;
        else log.fail($sformatf("lane %0d: malformed image for tenant %0d", l, malformed_tenant[l]));
      end
      if (int'(busy[l]) > Cfg.NumCtx) log.fail($sformatf("lane %0d: busy_o %0d", l, busy[l]));

      take_enable[l] <= one_take_per_cycle || $urandom % 3 != 0;
      fstate_ready[l] <= $urandom % 3 != 0;
      charge_ready[l] <= $urandom % 3 != 0;
    end
    take_turn <= (take_turn + 1) % Lanes;

    foreach (tenants[t])
      if (tenants[t].held_random && $urandom % 16 == 0) tenant_held_i[t] <= ~tenant_held_i[t];
  endtask

  task automatic retire_done();
    int done[$];
    foreach (sb.by_rec[r]) if (sb.by_rec[r].done()) done.push_back(r);
    foreach (done[i]) begin
      stim.retire(sb.by_rec[done[i]]);
      sb.by_rec.delete(done[i]);
      sb.retired++;
    end
  endtask

  // RULE MEMORY MONITOR
  typedef struct {
    bit   valid;
    ctx_t ctx;
    bit   err;
    int   line;
  } rsp_due_t;

  rm_req_t  req_history [3][Lanes][CandPerLane];
  rsp_due_t rsp_history [8][Lanes];
  longint   grants_total;
  longint   grants_window;
  longint   reports_window;
  bit       window_open;

  task automatic monitor_rulemem();
    for (int l = 0; l < Lanes; l++) begin
      rsp_due_t due = rsp_history[cycle % 8][l];
      int halves[$];

      // grants for the offer of two cycles back
      if ($countones(rm_gnt[l]) > 1) log.fail($sformatf("lane %0d: %b granted at once", l, rm_gnt[l]));
      for (int c = 0; c < CandPerLane; c++) begin
        if (!rm_gnt[l][c]) continue;
        begin
          rm_req_t r = req_history[(cycle + 1) % 3][l][c];
          rsp_due_t expect_rsp;
          int absolute = int'(r.base) + int'(r.line);
          if (!r.valid) begin
            log.fail($sformatf("lane %0d: grant of candidate %0d, which was not offered", l, c));
            continue;
          end
          if (int'(r.tenant) < tenants.size()) tenants[r.tenant].grants++;
          grants_total++;
          if (window_open) grants_window++;
          expect_rsp.valid = 1;
          expect_rsp.ctx = r.ctx;
          expect_rsp.err = r.line >= r.limit || absolute >= (1 << LineW);
          expect_rsp.line = absolute;
          rsp_history[(cycle + 3) % 8][l] = expect_rsp;
        end
      end

      // response of the grant three cycles back
      if (due.valid) begin
        if (!rm_rsp[l].valid || rm_rsp[l].ctx != due.ctx || rm_rsp[l].err != due.err)
          log.fail($sformatf("lane %0d: response valid %0d ctx %0d err %0d, expected ctx %0d err %0d",
                             l, rm_rsp[l].valid, rm_rsp[l].ctx, rm_rsp[l].err, due.ctx, due.err));
        else if (!due.err && due.line < RmLines && mirror_valid[due.line] &&
                 rm_rsp[l].data !== mirror[due.line])
          log.fail($sformatf("lane %0d: line %0d read back wrong", l, due.line));
        if (window_open && !due.err && due.line < RmLines) profile_read(due.line);
      end else if (rm_rsp[l].valid) begin
        log.fail($sformatf("lane %0d: response without a grant", l));
      end
      rsp_history[cycle % 8][l].valid = 0;

      // offers of this cycle
      for (int c = 0; c < CandPerLane; c++) begin
        rm_req_t r = rm_req[l][c];
        tenant_item t;
        int half;
        req_history[cycle % 3][l][c] = r;
        if (!r.valid) continue;
        if (int'(r.tenant) >= tenants.size()) begin
          log.fail($sformatf("lane %0d: read for tenant %0d", l, r.tenant));
          continue;
        end
        if (!ctx_taken[l][r.ctx])
          log.fail($sformatf("lane %0d: context %0d reads, but no piece went to it as the lowest free context",
                             l, r.ctx));
        t = tenants[r.tenant];
        if (int'(r.base) != t.base || int'(r.limit) != t.limit)
          log.fail($sformatf("lane %0d: tenant %0d reads with region %0d+%0d, its region is %0d+%0d",
                             l, r.tenant, r.base, r.limit, t.base, t.limit));
        if (!t.corrupt && int'(r.line) >= t.lines)
          log.fail($sformatf("lane %0d: tenant %0d reads line %0d of a %0d-line image",
                             l, r.tenant, r.line, t.lines));
        half = (int'(r.base) + int'(r.line)) % (1 << HalfBits);
        foreach (halves[i]) if (halves[i] == half)
          log.fail($sformatf("lane %0d: two candidates for bank half %0d", l, half));
        halves.push_back(half);
        for (int k = 0; k < CandPerLane; k++) begin
          rm_req_t previous = req_history[(cycle + 2) % 3][l][k];
          if (previous.valid && previous.ctx == r.ctx)
            log.fail($sformatf("lane %0d: context %0d offered in consecutive cycles", l, r.ctx));
        end
      end
    end
  endtask

  // LOAD WRITES
  task automatic drive_writes(bit background);
    if (wr_valid_i && wr_ready_o) begin
      mirror[wr_i.line] = wr_i.data;
      mirror_valid[wr_i.line] = 1;
      void'(writes.pop_front());
    end
    if (background && writes.size() == 0 && spare_limit > 0 && $urandom % 4 == 0) begin
      rm_wr_t w;
      w.line = line_t'(spare_base + $urandom % spare_limit);
      for (int i = 0; i < 16; i++) w.data[32*i +: 32] = $urandom;
      writes.push_back(w);
    end
    wr_valid_i <= writes.size() > 0;
    if (writes.size() > 0) wr_i <= writes[0];
  endtask

  // END OF TEST
  function automatic void final_checks();
    if (stim.pending.size() != 0 || sb.by_rec.num() != 0)
      log.fail($sformatf("%0d pieces never dispatched, %0d never finished",
                         stim.pending.size(), sb.by_rec.num()));
    foreach (sb.by_rec[r]) begin
      piece_item p = sb.by_rec[r];
      if (r < 8 || sb.by_rec.num() < 8)
        $display("  open piece %0d: tenant %0d lane %0d first %0d last %0d marker %0d freed %0d fstate %0d, %0d of %0d reports",
                 p.id, p.piece.tenant, p.lane, p.piece.first, p.piece.last, p.marker_seen,
                 p.freed, p.fstate_seen, p.n_received, p.expected.num());
    end
    if (segbuf.outstanding() != 0)
      log.fail($sformatf("%0d block references never released", segbuf.outstanding()));
    if (sb.credits_left() != 0)
      log.fail($sformatf("%0d context releases without a piece", sb.credits_left()));
    foreach (tenants[i]) begin
      tenant_item t = tenants[i];
      $display("tenant %0d: %0d pieces, %0d reports, %0d drops, %0d grants, %0d charged, %0d predicted reads, %0d malformed",
               t.id, t.dispatched, t.reports, t.drops, t.grants, t.charged, t.predicted_reads,
               t.malformed_pulses);
      $display("tenant %0d: deepest state %0d, %0d failure reads, %0d misses at depth 63 or 64",
               t.id, t.deepest, t.failure_reads, t.deep_misses);
      $display("tenant %0d: %0d bytes inside path nodes, %0d pieces start and %0d end inside one",
               t.id, t.path_bytes, t.chain_starts, t.chain_ends);
      $display("tenant %0d: %0d matches end on the first owned byte (%0d of 64 bytes), %0d span three segments",
               t.id, t.edge_matches, t.edge_full, t.span_matches);

      // stimulus reaches the cases the mode is for
      if (mode == "depth63" && t.deep_misses == 0)
        log.fail($sformatf("tenant %0d: no byte falls back from depth 63 or 64", t.id));
      if (mode == "random" && t.failure_reads == 0)
        log.fail($sformatf("tenant %0d: no failure read", t.id));
      if (paths != 0 && !t.corrupt && mode != "throughput" && t.path_bytes == 0)
        log.fail($sformatf("tenant %0d: no byte is compared inside a path node", t.id));
      if (mode == "overlap" && (t.edge_matches == 0 || t.edge_full == 0))
        log.fail($sformatf("tenant %0d: %0d matches on the first owned byte, %0d of them of 64 bytes",
                           t.id, t.edge_matches, t.edge_full));
      if (mode == "span3" && (t.span_matches == 0 || t.chain_starts == 0 || t.chain_ends == 0))
        log.fail($sformatf("tenant %0d: %0d matches over three segments, %0d pieces start and %0d end in a chain",
                           t.id, t.span_matches, t.chain_starts, t.chain_ends));
      if (t.corrupt && (t.predicted_malformed == 0 || t.predicted_malformed == t.dispatched))
        log.fail($sformatf("tenant %0d: %0d of %0d pieces meet the damage, both kinds are needed",
                           t.id, t.predicted_malformed, t.dispatched));
      if (t.grants != t.charged)
        log.fail($sformatf("tenant %0d: %0d reads granted, %0d charged", t.id, t.grants, t.charged));
      if (t.reads_exact && t.predicted_reads != t.charged)
        log.fail($sformatf("tenant %0d: %0d reads charged, reference walk makes %0d",
                           t.id, t.charged, t.predicted_reads));
      if (t.malformed_pulses != t.predicted_malformed || t.imageerr_markers != t.predicted_malformed)
        log.fail($sformatf("tenant %0d: %0d malformed pulses and %0d StImageErr markers, %0d pieces meet the damage",
                           t.id, t.malformed_pulses, t.imageerr_markers, t.predicted_malformed));
      if (t.freed != t.dispatched)
        log.fail($sformatf("tenant %0d: %0d pieces, %0d contexts freed", t.id, t.dispatched, t.freed));
    end
    for (int l = 0; l < Lanes; l++)
      if (busy[l] != 0) log.fail($sformatf("lane %0d: busy_o %0d when idle", l, busy[l]));
  endfunction

  // WINDOW PROFILE
  longint grants_mark;
  longint prof_read_slots[Lanes];   // RANK1 slots of granted reads
  longint prof_root_slots[Lanes];   // passes without a read at the root
  longint prof_path_slots[Lanes];   // passes without a read along a chain
  longint prof_idle_slots[Lanes];
  longint prof_list_reads;
  longint prof_offers;
  longint prof_denied;
  longint prof_ready;               // ready contexts, summed per cycle
  longint prof_blocked;             // ready but behind an older context on the same half
  longint prof_root_wait;           // root passes waiting for a slot
  longint prof_phase[NumPhases];
  longint prof_bytes;
  longint prof_half[64];
  longint prof_kind[8];
  longint prof_depth[4];            // reads of depth 0, 1, 2 and deeper
  int     prof_line_hits[int];

  longint feed_offered;             // a piece offered to a lane and not taken yet
  longint feed_no_piece;            // no piece pending
  longint feed_no_lane;             // no lane with a free context
  longint feed_taken;

  task automatic sample_probes();
    bit any_ready = 0;
    for (int l = 0; l < Lanes; l++) any_ready |= disp_ready[l];
    if (disp_lane >= 0) feed_offered++;
    if (stim.pending.size() == 0) feed_no_piece++;
    if (!any_ready) feed_no_lane++;
    for (int l = 0; l < Lanes; l++) begin
      if (probe_r1_valid[l] && !probe_r1_inject[l]) prof_read_slots[l]++;
      else if (probe_r1_valid[l] && probe_r1_step[l] == StepPath) prof_path_slots[l]++;
      else if (probe_r1_valid[l]) prof_root_slots[l]++;
      else prof_idle_slots[l]++;
      if (probe_r1_valid[l] && !probe_r1_inject[l] && probe_r1_list[l]) prof_list_reads++;
      prof_offers   += $countones(probe_offer[l]);
      prof_denied   += $countones(probe_denied[l]);
      prof_ready    += $countones(probe_ready[l]);
      prof_blocked  += $countones(probe_ready[l] & ~probe_eligible[l]);
      prof_root_wait += (probe_root[l] != '0 && !(probe_pass[l] && probe_inject[l]));
      for (int c = 0; c < Cfg.NumCtx; c++) prof_phase[probe_phase[l][c]]++;
      if (probe_next[l]) prof_bytes += probe_pos_add[l];
    end
  endtask

  function automatic void profile_read(int line);
    bitmap_node_t n = bitmap_node_t'(mirror[line]);
    prof_half[line % (1 << HalfBits)]++;
    prof_kind[int'(n.kind) % 8]++;
    if (n.kind != LineList) prof_depth[n.depth > 3 ? 3 : int'(n.depth)]++;
    if (prof_line_hits.exists(line)) prof_line_hits[line]++;
    else prof_line_hits[line] = 1;
  endfunction

  function automatic void report_profile();
    string names[NumPhases] = '{"free", "ready", "root", "offered", "flight", "output", "end"};
    longint reads = 0, roots = 0, paths = 0, idle = 0, lo = -1, hi = 0, top = 0, hot[$];
    real w = real'(window);
    int halves = 1 << HalfBits;
    for (int l = 0; l < Lanes; l++) begin
      reads += prof_read_slots[l];
      roots += prof_root_slots[l];
      paths += prof_path_slots[l];
      idle  += prof_idle_slots[l];
      if (lo < 0 || prof_read_slots[l] < lo) lo = prof_read_slots[l];
      if (prof_read_slots[l] > hi) hi = prof_read_slots[l];
    end
    $display("profile: lane slots per cycle, %.2f reads, %.2f root passes, %.2f chain passes, %.2f idle",
             reads / w, roots / w, paths / w, idle / w);
    $display("profile: reads per lane and cycle from %.3f to %.3f, %.2f bytes per cycle, %.3f reads per byte",
             lo / w, hi / w, prof_bytes / w, real'(reads) / real'(prof_bytes));
    $display("profile: feed, %0d pieces taken, a piece waits at a lane in %0d cycles, no piece in %0d, no free context in %0d",
             feed_taken, feed_offered, feed_no_piece, feed_no_lane);
    $display("profile: %.2f offers, %.2f denied, %.2f ready, %.2f blocked on a half, %.2f lanes with a root pass waiting (per cycle)",
             prof_offers / w, prof_denied / w, prof_ready / w, prof_blocked / w, prof_root_wait / w);
    for (int p = 0; p < NumPhases; p++)
      $display("profile: contexts %-8s %6.2f on average", names[p], prof_phase[p] / w);
    lo = -1;
    hi = 0;
    for (int h = 0; h < halves; h++) begin
      if (lo < 0 || prof_half[h] < lo) lo = prof_half[h];
      if (prof_half[h] > hi) hi = prof_half[h];
    end
    $display("profile: reads per bank half from %.3f to %.3f per cycle (mean %.3f)",
             lo / w, hi / w, real'(reads) / w / halves);
    $display("profile: reads of bitmap %0d, path %0d, list %0d, other %0d; depth 0 %0d, 1 %0d, 2 %0d, deeper %0d",
             prof_kind[LineBitmap], prof_kind[LinePath], prof_kind[LineList],
             prof_kind[0] + prof_kind[LineHeader] + prof_kind[5] + prof_kind[6] + prof_kind[7],
             prof_depth[0], prof_depth[1], prof_depth[2], prof_depth[3]);
    foreach (prof_line_hits[line]) hot.push_back(prof_line_hits[line]);
    hot.rsort();
    for (int i = 0; i < 32 && i < hot.size(); i++) top += hot[i];
    $display("profile: %0d lines read, the 32 hottest take %.1f%% of the reads, the hottest %.2f per cycle",
             hot.size(), 100.0 * top / reads, hot.size() > 0 ? hot[0] / w : 0.0);
  endfunction

  // MAIN
  int patterns;
  int window;
  int window_start;
  int window_busy;
  int traffic_start;
  int max_held;
  real reads_per_cycle;

  initial begin
    int made = 0;
    int timeout;

    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("segments=%d", segments_wanted)) segments_wanted = 300;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    if (!$value$plusargs("patterns=%d", patterns)) patterns = 2000;
    if (!$value$plusargs("paths=%d", paths)) paths = 1;
    if (!$value$plusargs("min_len=%d", min_len)) min_len = 1;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 64;
    one_take_per_cycle = mode == "throughput";
    ref_model = new(log);
    segbuf = new(log, Lanes, mode == "throughput");
    sb = new(log);
    stim = new(log, ref_model, segbuf);
    busy_count = new[Lanes];
    for (int i = 0; i < RmLines; i++) mirror_valid[i] = 0;
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < 8; i++) rsp_history[i][l] = '{default: 0};
      for (int i = 0; i < 3; i++)
        for (int c = 0; c < CandPerLane; c++) req_history[i][l][c] = '0;
      accepted[l] = 0;
      frees_seen[l] = 0;
    end
    tenant_held_i = '0;
    tenant_stop_i = '0;
    wr_valid_i = 0;
    wr_i = '0;
    take_turn = 0;
    for (int l = 0; l < Lanes; l++) begin
      disp_valid[l] = 0;
      disp[l] = '0;
      fetch_ready[l] = 0;
      fetch_rsp_valid[l] = 0;
      fetch_rsp[l] = '0;
      rel_ready[l] = 0;
      take_enable[l] = 0;
      fstate_ready[l] = 0;
      charge_ready[l] = 0;
    end

    case (mode)
      "random":     setup_random();
      "depth63":    setup_depth63();
      "failloop":   setup_corrupt(BadFailLoop);
      "faildeeper": setup_corrupt(BadFailDeeper);
      "suffixloop": setup_corrupt(BadSuffixLoop);
      "badcont":    setup_corrupt(BadCont);
      "badids":     setup_corrupt(BadListIds);
      "badkind":    setup_corrupt(BadKind);
      "badrange":   setup_corrupt(BadRange);
      "toodeep":    setup_corrupt(0, 8, 1);
      "pathloop":   setup_corrupt(BadPathLoop, 40);
      "pathcode":   setup_corrupt(BadPathCode, 40);
      "pathcount":  setup_corrupt(BadPathCount, 40);
      "pathptrs":   setup_corrupt(BadPathPtrs, 40);
      "pathnext":   setup_corrupt(BadPathNext, 40);
      "pathtag":    setup_corrupt(BadPathTag, 40);
      "pathrun":    setup_corrupt(BadPathRun, 40);
      "slotdeeper": setup_corrupt(BadSlotDeeper, 40);
      "slotrange":  setup_corrupt(BadSlotRange, 40);
      "slotkind":   setup_corrupt(BadSlotKind, 40);
      "overlap":    setup_overlap();
      "span3":      setup_span3();
      "throughput": setup_throughput(patterns, min_len, max_len);
      default:      log.fail({"unknown mode ", mode});
    endcase
    sb.tenants = tenants;
    stim.tenants = tenants;
    place_images(16);
    foreach (tenants[i]) begin
      bit first_user = 1;
      for (int j = 0; j < i; j++) if (tenants[j].image == tenants[i].image) first_user = 0;
      if (first_user) queue_image(tenants[i]);
      $display("tenant %0d: image of %0d lines at %0d%s", i, tenants[i].lines, tenants[i].base,
               first_user ? "" : ", shared");
    end

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // image load
    timeout = 0;
    while (writes.size() > 0 || wr_valid_i) begin
      @(posedge clk_i);
      cycle++;
      drive_writes(0);
      if (++timeout > 100000) begin
        log.fail("image load does not finish");
        break;
      end
    end

    // traffic
    last_event = cycle;
    traffic_start = cycle;
    forever begin
      @(posedge clk_i);
      cycle++;

      if (mode == "throughput") begin
        while (window_start == 0 && stim.pending.size() < 8 && stim.can_make(8)) begin
          stim.shared_piece(tenants[made % tenants.size()]);
          made++;
        end
      end else begin
        while (made < segments_wanted && stim.pending.size() < 6 && stim.can_make(40)) begin
          if (mode == "overlap") overlap_segment();
          else if (mode == "span3") span3_segment();
          else next_segment();
          made++;
        end
      end

      monitor_rulemem();
      drive_sinks();
      drive_segbuf();
      drive_dispatch();
      drive_writes(1);
      retire_done();

      // throughput window
      if (mode == "throughput") begin
        automatic int held = 0;
        for (int l = 0; l < Lanes; l++) held += accepted[l] - frees_seen[l];
        if (held > max_held) max_held = held;
        if (!window_open && window_start == 0 &&
            (held == Lanes * Cfg.NumCtx || cycle - traffic_start >= 5000)) begin
          $display("throughput: window opens at cycle %0d with %0d of %0d contexts held",
                   cycle, held, Lanes * Cfg.NumCtx);
          window_open = 1;
          window_start = cycle;
          while (stim.pending.size() < 64) stim.shared_piece(tenants[made++ % tenants.size()]);
        end
        if (window_open) begin
          window_busy += held;
          sample_probes();
          if ((cycle - window_start) % 2000 == 0) begin
            $display("profile: cycle %0d of the window, %0d reads in the last 2000 cycles, %0d contexts held, %0d pieces retired, %0d taken, %0d cycles with a piece waiting at a lane",
                     cycle - window_start, grants_window - grants_mark, held, sb.retired, feed_taken, feed_offered);
            grants_mark = grants_window;
          end
          if (stim.pending.size() < 32) stim.shared_piece(tenants[made++ % tenants.size()]);
          if (cycle - window_start >= window) begin
            window_open = 0;
            reads_per_cycle = real'(grants_window) / real'(window);
            $display("throughput: %0d node reads in %0d cycles, %.2f reads per cycle (target 14), %.1f contexts held on average, at most %0d",
                     grants_window, window, reads_per_cycle, real'(window_busy) / real'(window), max_held);
            $display("throughput: %0d patterns of %0d to %0d bytes, path nodes %0d, %.3f reports per cycle",
                     patterns, min_len, max_len, paths, real'(reports_window) / real'(window));
            report_profile();
            while (stim.pending.size() > 0) stim.retire(stim.pending.pop_front());
          end
        end
        if (window_start != 0 && !window_open && stim.pending.size() == 0 && sb.by_rec.num() == 0) break;
      end else if (made >= segments_wanted && stim.pending.size() == 0 && sb.by_rec.num() == 0 &&
                   disp_lane < 0) begin
        break;
      end

      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d pieces retired, %0d in flight, %0d node reads", cycle, sb.retired,
                 sb.by_rec.num(), grants_total);
        $fflush();
      end

      if (cycle - last_event > 20000) begin
        log.fail($sformatf("no progress for 20000 cycles at cycle %0d", cycle));
        break;
      end
      if (log.errors > 200) break;
    end

    repeat (200) begin
      @(posedge clk_i);
      cycle++;
      monitor_rulemem();
      drive_sinks();
      drive_segbuf();
      retire_done();
    end
    final_checks();

    if (mode == "throughput" && reads_per_cycle < 14.0)
      log.fail($sformatf("%.2f node reads per cycle, the specification asks for at least 14",
                         reads_per_cycle));
    $display("%s: %0d pieces retired in %0d cycles, %0d errors", mode, sb.retired, cycle, log.errors);
    if (log.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
