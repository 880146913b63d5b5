+incdir+dv/tb
+incdir+dv/unit
dv/bfm/crs_rng_pkg.sv
dv/bfm/crs_axil_master.sv
dv/unit/counters/crs_counters_tb.sv
