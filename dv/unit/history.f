+incdir+dv/unit
+incdir+dv/unit/history
dv/bfm/crs_rng_pkg.sv
dv/model/crs_table_hash_pkg.sv
dv/unit/history/crs_history_tb.sv
