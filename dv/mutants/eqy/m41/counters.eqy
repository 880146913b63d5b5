[gold]
read_verilog -I. gold.v crs_ram_sp.v macro_shells.v
prep -flatten -top crs_csr_counters

[gate]
read_verilog -I. gate.v crs_ram_sp.v macro_shells.v
prep -flatten -top crs_csr_counters

[strategy sat]
use sat
depth 1
