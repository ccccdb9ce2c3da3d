package lanesmoke_pkg;
  import imd_pkg::*;

  // Configuration with another context count per lane
  function automatic imd_cfg_t with_contexts(imd_cfg_t base, int unsigned contexts);
    imd_cfg_t cfg;
    cfg        = base;
    cfg.NumCtx = contexts;
    return cfg;
  endfunction

  typedef byte unsigned bytes_t[$];

  typedef struct {
    int unsigned rule;
    int unsigned e;
  } match_t;

  // RULE MEMORY CONTENTS
  class rule_mem;
    logic [LineBits-1:0] line[1 << LineW];

    function new();
      foreach (line[i]) line[i] = '0;
    endfunction
  endclass

  // IMAGE BUILDER
  // Header at line 0, root at line 1, nodes breadth first with the children
  // of a node on consecutive lines in byte order, then match-list lines.
  // Every pattern node keeps all its IDs in list lines as well, so a suffix
  // link can enter any pattern's list at its first line. With paths set, runs
  // of single-child states become path-compressed nodes, cut where a state is
  // a failure target, at PathStates states or at PathSlots slots. A chain
  // fails to depth 1 without a slot when its first state does, and to the
  // root otherwise. Every output of a chain state is a list slot.
  class image_builder;
    int          kids      [$][int];  // node -> byte -> child node
    int          in_byte   [$];  // byte of the goto into the node
    int          node_pos  [$];  // state index in its path node
    int          max_chain                                              = PathStates;
    int          depth     [$];
    int          fail      [$];
    int          dict      [$];
    int unsigned ids       [$]                                     [$];
    int          node_line [$];
    int          list_first[$];
    int          n_lines;

    function new();
      int empty_map[int];
      int unsigned empty_ids[$];
      kids.push_back(empty_map);
      depth.push_back(0);
      in_byte.push_back(0);
      ids.push_back(empty_ids);
    endfunction

    function void add(bytes_t pattern, int unsigned rule);
      int n = 0;
      foreach (pattern[k]) begin
        if (!kids[n].exists(pattern[k])) begin
          int m = depth.size();
          int empty_map[int];
          int unsigned empty_ids[$];
          kids.push_back(empty_map);
          depth.push_back(depth[n] + 1);
          in_byte.push_back(pattern[k]);
          ids.push_back(empty_ids);
          kids[n][pattern[k]] = m;
        end
        n = kids[n][pattern[k]];
      end
      ids[n].push_back(rule);
    endfunction

    function void add_str(string text, int unsigned rule);
      bytes_t pattern;
      foreach (text[k]) pattern.push_back(text[k]);
      add(pattern, rule);
    endfunction

    // goto with failure, used only while building the failure links
    function int step(int n, int b);
      while (n != 0 && !kids[n].exists(b)) n = fail[n];
      if (kids[n].exists(b)) return kids[n][b];
      return 0;
    endfunction

    function int only_child(int n);
      foreach (kids[n][b]) return kids[n][b];
      return -1;
    endfunction

    function int fail_code(int n);
      if (fail[n] == 0) return 0;
      if (depth[fail[n]] == 1) return 1;
      return 2;
    endfunction

    // slots a chain state needs on a line with the given fdepth1
    function int slot_cost(int n, bit fdepth1);
      int code = fail_code(n);
      return int'((code == 2) || (code == (fdepth1 ? 0 : 1))) + int'(has_out(n));
    endfunction

    function bit has_out(int n);
      return (ids[n].size() > 0) || (dict[n] >= 0);
    endfunction

    function int out_list(int n);
      return (ids[n].size() > 0) ? list_first[n] : list_first[dict[n]];
    endfunction

    function void build(rule_mem mem, int unsigned base, bit paths = 0);
      int order[$];
      int queue[$];
      int heads[$];  // first state of every node line, in line order
      int chain_of[int][$];
      bit target[int];
      int next_line;
      fail = {};
      dict = {};
      node_line = {};
      node_pos = {};
      list_first = {};
      foreach (depth[i]) begin
        fail.push_back(0);
        dict.push_back(-1);
        node_line.push_back(0);
        node_pos.push_back(0);
        list_first.push_back(0);
      end

      // breadth-first order, failure and suffix links
      queue.push_back(0);
      while (queue.size() > 0) begin
        int n = queue.pop_front();
        order.push_back(n);
        for (int b = 0; b < 256; b++) begin
          if (kids[n].exists(b)) begin
            int v = kids[n][b];
            fail[v] = (n == 0) ? 0 : step(fail[n], b);
            dict[v] = (fail[v] == 0) ? -1 : ((ids[fail[v]].size() > 0) ? fail[v] : dict[fail[v]]);
            queue.push_back(v);
          end
        end
      end
      foreach (order[k]) if (order[k] != 0) target[fail[order[k]]] = 1;

      // node lines, breadth first over the first states of lines
      queue.push_back(0);
      node_line[0] = RootLine;
      next_line = RootLine + 1;
      while (queue.size() > 0) begin
        int n = queue.pop_front();
        heads.push_back(n);
        if (paths && n != 0 && kids[n].size() == 1) begin
          int chain[$];
          int cur = n;
          bit fdepth1 = (fail_code(n) == 1);
          int ptrs = slot_cost(n, fdepth1);
          chain.push_back(n);
          forever begin
            int u = only_child(cur);
            int cost = slot_cost(u, fdepth1);
            if (kids[u].size() != 1 || target.exists(
                    u
                ) || chain.size() == max_chain || ptrs + cost > PathSlots)
              break;
            chain.push_back(u);
            ptrs += cost;
            cur = u;
          end
          foreach (chain[i]) begin
            node_line[chain[i]] = node_line[n];
            node_pos[chain[i]]  = i;
          end
          chain_of[n] = chain;
          begin
            int u = only_child(cur);
            node_line[u] = next_line++;
            queue.push_back(u);
          end
        end else begin
          for (int b = 0; b < 256; b++) begin
            if (kids[n].exists(b)) begin
              node_line[kids[n][b]] = next_line++;
              queue.push_back(kids[n][b]);
            end
          end
        end
      end

      // list lines
      foreach (order[k]) begin
        int n = order[k];
        if (ids[n].size() > 0) begin
          list_first[n] = next_line;
          next_line += (ids[n].size() + IdsPerLine - 1) / IdsPerLine;
        end
      end
      n_lines = next_line;

      foreach (heads[k]) begin
        int n = heads[k];
        if (chain_of.exists(n)) begin
          path_node_t path;
          int n_slot = 0;
          int chain[$] = chain_of[n];
          path = '0;
          path.kind = LinePath;
          path.depth = DepthW'(depth[n]);
          path.n = 6'(chain.size());
          path.fdepth1 = (fail_code(n) == 1);
          path.next = line_t'(node_line[only_child(chain[chain.size()-1])]);
          path.lead = 8'(in_byte[n]);
          foreach (chain[i]) begin
            path.bytes[i] = 8'(in_byte[only_child(chain[i])]);
            path.out[i]   = has_out(chain[i]);
            if (slot_cost(chain[i], path.fdepth1) > int'(has_out(chain[i]))) begin
              path.slot[n_slot].tag   = SlotFail;
              path.slot[n_slot].state = 6'(i);
              path.slot[n_slot].value = RuleW'((fail[chain[i]] == 0) ? RootLine : node_line[fail[chain[i]]]);
              n_slot++;
            end
            if (has_out(chain[i])) begin
              path.slot[n_slot].tag   = SlotList;
              path.slot[n_slot].state = 6'(i);
              path.slot[n_slot].value = RuleW'(out_list(chain[i]));
              n_slot++;
            end
          end
          mem.line[base+node_line[n]] = path;
        end else begin
          bitmap_node_t node;
          node = '0;
          node.kind = LineBitmap;
          node.depth = DepthW'(depth[n]);
          node.out = has_out(n);
          node.fail = line_t'((n == 0) ? RootLine : node_line[fail[n]]);
          for (int b = 0; b < 256; b++) begin
            if (kids[n].exists(b)) begin
              node.bitmap[b] = 1'b1;
              if (node.child == '0) node.child = line_t'(node_line[kids[n][b]]);
            end
          end
          node.n_inline = 4'((ids[n].size() < InlineIds) ? ids[n].size() : InlineIds);
          for (int i = 0; i < InlineIds && i < ids[n].size(); i++) node.ids[i] = RuleW'(ids[n][i]);
          if (ids[n].size() > InlineIds) begin
            node.list_vld = 1'b1;
            node.list = line_t'(list_first[n] + InlineIds / IdsPerLine);
          end else if (dict[n] >= 0) begin
            node.list_vld = 1'b1;
            node.list = line_t'(list_first[dict[n]]);
          end
          mem.line[base+node_line[n]] = node;
        end
      end

      foreach (order[k]) begin
        int n = order[k];
        if (ids[n].size() > 0) begin
          int lines = (ids[n].size() + IdsPerLine - 1) / IdsPerLine;
          for (int l = 0; l < lines; l++) begin
            list_line_t ll;
            ll = '0;
            ll.kind = LineList;
            ll.depth = DepthW'(depth[n]);
            ll.cont = 6'(lines - 1 - l);
            for (int i = 0; i < IdsPerLine && l * IdsPerLine + i < ids[n].size(); i++) begin
              ll.ids[i] = RuleW'(ids[n][l*IdsPerLine+i]);
              ll.n_ids  = ll.n_ids + 1'b1;
            end
            if (l + 1 < lines) begin
              ll.next_vld = 1'b1;
              ll.next = line_t'(list_first[n] + l + 1);
            end else if (dict[n] >= 0) begin
              ll.next_vld = 1'b1;
              ll.next = line_t'(list_first[dict[n]]);
            end
            mem.line[base+list_first[n]+l] = ll;
          end
        end
      end

      begin
        header_line_t header;
        header = '0;
        header.kind = LineHeader;
        header.magic = ImageMagic;
        header.version = ImageVersion;
        header.n_lines = 16'(n_lines);
        mem.line[base] = header;
      end
    endfunction

    function int line_of(string text);
      int n = 0;
      foreach (text[k]) n = kids[n][text[k]];
      return node_line[n];
    endfunction

    function int node_of_bytes(bytes_t text, int n);
      int at = 0;
      for (int k = 0; k < n; k++) at = kids[at][text[k]];
      return at;
    endfunction

    function int pos_of(string text);
      return node_pos[node_of(text)];
    endfunction

    function int list_of(string text);
      return list_first[node_of(text)];
    endfunction

    function int node_of(string text);
      int n = 0;
      foreach (text[k]) n = kids[n][text[k]];
      return n;
    endfunction

    // all (rule, end) pairs in [first, last) with an owned end, naive search
    function void naive(bytes_t text, int first, int last, int own, ref match_t found[$]);
      found = {};
      for (int e = own; e < last; e++) begin
        int n;
        // every pattern ending at e and starting at or after first, longest first
        for (int s = (e - MaxDepth + 1 > first) ? e - MaxDepth + 1 : first; s <= e; s++) begin
          n = 0;
          for (int k = s; k <= e; k++) begin
            if (!kids[n].exists(text[k])) begin
              n = -1;
              break;
            end
            n = kids[n][text[k]];
          end
          if (n > 0) begin
            foreach (ids[n][i]) found.push_back('{rule: ids[n][i], e: e});
          end
        end
      end
    endfunction
  endclass

  // REFERENCE WALK
  // Follows the image as the specification reads it, one line at a time.
  class ref_walk;
    rule_mem     mem;
    int unsigned base;
    int unsigned limit;
    match_t      found     [$];
    int          fin_line;
    int          fin_pos;
    int          fin_depth;
    bit          malformed;
    int          reads;

    function new(rule_mem mem, int unsigned base, int unsigned limit);
      this.mem   = mem;
      this.base  = base;
      this.limit = limit;
    endfunction

    function bit read(int unsigned rel, output logic [LineBits-1:0] data);
      reads++;
      if (rel >= limit || base + rel >= (1 << LineW)) begin
        malformed = 1;
        return 0;
      end
      data = mem.line[base+rel];
      return 1;
    endfunction

    static function int rank(logic [255:0] bitmap, int b);
      int r = 0;
      for (int i = 0; i < b; i++) r += int'(bitmap[i]);
      return r;
    endfunction

    function void output_of(bitmap_node_t node, int e);
      int unsigned n_inline = (node.n_inline > InlineIds) ? InlineIds : node.n_inline;
      logic [LineBits-1:0] data;
      list_line_t line, previous;
      int unsigned at;
      for (int i = 0; i < n_inline; i++) found.push_back('{rule: node.ids[i], e: e});
      if (!node.list_vld) return;
      at = node.list;
      for (int count = 0;; count++) begin
        bit bad;
        if (count == MaxListLines) begin
          malformed = 1;
          return;
        end
        if (!read(at, data)) return;
        line = list_line_t'(data);
        bad  = (line.kind != LineList);
        if (count == 0) bad |= (line.depth > node.depth);
        else if (previous.cont > 0)
          bad |= (line.depth != previous.depth) || (int'(line.cont) + 1 != int'(previous.cont));
        else bad |= (line.depth >= previous.depth);
        if (bad) begin
          malformed = 1;
          return;
        end
        for (int i = 0; i < line.n_ids && i < IdsPerLine; i++)
        found.push_back('{rule: line.ids[i], e: e});
        if (!line.next_vld) return;
        at = line.next;
        previous = line;
      end
    endfunction

    // Kind and contents of a node line, as a lane checks them on a read.
    function bit node_ok(logic [LineBits-1:0] data);
      bitmap_node_t node = bitmap_node_t'(data);
      path_node_t path = path_node_t'(data);
      int covered = 0;
      bit seen[3][int];
      if (node.kind == LineBitmap) return node.n_inline <= InlineIds && node.depth <= MaxDepth;
      if (path.kind != LinePath || path.n == 0 || path.n > PathStates) return 0;
      if (int'(path.depth) + int'(path.n) > MaxDepth) return 0;
      for (int k = 0; k < PathSlots; k++) begin
        int tag = int'(path.slot[k].tag);
        int state = int'(path.slot[k].state);
        int group;
        if (covered > 0) begin
          covered--;
          if (tag != 0) return 0;
          continue;
        end
        if (tag == 0) continue;
        if (tag > 5) return 0;
        if (state > path.n || (state == path.n && !path.leaf)) return 0;
        group = (tag < 3) ? tag - 1 : 2;
        if (seen[group].exists(state)) return 0;
        seen[group][state] = 1;
        if (tag != 1 && !path.out[state]) return 0;
        if (tag >= 3) begin
          covered = tag - 3;
          if (k + covered >= PathSlots) return 0;
        end
      end
      return 1;
    endfunction

    // Slot of the given tag that names state i, -1 for none
    static function int slot_of(path_node_t path, int i, int tag);
      int covered = 0;
      for (int k = 0; k < PathSlots; k++) begin
        int t = int'(path.slot[k].tag);
        if (covered > 0) begin
          covered--;
          continue;
        end
        if (t >= 3) covered = t - 3;
        if (int'(path.slot[k].state) != i) continue;
        if (t == tag || (tag == 3 && t >= 3 && t <= 5)) return k;
      end
      return -1;
    endfunction

    // Reads a node line and checks it, false when the image is malformed.
    function bit read_checked(int unsigned rel, output logic [LineBits-1:0] data);
      if (!read(rel, data)) return 0;
      if (!node_ok(data)) begin
        malformed = 1;
        return 0;
      end
      return 1;
    endfunction

    static function int depth_of(logic [LineBits-1:0] data);
      return int'(data[10:4]);
    endfunction

    // Output of path state i: a run of IDs and a list slot, or else the
    // whole output of the depth-1 node of its last byte.
    function void path_output(path_node_t path, int i, int e, bitmap_node_t root);
      bitmap_node_t as_node;
      int run = slot_of(path, i, 3);
      int list = slot_of(path, i, 2);
      as_node = '0;
      as_node.depth = DepthW'(path.depth + i);
      if (run >= 0 || list >= 0) begin
        if (run >= 0) begin
          as_node.n_inline = 4'(int'(path.slot[run].tag) - 2);
          for (int k = 0; k < int'(as_node.n_inline); k++) as_node.ids[k] = path.slot[run+k].value;
        end
        if (list >= 0) begin
          as_node.list_vld = 1'b1;
          as_node.list = path.slot[list].value[LineW-1:0];
        end
      end else begin
        int last = (i == 0) ? path.lead : path.bytes[i-1];
        logic [LineBits-1:0] data;
        if (!root.bitmap[last]) begin
          malformed = 1;
          return;
        end
        if (!read(root.child + rank(root.bitmap, last), data)) return;
        as_node = bitmap_node_t'(data);
        if (as_node.kind != LineBitmap || as_node.depth != 1 || !as_node.out ||
            as_node.n_inline > InlineIds) begin
          malformed = 1;
          return;
        end
      end
      output_of(as_node, e);
    endfunction

    function void walk(ac_state_t start, bytes_t text, int first, int last, int own);
      logic [LineBits-1:0] cur, data;
      bitmap_node_t root;
      int line, pos;
      found = {};
      malformed = 0;
      reads = 0;
      fin_line = RootLine;
      fin_pos = 0;
      fin_depth = 0;
      if (!read(RootLine, data)) return;
      root = bitmap_node_t'(data);
      if (root.kind != LineBitmap || root.depth != 0 || root.n_inline > InlineIds) begin
        malformed = 1;
        return;
      end
      cur  = data;
      line = RootLine;
      pos  = 0;
      if (start.line != RootLine) begin
        if (!read_checked(start.line, cur)) return;
        line = start.line;
        pos  = start.pos;
        if (pos >= ((cur[3:0] == LinePath) ? int'(cur[16:11]) + int'(cur[17]) : 1) ||
            depth_of(cur) == 0) begin
          malformed = 1;
          return;
        end
      end
      for (int j = first; j < last; j++) begin
        int b = text[j];
        forever begin
          int to = -1;  // line to read, and the depth it is checked against
          int expected;
          bit is_goto;
          if (cur[3:0] == LineBitmap) begin
            bitmap_node_t node = bitmap_node_t'(cur);
            if (node.bitmap[b]) begin
              to = node.child + rank(node.bitmap, b);
              expected = node.depth + 1;
              is_goto = 1;
            end else if (line == RootLine) begin
              break;
            end else if (node.fail == RootLine) begin
              cur  = root;
              line = RootLine;
              continue;
            end else begin
              to = node.fail;
              expected = node.depth;
              is_goto = 0;
            end
          end else begin
            path_node_t path = path_node_t'(cur);
            if (pos < path.n && path.bytes[pos] == b) begin
              if (pos + 1 == path.n && !path.leaf) begin
                to = path.next;
                expected = path.depth + path.n;
                is_goto = 1;
              end else begin
                pos++;
                if (path.out[pos] && j >= own) begin
                  path_output(path, pos, j, root);
                  if (malformed) return;
                end
                break;
              end
            end else begin
              int consumed = (pos == 0) ? path.lead : path.bytes[pos-1];
              int fail_slot = slot_of(path, pos, 1);
              if (fail_slot >= 0 && path.slot[fail_slot].value[LineW-1:0] != line_t'(RootLine)) begin
                to = path.slot[fail_slot].value[LineW-1:0];
              end else if (fail_slot < 0 && path.fdepth1 && root.bitmap[consumed]) begin
                to = root.child + rank(root.bitmap, consumed);
              end else begin
                cur  = root;
                line = RootLine;
                pos  = 0;
                continue;
              end
              expected = path.depth + pos;
              is_goto  = 0;
            end
          end

          // arrive at a line by goto or failure
          if (!read_checked(to, data)) return;
          if (is_goto ? (depth_of(data) != expected) :
              ((depth_of(data) >= expected) || (depth_of(data) == 0 && to != RootLine))) begin
            malformed = 1;
            return;
          end
          cur  = data;
          line = to;
          pos  = 0;
          if (!is_goto) continue;
          if (j >= own) begin
            bitmap_node_t node = bitmap_node_t'(cur);
            path_node_t   path = path_node_t'(cur);
            if (node.kind == LineBitmap && node.out) output_of(node, j);
            if (path.kind == LinePath && path.out[0]) path_output(path, 0, j, root);
            if (malformed) return;
          end
          break;
        end
      end
      fin_line  = line;
      fin_pos   = pos;
      fin_depth = depth_of(cur) + pos;
    endfunction
  endclass

endpackage
