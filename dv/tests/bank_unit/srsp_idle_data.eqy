[gold]
read_slang --keep-hierarchy --top alq_bank -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 rtl/alq_pkg.sv rtl/common/alq_secded_pkg.sv rtl/common/alq_reset_sync.sv rtl/common/alq_sram_sp.sv rtl/common/alq_rf_1r1w.sv rtl/common/alq_fifo.sv rtl/common/alq_fifo_head.sv rtl/common/alq_credit_tx.sv rtl/common/alq_credit_rx.sv rtl/common/alq_arb_age.sv rtl/common/alq_arb_rr.sv rtl/common/alq_secded_enc.sv rtl/common/alq_secded_dec.sv rtl/common/alq_plru.sv rtl/bank/alq_bank_pkg.sv rtl/bank/alq_data_pkg.sv rtl/bank/alq_tag_array.sv rtl/bank/alq_state_array.sv rtl/bank/alq_bank_intake.sv rtl/bank/alq_bank_arb.sv rtl/bank/alq_bank_decide_request.sv rtl/bank/alq_bank_decide_maint.sv rtl/bank/alq_bank_decide.sv rtl/bank/alq_bank_lookup.sv rtl/bank/alq_bank_p3.sv rtl/bank/alq_bank_pipe.sv rtl/bank/alq_tracker_io.sv rtl/bank/alq_tracker_bypass.sv rtl/bank/alq_tracker_offer.sv rtl/bank/alq_tracker_pick.sv rtl/bank/alq_tracker_read.sv rtl/bank/alq_tracker.sv rtl/bank/alq_snoop_engine.sv rtl/bank/alq_bank_srsp.sv rtl/bank/alq_subbank.sv rtl/bank/alq_slot_store.sv rtl/bank/alq_victim_buffer.sv rtl/bank/alq_atomic.sv rtl/bank/alq_atomic_refusal.sv rtl/bank/alq_data_pipe.sv rtl/bank/alq_bank_data.sv rtl/bank/alq_bank.sv 

[gate]
# the gate drives ones onto srsp_data_o while no flit is picked
!mkdir -p build/mutants/srsp_idle_data && sed "s/srsp_data_o = '0;/srsp_data_o = '1;/" rtl/bank/alq_bank_srsp.sv > build/mutants/srsp_idle_data/alq_bank_srsp.sv
read_slang --keep-hierarchy --top alq_bank -G Ports=2 -G Sets=4 -G Ways=2 -G Trackers=4 -G Victims=2 rtl/alq_pkg.sv rtl/common/alq_secded_pkg.sv rtl/common/alq_reset_sync.sv rtl/common/alq_sram_sp.sv rtl/common/alq_rf_1r1w.sv rtl/common/alq_fifo.sv rtl/common/alq_fifo_head.sv rtl/common/alq_credit_tx.sv rtl/common/alq_credit_rx.sv rtl/common/alq_arb_age.sv rtl/common/alq_arb_rr.sv rtl/common/alq_secded_enc.sv rtl/common/alq_secded_dec.sv rtl/common/alq_plru.sv rtl/bank/alq_bank_pkg.sv rtl/bank/alq_data_pkg.sv rtl/bank/alq_tag_array.sv rtl/bank/alq_state_array.sv rtl/bank/alq_bank_intake.sv rtl/bank/alq_bank_arb.sv rtl/bank/alq_bank_decide_request.sv rtl/bank/alq_bank_decide_maint.sv rtl/bank/alq_bank_decide.sv rtl/bank/alq_bank_lookup.sv rtl/bank/alq_bank_p3.sv rtl/bank/alq_bank_pipe.sv rtl/bank/alq_tracker_io.sv rtl/bank/alq_tracker_bypass.sv rtl/bank/alq_tracker_offer.sv rtl/bank/alq_tracker_pick.sv rtl/bank/alq_tracker_read.sv rtl/bank/alq_tracker.sv rtl/bank/alq_snoop_engine.sv build/mutants/srsp_idle_data/alq_bank_srsp.sv rtl/bank/alq_subbank.sv rtl/bank/alq_slot_store.sv rtl/bank/alq_victim_buffer.sv rtl/bank/alq_atomic.sv rtl/bank/alq_atomic_refusal.sv rtl/bank/alq_data_pipe.sv rtl/bank/alq_bank_data.sv rtl/bank/alq_bank.sv 

