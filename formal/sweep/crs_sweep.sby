[options]
mode bmc
depth 48
multiclock on
timeout 420

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . ICGx1_ASAP7_75t_R.v crs_clock_gate.v crs_hash_mac.v crs_ram_sp.v crs_hash_table.v crs_sweep_formal.sv --top crs_sweep_formal
prep -top crs_sweep_formal
memory_map
opt -fast

[files]
rtl/crs_defs.vh
rtl/macros/ICGx1_ASAP7_75t_R.v
rtl/crs_clock_gate.v
rtl/crs_hash_mac.v
rtl/crs_ram_sp.v
rtl/crs_hash_table.v
formal/sweep/crs_sweep_formal.sv
