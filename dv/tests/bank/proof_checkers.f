rtl/bank/check/alq_bank_answer_chk.sv
