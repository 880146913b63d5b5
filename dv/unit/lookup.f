dv/bfm/crs_rng_pkg.sv
dv/model/crs_table_hash_pkg.sv
+incdir+dv/unit/lookup
dv/unit/lookup/crs_lookup_tb.sv
