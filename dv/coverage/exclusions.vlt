`verilator_config

// bound checker modules hold assertions and their own bookkeeping, not design logic
coverage_off -file "*_chk.sv"

// pick_shape is a constant function, evaluated when the model is elaborated and never at run time
coverage_off -file "*rtl/common/syn/alq_sram_sp.sv" -lines 27-40
coverage_off -file "*rtl/common/syn/alq_rf_1r1w.sv" -lines 28-41

// next_beat_addr is called only from continuous assignments, where Verilator counts its body once per
// call site at start-up and never its case arms; every burst type is checked by dma_random_bursts
coverage_off -file "*rtl/top/alq_io_pkg.sv" -lines 48-65
