module tb_image_walk;
  import imd_pkg::*;
  import imd_dpi_pkg::*;

  localparam int Sets      = 60;
  localparam int TextBytes = 3000;

  localparam int ByteReadsBound = 321;   // transition and output of one byte

  int errors;
  int checked_segments;
  int mid_chain_states;
  int path_bytes;
  int byte_reads_max;
  int kinds[9];
  int path_lines;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  function automatic byte unsigned pick(int alphabet);
    return alphabet == 256 ? byte'($urandom) : byte'(8'h61 + $urandom % alphabet);
  endfunction

  // Walk the text segment by segment, each from the state the last one left
  function automatic void check_set(int set, int alphabet, int count, int max_len);
    int image = imd_dpi_image_new();
    int naive = imd_dpi_naive_new();
    byte unsigned text[$];
    byte unsigned patterns[$][$];
    int line = int'(RootLine);
    int pos = 0;
    int depth = 0;
    int at = 0;

    for (int i = 0; i < count; i++) begin
      int len = 1 + $urandom % max_len;
      int copies = $urandom % 12 == 0 ? 10 : 1;
      byte unsigned bytes[$];
      for (int k = 0; k < len; k++) bytes.push_back(pick(alphabet));
      patterns.push_back(bytes);
      stage_bytes(bytes);
      for (int c = 0; c < copies; c++) begin
        void'(imd_dpi_image_add(image, 16 * i + c));
        void'(imd_dpi_naive_add(naive, 16 * i + c));
      end
    end
    void'(imd_dpi_image_set_paths(image, 1));
    if (imd_dpi_image_build(image) != 0) begin
      fail($sformatf("set %0d: build fails", set));
      return;
    end
    for (int k = 3; k <= 8; k++) if (k != 4) kinds[k] += imd_dpi_image_count(image, k);
    path_lines += imd_dpi_image_count(image, 1);
    // random text with patterns planted at random, some cut short
    while (text.size() < TextBytes) begin
      byte unsigned bytes[$] = patterns[$urandom % patterns.size()];
      int keep = $urandom % 2 ? bytes.size() : 1 + $urandom % bytes.size();
      for (int k = 0; k < keep; k++) text.push_back(bytes[k]);
      repeat ($urandom % 20) text.push_back(pick(alphabet == 256 ? 256 : alphabet + 1));
    end
    while (text.size() > TextBytes) void'(text.pop_back());

    while (at < TextBytes) begin
      int len = 1 + $urandom % 300;
      int count_walk, count_naive, malformed, reads;
      int end_line, end_pos, end_depth, trie_line, trie_pos, trie_depth;
      bit walk_matches[longint];
      if (at + len > TextBytes) len = TextBytes - at;

      imd_dpi_bytes_clear();
      for (int i = 0; i < at + len; i++) imd_dpi_bytes_push(text[i]);
      count_naive = imd_dpi_naive_scan(naive, at, at + len);
      for (int i = 0; i < count_naive; i++) begin
        int rule, index;
        imd_dpi_result(i, rule, index);
        walk_matches[(longint'(rule) << 32) | longint'(index - at)] = 1'b1;
      end

      imd_dpi_bytes_clear();
      for (int i = at; i < at + len; i++) imd_dpi_bytes_push(text[i]);
      count_walk = imd_dpi_image_walk(image, imd_dpi_image_lines(image), line, pos, depth, 0, len,
                                      malformed, reads, end_line, end_pos, end_depth);
      path_bytes += imd_dpi_walk_stat(3);
      if (imd_dpi_walk_stat(4) > byte_reads_max) byte_reads_max = imd_dpi_walk_stat(4);
      if (malformed) fail($sformatf("set %0d: walk finds the image malformed at %0d", set, at));
      if (count_walk != count_naive)
        fail($sformatf("set %0d at %0d: walk %0d matches, naive %0d", set, at, count_walk,
                       count_naive));
      for (int i = 0; i < count_walk; i++) begin
        int rule, index;
        imd_dpi_result(i, rule, index);
        if (!walk_matches.exists((longint'(rule) << 32) | longint'(index))) begin
          fail($sformatf("set %0d at %0d: rule %0d at %0d not found by the naive matcher", set,
                         at, rule, index));
          break;
        end
      end

      void'(imd_dpi_image_state(image, line, pos, trie_line, trie_pos, trie_depth));
      if (end_line != trie_line || end_pos != trie_pos || end_depth != trie_depth)
        fail($sformatf("set %0d at %0d: walk ends at %0d.%0d/%0d, trie at %0d.%0d/%0d", set, at,
                       end_line, end_pos, end_depth, trie_line, trie_pos, trie_depth));
      if (end_pos != 0) mid_chain_states++;
      line = end_line;
      pos = end_pos;
      depth = end_depth;
      at += len;
      checked_segments++;
    end
    imd_dpi_image_free(image);
    imd_dpi_naive_free(naive);
  endfunction

  // Each corruption must stop a walk of its trigger
  function automatic void check_corruption(int kind);
    int image = imd_dpi_image_new();
    int malformed, reads, line, pos, depth;
    for (int i = 0; i < 150; i++) begin
      int len = 1 + $urandom % 40;
      imd_dpi_bytes_clear();
      for (int k = 0; k < len; k++) imd_dpi_bytes_push(pick(8));
      void'(imd_dpi_image_add(image, i));
    end
    for (int c = 0; c < 20; c++) void'(imd_dpi_image_add(image, 1000 + c));
    void'(imd_dpi_image_set_paths(image, 1));
    void'(imd_dpi_image_build(image));
    if (imd_dpi_image_corrupt(image, kind, int'($urandom)) != 0) begin
      fail($sformatf("corruption %0d finds no site", kind));
      return;
    end
    void'(imd_dpi_image_walk(image, imd_dpi_image_lines(image), int'(RootLine), 0, 0, 0,
                             imd_dpi_bytes_len(), malformed, reads, line, pos, depth));
    if (!malformed) fail($sformatf("corruption %0d: its trigger walks through", kind));
    imd_dpi_image_free(image);
  endfunction

  initial begin
    for (int set = 0; set < Sets; set++) begin
      int alphabet = set % 3 == 0 ? 256 : 2 + $urandom % 20;
      check_set(set, alphabet, 1 + $urandom % 300, 1 + $urandom % 64);
    end
    for (int kind = BadFailDeeper; kind <= BadListIds; kind++) check_corruption(kind);
    $display("%0d segments checked, %0d end inside a path node, %0d bytes compared in path nodes",
             checked_segments, mid_chain_states, path_bytes);
    if (mid_chain_states == 0 || path_bytes == 0) fail("no segment ends inside a path node");
    $display("path lines: %0d, %0d with fdepth1; %0d leaves, %0d failure slots, %0d runs of IDs, %0d implicit outputs",
             path_lines, kinds[8], kinds[3], kinds[5], kinds[6], kinds[7]);
    if (kinds[3] == 0 || kinds[5] == 0 || kinds[6] == 0 || kinds[7] == 0 || kinds[8] == 0 ||
        kinds[8] == path_lines)
      fail("the sets miss a kind of slot, implicit output or fdepth1 value");
    $display("most node reads for one byte: %0d, bound %0d", byte_reads_max, ByteReadsBound);
    if (byte_reads_max > ByteReadsBound) fail("one byte reads more lines than the bound");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
