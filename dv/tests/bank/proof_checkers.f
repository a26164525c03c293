rtl/bank/check/alq_tracker_order_chk.sv
rtl/bank/check/alq_bank_dir_chk.sv
rtl/bank/check/alq_bank_answer_chk.sv
