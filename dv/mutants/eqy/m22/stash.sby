[options]
mode prove
depth 2
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -I. macro_shells.v ICGx1_ASAP7_75t_R.v crs_clock_gate.v crs_hash_mac.v crs_ram_sp.v gold_module.v gate_module.v miter.sv --top table_miter
prep -top table_miter
memory_map
opt -fast

[files]
crs_defs.vh
macro_shells.v
ICGx1_ASAP7_75t_R.v
crs_clock_gate.v
crs_hash_mac.v
crs_ram_sp.v
gold_module.v
gate_module.v
miter.sv
