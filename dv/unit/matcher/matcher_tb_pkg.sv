package matcher_tb_pkg;
  import imd_pkg::*;
  import imd_dpi_pkg::*;

  // Configuration with another context count per lane
  function automatic imd_cfg_t with_contexts(imd_cfg_t base, int unsigned contexts);
    imd_cfg_t cfg;
    cfg        = base;
    cfg.NumCtx = contexts;
    return cfg;
  endfunction

  // ERROR LOG
  class error_log;
    int errors;
    int model_errors;

    function void fail(string text);
      errors++;
      if (errors <= 30) $display("ERROR: %s", text);
    endfunction

    // The C reference disagrees with itself, so the expected values are void
    function void model(string text);
      model_errors++;
      fail({"model: ", text});
    endfunction
  endclass

  // TENANT
  class tenant_item;
    int          id;
    int          image = -1;
    int          naive = -1;
    int          lines;
    int          base;
    int          limit;
    byte unsigned alphabet[$];     // text bytes, empty for any byte
    bit          trunc;
    bit          held_random;
    bit          corrupt;
    byte unsigned trigger[$];

    longint      grants;
    longint      charged;
    longint      predicted_reads;
    bit          reads_exact = 1;  // every piece's reads known in advance
    int          dispatched;
    int          freed;
    int          malformed_pulses;
    int          imageerr_markers;
    int          predicted_malformed;
    int          reports;
    int          drops;
    int          deep_misses;      // reference walk, pieces dispatched
    int          failure_reads;
    int          deepest;
    int          path_bytes;
    int          rule_len[int];    // pattern length of each rule
    int          edge_matches;     // matches ending on the first owned byte after an overlap
    int          edge_full;        // those of 64 bytes, starting on the piece's first byte
    int          span_matches;     // matches that start two segments back
    int          chain_ends;       // pieces ending inside a path node
    int          chain_starts;     // pieces starting inside a path node

    function new(int id);
      this.id = id;
    endfunction

    function byte unsigned random_byte();
      if (alphabet.size() == 0) return byte'($urandom);
      return alphabet[$urandom % alphabet.size()];
    endfunction
  endclass

  // PIECE
  class piece_item;
    int           id;
    tenant_item   tenant;
    int           lane = -1;
    piece_t       piece;
    byte unsigned segment[$];      // segment bytes [0, last)
    byte unsigned history[$];      // flow bytes ahead of the segment
    bit           expected[longint];
    bit           walk_matches[longint];
    bit           received[longint];
    int           n_received;
    bit           marker_seen;
    bit           fstate_seen;
    bit           freed;
    int           span_start;      // matches starting before this index span three segments
    bit           malformed;       // predicted by the reference walk
    int           reads;           // predicted by the reference walk
    int           deep_misses;
    int           failure_reads;
    int           path_bytes;
    int           deepest;
    int           final_line;
    int           final_pos;
    int           final_depth;

    static function longint key(int rule, int index);
      return (longint'(rule) << 32) | longint'(unsigned'(index));
    endfunction

    function bit done();
      return marker_seen && freed && (fstate_seen || !piece.final_st);
    endfunction
  endclass

  // EXPECTED VALUES
  // Everything a piece should produce comes from the C side: the naive
  // matcher for the reports, the builder's trie for the final state and the
  // reference walk over the image lines for reads and malformed images.
  class reference;
    error_log log;

    function new(error_log log);
      this.log = log;
    endfunction

    // Cases the corner modes are for, counted on the expected matches
    function void count_corner(piece_item p, int rule, int index);
      int start = index - p.tenant.rule_len[rule] + 1;
      if (p.piece.own > p.piece.first && index == int'(p.piece.own)) begin
        p.tenant.edge_matches++;
        if (start == int'(p.piece.first)) p.tenant.edge_full++;
      end
      if (p.span_start < 0 && start < p.span_start) p.tenant.span_matches++;
    endfunction

    function void expect_piece(piece_item p);
      int h = p.history.size();
      int first = int'(p.piece.first);
      int last = int'(p.piece.last);
      int own = int'(p.piece.own);
      int count, rule, index, malformed, reads, line, pos, depth;
      int trie_line, trie_pos, trie_depth;

      // naive matcher over the whole flow
      imd_dpi_bytes_clear();
      foreach (p.history[i]) imd_dpi_bytes_push(p.history[i]);
      for (int i = 0; i < last; i++) imd_dpi_bytes_push(p.segment[i]);
      count = imd_dpi_naive_scan(p.tenant.naive, h + own, h + last);
      for (int i = 0; i < count; i++) begin
        imd_dpi_result(i, rule, index);
        p.expected[piece_item::key(rule, index - h)] = 1'b1;
        count_corner(p, rule, index - h);
      end

      // true flow state after the piece
      void'(imd_dpi_image_state(p.tenant.image, int'(RootLine), 0, trie_line, trie_pos, trie_depth));

      // reference walk over the piece bytes
      imd_dpi_bytes_clear();
      for (int i = first; i < last; i++) imd_dpi_bytes_push(p.segment[i]);
      count = imd_dpi_image_walk(p.tenant.image, p.tenant.limit, int'(p.piece.start.line),
                                 int'(p.piece.start.pos), int'(p.piece.start.depth),
                                 own - first, last - first, malformed, reads, line, pos, depth);
      for (int i = 0; i < count; i++) begin
        imd_dpi_result(i, rule, index);
        p.walk_matches[piece_item::key(rule, index + first)] = 1'b1;
      end
      p.malformed = malformed != 0;
      p.reads = reads;
      p.deepest = imd_dpi_walk_stat(0);
      p.deep_misses = imd_dpi_walk_stat(1);
      p.failure_reads = imd_dpi_walk_stat(2);
      p.path_bytes = imd_dpi_walk_stat(3);
      p.tenant.path_bytes += p.path_bytes;
      if (p.piece.start.pos != 0) p.tenant.chain_starts++;

      void'(imd_dpi_image_state(p.tenant.image, int'(p.piece.start.line), int'(p.piece.start.pos),
                                p.final_line, p.final_pos, p.final_depth));
      if (p.piece.final_st && p.final_pos != 0) p.tenant.chain_ends++;

      // self-checks of the reference
      if (!p.tenant.corrupt && p.malformed)
        log.model($sformatf("piece %0d: walk finds a sound image malformed", p.id));
      if (!p.malformed) begin
        if (line != p.final_line || pos != p.final_pos || depth != p.final_depth)
          log.model($sformatf("piece %0d: walk ends at %0d.%0d/%0d, trie at %0d.%0d/%0d", p.id,
                              line, pos, depth, p.final_line, p.final_pos, p.final_depth));
        if (p.walk_matches.num() != p.expected.num())
          log.model($sformatf("piece %0d: walk %0d matches, naive %0d",
                              p.id, p.walk_matches.num(), p.expected.num()));
        foreach (p.expected[k])
          if (!p.walk_matches.exists(k))
            log.model($sformatf("piece %0d: naive match %h missing from walk", p.id, k));
      end
      if (p.piece.final_st && !p.malformed &&
          (trie_line != p.final_line || trie_pos != p.final_pos || trie_depth != p.final_depth))
        log.model($sformatf("piece %0d: piece end state %0d.%0d/%0d, flow state %0d.%0d/%0d", p.id,
                            p.final_line, p.final_pos, p.final_depth, trie_line, trie_pos,
                            trie_depth));
    endfunction
  endclass

  // SEGMENT BUFFER MODEL
  class segbuf_model;
    error_log    log;
    int          num_lanes;
    bit          shared;                 // blocks held by several pieces
    byte unsigned data[1024][64];
    int          holders[][1024];        // per lane
    int          total_holders[1024];
    int          free_blocks[$];

    function new(error_log log, int num_lanes, bit shared);
      this.log = log;
      this.num_lanes = num_lanes;
      this.shared = shared;
      holders = new[num_lanes];
      for (int b = 0; b < 1024; b++) begin
        free_blocks.push_back(b);
        for (int i = 0; i < 64; i++) data[b][i] = byte'($urandom);
      end
    endfunction

    function int blocks_free();
      return free_blocks.size();
    endfunction

    // Exclusive blocks for one piece, filled from the segment bytes
    function void place(piece_item p);
      int first_block = int'(p.piece.first) / 64;
      int count = (int'(p.piece.last) + 63) / 64 - first_block;
      p.piece.n_blocks = 4'(count);
      p.piece.blocks = '0;
      for (int i = 0; i < count; i++) begin
        int b;
        int j = free_blocks.size() > 1 ? $urandom % free_blocks.size() : 0;
        b = free_blocks[j];
        free_blocks.delete(j);
        p.piece.blocks[i] = block_t'(b);
        for (int k = 0; k < 64; k++) begin
          int index = 64 * (first_block + i) + k;
          data[b][k] = index < p.segment.size() ? p.segment[index] : byte'($urandom);
        end
      end
    endfunction

    // Shared blocks picked at random, the segment read back from them
    function void place_shared(piece_item p, int length);
      int count = (length + 63) / 64;
      p.piece.n_blocks = 4'(count);
      p.piece.blocks = '0;
      p.segment.delete();
      for (int i = 0; i < count; i++) begin
        int b = $urandom % 1024;
        p.piece.blocks[i] = block_t'(b);
        for (int k = 0; k < 64 && 64 * i + k < length; k++) p.segment.push_back(data[b][k]);
      end
    endfunction

    function void hold(piece_item p);
      for (int i = 0; i < int'(p.piece.n_blocks); i++) begin
        holders[p.lane][p.piece.blocks[i]]++;
        total_holders[p.piece.blocks[i]]++;
      end
    endfunction

    function void release_block(int lane, int b);
      if (holders[lane][b] == 0) begin
        log.fail($sformatf("lane %0d releases block %0d, which none of its pieces holds", lane, b));
        return;
      end
      holders[lane][b]--;
      total_holders[b]--;
      if (!shared && total_holders[b] == 0) free_blocks.push_back(b);
    endfunction

    function bit held(int lane, int b);
      return holders[lane][b] != 0;
    endfunction

    function logic [255:0] chunk(int b, bit upper);
      logic [255:0] value;
      for (int k = 0; k < 32; k++) value[8*k +: 8] = data[b][32 * upper + k];
      return value;
    endfunction

    function int outstanding();
      int count = 0;
      for (int b = 0; b < 1024; b++) count += total_holders[b];
      return count;
    endfunction
  endclass

  // SCOREBOARD
  class scoreboard;
    error_log   log;
    piece_item  by_rec[int];
    tenant_item tenants[$];
    int         retired;

    function new(error_log log);
      this.log = log;
    endfunction

    function piece_item find(int lane, int rec, string what);
      if (!by_rec.exists(rec)) begin
        log.fail($sformatf("lane %0d: %s for record %0d, which is not in flight", lane, what, rec));
        return null;
      end
      if (by_rec[rec].lane != lane) begin
        log.fail($sformatf("lane %0d: %s for record %0d, dispatched to lane %0d",
                           lane, what, rec, by_rec[rec].lane));
        return null;
      end
      return by_rec[rec];
    endfunction

    function void report(int lane, lane_rpt_t r);
      piece_item p = find(lane, int'(r.rec), r.kind == RptMarker ? "marker" : "report");
      int index;
      longint k;
      if (p == null) return;
      if (r.tenant != p.piece.tenant || r.flow != p.piece.flow || r.seq != p.piece.seq)
        log.fail($sformatf("piece %0d: %s carries tenant %0d flow %0d seq %0d, piece has %0d %0d %0d",
                           p.id, r.kind.name(), r.tenant, r.flow, r.seq,
                           p.piece.tenant, p.piece.flow, p.piece.seq));
      if (p.marker_seen) begin
        log.fail($sformatf("piece %0d: %s after the piece's marker", p.id, r.kind.name()));
        return;
      end

      if (r.kind == RptEntry) begin
        index = int'(r.offset - p.piece.seg_off);
        k = piece_item::key(int'(r.rule), index);
        if (p.received.exists(k))
          log.fail($sformatf("piece %0d: rule %0d at end offset %0d reported twice",
                             p.id, r.rule, index));
        else if (!(p.malformed ? p.walk_matches.exists(k) : p.expected.exists(k)))
          log.fail($sformatf("piece %0d (tenant %0d, own %0d..%0d): rule %0d at end offset %0d not expected",
                             p.id, p.piece.tenant, p.piece.own, p.piece.last, r.rule, index));
        p.received[k] = 1'b1;
        p.n_received++;
        p.tenant.reports++;
        return;
      end

      p.marker_seen = 1'b1;
      p.tenant.drops += int'(r.n_drops);
      if (r.status == StImageErr) p.tenant.imageerr_markers++;
      if (int'(r.n_reports) != p.n_received)
        log.fail($sformatf("piece %0d: marker counts %0d reports, %0d arrived",
                           p.id, r.n_reports, p.n_received));
      if (p.malformed) begin
        if (r.status != StImageErr)
          log.fail($sformatf("piece %0d (tenant %0d): malformed image not reported, status %s",
                             p.id, p.piece.tenant, r.status.name()));
        return;
      end
      if (r.status != StOk)
        log.fail($sformatf("piece %0d (tenant %0d): status %s, expected StOk",
                           p.id, p.piece.tenant, r.status.name()));
      if (!p.tenant.trunc && r.n_drops != 0)
        log.fail($sformatf("piece %0d: %0d drops in stall mode", p.id, r.n_drops));
      if (p.n_received + int'(r.n_drops) != p.expected.num())
        log.fail($sformatf("piece %0d (tenant %0d, first %0d own %0d last %0d): %0d reports + %0d drops, expected %0d",
                           p.id, p.piece.tenant, p.piece.first, p.piece.own, p.piece.last,
                           p.n_received, r.n_drops, p.expected.num()));
      if (r.n_drops == 0)
        foreach (p.expected[k])
          if (!p.received.exists(k)) begin
            log.fail($sformatf("piece %0d: rule %0d at end offset %0d missing",
                               p.id, k >> 32, int'(k[31:0])));
            break;
          end
    endfunction

    function void fstate(int lane, fstate_t f);
      piece_item p = find(lane, int'(f.rec), "final state");
      if (p == null) return;
      if (!p.piece.final_st) log.fail($sformatf("piece %0d: final state without final_st", p.id));
      if (p.fstate_seen) log.fail($sformatf("piece %0d: second final state", p.id));
      p.fstate_seen = 1'b1;
      if (f.tenant != p.piece.tenant || f.flow != p.piece.flow)
        log.fail($sformatf("piece %0d: final state for tenant %0d flow %0d", p.id, f.tenant, f.flow));
      if (f.ok == p.malformed)
        log.fail($sformatf("piece %0d: final state ok=%0d, malformed image %0d", p.id, f.ok, p.malformed));
      if (f.ok && (int'(f.state.line) != p.final_line || int'(f.state.pos) != p.final_pos ||
                   int'(f.state.depth) != p.final_depth))
        log.fail($sformatf("piece %0d (tenant %0d, first %0d last %0d): final state %0d.%0d/%0d, expected %0d.%0d/%0d",
                           p.id, p.piece.tenant, p.piece.first, p.piece.last, f.state.line,
                           f.state.pos, f.state.depth, p.final_line, p.final_pos, p.final_depth));
    endfunction

    // A charge names no record, so each context release is matched to the
    // oldest piece of its tenant on that lane whose marker has arrived.
    int free_credit[int];

    function void settle(int lane, int tenant, ref int busy[]);
      int slot = lane * 64 + tenant;
      forever begin
        piece_item p = null;
        if (!free_credit.exists(slot) || free_credit[slot] == 0) return;
        foreach (by_rec[r])
          if (by_rec[r].lane == lane && int'(by_rec[r].piece.tenant) == tenant &&
              !by_rec[r].freed && by_rec[r].marker_seen && (p == null || by_rec[r].id < p.id))
            p = by_rec[r];
        if (p == null) return;
        free_credit[slot]--;
        p.freed = 1'b1;
        p.tenant.freed++;
        busy[lane]--;
      end
    endfunction

    function void charge(int lane, charge_t c, ref int busy[]);
      tenant_item t;
      if (int'(c.tenant) >= tenants.size() || tenants[c.tenant] == null) begin
        log.fail($sformatf("lane %0d: charge for tenant %0d", lane, c.tenant));
        return;
      end
      t = tenants[c.tenant];
      t.charged += c.reads;
      if (c.ctx_free) begin
        int slot = lane * 64 + int'(c.tenant);
        free_credit[slot] = (free_credit.exists(slot) ? free_credit[slot] : 0) + 1;
        settle(lane, int'(c.tenant), busy);
      end
    endfunction

    function int credits_left();
      int count = 0;
      foreach (free_credit[k]) count += free_credit[k];
      return count;
    endfunction
  endclass

  // STIMULUS
  class stimulus;
    error_log     log;
    reference     ref_model;
    segbuf_model  segbuf;
    tenant_item   tenants[$];
    piece_item    pending[$];
    int           next_id;
    int           rec_pool[$];
    byte unsigned flat[$];           // patterns of every tenant, back to back
    int           pattern_tenant[$];
    int           pattern_start[$];
    int           pattern_len[$];

    function new(error_log log, reference ref_model, segbuf_model segbuf);
      this.log = log;
      this.ref_model = ref_model;
      this.segbuf = segbuf;
      for (int r = 0; r < 1024; r++) rec_pool.push_back(r);
    endfunction

    // PATTERNS
    function void add_pattern(tenant_item t, byte unsigned bytes[$], int rule);
      pattern_tenant.push_back(t.id);
      pattern_start.push_back(flat.size());
      pattern_len.push_back(bytes.size());
      foreach (bytes[i]) flat.push_back(bytes[i]);
      t.rule_len[rule] = bytes.size();
      stage_bytes(bytes);
      if (imd_dpi_image_add(t.image, rule) != 0)
        log.fail($sformatf("tenant %0d: builder refuses rule %0d", t.id, rule));
      if (imd_dpi_naive_add(t.naive, rule) != 0)
        log.fail($sformatf("tenant %0d: naive matcher refuses rule %0d", t.id, rule));
    endfunction

    // Random patterns, with repeats of earlier ones under new IDs and one
    // pattern carrying many IDs so that match lists run over several lines.
    function void random_patterns(tenant_item t, int count, int min_len, int max_len, int first_rule);
      int mine[$];
      int rule = first_rule;
      for (int i = 0; i < count; i++) begin
        byte unsigned bytes[$];
        if (mine.size() > 0 && $urandom % 16 == 0) begin
          int j = mine[$urandom % mine.size()];
          for (int k = 0; k < pattern_len[j]; k++) bytes.push_back(flat[pattern_start[j] + k]);
        end else begin
          int len = min_len + $urandom % (max_len - min_len + 1);
          for (int k = 0; k < len; k++) bytes.push_back(t.random_byte());
        end
        mine.push_back(pattern_start.size());
        add_pattern(t, bytes, rule++);
      end
      if (mine.size() > 0) begin
        int j = mine[$urandom % mine.size()];
        byte unsigned bytes[$];
        for (int k = 0; k < pattern_len[j]; k++) bytes.push_back(flat[pattern_start[j] + k]);
        for (int i = 0; i < 20; i++) add_pattern(t, bytes, rule++);
      end
    endfunction

    function void random_text(tenant_item t, int length, ref byte unsigned bytes[$]);
      bytes.delete();
      for (int i = 0; i < length; i++) bytes.push_back(t.random_byte());

      // planted patterns and triggers
      for (int slot = 0; slot < length / 64; slot++) begin
        byte unsigned plant[$];
        int at;
        if (t.corrupt && t.trigger.size() > 0 && slot == 0 && $urandom % 2 == 0)
          plant = t.trigger;
        else begin
          int j = $urandom % pattern_len.size();
          if (pattern_tenant[j] != t.id) continue;
          for (int k = 0; k < pattern_len[j]; k++) plant.push_back(flat[pattern_start[j] + k]);
        end
        if (plant.size() > length) continue;
        at = $urandom % (length - plant.size() + 1);
        foreach (plant[k]) bytes[at + k] = plant[k];
      end
    endfunction

    // PIECES
    function piece_item new_piece(tenant_item t);
      piece_item p = new();
      p.id = next_id++;
      p.tenant = t;
      p.piece = '0;
      p.piece.tenant = tenant_t'(t.id);
      p.piece.flow = flow_t'($urandom);
      p.piece.rec = rec_t'(rec_pool.pop_front());
      p.piece.seq = seq_t'($urandom);
      p.piece.start = RootState;
      return p;
    endfunction

    function bit can_make(int blocks);
      return rec_pool.size() > 4 && (segbuf.shared || segbuf.blocks_free() >= blocks);
    endfunction

    function piece_item make(tenant_item t, byte unsigned segment[$], byte unsigned history[$],
                             piece_kind_e kind, int index, bit dep, bit final_st,
                             int first, int last, int own, logic [31:0] seg_off,
                             int span_start = 0);
      piece_item p = new_piece(t);
      int line, pos, depth;
      p.segment = segment;
      p.history = history;
      p.piece.kind = kind;
      p.piece.index = 5'(index);
      p.piece.dep = dep;
      p.piece.final_st = final_st;
      p.piece.first = len_t'(first);
      p.piece.last = len_t'(last);
      p.piece.own = len_t'(own);
      p.piece.seg_off = seg_off;
      p.span_start = span_start;
      if (dep) begin
        stage_bytes(history);
        void'(imd_dpi_image_state(t.image, int'(RootLine), 0, line, pos, depth));
        p.piece.start.line = line_t'(line);
        p.piece.start.pos = PosW'(pos);
        p.piece.start.depth = 7'(depth);
      end
      segbuf.place(p);
      ref_model.expect_piece(p);
      return p;
    endfunction

    // Cut a segment the way ingress does and queue its pieces
    function void segment(tenant_item t, byte unsigned bytes[$], byte unsigned history[$]);
      int n = bytes.size();
      int scans = (n + 511) / 512;
      logic [31:0] seg_off = $urandom % 4 == 0 ? 32'hFFFF_FFFF - ($urandom % 2048) : $urandom;
      if (n > int'(StateThreshold))
        pending.push_back(make(t, bytes, history, PieceState, 0, 1'b0, 1'b1, n - 64, n, n, seg_off));
      for (int k = 0; k < scans; k++) begin
        int first = k == 0 ? 0 : 512 * k - 63;
        int last = 512 * k + 512 < n ? 512 * k + 512 : n;
        bit final_st = n <= int'(StateThreshold) && k == scans - 1;
        pending.push_back(make(t, bytes, history, PieceScan, k, k == 0, final_st,
                               first, last, 512 * k, seg_off));
      end
    endfunction

    // 512-byte scan pieces on shared blocks, from the root
    function void shared_piece(tenant_item t);
      piece_item p = new_piece(t);
      p.piece.kind = PieceScan;
      p.piece.final_st = 1'b1;
      p.piece.first = '0;
      p.piece.last = len_t'(512);
      p.piece.own = '0;
      p.piece.seg_off = $urandom;
      segbuf.place_shared(p, 512);
      ref_model.expect_piece(p);
      pending.push_back(p);
    endfunction

    function void retire(piece_item p);
      rec_pool.push_back(int'(p.piece.rec));
    endfunction
  endclass

endpackage
