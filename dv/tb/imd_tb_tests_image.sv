  // IMAGE FORMAT
  // Corruptions and counts of the image builder beyond those of imd_tb_pkg
  localparam int BadPathTag = 8;
  localparam int BadPathRun = 10;
  localparam int BadSlotDeeper = 12;
  localparam int BadSlotRange = 13;
  localparam int BadSlotKind = 14;

  localparam int CountLeaves = 3;
  localparam int CountFailSlots = 5;
  localparam int CountIdRuns = 6;
  localparam int CountImplicit = 7;
  localparam int CountFdepth1 = 8;

  // Worst case of one byte before its output, from the specification
  localparam int ByteReadsBound = 64;

  import "DPI-C" function int imd_ref_set_count(int set, int what);

  // Path-node kinds in every set the test built. A leaf is required,
  // because a path node that holds one is the new kind of line.
  function automatic void check_image_kinds(imd_env env, string what);
    int total[int];
    int kinds[5] = '{CountLeaves, CountFailSlots, CountIdRuns, CountImplicit, CountFdepth1};
    foreach (kinds[k]) total[kinds[k]] = 0;
    for (int s = 0; s < 64; s++)
      if (env.set_lines[s] > 0) foreach (kinds[k]) total[kinds[k]] += imd_ref_set_count(s, kinds[k]);
    $display("%s: images hold %0d leaves, %0d failure slots, %0d runs of IDs, %0d implicit outputs, %0d lines with fdepth1",
             what, total[CountLeaves], total[CountFailSlots], total[CountIdRuns], total[CountImplicit],
             total[CountFdepth1]);
    if (total[CountLeaves] == 0) tb_error($sformatf("%s: no image holds a leaf in a path node", what));
  endfunction

  // MALFORMED SLOTS STOP ONLY THEIR TENANT
  class test_bad_slot extends test_malformed;
    function new(imd_env env, int kind);
      super.new(env);
      kind_a = kind;
      kind_b = kind;
      max_len = 40;
      alphabet = 12;
      env.paths = 1;
    endfunction
  endclass

  // ONE TENANT, TWO 2,000-PATTERN IMAGES, SWAP MID-PATTERN
  // Both images sit in rule memory at once, so the test needs the full
  // build. Flows stop inside patterns of the old image before the swap.
  class test_two_images extends imd_update_test;
    localparam int Patterns = 2000;
    localparam int Flows = 16;
    localparam int BudgetLines = 3200;

    byte unsigned patterns[$][$];

    function new(imd_env env);
      super.new(env);
      env.paths = 1;
    endfunction

    function int big_set(int first_rule, int keep);
      int s = env.new_set();
      for (int i = 0; i < Patterns; i++) begin
        byte unsigned bytes[$];
        if (i < keep) bytes = patterns[i];
        else for (int j = rand_range(1, 64); j > 0; j--) bytes.push_back(8'($urandom));
        if (first_rule == 0) patterns.push_back(bytes);
        foreach (bytes[j]) imd_ref_stage(j, bytes[j]);
        if (imd_ref_set_add(s, bytes.size(), first_rule + i) != 0) tb_error("pattern set: builder refused a pattern");
      end
      env.build(s);
      if (env.set_lines[s] > BudgetLines)
        tb_error($sformatf("two images: an image of %0d lines exceeds %0d", env.set_lines[s], BudgetLines));
      return s;
    endfunction

    function imd_segment bytes_segment(int flow, bit open, bit close, byte unsigned bytes[$]);
      imd_segment seg = new(0, flow, open, close);
      foreach (bytes[i]) seg.data.push_back(bytes[i]);
      return seg;
    endfunction

    task body();
      int set_new;
      int pick[Flows];
      int cut[Flows];
      bring_up();
      set = big_set(0, 0);
      set_new = big_set(100000, Patterns / 2);
      $display("two images: %0d and %0d lines, %0d lines of rule memory", env.set_lines[set],
               env.set_lines[set_new], RmLines);
      tenant(0, set);
      load_new(0, 1, set_new);
      env.sb.ring[0].drain = 1;

      // Each flow stops inside a pattern of at least 8 bytes, half of them
      // inside patterns that the new image also holds.
      for (int f = 0; f < Flows; f++) begin
        byte unsigned head[$];
        do pick[f] = f % 2 ? rand_range(0, Patterns / 2 - 1) : rand_range(Patterns / 2, Patterns - 1);
        while (patterns[pick[f]].size() < 8);
        cut[f] = rand_range(2, patterns[pick[f]].size() - 2);
        for (int i = rand_range(0, 200); i > 0; i--) head.push_back(8'($urandom));
        for (int i = 0; i < cut[f]; i++) head.push_back(patterns[pick[f]][i]);
        env.send(bytes_segment(f + 1, 1, 0, head));
      end
      env.wait_done();
      quiet_port();
      env.activate(0, 1);

      // The rest of each pattern in a short segment that stays on the old
      // image, or at the start of a long one that migrates.
      for (int f = 0; f < Flows; f++) begin
        byte unsigned tail[$];
        for (int i = cut[f]; i < patterns[pick[f]].size(); i++) tail.push_back(patterns[pick[f]][i]);
        if (f % 4 >= 2) for (int i = rand_range(64, 400); i > 0; i--) tail.push_back(8'($urandom));
        env.send(bytes_segment(f + 1, 0, 0, tail));
      end

      // Later segments run on the new image and end on its patterns
      for (int n = 0; n < 4 * Flows; n++) begin
        byte unsigned text[$];
        int p = rand_range(0, Patterns / 2 - 1);
        for (int i = rand_range(0, 300); i > 0; i--) text.push_back(8'($urandom));
        foreach (patterns[p][i]) text.push_back(patterns[p][i]);
        env.send(bytes_segment(n % Flows + 1, 0, n >= 3 * Flows, text));
      end
      env.wait_done();
      env.idle(200);
      wait_slot_free(0, 0, "two images");
      check_slot(0, 1, SlotActive, "two images");
      check_image_kinds(env, "two images");
    endtask
  endclass

  // WORST NODE READS OF ONE BYTE UNDER THE READS ADVERSARY
  // The byte is the only byte of its segment, so the tenant's read counter
  // moves by the piece's two start reads and the byte's own reads.
  class test_byte_reads extends imd_top_test;
    int worst;

    function new(imd_env env);
      super.new(env);
    endfunction

    // Patterns a^k b of the reads adversary, with a^64 and c on request
    function int adversary_set(bit deepest);
      int s = env.new_set();
      string a = "a";
      for (int k = 1; k < 64; k++) begin
        env.add_pattern(s, {a, "b"}, 500000 + k);
        a = {a, "a"};
      end
      if (deepest) begin
        env.add_pattern(s, a, 500100);
        env.add_pattern(s, "c", 500101);
      end
      env.build(s);
      return s;
    endfunction

    task measure(int t, int flow, string lead, string last, int expected, string what);
      longint reads_first, reads_last;
      longint model_before;
      int reads;
      env.send(env.text(t, flow, 1, 0, lead));
      env.wait_tenant(t);
      env.idle(50);
      env.apb.read_counter(t, CntReads, reads_first);
      model_before = env.sb.model_reads[t];
      env.send(env.text(t, flow, 0, 1, last));
      env.wait_tenant(t);
      env.idle(50);
      env.apb.read_counter(t, CntReads, reads_last);
      reads = int'(reads_last - reads_first) - 2;
      $display("byte reads: %s, %0d node reads for the byte, model %0d, bound %0d", what, reads,
               env.sb.model_reads[t] - model_before - 2, ByteReadsBound);
      if (reads_last - reads_first != env.sb.model_reads[t] - model_before)
        tb_error($sformatf("byte reads: %s, tenant %0d read %0d lines, the model %0d", what, t,
                           reads_last - reads_first, env.sb.model_reads[t] - model_before));
      if (reads != expected) tb_error($sformatf("byte reads: %s, %0d reads, expected %0d", what, reads, expected));
      if (reads > ByteReadsBound) tb_error($sformatf("byte reads: %s, %0d reads exceed the bound", what, reads));
      if (reads > worst) worst = reads;
    endtask

    // a^64 alone is a chain of path nodes of one state each, because every
    // state is the failure target of the next, and a^64 is held as a leaf
    function int chain_set();
      int s = env.new_set();
      string a = "";
      for (int k = 0; k < 64; k++) a = {a, "a"};
      env.paths = 1;
      env.add_pattern(s, a, 500200);
      env.add_pattern(s, "c", 500201);
      env.build(s);
      env.paths = 0;
      return s;
    endfunction

    task body();
      int set_deep, set_chain;
      string a63 = "";
      bring_up();
      for (int i = 0; i < 63; i++) a63 = {a63, "a"};
      set = adversary_set(0);
      set_deep = adversary_set(1);
      set_chain = chain_set();
      tenant(0, set);
      tenant(1, set_deep);
      tenant(2, set_chain);

      // The adversary's text: c after a^63 fails through depths 62 to 1
      measure(0, 1, a63, "c", 62, "a^63 c on the reads adversary");

      // c after a^64 fails through depths 63 to 1 and reads the root's child
      measure(1, 2, {a63, "a"}, "c", 64, "a^64 c, the deepest failure");
      measure(1, 3, a63, "c", 63, "a^63 c beside a^64");

      // the same 64 reads through path lines, from the leaf a^64
      measure(2, 4, {a63, "a"}, "c", 64, "a^64 c through path nodes");
      check_image_kinds(env, "byte reads");
      $display("byte reads: worst %0d node reads for one byte reads_first its output, bound %0d", worst,
               ByteReadsBound);
    endtask
  endclass

  // CORNER CASES ON IMAGES WITH PATH NODES AND LEAVES
  class test_overlap_image extends test_overlap;
    function new(imd_env env);
      super.new(env);
      env.paths = 1;
    endfunction

    task body();
      super.body();
      check_image_kinds(env, "overlap");
    endtask
  endclass

  // The set of test_span holds no leaf, because the end of each long pattern
  // needs four slots, so a second tenant matches a leaf across three segments.
  class test_span_image extends test_span;
    function new(imd_env env);
      super.new(env);
      env.paths = 1;
    endfunction

    task body();
      int set_leaf;
      super.body();
      set_leaf = fixed_set('{"jumpingly", "kx"}, 15);
      tenant(1, set_leaf);
      env.send(env.text(1, 4, 1, 0, "kkjum"));
      env.send(env.text(1, 4, 0, 0, "pin"));
      env.send(env.text(1, 4, 0, 1, "glyx"));
      check_image_kinds(env, "span");
    endtask
  endclass

  class test_deep_image extends test_deep;
    function new(imd_env env);
      super.new(env);
      env.paths = 1;
    endfunction

    task body();
      super.body();
      check_image_kinds(env, "deep");
    endtask
  endclass

  class test_swap_image extends test_swap;
    function new(imd_env env);
      super.new(env);
      env.paths = 1;
    endfunction

    task body();
      super.body();
      check_image_kinds(env, "swap");
    endtask
  endclass

  class test_path_loops_image extends test_path_loops;
    function new(imd_env env);
      super.new(env);
    endfunction

    task body();
      super.body();
      check_image_kinds(env, "path loops");
    endtask
  endclass
