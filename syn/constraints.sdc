set clock_period 2083
source [file join [file dirname $::env(SDC_FILE)] budgets.tcl]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

# Port delays are measured from the clock at the unit's own flops, taken at
# the first flop by name. After clock tree synthesis the insertion delay
# reaches about 300 ps at WC and 200 ps at BC, so a delay measured from
# the clock port would charge it to every output and credit it to every
# input, and no single hold budget could hold at both corners.
set reference_pin ""
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
if {$flop_clock_pins != {}} {
  set reference_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]
}
if {$reference_pin == ""} {
  error "no flop to measure port delays from in $::env(DESIGN_NAME)"
}

# group the port bits by interface
set stems {}
foreach direction {input output} ports [list [all_inputs -no_clocks] [all_outputs]] {
  foreach port $ports {
    regsub {(\[[0-9]+\])+$} [get_full_name $port] {} base
    regsub {_[io]$} $base {} stem
    dict lappend stems [list $direction $stem] $port
  }
}

foreach key [dict keys $stems] {
  lassign $key direction stem
  set ports [dict get $stems $key]
  set share ""
  if {$direction == "input"} {
    foreach pattern $budget_block_inputs {
      if {[string match $pattern $stem]} {
        set share [dict get $budget_classes block_input]
        break
      }
    }
  }
  if {$share == ""} {
    foreach {pattern class} $budget_table {
      if {[string match $pattern $stem]} {
        set share [dict get $budget_classes $class]
        break
      }
    }
  }

  # Ports inside the bank have no row. A bank part synthesized alone keeps a
  # quarter of the cycle outside on each side, and the whole bank checks the
  # paths between its parts.
  if {$share == "" && [lsearch -exact $budget_units $::env(DESIGN_NAME)] >= 0} {
    error "no timing budget for port $stem of $::env(DESIGN_NAME)"
  } elseif {$share == ""} {
    set max_delay [expr {$clock_period * 0.25}]
  } elseif {$direction == "input"} {
    set max_delay [expr {$share + $budget_wire}]
  } else {
    set max_delay [expr {$clock_period - $share}]
  }

  if {$direction == "input"} {
    set_input_delay -max $max_delay -reference_pin $reference_pin $ports
    set_input_delay -min $budget_hold -reference_pin $reference_pin $ports
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
  } else {
    set_output_delay -max $max_delay -reference_pin $reference_pin $ports
    set_output_delay -min [expr {-$budget_hold}] -reference_pin $reference_pin $ports
    set_load 2 $ports
  }
}
