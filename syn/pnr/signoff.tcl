# Worst slack at each corner, signal nets left without wires and a DRC check of the final layout, for syn/pnr_summary.py.
set summary [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    # One path comes back per path group, in group order, so the ports'
    # virtual clock can hold the worst path behind the first.
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set slack [$path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $summary "slack $corner $kind none"
    } else {
      puts $summary [format "slack %s %s %.1f" $corner $kind [sta::time_sta_ui $worst]]
    }
  }
}

# Port paths alone, because they stand for the unit boundaries
set port_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    foreach {side option ports} [list inputs -from $port_inputs outputs -to [all_outputs]] {
      set worst ""
      foreach path [find_timing_paths -path_delay $delay -corner $corner $option $ports -group_path_count 1] {
        set slack [$path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      if {$worst eq ""} {
        puts $summary "slack $corner $kind-$side none"
      } else {
        puts $summary [format "slack %s %s-%s %.1f" $corner $kind $side [sta::time_sta_ui $worst]]
      }
    }
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

set drc_file $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $drc_file
set drc_count 0
set drc_text [open $drc_file]
foreach line [split [read $drc_text] "\n"] {
  if {[string match "violation type:*" $line]} {
    incr drc_count
  }
}
close $drc_text
puts $summary "drc $drc_count"
close $summary
