dv/unit/history/crs_history_tb.sv
