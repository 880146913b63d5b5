[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 14
vcd_sim on
timeout 420

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . crs_hash_mac.v crs_ram_sp.v crs_history_stash.v crs_history_ways.v crs_history_sweep.v crs_history_modify.v crs_history.v crs_history_formal.sv --top crs_history_formal
prep -top crs_history_formal
memory_map
opt -fast

[files]
rtl/crs_defs.vh
rtl/crs_hash_mac.v
rtl/crs_ram_sp.v
rtl/crs_history_stash.v
rtl/crs_history_ways.v
rtl/crs_history_sweep.v
rtl/crs_history_modify.v
rtl/crs_history.v
formal/crs_history_formal.sv
