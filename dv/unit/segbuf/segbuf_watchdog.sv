// The reduced segment buffer bench takes about 14k cycles
bind imd_segbuf unit_watchdog #(.MaxCycles(200_000)) u_watchdog (.clk_i(clk_i));
