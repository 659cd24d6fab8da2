# Sign-off timing and wiring of a routed build

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out $::env(PML_SIGNOFF_DIR)
file mkdir $out
set summary [open $out/signoff.txt w]

# Design size, and the share of the hold buffers that repair named hold<N>
set block [ord::get_db_block]
set cells 0
set area 0.0
set hold_cells 0
set hold_area 0.0
set dbu [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "CORE_SPACER"} {
    continue
  }
  set cell_area [expr {[$master getWidth] * [$master getHeight] / ($dbu * $dbu)}]
  incr cells
  set area [expr {$area + $cell_area}]
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_cells
    set hold_area [expr {$hold_area + $cell_area}]
  }
}
puts $summary [format "cells %d" $cells]
puts $summary [format "area %.1f" $area]
puts $summary [format "hold_cells %d" $hold_cells]
puts $summary [format "hold_area %.1f" $hold_area]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  if {[$net getITermCount] + [$net getBTermCount] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"

# Worst slack and paths at each corner
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $summary [format "%s %s %.1f" $side $corner $slack]
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -format end \
      > $out/${side}_${corner}_ends.txt
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew cap fanout net} > $out/${side}_${corner}_paths.txt
  }
}

# Clock tree latency at each corner
# The early and late arrivals of the rising edge at the register clock pins
# are what the input delays of pml_core.sdc take in.
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_full_name $clock]
    set file $out/latency_${name}_${corner}.txt
    report_clock_latency -clock $clock -corner $corner -digits 1 > $file
    set channel [open $file]
    set text [read $channel]
    close $channel
    if {![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency} $text -> early late]} {
      error "no clock latency of $name at $corner in $file"
    }
    puts $summary [format "latency %s %s %.1f %.1f" $name $corner $early $late]
  }
}

# Paths between the clocks, for the record of the crossings
foreach from [all_clocks] {
  foreach to [all_clocks] {
    if {[get_full_name $from] eq [get_full_name $to]} continue
    report_checks -from $from -to $to -path_delay max -group_path_count 3 \
      >> $out/crossings.txt
  }
}

close $summary
