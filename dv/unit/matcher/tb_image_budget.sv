module tb_image_budget;
  import imd_dpi_pkg::*;

  localparam int Patterns    = 2000;
  localparam int BudgetBytes = 200 * 1024;

  initial begin
    int image, result, lines, nodes_ok;
    int errors = 0;
    longint bytes_total = 0;

    image = imd_dpi_image_new();
    for (int i = 0; i < Patterns; i++) begin
      automatic int len = 1 + $urandom % 64;
      imd_dpi_bytes_clear();
      for (int k = 0; k < len; k++) imd_dpi_bytes_push(byte'($urandom));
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
    if (result != 0) begin
      $display("ERROR: the image does not build (code %0d)", result);
      errors++;
    end
    if (lines * 64 > BudgetBytes) begin
      $display("ERROR: %0d bytes exceed the budget of %0d bytes", lines * 64, BudgetBytes);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
