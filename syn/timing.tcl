source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(SYN_STAGE)
set summary [open $::env(REPORTS_DIR)/alq_$stage.txt w]
set failures 0

proc record {name value} {
  global summary
  puts $summary "$name $value"
  puts "$name $value"
}

proc fail {message} {
  global failures
  incr failures
  record fail [list $message]
}

if {$stage == "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Recovery and removal checks are left out after synthesis because the reset
  # net is not buffered until placement. They are timed after routing.
  sta::set_recovery_removal_checks_enabled 0
  set corners WC
  set checks max
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
    fail "no extracted parasitics"
  } else {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  }
  set corners {WC BC}
  set checks {max min}
}

# cell count
set block [ord::get_db_block]
set cells 0
set flops 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![$master isEndCap] && [$master getType] != "CORE_WELLTAP"} {
    incr cells
    if {[regexp {^(ASYNC_)?DFF|^DHL|^DLL|^SDF} [$master getName]]} {
      incr flops
    }
  }
}
record cells $cells
record flops $flops
record macros $macros

# routing and drc
if {$stage != "synth"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] == "NULL"} {
      incr unrouted
    }
  }
  record unrouted_nets $unrouted
  if {$unrouted != 0} {
    fail "$unrouted nets not routed"
  }

  set drc_errors ""
  set metrics $::env(LOG_DIR)/5_2_route.json
  if {[file exists $metrics]} {
    set channel [open $metrics]
    regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $channel] -> drc_errors
    close $channel
  }
  if {$drc_errors == ""} {
    fail "router drc count not found in $metrics"
  } else {
    record drc_errors $drc_errors
    if {$drc_errors != 0} {
      fail "$drc_errors router drc violations"
    }
  }
}

# Nets of high fanout are buffered before timing, as placement will do,
# because an unbuffered load of a few hundred pins hides the logic behind it.
if {$stage == "synth"} {
  repair_design -pre_placement
}

# slack per corner
set report $::env(REPORTS_DIR)/alq_${stage}_paths.rpt
file delete $report
foreach corner $corners {
  foreach check $checks {
    set wns [sta::worst_slack -$check -corner $corner]
    set tns [sta::total_negative_slack -$check -corner $corner]
    record "${check}_wns_$corner" [format %.1f $wns]
    record "${check}_tns_$corner" [format %.1f $tns]
    if {$wns < 0} {
      fail "negative $check slack at $corner"
    }
    report_checks -path_delay $check -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
  }
}

close $summary
if {$failures != 0} {
  exit 1
}
