module tb_image_budget;
  import imd_pkg::*;
  import imd_dpi_pkg::*;

  localparam int Patterns    = 2000;
  localparam int BudgetBytes = 200 * 1024;
  localparam int Banks       = 16;
  localparam int Halves      = 2 * Banks;

  int image;
  int lines;

  function automatic bit [511:0] line_data(int line);
    bit [511:0] data;
    void'(imd_dpi_image_line(image, line, data));
    return data;
  endfunction

  // Root children and the lines of the depth-2 states
  function automatic void hot_lines(ref bit hot[int]);
    bitmap_node_t root = bitmap_node_t'(line_data(int'(RootLine)));
    int children = $countones(root.bitmap);
    for (int i = 0; i < children; i++) begin
      int line = int'(root.child) + i;
      bit [511:0] data = line_data(line);
      hot[line] = 1'b1;
      if (line_type_e'(data[3:0]) == LineBitmap) begin
        bitmap_node_t node = bitmap_node_t'(data);
        for (int k = 0; k < $countones(node.bitmap); k++) hot[int'(node.child) + k] = 1'b1;
      end else if (data[16:11] == 6'd1 && !data[17]) begin
        hot[int'(data[31:19])] = 1'b1;
      end
    end
  endfunction

  function automatic int spread(bit hot[int], int buckets);
    int count[] = new[buckets];
    int low, high;
    foreach (hot[line]) count[line % buckets]++;
    low = count[0];
    high = count[0];
    foreach (count[i]) begin
      if (count[i] < low) low = count[i];
      if (count[i] > high) high = count[i];
    end
    $display("%0d hot lines over %0d buckets: %0d to %0d each", hot.num(), buckets, low, high);
    return high - low;
  endfunction

  // Lines of the same set in a layout that is counted only
  function automatic int layout_lines(byte unsigned set[$][$], int leaves, int implicit);
    int other = imd_dpi_image_new();
    int count;
    void'(imd_dpi_image_set_paths(other, 1));
    void'(imd_dpi_image_set_layout(other, leaves, implicit));
    foreach (set[i]) begin
      imd_dpi_bytes_clear();
      foreach (set[i][k]) imd_dpi_bytes_push(set[i][k]);
      void'(imd_dpi_image_add(other, i));
    end
    void'(imd_dpi_image_build(other));
    count = imd_dpi_image_lines(other);
    imd_dpi_image_free(other);
    return count;
  endfunction

  initial begin
    int result;
    int errors = 0;
    longint bytes_total = 0;
    bit hot[int];
    byte unsigned set[$][$];

    image = imd_dpi_image_new();
    void'(imd_dpi_image_set_paths(image, 1));
    for (int i = 0; i < Patterns; i++) begin
      automatic int len = 1 + $urandom % 64;
      automatic byte unsigned bytes[$];
      imd_dpi_bytes_clear();
      for (int k = 0; k < len; k++) begin
        bytes.push_back(byte'($urandom));
        imd_dpi_bytes_push(bytes[k]);
      end
      set.push_back(bytes);
      bytes_total += len;
      if (imd_dpi_image_add(image, i) != 0) begin
        $display("ERROR: pattern %0d refused", i);
        errors++;
      end
    end

    result = imd_dpi_image_build(image);
    lines = imd_dpi_image_lines(image);
    $display("image of %0d patterns (%0d pattern bytes): %0d lines, %0d bytes, build code %0d",
             Patterns, bytes_total, lines, lines * 64, result);
    $display("%0d bitmap node lines, %0d path node lines, %0d match-list lines, %0d leaves in path nodes",
             imd_dpi_image_count(image, 0), imd_dpi_image_count(image, 1),
             imd_dpi_image_count(image, 2), imd_dpi_image_count(image, 3));
    $display("%0d states, %0d failure slots, %0d runs of IDs, %0d implicit outputs, %0d path lines with fdepth1",
             imd_dpi_image_nodes(image), imd_dpi_image_count(image, 5), imd_dpi_image_count(image, 6),
             imd_dpi_image_count(image, 7), imd_dpi_image_count(image, 8));
    $display("other layouts: %0d lines without implicit outputs, %0d without leaves or implicit outputs, at least %0d with two chains per line",
             layout_lines(set, 1, 0), layout_lines(set, 0, 0), imd_dpi_image_count(image, 4));
    if (result != 0) begin
      $display("ERROR: the image does not build (code %0d)", result);
      errors++;
    end
    if (lines * 64 > BudgetBytes) begin
      $display("ERROR: %0d bytes exceed the budget of %0d bytes", lines * 64, BudgetBytes);
      errors++;
    end

    // The spread is the same for every base, because it only rotates the banks
    if (result == 0) begin
      hot_lines(hot);
      if (spread(hot, Banks) > 1 || spread(hot, Halves) > 1) begin
        $display("ERROR: the hot lines are not spread evenly over the banks");
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
