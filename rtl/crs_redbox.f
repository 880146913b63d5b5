+incdir+rtl
rtl/crs_ram_sp.v
rtl/crs_clock_gate.v
rtl/crs_fifo.v
rtl/crs_hash_mac.v
rtl/crs_hash_table.v
rtl/crs_ingress.v
rtl/crs_history_stash.v
rtl/crs_history_ways.v
rtl/crs_history_sweep.v
rtl/crs_history_modify.v
rtl/crs_history.v
rtl/crs_lookup_arb.v
rtl/crs_lookup_rules.v
rtl/crs_classifier.v
rtl/crs_policer.v
rtl/crs_lookup_classifier.v
rtl/crs_lookup_tables_window.v
rtl/crs_lookup_tables_age.v
rtl/crs_lookup_tables.v
rtl/crs_lookup_stage.v
rtl/crs_lookup_decision.v
rtl/crs_lookup.v
rtl/crs_xbar.v
rtl/crs_egress_queue_pages.v
rtl/crs_egress_queue_writer.v
rtl/crs_egress_queue_reader.v
rtl/crs_egress_queue.v
rtl/crs_egress_editor.v
rtl/crs_csr_axil.v
rtl/crs_csr_command.v
rtl/crs_csr_staging.v
rtl/crs_csr_regs.v
rtl/crs_csr_table.v
rtl/crs_csr_counters.v
rtl/crs_csr.v
rtl/crs_sup_tx.v
rtl/crs_sup_rx.v
rtl/crs_sup_rx_merge.v
rtl/crs_host_mux.v
rtl/crs_redbox.v
