[tasks]
prove
bmc
cover
accept_race
read_hold

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
accept_race: mode bmc
accept_race: depth 10
read_hold: mode bmc
read_hold: depth 14

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices
accept_race: smtbmc yices
read_hold: smtbmc yices

[script]
prove: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
bmc: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
cover: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
accept_race: read_slang -D FORMAL -D ALQ_IO_ACCEPT_RACE --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
read_hold: read_slang -D FORMAL --top alq_tracker -G Ports=2 -G Trackers=4 alq_pkg.sv alq_arb_rr.sv alq_bank_pkg.sv alq_tracker_io.sv alq_tracker_bypass.sv alq_tracker_offer.sv alq_tracker_pick.sv alq_tracker_read.sv alq_tracker.sv alq_tracker_order_chk.sv alq_tracker_env.sv
prep -top alq_tracker
# the wait bounds are left to the bounded run
prove: chformal -assert -remove n:*_within_bound
# each race run keeps only the properties that the race would break, so it can run deeper
accept_race: chformal -assert -remove t:$check n:*chained_entry_follows_active_same_line n:*woken_after_release %u %d
read_hold: chformal -assert -remove t:$check n:*memory_read_within_bound %d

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
