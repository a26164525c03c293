[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top alq_bank_decide_env alq_pkg.sv alq_plru.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_bank_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_bank_dir_chk.sv alq_bank_decide_env.sv
prep -top alq_bank_decide_env

[files]
rtl/alq_pkg.sv
rtl/common/alq_plru.sv
rtl/common/alq_sram_sp.sv
rtl/common/alq_rf_1r1w.sv
rtl/bank/alq_bank_pkg.sv
rtl/bank/alq_tag_array.sv
rtl/bank/alq_state_array.sv
rtl/bank/alq_bank_decide_request.sv
rtl/bank/alq_bank_decide_maint.sv
rtl/bank/alq_bank_decide.sv
rtl/bank/alq_bank_lookup.sv
rtl/bank/alq_bank_p3.sv
rtl/bank/alq_bank_pipe.sv
rtl/bank/check/alq_bank_dir_chk.sv
dv/formal/alq_bank_decide_env.sv
