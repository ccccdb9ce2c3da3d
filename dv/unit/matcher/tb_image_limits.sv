// Image builder refusals at the list limits of the image format.
module tb_image_limits;
  import imd_dpi_pkg::*;

  localparam int ResultOk   = 0;
  localparam int ResultArg  = 1;
  localparam int ResultList = 3;

  int errors = 0;

  function automatic void stage(byte unsigned value, int length);
    imd_dpi_bytes_clear();
    for (int i = 0; i < length; i++) imd_dpi_bytes_push(value);
  endfunction

  function automatic void stage_prefixed(byte unsigned first, byte unsigned value, int length);
    imd_dpi_bytes_clear();
    imd_dpi_bytes_push(first);
    for (int i = 1; i < length; i++) imd_dpi_bytes_push(value);
  endfunction

  function automatic void expect_result(string name, int seen, int expected);
    if (seen != expected) begin
      $display("ERROR %s: builder returned %0d, expected %0d", name, seen, expected);
      errors++;
    end else begin
      $display("%s: builder returned %0d", name, seen);
    end
  endfunction

  // "b" with the given number of IDs and "ab" with one. "b" is the
  // dictionary suffix of "ab", so every ID of "b" sits in list lines.
  function automatic int suffix_ids(int ids, int paths);
    int image = imd_dpi_image_new();
    int result;
    void'(imd_dpi_image_set_paths(image, paths));
    stage(8'h62, 1);
    for (int i = 0; i < ids; i++) void'(imd_dpi_image_add(image, 1000 + i));
    stage_prefixed(8'h61, 8'h62, 2);
    void'(imd_dpi_image_add(image, 1));
    result = imd_dpi_image_build(image);
    imd_dpi_image_free(image);
    return result;
  endfunction

  // Patterns a^1 to a^longest, each with the given number of IDs. Every
  // shorter one is the dictionary suffix of the next, so the output of
  // a^longest walks the lists of all of them.
  function automatic int suffix_chain(int longest, int ids, int paths);
    int image = imd_dpi_image_new();
    int result;
    void'(imd_dpi_image_set_paths(image, paths));
    for (int length = 1; length <= longest; length++) begin
      stage(8'h61, length);
      for (int i = 0; i < ids; i++) void'(imd_dpi_image_add(image, length * 64 + i));
    end
    result = imd_dpi_image_build(image);
    imd_dpi_image_free(image);
    return result;
  endfunction

  initial begin
    int image;

    // ONE ID PER BYTE STRING
    image = imd_dpi_image_new();
    stage(8'h61, 3);
    expect_result("first use of an ID", imd_dpi_image_add(image, 7), ResultOk);
    stage(8'h62, 3);
    expect_result("the same ID on another byte string", imd_dpi_image_add(image, 7), ResultArg);
    stage(8'h61, 3);
    expect_result("the same ID on the same byte string", imd_dpi_image_add(image, 7), ResultArg);
    expect_result("a set whose second ID was refused", imd_dpi_image_build(image), ResultOk);
    imd_dpi_image_free(image);

    // 64 LIST LINES OF ONE BYTE STRING
    // Eight IDs per list line, so 512 IDs fill 64 lines and 513 need 65.
    for (int paths = 0; paths < 2; paths++) begin
      expect_result($sformatf("512 listed IDs, paths %0d", paths), suffix_ids(512, paths), ResultOk);
      expect_result($sformatf("513 listed IDs, paths %0d", paths), suffix_ids(513, paths), ResultList);
    end

    // 256 LIST LINES OF ONE OUTPUT
    // 33 IDs take five list lines. Fifty patterns read at most 250 lines
    // for one output, and 53 read at least 260.
    for (int paths = 0; paths < 2; paths++) begin
      expect_result($sformatf("a^1 to a^50, paths %0d", paths), suffix_chain(50, 33, paths), ResultOk);
      expect_result($sformatf("a^1 to a^53, paths %0d", paths), suffix_chain(53, 33, paths), ResultList);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
