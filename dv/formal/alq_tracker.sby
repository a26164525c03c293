[tasks]
prove
cover
accept_race

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
accept_race: mode prove
accept_race: depth 2

[engines]
prove: smtbmc yices
cover: smtbmc yices
accept_race: smtbmc yices

[script]
prove: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
cover: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
accept_race: read_slang -D FORMAL -D ALQ_IO_ACCEPT_RACE --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
prep -top alq_tracker

[files]
rtl/alq_pkg.sv
rtl/common/alq_arb_rr.sv
rtl/bank/alq_bank_pkg.sv
rtl/bank/alq_tracker_io.sv
rtl/bank/alq_tracker_bypass.sv
rtl/bank/alq_tracker_offer.sv
rtl/bank/alq_tracker_pick.sv
rtl/bank/alq_tracker_read.sv
rtl/bank/alq_tracker.sv
rtl/bank/check/alq_tracker_order_chk.sv
dv/formal/alq_tracker_env.sv
