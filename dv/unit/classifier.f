+incdir+dv/unit
dv/unit/classifier/crs_classifier_tb.sv
