package lanesmoke_pkg;
  import imd_pkg::*;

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
  // link can enter any pattern's list at its first line.
  class image_builder;
    int          kids      [$][int];  // node -> byte -> child node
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

    function void build(rule_mem mem, int unsigned base);
      int order[$];
      int queue[$];
      int next_line;
      fail = {};
      dict = {};
      node_line = {};
      list_first = {};
      foreach (depth[i]) begin
        fail.push_back(0);
        dict.push_back(-1);
        node_line.push_back(0);
        list_first.push_back(0);
      end

      // breadth-first order, failure and suffix links
      queue.push_back(0);
      node_line[0] = RootLine;
      next_line = RootLine + 1;
      while (queue.size() > 0) begin
        int n = queue.pop_front();
        order.push_back(n);
        for (int b = 0; b < 256; b++) begin
          if (kids[n].exists(b)) begin
            int v = kids[n][b];
            node_line[v] = next_line++;
            if (n == 0) begin
              fail[v] = 0;
            end else begin
              fail[v] = step(fail[n], b);
            end
            dict[v] = (fail[v] == 0) ? -1 : ((ids[fail[v]].size() > 0) ? fail[v] : dict[fail[v]]);
            queue.push_back(v);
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

      foreach (order[k]) begin
        int n = order[k];
        bitmap_node_t node;
        node = '0;
        node.kind = LineBitmap;
        node.depth = DepthW'(depth[n]);
        node.out = (ids[n].size() > 0) || (dict[n] >= 0);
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

    function bit read_node(int unsigned rel, output bitmap_node_t node);
      logic [LineBits-1:0] data;
      if (!read(rel, data)) return 0;
      node = bitmap_node_t'(data);
      if (node.kind != LineBitmap) begin
        malformed = 1;
        return 0;
      end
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

    function void walk(ac_state_t start, bytes_t text, int first, int last, int own);
      bitmap_node_t root, node, target;
      int line;
      found = {};
      malformed = 0;
      reads = 0;
      fin_line = RootLine;
      fin_depth = 0;
      if (!read_node(RootLine, root)) return;
      if (root.depth != 0) begin
        malformed = 1;
        return;
      end
      node = root;
      line = RootLine;
      if (start.line != RootLine) begin
        if (!read_node(start.line, node)) return;
        line = start.line;
      end
      for (int j = first; j < last; j++) begin
        int b = text[j];
        forever begin
          if (node.bitmap[b]) begin
            int next = node.child + rank(node.bitmap, b);
            int expected = node.depth + 1;
            if (!read_node(next, target)) return;
            if (target.depth != expected) begin
              malformed = 1;
              return;
            end
            node = target;
            line = next;
            if (node.out && j >= own) begin
              output_of(node, j);
              if (malformed) return;
            end
            break;
          end
          if (line == RootLine) break;
          if (node.fail == RootLine) begin
            node = root;
            line = RootLine;
            continue;
          end
          begin
            int failed_depth = node.depth;
            int at = node.fail;
            if (!read_node(at, target)) return;
            if (target.depth >= failed_depth) begin
              malformed = 1;
              return;
            end
            node = target;
            line = at;
          end
        end
      end
      fin_line  = line;
      fin_depth = node.depth;
    endfunction
  endclass

endpackage
