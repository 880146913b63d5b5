+incdir+dv/unit
+incdir+dv/unit/history
dv/model/crs_table_hash_pkg.sv
dv/unit/history/crs_history_tb.sv
