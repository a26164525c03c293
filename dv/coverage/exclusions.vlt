`verilator_config

// bound checker modules hold assertions and their own bookkeeping, not design logic
coverage_off -file "*_chk.sv"

// pick_shape is a constant function, evaluated when the model is elaborated and never at run time
coverage_off -file "*rtl/common/syn/alq_sram_sp.sv" -lines 27-40
coverage_off -file "*rtl/common/syn/alq_rf_1r1w.sv" -lines 28-41

// Functions called only from continuous assignments are counted once per call site at start-up
// and their case arms never. next_beat_addr is checked on every burst type by dma_random_bursts,
// and last_phase by the bank data tests through the sub-bank queue timing.
coverage_off -file "*rtl/top/alq_io_pkg.sv" -lines 51-68
coverage_off -file "*rtl/bank/alq_subbank.sv" -lines 62-68

// the line helpers are static functions of a parameterized class, whose declaration line Verilator
// counts as a block that never runs
coverage_off -file "*rtl/bank/alq_bank_pkg.sv" -lines 155-172
