dv/bfm/crs_rng_pkg.sv
+incdir+dv/unit/lookup
dv/unit/lookup/crs_lookup_tb.sv
