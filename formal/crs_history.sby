[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 40

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL -I rtl rtl/crs_hash_mac.v rtl/crs_ram_sp.v rtl/crs_history_stash.v rtl/crs_history.v formal/crs_history_formal.sv --top crs_history_formal
cover: read_slang -D FORMAL -I rtl rtl/crs_hash_mac.v rtl/crs_ram_sp.v rtl/crs_history_stash.v rtl/crs_history.v formal/crs_history_formal.sv --top crs_history_formal
prep -top crs_history_formal
memory_map
opt -fast

[files]
rtl/crs_defs.vh rtl/crs_defs.vh
rtl/crs_hash_mac.v rtl/crs_hash_mac.v
rtl/crs_ram_sp.v rtl/crs_ram_sp.v
rtl/crs_history_stash.v rtl/crs_history_stash.v
rtl/crs_history.v rtl/crs_history.v
formal/crs_history_formal.sv formal/crs_history_formal.sv
