[options]
mode prove
depth 4
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ICGx1_ASAP7_75t_R.v crs_clock_gate.v shell.v crs_lookup_tables_window.v crs_lookup_tables_age.v crs_lookup_tables.v lookup_miter.sv --top lookup_miter
prep -top lookup_miter
opt -fast

[files]
crs_defs.vh
ICGx1_ASAP7_75t_R.v
crs_clock_gate.v
shell.v
crs_lookup_tables_window.v
crs_lookup_tables_age.v
crs_lookup_tables.v
lookup_miter.sv
