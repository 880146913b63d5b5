`verilator_config

// The supervision generator that reads these two registers is not instantiated in the top yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_redbox.v" -match "*'cfg_sup_da'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/crs_redbox.v" -match "*'cfg_sup_interval'*"
