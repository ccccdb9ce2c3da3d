// Corner cases of the test plan, counted from what the testbench sends and sees.
package imd_tb_cover_pkg;

  localparam int PieceBytes = 512;
  localparam int Deepest = 63;

  int unsigned overlap_end;     // reports ending on the first owned byte after an overlap
  int unsigned three_segments;  // reports whose pattern spans three or more segments
  int unsigned deep_to_root;    // bytes that fall from depth 63 to the root
  int unsigned swap_mid;        // reports of a pattern that began before an image swap
  int unsigned fail_loop;       // tenants stopped on an image with a failure-pointer loop

  typedef byte unsigned bytes_t[$];

  class pattern_list;
    bytes_t text[$];
  endclass

  // Patterns of the sets made from fixed text, by set and by rule
  pattern_list set_text[int];
  int          rule_len[int];
  int          tenant_set[int];
  int          swaps[int];
  bit          loop_image[int];

  // Per flow: the start of the last segment and its last 63 bytes, and per
  // segment the start of the flow's segment before it
  int     last_off[longint];
  int     flow_swaps[longint];
  bytes_t history[longint];
  int     prev_off[longint];
  bit     swapped[longint];

  function automatic longint flow_key(int tenant, int flow);
    return {32'(tenant), 32'(flow)};
  endfunction

  function automatic longint seq_key(int tenant, int seq);
    return {32'(tenant), 32'(seq)};
  endfunction

  function automatic void note_pattern(int set, string text, int rule);
    bytes_t b;
    for (int i = 0; i < text.len(); i++) b.push_back(text[i]);
    if (!set_text.exists(set)) set_text[set] = new();
    set_text[set].text.push_back(b);
    // a rule ID used for two lengths is left out
    rule_len[rule] = rule_len.exists(rule) && rule_len[rule] != text.len() ? 0 : text.len();
  endfunction

  function automatic void note_load(int tenant, int set);
    tenant_set[tenant] = set;
  endfunction

  function automatic void note_swap(int tenant);
    swaps[tenant]++;
  endfunction

  function automatic void note_corrupt(int tenant, bit loop);
    loop_image[tenant] = loop;
  endfunction

  function automatic void note_stopped(int tenant);
    if (loop_image.exists(tenant) && loop_image[tenant]) fail_loop++;
  endfunction

  // Bytes first to last of text equal the first bytes of pattern
  function automatic bit starts(bytes_t pattern, bytes_t text, int first, int last);
    if (last - first + 1 > pattern.size()) return 0;
    for (int i = first; i <= last; i++) if (text[i] != pattern[i - first]) return 0;
    return 1;
  endfunction

  // No pattern of the set starts with a suffix of text[first:last], so the
  // automaton is at the root after text[last]
  function automatic bit at_root(pattern_list patterns, bytes_t text, int first, int last);
    for (int f = first; f <= last; f++)
      foreach (patterns.text[p]) if (starts(patterns.text[p], text, f, last)) return 0;
    return 1;
  endfunction

  // A scanned segment in flow order, with its flow offset
  function automatic void note_segment(int tenant, int flow, int seq, bit restart, int seg_off, bytes_t bytes);
    longint fk = flow_key(tenant, flow);
    longint sk = seq_key(tenant, seq);
    int set = tenant_set.exists(tenant) ? tenant_set[tenant] : -1;
    int now = swaps.exists(tenant) ? swaps[tenant] : 0;
    bytes_t text;
    if (restart || !last_off.exists(fk)) begin
      history[fk] = {};
      last_off[fk] = seg_off;
      flow_swaps[fk] = now;
    end
    prev_off[sk] = last_off[fk];
    swapped[sk] = flow_swaps[fk] != now;
    last_off[fk] = seg_off;
    flow_swaps[fk] = now;
    text = {history[fk], bytes};

    // Depth 63 on a 64-byte pattern of the set, then a byte that leads to the
    // root. The search stops after the first hit, because it is slow on long
    // segments of a set with many long patterns.
    if (deep_to_root == 0 && set_text.exists(set))
      for (int i = Deepest; i < text.size(); i++)
        foreach (set_text[set].text[p])
          if (set_text[set].text[p].size() == Deepest + 1 && starts(set_text[set].text[p], text, i - Deepest, i - 1) &&
              text[i] != set_text[set].text[p][Deepest] && at_root(set_text[set], text, i - Deepest, i))
            deep_to_root++;
    while (text.size() > Deepest) void'(text.pop_front());
    history[fk] = text;
  endfunction

  // A report written to the ring, with its segment's flow offset
  function automatic void note_report(int tenant, int seq, int rule, int offset, int seg_off);
    longint sk = seq_key(tenant, seq);
    int rel = offset - seg_off;
    int start;
    if (rel >= PieceBytes && rel % PieceBytes == 0) overlap_end++;
    if (!rule_len.exists(rule) || rule_len[rule] == 0 || !prev_off.exists(sk)) return;
    start = offset - rule_len[rule] + 1;
    if (start < prev_off[sk]) three_segments++;
    if (start < seg_off && swapped[sk]) swap_mid++;
  endfunction
endpackage
