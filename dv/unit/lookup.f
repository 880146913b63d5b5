dv/bfm/crs_rng_pkg.sv
dv/unit/lookup/crs_lookup_tb.sv
