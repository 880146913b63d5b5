dv/bfm/crs_rng_pkg.sv
dv/unit/egress/crs_egress_tb.sv
