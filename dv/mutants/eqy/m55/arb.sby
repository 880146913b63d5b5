[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. gold_module.v gate_module.v miter.sv --top arb_miter
prep -top arb_miter

[files]
crs_defs.vh
gold_module.v
gate_module.v
miter.sv
