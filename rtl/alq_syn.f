rtl/alq_pkg.sv
rtl/common/alq_secded_pkg.sv
rtl/common/alq_reset_sync.sv
rtl/common/syn/alq_sram_macro.sv
rtl/common/syn/alq_sram_sp.sv
rtl/common/syn/alq_rf_macro.sv
rtl/common/syn/alq_rf_1r1w.sv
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
rtl/bank/alq_bank_pkg.sv
rtl/bank/alq_data_pkg.sv
rtl/bank/alq_tag_array.sv
rtl/bank/alq_state_array.sv
rtl/bank/alq_bank_intake.sv
rtl/bank/alq_bank_arb.sv
rtl/bank/alq_bank_decide_request.sv
rtl/bank/alq_bank_decide_maint.sv
rtl/bank/alq_bank_decide.sv
rtl/bank/alq_bank_lookup.sv
rtl/bank/alq_bank_p3.sv
rtl/bank/alq_bank_pipe.sv
rtl/bank/alq_tracker_io.sv
rtl/bank/alq_tracker_bypass.sv
rtl/bank/alq_tracker_offer.sv
rtl/bank/alq_tracker_pick.sv
rtl/bank/alq_tracker_read.sv
rtl/bank/alq_tracker.sv
rtl/bank/alq_snoop_engine.sv
rtl/bank/alq_bank_srsp.sv
rtl/bank/alq_subbank.sv
rtl/bank/alq_slot_store.sv
rtl/bank/alq_victim_buffer.sv
rtl/bank/alq_atomic.sv
rtl/bank/alq_atomic_refusal.sv
rtl/bank/alq_data_pipe.sv
rtl/bank/alq_bank_data.sv
rtl/bank/alq_bank.sv
rtl/top/alq_port_ingress.sv
rtl/top/alq_port_egress.sv
rtl/top/alq_io_pkg.sv
rtl/top/alq_io_line_buffer.sv
rtl/top/alq_io_id_chain.sv
rtl/top/alq_io_out_reg.sv
rtl/top/alq_io_write.sv
rtl/top/alq_io_read.sv
rtl/top/alq_io_port.sv
rtl/top/alq_mem_if.sv
rtl/top/alq_ctrl_counter.sv
rtl/top/alq_ctrl_counts.sv
rtl/top/alq_ctrl_errors.sv
rtl/top/alq_ctrl.sv
rtl/top/alq_maint.sv
rtl/top/alq_prefetch.sv
rtl/top/alq_top.sv
