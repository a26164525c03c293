`verilator_config

// bound checker modules hold assertions and their own bookkeeping, not design logic
coverage_off -file "*_chk.sv"
