[tasks]
bmc aiger
prompt aiger
one_line aiger
one_line_cover
evict aiger evict_lines
evict_deep aiger evict_lines
evict_cover evict_lines
cover

[options]
bmc: mode bmc
bmc: depth 14
prompt: mode bmc
prompt: depth 40
one_line: mode bmc
one_line: depth 40
one_line_cover: mode cover
one_line_cover: depth 40
evict: mode bmc
evict: depth 36
evict_deep: mode bmc
evict_deep: depth 60
evict_cover: mode cover
evict_cover: depth 55
cover: mode cover
cover: depth 40
# a trace of the whole bank takes smtbmc many minutes to write as VCD, so covers leave witness files
one_line_cover: vcd off
evict_cover: vcd off
cover: vcd off

[engines]
bmc: abc bmc3
prompt: abc bmc3
one_line: abc bmc3
one_line_cover: smtbmc yices
evict: abc bmc3
evict_deep: abc bmc3
evict_cover: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
prompt: read_slang -D FORMAL -D ALQ_BANK_PROMPT_PORTS --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
one_line: read_slang -D FORMAL -D ALQ_BANK_ONE_LINE --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
one_line_cover: read_slang -D FORMAL -D ALQ_BANK_ONE_LINE --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
evict_lines: read_slang -D FORMAL -D ALQ_BANK_EVICT --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
cover: read_slang -D FORMAL -D ALQ_BANK_COVER_PATH --top alq_bank_formal_top -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 alq_pkg.sv alq_secded_pkg.sv alq_reset_sync.sv alq_sram_sp.sv alq_rf_1r1w.sv alq_fifo.sv alq_fifo_head.sv alq_credit_tx.sv alq_credit_rx.sv alq_arb_age.sv alq_arb_rr.sv alq_secded_enc.sv alq_secded_dec.sv alq_plru.sv alq_bank_pkg.sv alq_data_pkg.sv alq_tag_array.sv alq_state_array.sv alq_bank_intake.sv alq_bank_arb.sv alq_bank_decide_request.sv alq_bank_decide_maint.sv alq_bank_decide.sv alq_bank_lookup.sv alq_bank_p3.sv alq_bank_pipe.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_snoop_engine.sv alq_bank_srsp.sv alq_subbank.sv alq_slot_store.sv alq_victim_buffer.sv alq_atomic.sv alq_atomic_refusal.sv alq_data_pipe.sv alq_bank_data.sv alq_bank.sv alq_tracker_order_chk.sv alq_bank_dir_chk.sv alq_bank_answer_chk.sv alq_bank_env.sv alq_bank_formal_top.sv
hierarchy -top alq_bank_formal_top
proc
# undriven wires become free inputs here, because the clean-up in prep would tie them to x
setundef -undriven -anyseq
prep -flatten -top alq_bank_formal_top
# every data array, slot and victim row is written with zero, so that the data path folds away
connect -port u_bank.u_data.g_pipe[0].u_pipe.g_subbank[0].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[0].u_pipe.g_subbank[1].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[0].u_pipe.g_subbank[2].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[0].u_pipe.g_subbank[3].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[1].u_pipe.g_subbank[0].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[1].u_pipe.g_subbank[1].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[1].u_pipe.g_subbank[2].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.g_pipe[1].u_pipe.g_subbank[3].u_subbank.u_sram.mem_q WR_DATA 288'b0
connect -port u_bank.u_data.u_slots.u_rf.mem_q WR_DATA 260'b0
connect -port u_bank.u_data.u_victims.u_rf.mem_q WR_DATA 260'b0
opt
memory_map
opt
# the aiger writer takes no undefined constants
aiger: techmap
aiger: opt -fast
aiger: setundef -undriven -anyseq
aiger: setundef -anyconst

[files]
rtl/alq_pkg.sv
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
rtl/bank/check/alq_tracker_order_chk.sv
rtl/bank/check/alq_bank_dir_chk.sv
rtl/bank/check/alq_bank_answer_chk.sv
dv/formal/alq_bank_env.sv
dv/formal/alq_bank_formal_top.sv
