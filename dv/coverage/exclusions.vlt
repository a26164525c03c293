`verilator_config

// bound checker modules hold assertions and their own bookkeeping, not design logic
coverage_off -file "*_chk.sv"

// pick_shape is a constant function, evaluated when the model is elaborated and never at run time
coverage_off -file "*rtl/common/syn/alq_sram_sp.sv" -lines 27-40
coverage_off -file "*rtl/common/syn/alq_rf_1r1w.sv" -lines 28-41
