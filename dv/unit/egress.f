dv/unit/egress/crs_egress_tb.sv
