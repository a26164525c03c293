`verilator_config

// the package serves every unit, and each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/alq_pkg.sv"

// the bank hash folds only the low line-address bits of its argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/alq_pkg.sv" -match "*'line'*"

// checkers name the reset in disable iff, which counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// the stand-ins for the platform macros, used to lint and simulate the synthesis views, share one file
lint_off -rule DECLFILENAME -file "*dv/tests/common/asap7_macro_models.sv"

// the synchronizer's last flop is the block's internal asynchronous reset, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/alq_reset_sync.sv" -match "*sync_q*"

// the data path package serves the whole data path, and a unit linted alone uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/bank/alq_data_pkg.sv"
