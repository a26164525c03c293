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
rtl/bank/check/alq_bank_intake_chk.sv
rtl/bank/check/alq_bank_arb_chk.sv
rtl/bank/check/alq_bank_pipe_chk.sv
rtl/bank/check/alq_tracker_chk.sv
rtl/bank/check/alq_tracker_read_chk.sv
rtl/bank/check/alq_snoop_engine_chk.sv
rtl/bank/check/alq_bank_chk.sv
rtl/bank/check/alq_subbank_chk.sv
rtl/bank/check/alq_slot_store_chk.sv
rtl/bank/check/alq_victim_buffer_chk.sv
rtl/bank/check/alq_data_pipe_chk.sv
rtl/bank/check/alq_data_path_chk.sv
rtl/bank/check/alq_atomic_chk.sv
rtl/bank/check/alq_atomic_path_chk.sv
rtl/bank/check/alq_tracker_order_chk.sv
rtl/bank/check/alq_bank_dir_chk.sv
