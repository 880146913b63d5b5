[tasks]
header
eof
sup

[options]
mode bmc
header: depth 52
eof: depth 64
sup: depth 70
timeout 400

[engines]
abc bmc3

[script]
header: read_slang -D FORMAL -D CHECK_HEADER -I . crs_fifo.v crs_sup_rx_merge.v crs_lookup_arb.v crs_issue_formal.sv --top crs_issue_formal
eof: read_slang -D FORMAL -D CHECK_EOF -I . crs_fifo.v crs_sup_rx_merge.v crs_lookup_arb.v crs_issue_formal.sv --top crs_issue_formal
sup: read_slang -D FORMAL -D CHECK_SUP -I . crs_fifo.v crs_sup_rx_merge.v crs_lookup_arb.v crs_issue_formal.sv --top crs_issue_formal
prep -top crs_issue_formal
memory_map
opt -fast

[files]
rtl/crs_defs.vh
rtl/crs_fifo.v
rtl/crs_sup_rx_merge.v
rtl/crs_lookup_arb.v
formal/issue/crs_issue_formal.sv
