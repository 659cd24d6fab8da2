# Synthesis for the ASAP7 slow corner

# Read the options
set options [dict create -sdc "" -threads 1 -param {} -keep "" -measure ""]
foreach {name value} $argv {
  if {$name eq "-param"} {
    dict lappend options -param $value
  } else {
    dict set options $name $value
  }
}
foreach name {-top -list -libs -out} {
  if {![dict exists $options $name]} {
    puts "synth: $name is missing"
    exit 2
  }
}
set top [dict get $options -top]
set out [dict get $options -out]

# Read the slow-corner cells
foreach lib [lsort [glob [dict get $options -libs]/*.lib]] {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count [dict get $options -threads]
set_design_rules -same_polarity

# Read the sources of the file list, paths relative to the list
set list [dict get $options -list]
set channel [open $list]
set files {}
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "-*" $line] || [string match "//*" $line]} continue
  if {[file pathtype $line] ne "absolute"} {
    set line [file join [file dirname $list] $line]
  }
  lappend files $line
}
close $channel

set parameters {}
foreach assignment [dict get $options -param] {
  lappend parameters -parameter $assignment
}
if {[dict get $options -keep] ne ""} {
  set_keep_hierarchy [dict get $options -keep]
}
read_rtl -top $top {*}$parameters {*}$files
if {[dict get $options -sdc] ne ""} {
  read_sdc [dict get $options -sdc]
}

synthesize

# Area, worst endpoints and worst paths
# Before placement only data pins are timed, because resets are unbuffered.
report_results > $out/results.txt
report_cell_usage > $out/area.txt
set ends [concat [all_registers -data_pins] [all_outputs]]
report_checks -to $ends -path_count 20 -format end > $out/worst_ends.txt
report_checks -to $ends -path_count 5 > $out/worst_paths.txt
write_netlist $out/$top.v

proc cell_area {cells} {
  set area 0.0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
  }
  return $area
}

set summary [open $out/summary.txt w]
puts $summary [format "%-28s %10.1f" "area (um2)" [cell_area [get_cells *]]]
puts $summary [format "%-28s %10.1f" "worst slack (ps)" [worst_slack -max]]

# Area of the named cells and of the rest
if {[dict get $options -measure] ne ""} {
  set cells [get_cells -quiet [dict get $options -measure]]
  if {![llength $cells]} {
    puts "synth: no cell matches [dict get $options -measure]"
    exit 1
  }
  set excluded [cell_area $cells]
  set total [cell_area [get_cells *]]
  puts $summary [format "%-28s %10.1f" "area excluded (um2)" $excluded]
  puts $summary [format "%-28s %10.1f" "area remaining (um2)" [expr {$total - $excluded}]]
}

# Named critical paths
proc named_path {summary out label from to} {
  if {![llength $from] || ![llength $to]} {
    puts $summary [format "%-28s %10s" $label "not found"]
    return
  }
  report_checks -from $from -to $to > $out/path_$label.txt
  set channel [open $out/path_$label.txt]
  set text [read $channel]
  close $channel
  if {[regexp {(-?[0-9.]+)\s+slack} $text -> slack]} {
    puts $summary [format "%-28s %10.1f" "$label slack (ps)" $slack]
  } else {
    puts $summary [format "%-28s %10s" $label "no path"]
  }
}

if {[llength [get_ports -quiet i_chk_state*]]} {
  set coord_regs [get_cells -quiet *u_coord.*]
  set coord_pins [get_pins -quiet *u_coord.*/D]
  named_path $summary $out coord_to_restore $coord_regs [get_ports -quiet {o_pri_restore_* o_chk_restore_*}]
  named_path $summary $out state_to_coord [get_ports -quiet i_chk_state*] $coord_pins
  named_path $summary $out read_cam [get_ports -quiet {i_pri_rf_rd_addr* i_chk_rf_rd_addr*}] \
      [get_ports -quiet {o_pri_rf_rd_data* o_chk_rf_rd_data*}]
  named_path $summary $out egress_valid $coord_regs [get_ports -quiet {o_m_axi_awvalid o_m_axi_wvalid o_m_axi_arvalid}]
  named_path $summary $out lead_select [get_ports -quiet {i_chk_axi_* i_chk_tcm_* i_chk_irq_ack* i_chk_cop_*}] \
      [get_pins -quiet {*u_commit.*/D *u_replay.*/D *u_tcm.*/D *g_link*/D}]
  named_path $summary $out selftest_to_coord \
      [get_cells -quiet {*u_regs.selftest_period_r* *u_regs.selftest_last_r* *u_emu.period_count_r*}] $coord_pins
}

# Named paths of voting mode, in the build with a third channel
if {[llength [get_ports -quiet i_third_*]]} {
  set coord_pins [get_pins -quiet *u_coord.*/D]
  named_path $summary $out third_select [get_ports -quiet {i_third_axi_* i_third_tcm_* i_third_irq_ack* i_third_cop_*}] \
      [get_pins -quiet {*u_commit.*/D *u_replay.*/D *u_tcm.*/D *g_link*/D}]
  named_path $summary $out third_to_coord [get_ports -quiet i_third_state*] $coord_pins
  named_path $summary $out vote [get_cells -quiet *u_lockstep.vote_*] $ends
}
close $summary
