[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I. crs_hash_mac.v crs_ram_sp.v crs_history_stash.v crs_history_ways.v crs_history_sweep.v crs_history_modify.v gold_module.v gate_module.v miter.sv --top history_miter
prep -top history_miter
memory_map
opt -fast

[files]
crs_defs.vh
crs_hash_mac.v
crs_ram_sp.v
crs_history_stash.v
crs_history_ways.v
crs_history_sweep.v
crs_history_modify.v
gold_module.v
gate_module.v
miter.sv