[script]
hierarchy -top alq_bank
# units that never see srsp_data are boxed, and their inputs are still compared
blackbox alq_bank_pipe* alq_bank_arb* alq_tracker* alq_snoop_engine* alq_data_pipe* alq_fifo_head$alq_bank.g_pipe*
hierarchy -top alq_bank
chformal -remove
flatten
# boxes with brackets in their names came out undriven in the partitions, so every box gets a plain name
rename alq_data_pipe$alq_bank.u_data.g_pipe[0].u_pipe box_module_0
cd alq_bank
rename u_data.g_pipe[0].u_pipe box_cell_0
chtype -set box_module_0 box_cell_0
cd ..
rename alq_data_pipe$alq_bank.u_data.g_pipe[1].u_pipe box_module_1
cd alq_bank
rename u_data.g_pipe[1].u_pipe box_cell_1
chtype -set box_module_1 box_cell_1
cd ..
rename alq_snoop_engine$alq_bank.u_snoop box_module_2
cd alq_bank
rename u_snoop box_cell_2
chtype -set box_module_2 box_cell_2
cd ..
rename alq_tracker$alq_bank.u_tracker box_module_3
cd alq_bank
rename u_tracker box_cell_3
chtype -set box_module_3 box_cell_3
cd ..
rename alq_bank_pipe$alq_bank.g_pipe[0].u_pipe box_module_4
cd alq_bank
rename g_pipe[0].u_pipe box_cell_4
chtype -set box_module_4 box_cell_4
cd ..
rename alq_bank_pipe$alq_bank.g_pipe[1].u_pipe box_module_5
cd alq_bank
rename g_pipe[1].u_pipe box_cell_5
chtype -set box_module_5 box_cell_5
cd ..
rename alq_bank_arb$alq_bank.g_pipe[0].u_arb box_module_6
cd alq_bank
rename g_pipe[0].u_arb box_cell_6
chtype -set box_module_6 box_cell_6
cd ..
rename alq_bank_arb$alq_bank.g_pipe[1].u_arb box_module_7
cd alq_bank
rename g_pipe[1].u_arb box_cell_7
chtype -set box_module_7 box_cell_7
cd ..
rename alq_fifo_head$alq_bank.g_pipe[0].u_rsp_queue box_module_8
cd alq_bank
rename g_pipe[0].u_rsp_queue box_cell_8
chtype -set box_module_8 box_cell_8
cd ..
rename alq_fifo_head$alq_bank.g_pipe[1].u_rsp_queue box_module_9
cd alq_bank
rename g_pipe[1].u_rsp_queue box_cell_9
chtype -set box_module_9 box_cell_9
cd ..
memory_map
# out-of-range reads of the mapped memories are undriven, tie them alike in both designs
setundef -undriven -zero
opt_clean

[match alq_bank]
# registers and ports only, with srsp_data and its valid left inside the partitions because the data differs while no flit is picked
gold-nomatch srsp_data
gold-nomatch srsp_data_valid
gold-match /[^.]*/
gold-match /[^.]*_[io]/
gold-match /.*_q(\[[0-9]+\])?/
gold-match u_data.u_victims.freed_o
gold-match u_srsp.srsp_trk_ack_valid_o
gold-match u_srsp.srsp_trk_ack_entry_o
gold-match u_srsp.srsp_snp_valid_o
gold-match u_srsp.srsp_snp_o
gold-match u_srsp.srsp_err_valid_o
gold-match bank_ctrl_events_o
gold-nomatch *

[strategy sat]
use sat
depth 5
