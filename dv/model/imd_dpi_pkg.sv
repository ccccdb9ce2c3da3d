package imd_dpi_pkg;

  // CORRUPTIONS
  localparam int BadFailDeeper = 1;
  localparam int BadFailLoop   = 2;
  localparam int BadSuffixLoop = 3;
  localparam int BadCont       = 4;
  localparam int BadKind       = 5;
  localparam int BadRange      = 6;
  localparam int BadPathLoop   = 7;
  localparam int BadPathTag    = 8;
  localparam int BadPathCount  = 9;
  localparam int BadPathRun    = 10;
  localparam int BadPathNext   = 11;
  localparam int BadSlotDeeper = 12;
  localparam int BadSlotRange  = 13;
  localparam int BadSlotKind   = 14;
  localparam int BadListIds    = 15;
  localparam int BadPathCode   = BadPathTag;  // names of the previous format
  localparam int BadPathPtrs   = BadPathRun;

  // STAGED BYTES
  import "DPI-C" function void imd_dpi_bytes_clear();
  import "DPI-C" function void imd_dpi_bytes_push(input byte unsigned value);
  import "DPI-C" function int  imd_dpi_bytes_len();
  import "DPI-C" function byte unsigned imd_dpi_bytes_get(input int index);

  // IMAGE BUILDER
  import "DPI-C" function int  imd_dpi_image_new();
  import "DPI-C" function void imd_dpi_image_free(input int handle);
  import "DPI-C" function int  imd_dpi_image_add(input int handle, input int rule);
  import "DPI-C" function int  imd_dpi_image_build(input int handle);
  import "DPI-C" function int  imd_dpi_image_set_paths(input int handle, input int on);
  // Lines of the built image: 0 bitmap nodes, 1 path nodes, 2 match lists
  import "DPI-C" function int  imd_dpi_image_set_layout(input int handle, input int leaves,
                                                        input int implicit);
  import "DPI-C" function int  imd_dpi_image_count(input int handle, input int what);
  import "DPI-C" function int  imd_dpi_image_nodes(input int handle);
  import "DPI-C" function int  imd_dpi_image_lines(input int handle);
  import "DPI-C" function int  imd_dpi_image_line(input int handle, input int line,
                                                  output bit [511:0] data);
  import "DPI-C" function int  imd_dpi_image_state(input int handle, input int start_line,
                                                   input int start_pos, output int line,
                                                   output int pos, output int depth);
  import "DPI-C" function int  imd_dpi_image_corrupt(input int handle, input int kind,
                                                     input int seed);
  import "DPI-C" function int  imd_dpi_image_corrupt_deep(input int handle, input int seed);
  import "DPI-C" function int  imd_dpi_image_walk(input int handle, input int limit,
                                                  input int start_line, input int start_pos,
                                                  input int start_depth,
                                                  input int own_lo, input int own_hi,
                                                  output int malformed, output int reads,
                                                  output int final_line, output int final_pos,
                                                  output int final_depth);

  // Of the last walk: 0 deepest state, 1 misses at depth 63 or 64, 2 failure
  // reads, 3 bytes consumed inside path nodes
  import "DPI-C" function int  imd_dpi_walk_stat(input int which);

  // NAIVE MATCHER
  import "DPI-C" function int  imd_dpi_naive_new();
  import "DPI-C" function void imd_dpi_naive_free(input int handle);
  import "DPI-C" function int  imd_dpi_naive_add(input int handle, input int rule);
  import "DPI-C" function int  imd_dpi_naive_scan(input int handle, input int own_lo,
                                                  input int own_hi);

  import "DPI-C" function void imd_dpi_result(input int index, output int rule, output int end_index);

  function automatic void stage_bytes(byte unsigned bytes[$]);
    imd_dpi_bytes_clear();
    foreach (bytes[i]) imd_dpi_bytes_push(bytes[i]);
  endfunction

endpackage
