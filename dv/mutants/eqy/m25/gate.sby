[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. crs_hash_mac.v crs_ram_sp.v crs_history_stash.v crs_history_ways.v crs_history_sweep.v crs_history.v gate.v held.sv --top held_check
prep -top held_check
memory_map
opt -fast

[files]
crs_defs.vh
crs_hash_mac.v
crs_ram_sp.v
crs_history_stash.v
crs_history_ways.v
crs_history_sweep.v
crs_history.v
gate.v
held.sv
