// The reduced ingress bench finishes in under 100k cycles
bind imd_ingress unit_watchdog #(.MaxCycles(2_000_000)) u_watchdog (.clk_i(clk_i));
