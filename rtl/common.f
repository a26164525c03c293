rtl/common/alq_secded_pkg.sv
rtl/common/alq_reset_sync.sv
rtl/common/alq_sram_sp.sv
rtl/common/alq_rf_1r1w.sv
rtl/common/alq_fifo.sv
rtl/common/alq_fifo_head.sv
rtl/common/alq_credit_tx.sv
rtl/common/alq_credit_rx.sv
rtl/common/alq_arb_age.sv
rtl/common/alq_arb_rr.sv
rtl/common/alq_secded_enc.sv
rtl/common/alq_secded_dec.sv
rtl/common/alq_plru.sv
rtl/common/alq_delay_line.sv
rtl/common/alq_chk_arm.sv
rtl/common/alq_sram_sp_chk.sv
rtl/common/alq_rf_1r1w_chk.sv
rtl/common/alq_fifo_chk.sv
rtl/common/alq_fifo_head_chk.sv
rtl/common/alq_credit_tx_chk.sv
rtl/common/alq_credit_rx_chk.sv
rtl/common/alq_arb_age_chk.sv
rtl/common/alq_arb_rr_chk.sv
