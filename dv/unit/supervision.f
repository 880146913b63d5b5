+incdir+rtl
dv/bfm/crs_rng_pkg.sv
dv/unit/supervision/crs_sup_tb.sv
