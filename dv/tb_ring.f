+incdir+rtl
+incdir+dv/tb
dv/bfm/crs_rng_pkg.sv
dv/bfm/crs_pcap.sv
dv/bfm/crs_axis_source.sv
dv/bfm/crs_axis_sink.sv
dv/bfm/crs_axil_master.sv
dv/model/crs_table_hash_pkg.sv
dv/bfm/crs_hsr_ring.sv
dv/tb/crs_tb_ring.sv
