+incdir+dv/tb
dv/bfm/crs_axil_master.sv
dv/unit/counters/crs_counters_tb.sv
